// Neighbour availability of one intra 4x4 block inside its macroblock
module gv_intra4_avail (
    input  wire [3:0] blk_idx,        // luma4x4BlkIdx
    input  wire       mb_avail_left,
    input  wire       mb_avail_top,
    input  wire       mb_avail_topleft,
    input  wire       mb_avail_topright,
    output wire       avail_left,
    output wire       avail_top,
    output wire       avail_topleft,
    output wire       avail_topright
);

    // Block position in 4x4 units
    wire [1:0] x = {blk_idx[2], blk_idx[0]};
    wire [1:0] y = {blk_idx[3], blk_idx[1]};

    // Top-right neighbour decoded after the block itself
    wire later_block = blk_idx == 4'd3 || blk_idx == 4'd7 || blk_idx == 4'd11 ||
                       blk_idx == 4'd13 || blk_idx == 4'd15;

    assign avail_left     = (x != 2'd0) || mb_avail_left;
    assign avail_top      = (y != 2'd0) || mb_avail_top;
    assign avail_topleft  = (x != 2'd0 && y != 2'd0) ||
                            (x == 2'd0 && y != 2'd0 && mb_avail_left) ||
                            (x != 2'd0 && y == 2'd0 && mb_avail_top) ||
                            (x == 2'd0 && y == 2'd0 && mb_avail_topleft);
    assign avail_topright = !later_block &&
                            ((y != 2'd0) ||
                             (x != 2'd3 && mb_avail_top) ||
                             (x == 2'd3 && mb_avail_topright));

endmodule
