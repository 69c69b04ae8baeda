// CABAC bin entries split into steps, with the context read-modify-write
module gv_bsw_cabac_bin (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         go,

    input  wire         s_valid,
    output wire         s_ready,
    input  wire [2:0]   s_kind,
    input  wire [8:0]   s_ctx,
    input  wire [8:0]   s_ctx_rest,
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
    output wire [17:0]  rd_ctx,
    input  wire [13:0]  rd_state,
    output wire [1:0]   wr_en,
    output wire [17:0]  wr_ctx,
    output wire [13:0]  wr_state,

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

    localparam STEP_CTX    = 2'd0;

    // SPLIT INTO STEPS OF FOUR CONTEXT BINS
    reg [1:0] part_reg;

    wire is_ctx    = (s_kind == KIND_CTX);
    wire is_pair   = (s_kind == KIND_PAIR);
    wire is_level  = (s_kind == KIND_LEVEL);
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
    // Bin 0 takes the first context, and bins 1 to 3 one context between them, which is the first
    // again for a context entry. Bin 1 carries on from bin 0 when the two contexts are equal.
    wire [8:0] lane0_ctx = s_ctx;
    wire [8:0] lane1_ctx = (is_pair || is_level) ? s_ctx_rest : s_ctx;
    wire [3:0] lane_used = is_ctx   ? 4'b1111 >> (2'd3 - part_count) :
                           is_pair  ? 4'b0011 :
                           is_level ? 4'b1111 >> (2'd3 - s_count[1:0]) : 4'b0000;
    wire       lane_link = (lane1_ctx == lane0_ctx);

    // CONTEXT READ
    reg         read_valid_reg;
    reg [2:0]   read_kind_reg;
    reg [8:0]   read_ctx0_reg;
    reg [8:0]   read_ctx1_reg;
    reg [3:0]   read_used_reg;
    reg         read_link_reg;
    reg [6:0]   read_state0_reg;
    reg [6:0]   read_state1_reg;
    reg [3:0]   read_bins_reg;
    reg [15:0]  read_tail_reg;
    reg [4:0]   read_tail_count_reg;

    // The step ahead writes lane 0's context when bin 1 is on another one, and the context of
    // bins 1 to 3 with the state after the last of them.
    wire [6:0]  lane0_state;
    wire [6:0]  final_state;
    wire        write0 = read_valid_reg && read_used_reg[0] && !(read_used_reg[1] && read_link_reg);
    wire        write1 = read_valid_reg && read_used_reg[1];

    wire forward00 = write0 && (read_ctx0_reg == lane0_ctx);
    wire forward01 = write1 && (read_ctx1_reg == lane0_ctx);
    wire forward10 = write0 && (read_ctx0_reg == lane1_ctx);
    wire forward11 = write1 && (read_ctx1_reg == lane1_ctx);

    assign rd_ctx = {lane1_ctx, lane0_ctx};

    always @(posedge clk) begin
        if (!rst_n) begin
            read_valid_reg <= 1'b0;
        end else if (go) begin
            read_valid_reg <= s_valid && !init_busy;
        end
    end

    always @(posedge clk) begin
        if (go) begin
            read_kind_reg   <= s_kind;
            read_ctx0_reg   <= lane0_ctx;
            read_ctx1_reg   <= lane1_ctx;
            read_used_reg   <= lane_used;
            read_link_reg   <= lane_link;
            read_state0_reg <= forward00 ? lane0_state : forward01 ? final_state : rd_state[6:0];
            read_state1_reg <= forward10 ? lane0_state : forward11 ? final_state : rd_state[13:7];
            read_bins_reg   <= is_ctx ? part_bins : s_bins[3:0];
            read_tail_reg   <= is_level ? s_tail : s_bins;
            read_tail_count_reg <= is_level ? s_tail_count :
                                   (s_kind == KIND_BYPASS) ? {1'b0, s_count} + 5'd1 : 5'd0;
        end
    end

    // STATE CHAIN OVER THE STEP
    wire [5:0] chain_state [0:4];
    wire [4:0] chain_mps;
    wire [5:0] start_state [0:3];
    wire [3:0] start_mps;
    wire [3:0] used = read_used_reg;
    wire [3:0] lps;
    wire [127:0] range_row;
    wire [143:0] norm_row;
    wire [47:0]  shift_row;

    assign chain_state[0] = read_state0_reg[5:0];
    assign chain_mps[0]   = read_state0_reg[6];

    genvar i, q;
    generate
        for (i = 0; i < 4; i = i + 1) begin : g_bin
            wire [5:0]  next_lps;
            wire [5:0]  next_mps;

            if (i == 1) begin : g_second
                assign start_state[i] = read_link_reg ? chain_state[i] : read_state1_reg[5:0];
                assign start_mps[i]   = read_link_reg ? chain_mps[i] : read_state1_reg[6];
            end else begin : g_follow
                assign start_state[i] = chain_state[i];
                assign start_mps[i]   = chain_mps[i];
            end

            gv_bsw_cabac_tab u_tab (
                .state     (start_state[i]),
                .range_lps (range_row[32*i +: 32]),
                .next_lps  (next_lps),
                .next_mps  (next_mps)
            );

            assign lps[i] = read_bins_reg[i] ^ start_mps[i];

            assign chain_state[i+1] = !used[i] ? start_state[i] :
                                      lps[i]   ? next_lps : next_mps;
            assign chain_mps[i+1]   = start_mps[i] ^ (used[i] && lps[i] && start_state[i] == 6'd0);

            for (q = 0; q < 4; q = q + 1) begin : g_quarter
                wire [7:0] value = range_row[32*i + 8*q +: 8];
                wire [2:0] shift = value[7] ? 3'd1 : value[6] ? 3'd2 : value[5] ? 3'd3 :
                                   value[4] ? 3'd4 : value[3] ? 3'd5 : value[2] ? 3'd6 : 3'd7;
                assign shift_row[12*i + 3*q +: 3] = shift;
                assign norm_row[36*i + 9*q +: 9]  = {1'b0, value} << shift;
            end
        end
    endgenerate

    assign lane0_state = {chain_mps[1], chain_state[1]};
    assign final_state = {chain_mps[4], chain_state[4]};
    assign busy        = read_valid_reg || step_valid;

    assign wr_en    = {go && write1, go && write0};
    assign wr_ctx   = {read_ctx1_reg, read_ctx0_reg};
    assign wr_state = {final_state, lane0_state};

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
