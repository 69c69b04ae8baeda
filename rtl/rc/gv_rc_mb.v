// Macroblock QP of each frame slot from the bits spent so far in the frame
`include "gv_defs.vh"

module gv_rc_mb (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [`GV_NUM_SLOTS*`GV_D_W-1:0]    desc_flat,
    input  wire [`GV_NUM_SLOTS-1:0]            slot_kill,

    // FRAME START
    input  wire                                frame_start,
    input  wire [`GV_SLOT_W-1:0]               frame_slot,

    // MACROBLOCK BITS
    input  wire                                mb_bits_valid,
    input  wire [`GV_SLOT_W-1:0]               mb_bits_slot,
    input  wire [12:0]                         mb_bits,

    // MACROBLOCK QP
    output wire [`GV_NUM_SLOTS*`GV_QP_W-1:0]   mb_qp
);

    localparam NSL    = `GV_NUM_SLOTS;
    localparam MBN_W  = `GV_MBN_W;
    localparam SUM_W  = 27;                    // GV_MAX_FRAME_MBS MBs of 8,191 bits
    localparam TGT_W  = 24;
    localparam SN_W   = SUM_W + MBN_W - 1;     // s * N, N at most GV_MAX_FRAME_MBS
    localparam TN_W   = TGT_W + MBN_W;         // T * N and T * (i + 1)
    localparam MAG_W  = SN_W + 5;              // 32 * |E|
    localparam KD_W   = TN_W + 4;              // k * D for k up to 12

    localparam [3:0] Z_STEPS = 4'd12;

    // STATES
    localparam [1:0] E_IDLE = 2'd0;
    localparam [1:0] E_MUL  = 2'd1;
    localparam [1:0] E_SUB  = 2'd2;
    localparam [1:0] E_CMP  = 2'd3;

    integer k;

    // SLOT STATE
    reg [SUM_W-1:0]     sum_reg   [0:NSL-1];   // s of the MBs reported so far
    reg [MBN_W-1:0]     index_reg [0:NSL-1];   // MBs reported so far
    reg [`GV_QP_W-1:0]  now_reg   [0:NSL-1];   // QP of the MB that MD takes next
    reg [`GV_QP_W-1:0]  next_reg  [0:NSL-1];   // QP of the MB after it

    // ENGINE
    reg [1:0]           state_reg;
    reg [`GV_SLOT_W-1:0] eng_slot_reg;
    reg [3:0]           step_reg;
    reg [SN_W-1:0]      s_shift_reg;           // s << step
    reg [TN_W-1:0]      t_shift_reg;           // T << step
    reg [MBN_W-1:0]     n_bits_reg;            // N >> step
    reg [MBN_W-1:0]     i_bits_reg;            // (i + 1) >> step
    reg [SN_W-1:0]      sn_reg;
    reg [TN_W-1:0]      ti_reg;
    reg [TN_W-1:0]      d_reg;
    reg [MAG_W-1:0]     mag_reg;
    reg                 neg_reg;
    reg                 zero_reg;
    reg [KD_W-1:0]      kd_reg;
    reg [3:0]           count_reg;

    // REPORTED MACROBLOCK
    // The bits are registered once, because MD forms them by adders in the cycle it reports them
    reg                 bits_valid_reg;
    reg [`GV_SLOT_W-1:0] bits_slot_reg;
    reg [12:0]          bits_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            bits_valid_reg <= 1'b0;
        end else begin
            bits_valid_reg <= mb_bits_valid && !slot_kill[mb_bits_slot];
        end
        bits_slot_reg <= mb_bits_slot;
        bits_reg      <= mb_bits;
    end

    wire [MBN_W-1:0]    bits_n     = desc_flat[bits_slot_reg*`GV_D_W + `GV_D_NMB_LSB +: MBN_W];
    wire                bits_mbrc  = desc_flat[bits_slot_reg*`GV_D_W + `GV_D_MB_RC];
    wire [TGT_W-1:0]    bits_t     = desc_flat[bits_slot_reg*`GV_D_W + `GV_D_TARGET_LSB +: TGT_W];
    wire [MBN_W-1:0]    bits_index = index_reg[bits_slot_reg];
    wire [SUM_W-1:0]    bits_sum   = sum_reg[bits_slot_reg] + {{(SUM_W-13){1'b0}}, bits_reg};
    wire [MBN_W:0]      bits_ahead = {1'b0, bits_index} + {{MBN_W{1'b0}}, 1'b1} + {{MBN_W{1'b0}}, 1'b1};

    // Only a frame with MB_RC set (which the control unit gives only to CBR frames) moves its QP, and the
    // QP of the MB two ahead is needed only when that MB exists
    wire                start = bits_valid_reg && bits_mbrc && (bits_ahead < {1'b0, bits_n}) &&
                                !slot_kill[bits_slot_reg];

    wire                cancel = slot_kill[eng_slot_reg] || (frame_start && (frame_slot == eng_slot_reg));

    // RESULT
    wire [5:0]          eng_qpf    = desc_flat[eng_slot_reg*`GV_D_W + `GV_D_QP_LSB +: 6];
    wire [5:0]          eng_qp_min = desc_flat[eng_slot_reg*`GV_D_W + `GV_D_QP_MIN_LSB +: 6];
    wire [5:0]          eng_qp_max = desc_flat[eng_slot_reg*`GV_D_W + `GV_D_QP_MAX_LSB +: 6];
    wire [7:0]          z          = zero_reg ? 8'd0 : neg_reg ? 8'd0 - {4'd0, count_reg} : {4'd0, count_reg};
    wire [7:0]          qp_sum     = {2'd0, eng_qpf} + z;
    wire [5:0]          qp_result  = ($signed(qp_sum) < $signed({2'd0, eng_qp_min})) ? eng_qp_min :
                                     ($signed(qp_sum) > $signed({2'd0, eng_qp_max})) ? eng_qp_max : qp_sum[5:0];
    wire                finish     = (state_reg == E_CMP) && (step_reg == Z_STEPS) && !cancel;

    // E = s * N - T * (i + 1) of the reported MB i
    wire [SN_W:0]       diff       = {1'b0, sn_reg} - {{(SN_W-TN_W+1){1'b0}}, ti_reg};
    wire [SN_W-1:0]     diff_abs   = diff[SN_W] ? (~diff[SN_W-1:0] + {{(SN_W-1){1'b0}}, 1'b1}) : diff[SN_W-1:0];

    // SLOT STATE UPDATE
    always @(posedge clk) begin
        if (!rst_n) begin
            for (k = 0; k < NSL; k = k + 1) begin
                sum_reg[k]   <= {SUM_W{1'b0}};
                index_reg[k] <= {MBN_W{1'b0}};
                now_reg[k]   <= {`GV_QP_W{1'b0}};
                next_reg[k]  <= {`GV_QP_W{1'b0}};
            end
        end else begin
            // MD may take the next MB in the cycle after it reports, so the QP moves on without delay
            if (mb_bits_valid) begin
                now_reg[mb_bits_slot] <= next_reg[mb_bits_slot];
            end

            if (bits_valid_reg) begin
                sum_reg[bits_slot_reg]   <= bits_sum;
                index_reg[bits_slot_reg] <= bits_index + {{(MBN_W-1){1'b0}}, 1'b1};
            end

            if (finish) begin
                next_reg[eng_slot_reg]  <= qp_result;
            end

            // The first two MBs of a frame take the frame QP
            if (frame_start) begin
                sum_reg[frame_slot]   <= {SUM_W{1'b0}};
                index_reg[frame_slot] <= {MBN_W{1'b0}};
                now_reg[frame_slot]   <= desc_flat[frame_slot*`GV_D_W + `GV_D_QP_LSB +: 6];
                next_reg[frame_slot]  <= desc_flat[frame_slot*`GV_D_W + `GV_D_QP_LSB +: 6];
            end

            for (k = 0; k < NSL; k = k + 1) begin
                if (slot_kill[k]) begin
                    sum_reg[k]   <= {SUM_W{1'b0}};
                    index_reg[k] <= {MBN_W{1'b0}};
                end
            end
        end
    end

    // ENGINE
    // Products by shift and add, one multiplier bit a cycle, then z by stepping k * D for k = 1..12
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg    <= E_IDLE;
            eng_slot_reg <= {`GV_SLOT_W{1'b0}};
            step_reg     <= 4'd0;
        end else if (start) begin
            state_reg    <= E_MUL;
            eng_slot_reg <= bits_slot_reg;
            step_reg     <= 4'd0;
        end else if (cancel) begin
            state_reg <= E_IDLE;
        end else begin
            case (state_reg)
                E_MUL: begin
                    step_reg <= step_reg + 4'd1;
                    if (step_reg == MBN_W - 1) begin
                        state_reg <= E_SUB;
                    end
                end

                E_SUB: begin
                    step_reg  <= 4'd0;
                    state_reg <= E_CMP;
                end

                E_CMP: begin
                    step_reg <= step_reg + 4'd1;
                    if (step_reg == Z_STEPS) begin
                        state_reg <= E_IDLE;
                    end
                end

                default: begin
                    state_reg <= E_IDLE;
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (start) begin
            s_shift_reg <= {{(SN_W-SUM_W){1'b0}}, bits_sum};
            t_shift_reg <= {{MBN_W{1'b0}}, bits_t};
            n_bits_reg  <= bits_n;
            i_bits_reg  <= bits_index + {{(MBN_W-1){1'b0}}, 1'b1};
            sn_reg      <= {SN_W{1'b0}};
            ti_reg      <= {TN_W{1'b0}};
            d_reg       <= {TN_W{1'b0}};
        end else if (state_reg == E_MUL) begin
            s_shift_reg <= s_shift_reg << 1;
            t_shift_reg <= t_shift_reg << 1;
            n_bits_reg  <= n_bits_reg >> 1;
            i_bits_reg  <= i_bits_reg >> 1;
            if (n_bits_reg[0]) begin
                sn_reg <= sn_reg + s_shift_reg;
                d_reg  <= d_reg + t_shift_reg;
            end
            if (i_bits_reg[0]) begin
                ti_reg <= ti_reg + t_shift_reg;
            end
        end

        if (state_reg == E_SUB) begin
            mag_reg   <= {diff_abs, 5'd0};
            neg_reg   <= diff[SN_W];
            zero_reg  <= (diff == {(SN_W+1){1'b0}});
            kd_reg    <= {4'd0, d_reg};
            count_reg <= 4'd0;
        end else if (state_reg == E_CMP && step_reg != Z_STEPS) begin
            if (mag_reg >= {{(MAG_W-KD_W){1'b0}}, kd_reg}) begin
                count_reg <= count_reg + 4'd1;
            end
            kd_reg <= kd_reg + {4'd0, d_reg};
        end
    end

    // OUTPUT
    genvar g;
    generate
        for (g = 0; g < NSL; g = g + 1) begin : g_mb_qp
            assign mb_qp[g*`GV_QP_W +: `GV_QP_W] = now_reg[g];
        end
    endgenerate

endmodule
