// Earliest of nine refinement lanes with the lowest cost, over two cycles
module gv_fme_pick (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            flush,
    input  wire            in_valid,
    input  wire [2:0]      in_tag,
    input  wire [9*18-1:0] in_cost,
    output reg             out_valid,
    output reg  [2:0]      out_tag,
    output reg  [17:0]     out_cost,
    output reg  [3:0]      out_lane
);

    localparam COST_W = 18;

    // PAIRS
    reg [COST_W-1:0] pair_cost [0:3];
    reg [3:0]        pair_lane [0:3];

    integer k;

    always @(*) begin
        for (k = 0; k < 4; k = k + 1) begin
            if (in_cost[(2*k+1)*COST_W +: COST_W] < in_cost[2*k*COST_W +: COST_W]) begin
                pair_cost[k] = in_cost[(2*k+1)*COST_W +: COST_W];
                pair_lane[k] = 4'd1 + 4'd2 * k[3:0];
            end else begin
                pair_cost[k] = in_cost[2*k*COST_W +: COST_W];
                pair_lane[k] = 4'd2 * k[3:0];
            end
        end
    end

    // QUADS
    reg [COST_W-1:0] quad_cost_reg [0:2];
    reg [3:0]        quad_lane_reg [0:2];

    always @(posedge clk) begin
        quad_cost_reg[0] <= (pair_cost[1] < pair_cost[0]) ? pair_cost[1] : pair_cost[0];
        quad_lane_reg[0] <= (pair_cost[1] < pair_cost[0]) ? pair_lane[1] : pair_lane[0];
        quad_cost_reg[1] <= (pair_cost[3] < pair_cost[2]) ? pair_cost[3] : pair_cost[2];
        quad_lane_reg[1] <= (pair_cost[3] < pair_cost[2]) ? pair_lane[3] : pair_lane[2];
        quad_cost_reg[2] <= in_cost[8*COST_W +: COST_W];
        quad_lane_reg[2] <= 4'd8;
        out_tag          <= in_tag;
    end

    always @(posedge clk) begin
        if (!rst_n || flush) begin
            out_valid <= 1'b0;
        end else begin
            out_valid <= in_valid;
        end
    end

    // WINNER
    always @(*) begin
        out_cost = quad_cost_reg[0];
        out_lane = quad_lane_reg[0];
        if (quad_cost_reg[1] < out_cost) begin
            out_cost = quad_cost_reg[1];
            out_lane = quad_lane_reg[1];
        end
        if (quad_cost_reg[2] < out_cost) begin
            out_cost = quad_cost_reg[2];
            out_lane = quad_lane_reg[2];
        end
    end

endmodule
