// Nine refinement lanes: luma interpolation, SATD, motion cost and the winning lane of a step
module gv_fme_lanes (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              flush,
    input  wire              in_valid,
    input  wire [4:0]        in_row,        // window row of the step, 0..H+5
    input  wire [2:0]        in_tag,
    input  wire [22*8-1:0]   in_samples,
    input  wire [8:0]        in_dx,         // lane starts one column right
    input  wire [8:0]        in_dy,         // lane starts one row lower
    input  wire [17:0]       in_fx,
    input  wire [17:0]       in_fy,
    output wire              o_valid,       // predicted rows of the partition
    output wire [3:0]        o_row,
    output wire [2:0]        o_tag,
    input  wire [3:0]        o_size,        // width - 1 and height - 1 of the step of o_tag, in 4x4 units
    input  wire [127:0]      o_src,         // source row o_row of the partition
    output wire [9*128-1:0]  lane_rows,
    output wire [8:0]        lane_out_valid,
    output wire [8:0]        satd_valid,
    output wire [2:0]        cost_tag,
    input  wire [9*10-1:0]   cost_x,        // lane vectors of the step of cost_tag
    input  wire [9*10-1:0]   cost_y,
    input  wire signed [9:0] pred_x,
    input  wire signed [9:0] pred_y,
    input  wire [12*13-1:0]  odd,           // lambda * (2m + 1)
    output wire              pick_valid,
    output wire [2:0]        pick_tag,
    output wire [17:0]       win_cost,
    output wire [3:0]        win_lane
);

    localparam LANES  = 9;
    localparam MV_W   = 10;
    localparam COST_W = 18;
    localparam LB_W   = 13;

    genvar lane;

    integer k;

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

    // LUMA LANES
    // Lanes one integer row lower take the current row, the others the row before it.
    reg  [22*8-1:0] row_prev_reg;
    wire [16*8-1:0]  lane_out_row [0:LANES-1];

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_rows
            assign lane_rows[lane*128 +: 128] = lane_out_row[lane];
        end
    endgenerate

    always @(posedge clk) begin
        row_prev_reg <= in_samples;
    end

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            wire [22*8-1:0] source_row;
            wire [21*8-1:0] lane_row;

            assign source_row = in_dy[lane] ? in_samples : row_prev_reg;
            assign lane_row   = in_dx[lane] ? source_row[8 +: 21*8] : source_row[0 +: 21*8];

            gv_interp_luma u_interp (
                .clk       (clk),
                .rst_n     (rst_n),
                .in_valid  (in_valid && (in_row != 5'd0)),
                .in_first  (in_row == 5'd1),
                .in_frac_x (in_fx[2*lane +: 2]),
                .in_frac_y (in_fy[2*lane +: 2]),
                .in_row    (lane_row),
                .out_valid (lane_out_valid[lane]),
                .out_row   (lane_out_row[lane])
            );
        end
    endgenerate

    // Output rows of the lanes, four cycles after the completing input row
    reg [3:0] o_valid_reg;
    reg [3:0] o_row_reg [0:3];
    reg [2:0] o_tag_reg [0:3];

    always @(posedge clk) begin
        if (!rst_n || flush) begin
            o_valid_reg <= 4'd0;
        end else begin
            o_valid_reg <= {o_valid_reg[2:0], in_valid && (in_row >= 5'd6)};
        end
        o_row_reg[0] <= in_row[3:0] - 4'd6;
        o_tag_reg[0] <= in_tag;
        for (k = 1; k < 4; k = k + 1) begin
            o_row_reg[k] <= o_row_reg[k-1];
            o_tag_reg[k] <= o_tag_reg[k-1];
        end
    end

    wire       o_last;
    wire [3:0] o_blocks;

    assign o_valid   = o_valid_reg[3];
    assign o_row     = o_row_reg[3];
    assign o_tag     = o_tag_reg[3];
    assign o_last    = (o_row[3:2] == o_size[1:0]) && (o_row[1:0] == 2'd3);
    assign o_blocks  = (o_size[3:2] == 2'd3) ? 4'b1111 : ((o_size[3:2] == 2'd1) ? 4'b0011 : 4'b0001);

    // SATD LANES
    wire [17:0]      satd_value [0:LANES-1];

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_satd
            gv_fme_satd u_satd (
                .clk       (clk),
                .rst_n     (rst_n),
                .flush     (flush),
                .in_valid  (o_valid),
                .in_row    (o_row),
                .in_last   (o_last),
                .in_blocks (o_blocks),
                .in_pred   (lane_out_row[lane]),
                .in_src    (o_src),
                .out_valid (satd_valid[lane]),
                .out_satd  (satd_value[lane])
            );
        end
    endgenerate

    // Step tag alongside the SATD pipeline
    // The vector costs are registered one cycle ahead of the SATD, so the tag one stage earlier
    // selects their vectors.
    reg [2:0] r_tag_reg [0:3];

    assign cost_tag = r_tag_reg[2];

    always @(posedge clk) begin
        r_tag_reg[0] <= o_tag;
        for (k = 1; k < 4; k = k + 1) begin
            r_tag_reg[k] <= r_tag_reg[k-1];
        end
    end

    // COSTS AND WINNER
    // A difference of two 10-bit vectors needs m of 10 at most, so the zero padding is never read
    wire [16*LB_W-1:0] odd_pad = {{(4*LB_W){1'b0}}, odd};
    reg [COST_W-1:0] lane_cost_reg [0:LANES-1];
    reg              c1_valid_reg;
    reg [2:0]        c1_tag_reg;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_cost
            wire signed [11:0] delta_x;
            wire signed [11:0] delta_y;
            wire [LB_W:0]      bits;
            reg  [LB_W:0]      bits_reg;

            assign delta_x = {{2{cost_x[lane*MV_W + MV_W-1]}}, cost_x[lane*MV_W +: MV_W]}
                           - {{2{pred_x[MV_W-1]}}, pred_x};
            assign delta_y = {{2{cost_y[lane*MV_W + MV_W-1]}}, cost_y[lane*MV_W +: MV_W]}
                           - {{2{pred_y[MV_W-1]}}, pred_y};
            assign bits    = {1'b0, odd_pad[se_index(delta_x)*LB_W +: LB_W]} + {1'b0, odd_pad[se_index(delta_y)*LB_W +: LB_W]};

            // The two fraction bits of the quarter-unit lambda are dropped here
            /* verilator lint_off UNUSEDSIGNAL */
            wire [1:0] fraction;
            /* verilator lint_on UNUSEDSIGNAL */

            assign fraction = bits_reg[1:0];

            always @(posedge clk) begin
                bits_reg            <= bits;
                lane_cost_reg[lane] <= satd_value[lane] + {{(COST_W-LB_W+1){1'b0}}, bits_reg[LB_W:2]};
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n || flush) begin
            c1_valid_reg <= 1'b0;
        end else begin
            c1_valid_reg <= satd_valid[0];
        end
        c1_tag_reg <= r_tag_reg[3];
    end

    // Earliest lane of lowest cost
    reg  [LANES*COST_W-1:0] lane_cost_flat;

    always @(*) begin
        for (k = 0; k < LANES; k = k + 1) begin
            lane_cost_flat[k*COST_W +: COST_W] = lane_cost_reg[k];
        end
    end

    gv_fme_pick u_pick (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .in_valid  (c1_valid_reg),
        .in_tag    (c1_tag_reg),
        .in_cost   (lane_cost_flat),
        .out_valid (pick_valid),
        .out_tag   (pick_tag),
        .out_cost  (win_cost),
        .out_lane  (win_lane)
    );

endmodule
