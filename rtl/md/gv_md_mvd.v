// Exact vector differences of an FME candidate and the P_Skip vector
`include "gv_defs.vh"

module gv_md_mvd (
    input  wire [1:0]          cand_idx,
    input  wire [319:0]        cand_mv,        // per 4x4 block in raster order, x in the low 10 bits
    input  wire [7:0]          cand_sub,
    input  wire [5:0]          part,           // partition in syntax order
    input  wire                avail_a,
    input  wire                avail_b,
    input  wire                avail_c,
    input  wire                avail_d,
    input  wire [79:0]         left_mv,        // right column of the MB to the left
    input  wire                left_inter,
    input  wire [79:0]         top_mv,         // bottom row of the MB above
    input  wire                top_inter,
    input  wire [19:0]         ar_mv,
    input  wire                ar_inter,
    input  wire [19:0]         al_mv,
    input  wire                al_inter,
    output reg                 part_valid,
    output reg  [4:0]          part_total,
    output wire signed [10:0]  mvd_x,
    output wire signed [10:0]  mvd_y,
    output wire [19:0]         skip_vector
);

    function [3:0] blk_of;
        input [1:0] x;
        input [1:0] y;
        begin
            blk_of = {y[1], x[1], y[0], x[0]};
        end
    endfunction

    // PARTITION SHAPES
    reg [1:0]  part_x;
    reg [1:0]  part_y;
    reg [2:0]  part_w;
    reg [2:0]  part_shape;
    integer    sk;
    integer    ss;
    integer    count;
    reg [1:0]  st;

    always @* begin
        part_valid = 1'b0;
        part_x = 2'd0;
        part_y = 2'd0;
        part_w = 3'd4;
        part_shape = 3'd0;
        case (cand_idx)
            `GV_CAND_16X16: begin
                part_total = 5'd1;
                part_valid = (part == 6'd0);
            end
            `GV_CAND_16X8: begin
                part_total = 5'd2;
                part_valid = (part < 6'd2);
                part_y = {part[0], 1'b0};
                part_shape = part[0] ? 3'd2 : 3'd1;
            end
            `GV_CAND_8X16: begin
                part_total = 5'd2;
                part_valid = (part < 6'd2);
                part_x = {part[0], 1'b0};
                part_w = 3'd2;
                part_shape = part[0] ? 3'd4 : 3'd3;
            end
            default: begin
                count = 0;
                for (sk = 0; sk < 4; sk = sk + 1) begin
                    st = cand_sub[2*sk +: 2];
                    for (ss = 0; ss < 4; ss = ss + 1) begin
                        if ((st == `GV_SUB_8X8 && ss < 1) || ((st == `GV_SUB_8X4 || st == `GV_SUB_4X8) && ss < 2) ||
                            st == `GV_SUB_4X4) begin
                            if (count == {26'd0, part}) begin
                                part_valid = 1'b1;
                                part_x = {sk[0], 1'b0} + ((st == `GV_SUB_4X8 || st == `GV_SUB_4X4) ? {1'b0, ss[0]} : 2'd0);
                                part_y = {sk[1], 1'b0} + ((st == `GV_SUB_8X4) ? {1'b0, ss[0]} : (st == `GV_SUB_4X4) ? {1'b0, ss[1]} : 2'd0);
                                part_w = (st == `GV_SUB_8X8 || st == `GV_SUB_8X4) ? 3'd2 : 3'd1;
                            end
                            count = count + 1;
                        end
                    end
                end
                part_total = count[4:0];
            end
        endcase
    end

    // Neighbour vector at 4x4 position (px, py) relative to the MB, seen from the partition at cur_blk
    function [21:0] nb_mv;         // {avail, inter, mv}
        input signed [3:0] px;
        input signed [3:0] py;
        input [3:0]        cur_blk;
        input [319:0]      mvs;
        input [207:0]      ctx;     // avail d c b a, inter al ar top left, vectors al ar top left
        reg [3:0] idx;
        begin
            if (py >= 0 && px >= 4) begin
                nb_mv = 22'd0;
            end else if (py >= 0 && px >= 0) begin
                idx = blk_of(px[1:0], py[1:0]);
                nb_mv = {(idx < cur_blk), 1'b1, mvs[20*{py[1:0], px[1:0]} +: 20]};
            end else if (py >= 0) begin
                nb_mv = {ctx[200], ctx[204], ctx[20*py[1:0] +: 20]};
            end else if (px < 0) begin
                nb_mv = {ctx[203], ctx[207], ctx[180 +: 20]};
            end else if (px < 4) begin
                nb_mv = {ctx[201], ctx[205], ctx[80 + 20*px[1:0] +: 20]};
            end else begin
                nb_mv = {ctx[202], ctx[206], ctx[160 +: 20]};
            end
        end
    endfunction

    wire [207:0] nb_ctx = {al_inter, ar_inter, top_inter, left_inter, avail_d, avail_c, avail_b, avail_a,
                           al_mv, ar_mv, top_mv, left_mv};
    wire [3:0]  part_blk = blk_of(part_x, part_y);
    wire [21:0] nb_a = nb_mv($signed({2'd0, part_x}) - 4'sd1, $signed({2'd0, part_y}), part_blk, cand_mv, nb_ctx);
    wire [21:0] nb_b = nb_mv($signed({2'd0, part_x}), $signed({2'd0, part_y}) - 4'sd1, part_blk, cand_mv, nb_ctx);
    wire [21:0] nb_c = nb_mv($signed({2'd0, part_x}) + $signed({1'b0, part_w}), $signed({2'd0, part_y}) - 4'sd1, part_blk, cand_mv, nb_ctx);
    wire [21:0] nb_d = nb_mv($signed({2'd0, part_x}) - 4'sd1, $signed({2'd0, part_y}) - 4'sd1, part_blk, cand_mv, nb_ctx);
    wire [21:0] nb_cd = nb_c[21] ? nb_c : nb_d;
    wire [19:0] part_pred;

    gv_md_mvpred u_mvpred (
        .shape   (part_shape),
        .a_avail (nb_a[21]),
        .a_inter (nb_a[20]),
        .a_mv    (nb_a[19:0]),
        .b_avail (nb_b[21]),
        .b_inter (nb_b[20]),
        .b_mv    (nb_b[19:0]),
        .c_avail (nb_cd[21]),
        .c_inter (nb_cd[20]),
        .c_mv    (nb_cd[19:0]),
        .pred    (part_pred)
    );

    wire [19:0] part_mv = cand_mv[20*{part_y, part_x} +: 20];
    assign mvd_x = $signed({part_mv[9], part_mv[9:0]}) - $signed({part_pred[9], part_pred[9:0]});
    assign mvd_y = $signed({part_mv[19], part_mv[19:10]}) - $signed({part_pred[19], part_pred[19:10]});

    // P_SKIP VECTOR
    wire [19:0] skip_median;

    gv_md_mvpred u_skip_pred (
        .shape   (3'd0),
        .a_avail (avail_a),
        .a_inter (left_inter),
        .a_mv    (left_mv[19:0]),
        .b_avail (avail_b),
        .b_inter (top_inter),
        .b_mv    (top_mv[19:0]),
        .c_avail (avail_c ? 1'b1 : avail_d),
        .c_inter (avail_c ? ar_inter : al_inter),
        .c_mv    (avail_c ? ar_mv : al_mv),
        .pred    (skip_median)
    );

    wire skip_zero = !avail_a || !avail_b || (left_inter && left_mv[19:0] == 20'd0) ||
                     (top_inter && top_mv[19:0] == 20'd0);
    assign skip_vector = skip_zero ? 20'd0 : skip_median;

endmodule
