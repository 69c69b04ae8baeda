// Lowest motion cost over the 65 horizontal offsets of one partition
module gv_ime_min (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire               in_valid,
    input  wire [5:0]         in_part,
    input  wire [5:0]         in_dy,
    input  wire [65*16-1:0]   in_sad,
    input  wire [65*12-1:0]   in_mcost,
    output wire               out_valid,
    output wire [5:0]         out_part,
    output wire [5:0]         out_dy,
    output wire [6:0]         out_dx,       // offset index 0..64
    output wire [16:0]        out_cost
);

    localparam LANES  = 65;
    localparam LEAVES = 128;
    localparam COST_W = 17;
    localparam IDX_W  = 7;
    localparam STAGES = 5;

    genvar n;

    // LANE COSTS
    // Unused leaves carry the largest cost and sit right of every lane, so they never win.
    reg [COST_W-1:0] leaf_cost_reg [0:LEAVES-1];

    generate
        for (n = 0; n < LEAVES; n = n + 1) begin : g_leaf
            if (n < LANES) begin : g_lane
                always @(posedge clk) begin
                    leaf_cost_reg[n] <= {1'b0, in_sad[n*16 +: 16]} + {5'd0, in_mcost[n*12 +: 12]};
                end
            end else begin : g_pad
                always @(posedge clk) begin
                    leaf_cost_reg[n] <= {COST_W{1'b1}};
                end
            end
        end
    endgenerate

    // TREE LEVELS
    // Two levels per register stage. On equal cost the left entry (smaller offset) wins.
    wire [COST_W-1:0] l1_cost [0:63];
    wire [IDX_W-1:0]  l1_idx  [0:63];
    wire [COST_W-1:0] l2_cost [0:31];
    wire [IDX_W-1:0]  l2_idx  [0:31];
    reg  [COST_W-1:0] s2_cost_reg [0:31];
    reg  [IDX_W-1:0]  s2_idx_reg  [0:31];
    wire [COST_W-1:0] l3_cost [0:15];
    wire [IDX_W-1:0]  l3_idx  [0:15];
    wire [COST_W-1:0] l4_cost [0:7];
    wire [IDX_W-1:0]  l4_idx  [0:7];
    reg  [COST_W-1:0] s4_cost_reg [0:7];
    reg  [IDX_W-1:0]  s4_idx_reg  [0:7];
    wire [COST_W-1:0] l5_cost [0:3];
    wire [IDX_W-1:0]  l5_idx  [0:3];
    wire [COST_W-1:0] l6_cost [0:1];
    wire [IDX_W-1:0]  l6_idx  [0:1];
    reg  [COST_W-1:0] s6_cost_reg [0:1];
    reg  [IDX_W-1:0]  s6_idx_reg  [0:1];
    reg  [COST_W-1:0] final_cost_reg;
    reg  [IDX_W-1:0]  final_idx_reg;

    generate
        for (n = 0; n < 64; n = n + 1) begin : g_l1
            localparam [IDX_W-1:0] LEFT  = 2 * n;
            localparam [IDX_W-1:0] RIGHT = 2 * n + 1;
            wire right;
            assign right      = leaf_cost_reg[2*n+1] < leaf_cost_reg[2*n];
            assign l1_cost[n] = right ? leaf_cost_reg[2*n+1] : leaf_cost_reg[2*n];
            assign l1_idx[n]  = right ? RIGHT : LEFT;
        end

        for (n = 0; n < 32; n = n + 1) begin : g_l2
            wire right;
            assign right      = l1_cost[2*n+1] < l1_cost[2*n];
            assign l2_cost[n] = right ? l1_cost[2*n+1] : l1_cost[2*n];
            assign l2_idx[n]  = right ? l1_idx[2*n+1] : l1_idx[2*n];

            always @(posedge clk) begin
                s2_cost_reg[n] <= l2_cost[n];
                s2_idx_reg[n]  <= l2_idx[n];
            end
        end

        for (n = 0; n < 16; n = n + 1) begin : g_l3
            wire right;
            assign right      = s2_cost_reg[2*n+1] < s2_cost_reg[2*n];
            assign l3_cost[n] = right ? s2_cost_reg[2*n+1] : s2_cost_reg[2*n];
            assign l3_idx[n]  = right ? s2_idx_reg[2*n+1] : s2_idx_reg[2*n];
        end

        for (n = 0; n < 8; n = n + 1) begin : g_l4
            wire right;
            assign right      = l3_cost[2*n+1] < l3_cost[2*n];
            assign l4_cost[n] = right ? l3_cost[2*n+1] : l3_cost[2*n];
            assign l4_idx[n]  = right ? l3_idx[2*n+1] : l3_idx[2*n];

            always @(posedge clk) begin
                s4_cost_reg[n] <= l4_cost[n];
                s4_idx_reg[n]  <= l4_idx[n];
            end
        end

        for (n = 0; n < 4; n = n + 1) begin : g_l5
            wire right;
            assign right      = s4_cost_reg[2*n+1] < s4_cost_reg[2*n];
            assign l5_cost[n] = right ? s4_cost_reg[2*n+1] : s4_cost_reg[2*n];
            assign l5_idx[n]  = right ? s4_idx_reg[2*n+1] : s4_idx_reg[2*n];
        end

        for (n = 0; n < 2; n = n + 1) begin : g_l6
            wire right;
            assign right      = l5_cost[2*n+1] < l5_cost[2*n];
            assign l6_cost[n] = right ? l5_cost[2*n+1] : l5_cost[2*n];
            assign l6_idx[n]  = right ? l5_idx[2*n+1] : l5_idx[2*n];

            always @(posedge clk) begin
                s6_cost_reg[n] <= l6_cost[n];
                s6_idx_reg[n]  <= l6_idx[n];
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (s6_cost_reg[1] < s6_cost_reg[0]) begin
            final_cost_reg <= s6_cost_reg[1];
            final_idx_reg  <= s6_idx_reg[1];
        end else begin
            final_cost_reg <= s6_cost_reg[0];
            final_idx_reg  <= s6_idx_reg[0];
        end
    end

    // TAGS
    reg [STAGES-1:0] valid_pipe_reg;
    reg [5:0]        part_pipe_reg [0:STAGES-1];
    reg [5:0]        dy_pipe_reg   [0:STAGES-1];

    integer k;

    always @(posedge clk) begin
        if (!rst_n || flush) begin
            valid_pipe_reg <= {STAGES{1'b0}};
        end else begin
            valid_pipe_reg <= {valid_pipe_reg[STAGES-2:0], in_valid};
        end
    end

    always @(posedge clk) begin
        part_pipe_reg[0] <= in_part;
        dy_pipe_reg[0]   <= in_dy;
        for (k = 1; k < STAGES; k = k + 1) begin
            part_pipe_reg[k] <= part_pipe_reg[k-1];
            dy_pipe_reg[k]   <= dy_pipe_reg[k-1];
        end
    end

    assign out_valid = valid_pipe_reg[STAGES-1];
    assign out_part  = part_pipe_reg[STAGES-1];
    assign out_dy    = dy_pipe_reg[STAGES-1];
    assign out_dx    = final_idx_reg;
    assign out_cost  = final_cost_reg;

endmodule
