// Motion-vector cost of every search lane from lambda and the estimated predictor
module gv_ime_mcost #(
    parameter LANES = 65,
    parameter MV_W  = 10,
    parameter LB_W  = 13
) (
    input  wire                   clk,
    input  wire                   load_lambda,
    input  wire                   load_odd,
    input  wire                   load_table,
    input  wire [8:0]             lambda,
    input  wire signed [MV_W-1:0] pred_x,
    input  wire signed [MV_W-1:0] pred_y,
    input  wire [5:0]             feed_dy,
    output wire [LANES*12-1:0]    feed_mcost
);

    // Exp-Golomb length index m of se(v), the length being 2m+1
    function [3:0] se_index;
        input signed [11:0] value;
        reg [12:0] code;
        integer    b;
        begin
            if (value > 0) begin
                code = {value, 1'b0};
            end else begin
                code = {-value, 1'b1};
            end
            se_index = 4'd0;
            for (b = 1; b < 13; b = b + 1) begin
                if (code[b]) begin
                    se_index = b[3:0];
                end
            end
        end
    endfunction

    // ODD MULTIPLES OF LAMBDA
    reg  [LB_W-1:0] odd_reg [0:11];          // lambda * (2m + 1)
    wire [LB_W-1:0] odd_pad [0:15];
    reg  [LB_W-1:0] lane_bits_reg [0:LANES-1];
    reg  [LB_W-1:0] dy_bits_reg [0:32];
    reg  [8:0]      lambda_reg;

    always @(posedge clk) begin
        if (load_lambda) begin
            lambda_reg <= lambda;
        end
    end

    genvar odd;

    generate
        for (odd = 0; odd < 12; odd = odd + 1) begin : g_odd
            localparam [LB_W-1:0] LENGTH = 2 * odd + 1;

            always @(posedge clk) begin
                if (load_odd) begin
                    odd_reg[odd] <= {{(LB_W-9){1'b0}}, lambda_reg} * LENGTH;
                end
            end

            assign odd_pad[odd] = odd_reg[odd];
        end

        // An offset within the 10-bit vector range needs m of 10 at most, so the padding is never read
        for (odd = 12; odd < 16; odd = odd + 1) begin : g_odd_pad
            assign odd_pad[odd] = {LB_W{1'b0}};
        end
    endgenerate

    // LANE AND ROW TABLES
    genvar lane;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_bits
            localparam signed [11:0] OFFSET = 4 * (lane - 32);
            wire signed [11:0] delta;

            assign delta = OFFSET - {{(12-MV_W){pred_x[MV_W-1]}}, pred_x};

            always @(posedge clk) begin
                if (load_table) begin
                    lane_bits_reg[lane] <= odd_pad[se_index(delta)];
                end
            end
        end

        for (lane = 0; lane < 33; lane = lane + 1) begin : g_dy_bits
            localparam signed [11:0] OFFSET = 4 * (lane - 16);
            wire signed [11:0] delta;

            assign delta = OFFSET - {{(12-MV_W){pred_y[MV_W-1]}}, pred_y};

            always @(posedge clk) begin
                if (load_table) begin
                    dy_bits_reg[lane] <= odd_pad[se_index(delta)];
                end
            end
        end
    endgenerate

    // COST PER LANE
    wire [LB_W-1:0] feed_dy_bits;

    assign feed_dy_bits = feed_dy[5] ? dy_bits_reg[32] : dy_bits_reg[{1'b0, feed_dy[4:0]}];

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mcost
            wire [LB_W:0] sum;

            assign sum = {1'b0, lane_bits_reg[lane]} + {1'b0, feed_dy_bits};

            // The two fraction bits of the quarter-unit lambda are dropped here
            /* verilator lint_off UNUSEDSIGNAL */
            wire [1:0] fraction;
            /* verilator lint_on UNUSEDSIGNAL */

            assign fraction                   = sum[1:0];
            assign feed_mcost[lane*12 +: 12]  = sum[LB_W:2];
        end
    endgenerate

endmodule
