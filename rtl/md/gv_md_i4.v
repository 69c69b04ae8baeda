// Intra 4x4 search of one block: neighbours, nine predictions, SATD ranking
module gv_md_i4 (
    input  wire [3:0]    blk,            // block in decoding order
    input  wire [2047:0] rec,            // reconstruction of the candidate so far
    input  wire [2047:0] src,
    input  wire [127:0]  top_y,          // bottom row of the MB above
    input  wire [31:0]   ar_y,           // first samples of the MB above right
    input  wire [127:0]  left_y,         // right column of the MB to the left
    input  wire [7:0]    al_y,           // corner sample of the MB above left
    input  wire          avail_a,
    input  wire          avail_b,
    input  wire          avail_c,
    input  wire          avail_d,
    input  wire [63:0]   cand_modes,     // modes of the blocks coded so far
    input  wire [15:0]   left_modes,
    input  wire [15:0]   top_modes,
    input  wire [8:0]    lambda_motion,
    input  wire [3:0]    try_mode,
    output reg  [3:0]    pred_mode,      // predIntra4x4PredMode
    output reg  [8:0]    pick,           // the three cheapest available modes
    output wire [127:0]  try_pred
);

    function [3:0] blk_of;
        input [1:0] x;
        input [1:0] y;
        begin
            blk_of = {y[1], x[1], y[0], x[0]};
        end
    endfunction

    wire [1:0]  i4_bx = {blk[2], blk[0]};
    wire [1:0]  i4_by = {blk[3], blk[1]};
    reg  [63:0] i4_top;
    reg  [31:0] i4_left;
    reg  [7:0]  i4_corner;
    reg         i4_top_ok;
    reg         i4_left_ok;
    reg         i4_corner_ok;
    reg         i4_tr_ok;
    reg  [3:0]  i4_mode_a;
    reg  [3:0]  i4_mode_b;
    integer r;

    // NEIGHBOURS
    always @* begin
        i4_top_ok = (i4_by != 2'd0) || avail_b;
        i4_left_ok = (i4_bx != 2'd0) || avail_a;
        for (r = 0; r < 4; r = r + 1) begin
            if (i4_by != 2'd0) begin
                i4_top[8*r +: 8] = rec[8*(16*(4*i4_by - 1) + 4*i4_bx + r) +: 8];
            end else begin
                i4_top[8*r +: 8] = top_y[8*(4*i4_bx + r) +: 8];
            end
            if (i4_bx != 2'd0) begin
                i4_left[8*r +: 8] = rec[8*(16*(4*i4_by + r) + 4*i4_bx - 1) +: 8];
            end else begin
                i4_left[8*r +: 8] = left_y[8*(4*i4_by + r) +: 8];
            end
        end

        // Top right, replaced by the last top sample when unavailable
        if (i4_by == 2'd0) begin
            i4_tr_ok = (i4_bx == 2'd3) ? avail_c : avail_b;
        end else begin
            i4_tr_ok = (i4_bx != 2'd3) && (blk_of(i4_bx + 2'd1, i4_by - 2'd1) < blk);
        end
        for (r = 0; r < 4; r = r + 1) begin
            if (!i4_tr_ok) begin
                i4_top[32 + 8*r +: 8] = i4_top[24 +: 8];
            end else if (i4_by != 2'd0) begin
                i4_top[32 + 8*r +: 8] = rec[8*(16*(4*i4_by - 1) + 4*i4_bx + 4 + r) +: 8];
            end else if (i4_bx == 2'd3) begin
                i4_top[32 + 8*r +: 8] = ar_y[8*r +: 8];
            end else begin
                i4_top[32 + 8*r +: 8] = top_y[8*(4*i4_bx + 4 + r) +: 8];
            end
        end

        if (i4_bx != 2'd0 && i4_by != 2'd0) begin
            i4_corner = rec[8*(16*(4*i4_by - 1) + 4*i4_bx - 1) +: 8];
            i4_corner_ok = 1'b1;
        end else if (i4_bx != 2'd0) begin
            i4_corner = top_y[8*(4*i4_bx - 1) +: 8];
            i4_corner_ok = avail_b;
        end else if (i4_by != 2'd0) begin
            i4_corner = left_y[8*(4*i4_by - 1) +: 8];
            i4_corner_ok = avail_a;
        end else begin
            i4_corner = al_y;
            i4_corner_ok = avail_d;
        end

        // Predicted mode
        i4_mode_a = (i4_bx != 2'd0) ? cand_modes[4*blk_of(i4_bx - 2'd1, i4_by) +: 4] : left_modes[4*i4_by +: 4];
        i4_mode_b = (i4_by != 2'd0) ? cand_modes[4*blk_of(i4_bx, i4_by - 2'd1) +: 4] : top_modes[4*i4_bx +: 4];
        if (!i4_left_ok || !i4_top_ok) begin
            pred_mode = 4'd2;
        end else begin
            pred_mode = (i4_mode_a < i4_mode_b) ? i4_mode_a : i4_mode_b;
        end
    end

    // NINE LANES
    wire [127:0] i4_pred [0:8];
    wire [8:0]   i4_avail;
    wire [15:0]  i4_satd [0:8];
    reg  [127:0] i4_src;

    always @* begin
        for (r = 0; r < 4; r = r + 1) begin
            i4_src[32*r +: 32] = src[8*(16*(4*i4_by + r) + 4*i4_bx) +: 32];
        end
    end

    genvar gm;
    generate
        for (gm = 0; gm < 9; gm = gm + 1) begin : g_lane
            gv_md_i4pred u_pred (
                .mode         (gm[3:0]),
                .top          (i4_top),
                .left         (i4_left),
                .corner       (i4_corner),
                .top_avail    (i4_top_ok),
                .left_avail   (i4_left_ok),
                .corner_avail (i4_corner_ok),
                .pred         (i4_pred[gm]),
                .avail        (i4_avail[gm])
            );

            gv_md_satd u_satd (
                .src  (i4_src),
                .pred (i4_pred[gm]),
                .satd (i4_satd[gm])
            );
        end
    endgenerate

    assign try_pred = i4_pred[try_mode];

    // RANKING
    reg [17:0] i4_cost [0:8];
    integer    rank;
    integer    m;
    integer    n;

    always @* begin
        for (m = 0; m < 9; m = m + 1) begin
            i4_cost[m] = {2'd0, i4_satd[m]} + (({9'd0, lambda_motion} * ((m[3:0] == pred_mode) ? 18'd1 : 18'd4)) >> 2);
        end
        for (m = 0; m < 9; m = m + 1) begin
            rank = 0;
            for (n = 0; n < 9; n = n + 1) begin
                if (i4_avail[n] && (i4_cost[n] < i4_cost[m] || (i4_cost[n] == i4_cost[m] && n < m))) begin
                    rank = rank + 1;
                end
            end
            pick[m] = i4_avail[m] && (rank < 3);
        end
    end

endmodule
