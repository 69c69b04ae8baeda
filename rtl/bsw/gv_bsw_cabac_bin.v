// CABAC bin entries split into steps, with the context read-modify-write
module gv_bsw_cabac_bin (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         go,

    input  wire         s_valid,
    output wire         s_ready,
    input  wire [2:0]   s_kind,
    input  wire [8:0]   s_ctx,
    input  wire [26:0]  s_ctx_rest,
    input  wire [15:0]  s_bins,
    input  wire [3:0]   s_count,
    input  wire [15:0]  s_tail,
    input  wire [4:0]   s_tail_count,
    input  wire [5:0]   s_qp,
    input  wire [1:0]   s_table,

    output wire         init_start,
    output wire [5:0]   init_qp,
    output wire [1:0]   init_table,
    input  wire         init_busy,
    output wire [35:0]  rd_ctx,
    input  wire [27:0]  rd_state,
    output wire [3:0]   wr_en,
    output wire [35:0]  wr_ctx,
    output wire [27:0]  wr_state,

    output reg          step_valid,
    output reg  [1:0]   step_kind,
    output reg  [15:0]  step_bins,    // bypass bins, or the terminate bin
    output reg  [4:0]   step_tail,    // number of bypass bins, 0 to 16
    output reg  [3:0]   step_used,    // context bins of the step
    output reg  [3:0]   step_lps,
    output reg  [127:0] step_range,   // rangeTabLPS row of each bin
    output reg  [143:0] step_norm,    // the same, shifted to 256..510
    output reg  [47:0]  step_shift,   // and its shift
    output wire         busy
);

    localparam KIND_CTX    = 3'd0;
    localparam KIND_BYPASS = 3'd1;
    localparam KIND_START  = 3'd3;
    localparam KIND_PAIR   = 3'd4;
    localparam KIND_LEVEL  = 3'd5;
    localparam KIND_QUAD   = 3'd6;

    localparam STEP_CTX    = 2'd0;

    // SPLIT INTO STEPS OF FOUR CONTEXT BINS
    reg [1:0] part_reg;

    wire is_ctx    = (s_kind == KIND_CTX);
    wire is_pair   = (s_kind == KIND_PAIR);
    wire is_level  = (s_kind == KIND_LEVEL);
    wire is_quad   = (s_kind == KIND_QUAD);
    wire part_last = !is_ctx || (part_reg == s_count[3:2]);
    wire take      = go && s_valid && !init_busy;

    assign s_ready    = take && part_last;
    assign init_start = take && (s_kind == KIND_START);
    assign init_qp    = s_qp;
    assign init_table = s_table;

    always @(posedge clk) begin
        if (!rst_n) begin
            part_reg <= 2'd0;
        end else if (take) begin
            part_reg <= part_last ? 2'd0 : part_reg + 2'd1;
        end
    end

    wire [3:0]  part_bins  = s_bins[{part_reg, 2'b00} +: 4];
    wire [1:0]  part_count = (is_ctx && !part_last) ? 2'd3 : s_count[1:0];

    // LANES
    // Bin 0 takes the first context. Bins 1 to 3 take the first again in a context entry, the
    // second in a pair or level, and a context each in a quad. A bin carries on from the latest
    // earlier bin of the step on the same context, and reads its own context otherwise.
    wire [35:0] lane_ctx;
    wire [3:0]  lane_used = is_ctx   ? 4'b1111 >> (2'd3 - part_count) :
                            is_pair  ? 4'b0011 :
                            (is_level || is_quad) ? 4'b1111 >> (2'd3 - s_count[1:0]) : 4'b0000;

    assign lane_ctx[8:0]   = s_ctx;
    assign lane_ctx[17:9]  = (is_pair || is_level || is_quad) ? s_ctx_rest[8:0] : s_ctx;
    assign lane_ctx[26:18] = is_quad ? s_ctx_rest[17:9]  : lane_ctx[17:9];
    assign lane_ctx[35:27] = is_quad ? s_ctx_rest[26:18] : lane_ctx[17:9];

    // Bin i is on the context of an earlier used bin j (same_ij), and carries on from the latest of
    // them (link_ij). A bin is the last on its context when no later used bin shares it.
    wire same10 = lane_used[0] && (lane_ctx[17:9]  == lane_ctx[8:0]);
    wire same20 = lane_used[0] && (lane_ctx[26:18] == lane_ctx[8:0]);
    wire same21 = lane_used[1] && (lane_ctx[26:18] == lane_ctx[17:9]);
    wire same30 = lane_used[0] && (lane_ctx[35:27] == lane_ctx[8:0]);
    wire same31 = lane_used[1] && (lane_ctx[35:27] == lane_ctx[17:9]);
    wire same32 = lane_used[2] && (lane_ctx[35:27] == lane_ctx[26:18]);

    wire [5:0] lane_link = {same30 && !same31 && !same32, same31 && !same32, same32,
                            same20 && !same21, same21, same10};
    wire [3:0] lane_last;

    assign lane_last[0] = lane_used[0] && !(lane_used[1] && same10) && !(lane_used[2] && same20) &&
                          !(lane_used[3] && same30);
    assign lane_last[1] = lane_used[1] && !(lane_used[2] && same21) && !(lane_used[3] && same31);
    assign lane_last[2] = lane_used[2] && !(lane_used[3] && same32);
    assign lane_last[3] = lane_used[3];

    // CONTEXT READ
    reg         read_valid_reg;
    reg [2:0]   read_kind_reg;
    reg [35:0]  read_ctx_reg;
    reg [3:0]   read_used_reg;
    reg [5:0]   read_link_reg;     // link_10, 21, 20, 32, 31, 30
    reg [3:0]   read_last_reg;
    reg [27:0]  read_state_reg;
    reg [3:0]   read_bins_reg;
    reg [15:0]  read_tail_reg;
    reg [4:0]   read_tail_count_reg;

    // The step ahead writes the context of each of its bins that no later bin of it carries on from,
    // so at most one of them matches a context read here.
    wire [27:0] lane_state;
    wire [27:0] read_state;

    genvar i, j, q;
    generate
        for (i = 0; i < 4; i = i + 1) begin : g_read
            wire [3:0] forward;
            wire [6:0] picked [0:4];
            assign picked[0] = 7'd0;
            for (j = 0; j < 4; j = j + 1) begin : g_from
                assign forward[j]  = read_valid_reg && read_last_reg[j] &&
                                     (read_ctx_reg[9*j +: 9] == lane_ctx[9*i +: 9]);
                assign picked[j+1] = picked[j] | ({7{forward[j]}} & lane_state[7*j +: 7]);
            end
            assign read_state[7*i +: 7] = (|forward) ? picked[4] : rd_state[7*i +: 7];
        end
    endgenerate

    assign rd_ctx = lane_ctx;

    always @(posedge clk) begin
        if (!rst_n) begin
            read_valid_reg <= 1'b0;
        end else if (go) begin
            read_valid_reg <= s_valid && !init_busy;
        end
    end

    always @(posedge clk) begin
        if (go) begin
            read_kind_reg  <= s_kind;
            read_ctx_reg   <= lane_ctx;
            read_used_reg  <= lane_used;
            read_link_reg  <= lane_link;
            read_last_reg  <= lane_last;
            read_state_reg <= read_state;
            read_bins_reg  <= is_ctx ? part_bins : s_bins[3:0];
            read_tail_reg  <= is_level ? s_tail : s_bins;
            read_tail_count_reg <= is_level ? s_tail_count :
                                   (s_kind == KIND_BYPASS) ? {1'b0, s_count} + 5'd1 : 5'd0;
        end
    end

    // STATE CHAIN OVER THE STEP
    wire [3:0]   used = read_used_reg;
    wire [3:0]   lps;
    wire [127:0] range_row;
    wire [143:0] norm_row;
    wire [47:0]  shift_row;
    wire [27:0]  lane_start;

    assign lane_start[6:0]   = read_state_reg[6:0];
    assign lane_start[13:7]  = read_link_reg[0] ? lane_state[6:0] : read_state_reg[13:7];
    assign lane_start[20:14] = read_link_reg[1] ? lane_state[13:7] :
                               read_link_reg[2] ? lane_state[6:0] : read_state_reg[20:14];
    assign lane_start[27:21] = read_link_reg[3] ? lane_state[20:14] :
                               read_link_reg[4] ? lane_state[13:7] :
                               read_link_reg[5] ? lane_state[6:0] : read_state_reg[27:21];

    generate
        for (i = 0; i < 4; i = i + 1) begin : g_bin
            wire [6:0] start = lane_start[7*i +: 7];
            wire [5:0] next_lps;
            wire [5:0] next_mps;

            gv_bsw_cabac_tab u_tab (
                .state     (start[5:0]),
                .range_lps (range_row[32*i +: 32]),
                .next_lps  (next_lps),
                .next_mps  (next_mps)
            );

            assign lps[i] = read_bins_reg[i] ^ start[6];

            assign lane_state[7*i +: 7] = !used[i] ? start :
                                          lps[i]   ? {start[6] ^ (start[5:0] == 6'd0), next_lps} :
                                                     {start[6], next_mps};

            for (q = 0; q < 4; q = q + 1) begin : g_quarter
                wire [7:0] value = range_row[32*i + 8*q +: 8];
                wire [2:0] shift = value[7] ? 3'd1 : value[6] ? 3'd2 : value[5] ? 3'd3 :
                                   value[4] ? 3'd4 : value[3] ? 3'd5 : value[2] ? 3'd6 : 3'd7;
                assign shift_row[12*i + 3*q +: 3] = shift;
                assign norm_row[36*i + 9*q +: 9]  = {1'b0, value} << shift;
            end
        end
    endgenerate

    assign busy = read_valid_reg || step_valid;

    assign wr_en    = {4{go && read_valid_reg}} & read_last_reg;
    assign wr_ctx   = read_ctx_reg;
    assign wr_state = lane_state;

    // STEP OUT
    always @(posedge clk) begin
        if (!rst_n) begin
            step_valid <= 1'b0;
        end else if (go) begin
            step_valid <= read_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (go) begin
            step_kind  <= read_kind_reg[2] ? STEP_CTX : read_kind_reg[1:0];
            step_bins  <= read_tail_reg;
            step_tail  <= read_tail_count_reg;
            step_used  <= used;
            step_lps   <= lps;
            step_range <= range_row;
            step_norm  <= norm_row;
            step_shift <= shift_row;
        end
    end

endmodule
