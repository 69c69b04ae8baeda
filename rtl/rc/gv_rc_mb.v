// Macroblock QP of each frame slot from the bits, plan and model error of the frame so far
`include "gv_defs.vh"

module gv_rc_mb #(
    parameter NUM_STREAMS = 16
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [`GV_NUM_SLOTS*`GV_D_W-1:0]    desc_flat,
    input  wire [`GV_NUM_SLOTS-1:0]            slot_kill,

    // FRAME START
    input  wire                                frame_start,
    input  wire [`GV_SLOT_W-1:0]               frame_slot,
    input  wire                                frame_use,
    input  wire [30:0]                         frame_rt,

    // MACROBLOCK REPORTS
    input  wire                                mb_bits_valid,
    input  wire [`GV_SLOT_W-1:0]               mb_bits_slot,
    input  wire [12:0]                         mb_bits,
    input  wire [5:0]                          mb_bits_qp,

    // FRAME SUMS FOR THE COMPLETION
    input  wire [`GV_SLOT_W-1:0]               sums_slot,
    output wire [26:0]                         sums_bits,      // s_N
    output wire [34:0]                         sums_scaled,    // S_N
    output wire [30:0]                         sums_rows,      // sum of the rows written

    // MACROBLOCK QP
    output wire [`GV_NUM_SLOTS*`GV_QP_W-1:0]   mb_qp
);

    localparam NS        = NUM_STREAMS;
    localparam SIW       = (NS > 1) ? $clog2(NS) : 1;
    localparam NSL       = `GV_NUM_SLOTS;
    localparam MBN_W     = `GV_MBN_W;
    localparam ROW_W     = 7;
    localparam RAM_DEPTH = NS << ROW_W;
    localparam RAM_AW    = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
    localparam PLAN_W    = 46;                // P
    localparam SHARE_W   = 45;                // U
    localparam RAMP_W    = SHARE_W + 9;       // RAMP * U

    localparam [23:0] WORD_MAX = 24'hffffff;
    localparam [8:0]  RAMP     = 9'd320;
    localparam [6:0]  M_LIMIT  = 7'd48;
    localparam [6:0]  M_DEAD   = 7'd10;

    // STATES
    localparam [3:0] J_IDLE   = 4'd0;
    localparam [3:0] J_PROD   = 4'd1;
    localparam [3:0] J_SHIFT  = 4'd2;
    localparam [3:0] J_ROW    = 4'd3;
    localparam [3:0] J_SUM    = 4'd4;
    localparam [3:0] J_SPENT  = 4'd5;
    localparam [3:0] J_PLAN   = 4'd6;
    localparam [3:0] J_LEFT   = 4'd7;
    localparam [3:0] J_BUDGET = 4'd8;
    localparam [3:0] J_W1     = 4'd9;
    localparam [3:0] J_W0     = 4'd10;
    localparam [3:0] J_TERMS  = 4'd11;
    localparam [3:0] J_DEAD   = 4'd12;
    localparam [3:0] J_STEP   = 4'd13;
    localparam [3:0] J_ROUND  = 4'd14;
    localparam [3:0] J_QP     = 4'd15;

    integer k;

    // SLOT STATE
    reg [26:0]          bits_sum_reg   [0:NSL-1];   // s
    reg [34:0]          scaled_sum_reg [0:NSL-1];   // S
    reg [PLAN_W-1:0]    plan_sum_reg   [0:NSL-1];   // P
    reg [SHARE_W-1:0]   share_sum_reg  [0:NSL-1];   // U
    reg [28:0]          row_acc_reg    [0:NSL-1];   // scaled bits of the current row
    reg [30:0]          rows_reg       [0:NSL-1];   // rows written so far
    reg [31:0]          row_plan_reg   [0:NSL-1];   // v of the current row
    reg [30:0]          row_share_reg  [0:NSL-1];   // u of the current row
    reg [ROW_W-1:0]     col_reg        [0:NSL-1];
    reg [ROW_W-1:0]     row_reg        [0:NSL-1];
    reg [MBN_W-1:0]     index_reg      [0:NSL-1];   // MBs reported so far
    reg [`GV_QP_W-1:0]  now_reg        [0:NSL-1];   // QP of the MB that MD takes next
    reg [`GV_QP_W-1:0]  next_reg       [0:NSL-1];   // QP of the MB after it

    // FRAME PLAN
    wire [NSL-1:0]      plan_ready;
    wire [NSL-1:0]      plan_use;
    wire [NSL*31-1:0]   plan_rt;
    wire [NSL*PLAN_W-1:0] plan_total;
    wire [NSL*10-1:0]   plan_total_log;
    wire [NSL*10-1:0]   plan_share_log;
    wire [NSL*10-1:0]   plan_target_log;

    gv_rc_plan u_plan (
        .clk             (clk),
        .rst_n           (rst_n),
        .desc_flat       (desc_flat),
        .slot_kill       (slot_kill),
        .frame_start     (frame_start),
        .frame_slot      (frame_slot),
        .frame_use       (frame_use),
        .frame_rt        (frame_rt),
        .slot_ready      (plan_ready),
        .slot_use        (plan_use),
        .slot_rt         (plan_rt),
        .slot_total      (plan_total),
        .slot_total_log  (plan_total_log),
        .slot_share_log  (plan_share_log),
        .slot_target_log (plan_target_log)
    );

    // REPORTED MACROBLOCK
    // The bits are registered once, because MD forms them by adders in the cycle it reports them
    reg                  bits_valid_reg;
    reg [`GV_SLOT_W-1:0] bits_slot_reg;
    reg [12:0]           bits_reg;
    reg [5:0]            bits_qp_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            bits_valid_reg <= 1'b0;
        end else begin
            bits_valid_reg <= mb_bits_valid && !slot_kill[mb_bits_slot];
        end
        bits_slot_reg <= mb_bits_slot;
        bits_reg      <= mb_bits;
        bits_qp_reg   <= mb_bits_qp;
    end

    // JOB REGISTERS
    reg [3:0]            state_reg;
    reg [`GV_SLOT_W-1:0] job_slot_reg;
    reg [12:0]           job_bits_reg;
    reg [4:0]            job_shift_reg;    // 8 - a, where q - QPF = 6a + r
    reg [8:0]            job_factor_reg;   // EXP6_Q8[r]
    reg                  job_first_reg;    // first MB of its row
    reg [21:0]           product_reg;
    reg [23:0]           word_reg;         // R[r] of the last frame
    reg [30:0]           row_mul_reg;      // R[r] * H
    reg [21:0]           scaled_reg;
    reg [31:0]           row_value_reg;    // R[r] * H + RT
    reg [28:0]           row_total_reg;    // scaled bits of the row with this MB
    reg                  spent_reg;        // budget left <= 0
    reg [23:0]           budget_reg;
    reg [9:0]            log_scaled_reg;
    reg [9:0]            log_share_reg;
    reg [9:0]            log_left_reg;
    reg [9:0]            log_budget_reg;
    reg [PLAN_W-1:0]     left_reg;         // P_N - P
    reg [RAMP_W-1:0]     ramp_reg;         // RAMP * U, less the steps taken
    reg [4:0]            weight_reg;
    reg signed [6:0]     error_reg;        // g
    reg signed [6:0]     model_reg;        // lm
    reg signed [12:0]    ratio_reg;        // lr
    reg signed [13:0]    delta_reg;        // D
    reg signed [13:0]    steps_reg;        // (6 D + 8) >> 4

    // SCALE TO THE FRAME QP
    // q - QPF + 54 lies in 3..105, and its quotient by six gives the shift 8 - a = 17 - quotient
    wire [5:0]  bits_qpf  = desc_flat[bits_slot_reg*`GV_D_W + `GV_D_QP_LSB +: 6];
    wire [6:0]  qp_offset = {1'b0, bits_qp_reg} + 7'd54 - {1'b0, bits_qpf};
    reg  [4:0]  quotient;
    wire [6:0]  remainder = qp_offset - {quotient, 2'd0} - {1'b0, quotient, 1'b0};
    reg  [8:0]  factor;

    always @(*) begin
        quotient = 5'd0;
        for (k = 1; k < 18; k = k + 1) begin
            if ({25'd0, qp_offset} >= 6 * k) begin
                quotient = k[4:0];
            end
        end
        case (remainder[2:0])
            3'd0:    factor = 9'd256;
            3'd1:    factor = 9'd287;
            3'd2:    factor = 9'd323;
            3'd3:    factor = 9'd362;
            3'd4:    factor = 9'd406;
            default: factor = 9'd456;
        endcase
    end

    // SLOT VIEWS
    wire [ROW_W-1:0]    job_w      = desc_flat[job_slot_reg*`GV_D_W + `GV_D_WMB_LSB +: ROW_W];
    wire [ROW_W-1:0]    job_h      = desc_flat[job_slot_reg*`GV_D_W + `GV_D_HMB_LSB +: ROW_W];
    wire [MBN_W-1:0]    job_n      = desc_flat[job_slot_reg*`GV_D_W + `GV_D_NMB_LSB +: MBN_W];
    wire [23:0]         job_target = desc_flat[job_slot_reg*`GV_D_W + `GV_D_TARGET_LSB +: 24];
    wire [5:0]          job_qpf    = desc_flat[job_slot_reg*`GV_D_W + `GV_D_QP_LSB +: 6];
    wire [5:0]          job_qp_min = desc_flat[job_slot_reg*`GV_D_W + `GV_D_QP_MIN_LSB +: 6];
    wire [5:0]          job_qp_max = desc_flat[job_slot_reg*`GV_D_W + `GV_D_QP_MAX_LSB +: 6];
    wire                job_mbrc   = desc_flat[job_slot_reg*`GV_D_W + `GV_D_MB_RC];
    wire                job_use    = plan_use[job_slot_reg];
    wire [30:0]         job_rt     = plan_rt[job_slot_reg*31 +: 31];
    wire [PLAN_W-1:0]   job_total  = plan_total[job_slot_reg*PLAN_W +: PLAN_W];
    wire [9:0]          job_total_log  = plan_total_log[job_slot_reg*10 +: 10];
    wire [9:0]          job_share_log  = plan_share_log[job_slot_reg*10 +: 10];
    wire [9:0]          job_target_log = plan_target_log[job_slot_reg*10 +: 10];
    wire [26:0]         job_s      = bits_sum_reg[job_slot_reg];
    wire [34:0]         job_big_s  = scaled_sum_reg[job_slot_reg];
    wire [PLAN_W-1:0]   job_p      = plan_sum_reg[job_slot_reg];
    wire [SHARE_W-1:0]  job_u      = share_sum_reg[job_slot_reg];
    // U_N is half of P_N with the profile and equal to it without
    wire [SHARE_W-1:0]  job_share  = job_use ? job_total[PLAN_W-1:1] : job_total[SHARE_W-1:0];
    wire [ROW_W-1:0]    job_col    = col_reg[job_slot_reg];
    wire [ROW_W-1:0]    job_row    = row_reg[job_slot_reg];
    wire [MBN_W-1:0]    job_index  = index_reg[job_slot_reg];

    // ROW PROFILE RAM
    // One word per stream and MB row, the scaled bits of that row in the last frame of the stream
    wire [SIW-1:0]      bits_stream = desc_flat[bits_slot_reg*`GV_D_W + `GV_D_STREAM_LSB +: SIW];
    wire [SIW-1:0]      job_stream  = desc_flat[job_slot_reg*`GV_D_W + `GV_D_STREAM_LSB +: SIW];
    wire [RAM_AW-1:0]   ram_rd_addr;
    wire [RAM_AW-1:0]   ram_wr_addr;
    wire [23:0]         ram_rd_data;
    wire [23:0]         row_word   = (row_total_reg > {5'd0, WORD_MAX}) ? WORD_MAX : row_total_reg[23:0];
    wire                row_last   = (job_col == job_w - 7'd1);

    generate
        if (NS > 1) begin : g_addr
            assign ram_rd_addr = {bits_stream, row_reg[bits_slot_reg]};
            assign ram_wr_addr = {job_stream, job_row};
        end else begin : g_addr_one
            assign ram_rd_addr = row_reg[bits_slot_reg];
            assign ram_wr_addr = job_row;
        end
    endgenerate

    wire start  = bits_valid_reg && !slot_kill[bits_slot_reg];
    wire cancel = slot_kill[job_slot_reg] || (frame_start && (frame_slot == job_slot_reg));

    gv_ram_1r1w #(
        .WIDTH (24),
        .DEPTH (RAM_DEPTH)
    ) u_profile (
        .clk     (clk),
        .wr_en   ((state_reg == J_SUM) && row_last && !cancel),
        .wr_addr (ram_wr_addr),
        .wr_data (row_word),
        .rd_en   (start && (col_reg[bits_slot_reg] == {ROW_W{1'b0}})),
        .rd_addr (ram_rd_addr),
        .rd_data (ram_rd_data)
    );

    // LOGARITHMS
    reg  [PLAN_W-1:0] log_in;
    wire [9:0]  log_out;

    always @(*) begin
        case (state_reg)
            J_SPENT: log_in = {11'd0, job_big_s};
            J_PLAN:  log_in = {{(PLAN_W-SHARE_W){1'b0}}, job_u};
            J_LEFT:  log_in = left_reg;
            default: log_in = {22'd0, budget_reg};
        endcase
    end

    gv_rc_log2 #(.WIDTH(PLAN_W)) u_log (
        .value (log_in),
        .log2  (log_out)
    );

    // MODEL ERROR WEIGHT
    // w = min(16, floor(RAMP * U / U_N)) by restoring steps on 16, 8, 4, 2 and 1 times U_N
    reg  [4:0]         weight_bit;
    reg  [SHARE_W+3:0] weight_sub;

    always @(*) begin
        case (state_reg)
            J_PLAN:   weight_bit = 5'd16;
            J_LEFT:   weight_bit = 5'd8;
            J_BUDGET: weight_bit = 5'd4;
            J_W1:     weight_bit = 5'd2;
            default:  weight_bit = 5'd1;
        endcase
        case (state_reg)
            J_PLAN:   weight_sub = {job_share, 4'd0};
            J_LEFT:   weight_sub = {1'd0, job_share, 3'd0};
            J_BUDGET: weight_sub = {2'd0, job_share, 2'd0};
            J_W1:     weight_sub = {3'd0, job_share, 1'd0};
            default:  weight_sub = {4'd0, job_share};
        endcase
    end

    wire [RAMP_W:0] weight_rest = {1'b0, ramp_reg} - {{(RAMP_W-SHARE_W-3){1'b0}}, weight_sub};
    wire            weight_fit  = !weight_rest[RAMP_W] && (weight_reg != 5'd16);

    // TERMS OF THE REQUEST
    wire signed [12:0] error_raw  = $signed({3'd0, log_scaled_reg}) + $signed({3'd0, job_share_log}) -
                                    $signed({3'd0, log_share_reg}) - $signed({3'd0, job_target_log});
    wire signed [6:0]  error_clip = (error_raw > $signed({6'd0, M_LIMIT})) ? $signed(M_LIMIT) :
                                    (error_raw < -$signed({6'd0, M_LIMIT})) ? -$signed(M_LIMIT) :
                                    error_raw[6:0];
    wire signed [12:0] ratio_raw  = $signed({3'd0, log_left_reg}) + $signed({3'd0, job_target_log}) -
                                    $signed({3'd0, job_total_log}) - $signed({3'd0, log_budget_reg});
    wire signed [6:0]  model_dead = (error_reg > $signed(M_DEAD))  ? error_reg - $signed(M_DEAD) :
                                    (error_reg < -$signed(M_DEAD)) ? error_reg + $signed(M_DEAD) : 7'sd0;
    wire signed [12:0] weighted   = $signed({1'b0, weight_reg}) * model_reg;
    wire signed [13:0] delta      = $signed({{5{weighted[12]}}, weighted[12:4]}) + ratio_reg;
    wire signed [17:0] steps_q4   = $signed({{2{delta_reg[13]}}, delta_reg, 2'd0}) +
                                    $signed({{3{delta_reg[13]}}, delta_reg, 1'd0}) + 18'sd8;
    wire signed [14:0] qp_sum     = $signed({9'd0, job_qpf}) + steps_reg;
    wire [5:0]         qp_law     = (qp_sum < $signed({9'd0, job_qp_min})) ? job_qp_min :
                                    (qp_sum > $signed({9'd0, job_qp_max})) ? job_qp_max : qp_sum[5:0];
    wire [5:0]         qp_result  = spent_reg ? job_qp_max : qp_law;

    // JOB SEQUENCE
    wire [27:0] budget_left = {4'd0, job_target} - {1'b0, job_s};
    wire [MBN_W:0] ahead    = {1'b0, job_index} + {{MBN_W{1'b0}}, 1'b1};

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg    <= J_IDLE;
            job_slot_reg <= {`GV_SLOT_W{1'b0}};
        end else if (start) begin
            state_reg    <= J_PROD;
            job_slot_reg <= bits_slot_reg;
        end else if (cancel) begin
            state_reg <= J_IDLE;
        end else begin
            case (state_reg)
                J_PROD:   state_reg <= J_SHIFT;
                J_SHIFT:  state_reg <= J_ROW;
                J_ROW:    state_reg <= J_SUM;
                // the QP of the MB after the next one, only when that MB exists
                J_SUM:    state_reg <= (job_mbrc && (ahead + 1'b1 < {1'b0, job_n})) ? J_SPENT : J_IDLE;
                J_SPENT:  state_reg <= J_PLAN;
                J_PLAN:   state_reg <= J_LEFT;
                J_LEFT:   state_reg <= J_BUDGET;
                J_BUDGET: state_reg <= J_W1;
                J_W1:     state_reg <= J_W0;
                J_W0:     state_reg <= J_TERMS;
                J_TERMS:  state_reg <= J_DEAD;
                J_DEAD:   state_reg <= J_STEP;
                J_STEP:   state_reg <= J_ROUND;
                J_ROUND:  state_reg <= J_QP;
                default:  state_reg <= J_IDLE;
            endcase
        end
    end

    always @(posedge clk) begin
        if (start) begin
            job_bits_reg   <= bits_reg;
            job_shift_reg  <= 5'd17 - quotient;
            job_factor_reg <= factor;
            job_first_reg  <= (col_reg[bits_slot_reg] == {ROW_W{1'b0}});
        end

        if (state_reg == J_PROD) begin
            product_reg <= job_bits_reg * job_factor_reg;
            word_reg    <= ram_rd_data;
        end

        if (state_reg == J_SHIFT) begin
            scaled_reg  <= product_reg >> job_shift_reg;
            row_mul_reg <= word_reg * job_h;
        end

        if (state_reg == J_ROW) begin
            row_total_reg <= row_acc_reg[job_slot_reg] + {7'd0, scaled_reg};
            row_value_reg <= {1'b0, row_mul_reg} + {1'b0, job_rt};
        end

        if (state_reg == J_SPENT) begin
            spent_reg      <= budget_left[27] || (budget_left == 28'd0);
            budget_reg     <= budget_left[23:0];
            log_scaled_reg <= log_out;
            ramp_reg       <= job_u * RAMP;
            weight_reg     <= 5'd0;
        end

        if (state_reg == J_PLAN) begin
            log_share_reg <= log_out;
            left_reg     <= job_total - job_p;
        end

        if (state_reg == J_LEFT) begin
            log_left_reg <= log_out;
        end

        if (state_reg == J_BUDGET) begin
            log_budget_reg <= log_out;
        end

        if (state_reg == J_PLAN || state_reg == J_LEFT || state_reg == J_BUDGET ||
            state_reg == J_W1 || state_reg == J_W0) begin
            if (weight_fit) begin
                ramp_reg   <= weight_rest[RAMP_W-1:0];
                weight_reg <= weight_reg + weight_bit;
            end
        end

        if (state_reg == J_TERMS) begin
            error_reg <= error_clip;
            ratio_reg <= ratio_raw;
        end

        if (state_reg == J_DEAD) begin
            model_reg <= (weight_reg == 5'd0) ? 7'sd0 : model_dead;
        end

        if (state_reg == J_STEP) begin
            delta_reg <= delta;
        end

        if (state_reg == J_ROUND) begin
            steps_reg <= steps_q4[17:4];
        end
    end

    // SLOT STATE UPDATE
    wire [31:0] row_value = job_use ? (job_first_reg ? row_value_reg : row_plan_reg[job_slot_reg]) : 32'd1;
    wire [30:0] row_share = job_use ? (job_first_reg ? row_mul_reg : row_share_reg[job_slot_reg]) : 31'd1;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (k = 0; k < NSL; k = k + 1) begin
                bits_sum_reg[k]   <= 27'd0;
                scaled_sum_reg[k] <= 35'd0;
                plan_sum_reg[k]   <= {PLAN_W{1'b0}};
                share_sum_reg[k]  <= {SHARE_W{1'b0}};
                row_acc_reg[k]    <= 29'd0;
                rows_reg[k]       <= 31'd0;
                col_reg[k]        <= {ROW_W{1'b0}};
                row_reg[k]        <= {ROW_W{1'b0}};
                index_reg[k]      <= {MBN_W{1'b0}};
                now_reg[k]        <= {`GV_QP_W{1'b0}};
                next_reg[k]       <= {`GV_QP_W{1'b0}};
            end
        end else begin
            // MD may take the next MB in the cycle after it reports, so the QP moves on without delay
            if (mb_bits_valid) begin
                now_reg[mb_bits_slot] <= next_reg[mb_bits_slot];
            end

            if (state_reg == J_SUM && !cancel) begin
                bits_sum_reg[job_slot_reg]   <= job_s + {14'd0, job_bits_reg};
                scaled_sum_reg[job_slot_reg] <= job_big_s + {13'd0, scaled_reg};
                plan_sum_reg[job_slot_reg]   <= job_p + {{(PLAN_W-32){1'b0}}, row_value};
                share_sum_reg[job_slot_reg]  <= job_u + {{(SHARE_W-31){1'b0}}, row_share};
                index_reg[job_slot_reg]      <= ahead[MBN_W-1:0];
                if (job_first_reg) begin
                    row_plan_reg[job_slot_reg]  <= row_value_reg;
                    row_share_reg[job_slot_reg] <= row_mul_reg;
                end
                if (row_last) begin
                    row_acc_reg[job_slot_reg] <= 29'd0;
                    rows_reg[job_slot_reg]    <= rows_reg[job_slot_reg] + {7'd0, row_word};
                    col_reg[job_slot_reg]     <= {ROW_W{1'b0}};
                    row_reg[job_slot_reg]     <= job_row + 7'd1;
                end else begin
                    row_acc_reg[job_slot_reg] <= row_total_reg;
                    col_reg[job_slot_reg]     <= job_col + 7'd1;
                end
            end

            if (state_reg == J_QP && !cancel) begin
                next_reg[job_slot_reg] <= qp_result;
            end

            // The first two MBs of a frame take the frame QP
            if (frame_start) begin
                bits_sum_reg[frame_slot]   <= 27'd0;
                scaled_sum_reg[frame_slot] <= 35'd0;
                plan_sum_reg[frame_slot]   <= {PLAN_W{1'b0}};
                share_sum_reg[frame_slot]  <= {SHARE_W{1'b0}};
                row_acc_reg[frame_slot]    <= 29'd0;
                rows_reg[frame_slot]       <= 31'd0;
                col_reg[frame_slot]        <= {ROW_W{1'b0}};
                row_reg[frame_slot]        <= {ROW_W{1'b0}};
                index_reg[frame_slot]      <= {MBN_W{1'b0}};
                now_reg[frame_slot]        <= desc_flat[frame_slot*`GV_D_W + `GV_D_QP_LSB +: 6];
                next_reg[frame_slot]       <= desc_flat[frame_slot*`GV_D_W + `GV_D_QP_LSB +: 6];
            end

            for (k = 0; k < NSL; k = k + 1) begin
                if (slot_kill[k]) begin
                    bits_sum_reg[k]   <= 27'd0;
                    scaled_sum_reg[k] <= 35'd0;
                    plan_sum_reg[k]   <= {PLAN_W{1'b0}};
                    share_sum_reg[k]  <= {SHARE_W{1'b0}};
                    index_reg[k]      <= {MBN_W{1'b0}};
                end
            end
        end
    end

    // OUTPUTS
    genvar g;
    generate
        for (g = 0; g < NSL; g = g + 1) begin : g_mb_qp
            assign mb_qp[g*`GV_QP_W +: `GV_QP_W] = now_reg[g];
        end
    endgenerate

    assign sums_bits   = bits_sum_reg[sums_slot];
    assign sums_scaled = scaled_sum_reg[sums_slot];
    assign sums_rows   = rows_reg[sums_slot];

    /* verilator lint_off UNUSEDSIGNAL */
    // The plan's ready flags serve the bound checks only, and a single-stream build leaves the stream out
    wire unused_ok = &{1'b0, plan_ready, bits_stream, job_stream, remainder[6:3], weighted[3:0], steps_q4[3:0]};
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
