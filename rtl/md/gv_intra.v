// Intra prediction and SATD ranking for 4x4, 16x16 and chroma modes
module gv_intra (
    input  wire                clk,
    input  wire                rst_n,

    // INTRA 4X4 BLOCK
    input  wire                i4_valid,
    input  wire [13*8-1:0]     i4_nbr,         // L0..L3 (x=-1, y=0..3), M (-1,-1), A..H (x=0..7, y=-1)
    input  wire                i4_avail_left,
    input  wire                i4_avail_top,
    input  wire                i4_avail_topleft,
    input  wire                i4_avail_topright,
    input  wire [16*8-1:0]     i4_src,         // raster
    input  wire [3:0]          i4_pred_mode,   // predIntra4x4PredMode of the block
    input  wire [8:0]          i4_lambda,      // LAMBDA_MOTION_Q2 of the QP

    output wire                i4_pred_valid,
    output wire [9*16*8-1:0]   i4_pred,        // mode m at [128*m +: 128], raster
    output wire                i4_done,
    output wire [8:0]          i4_mode_avail,
    output wire [9*15-1:0]     i4_satd,
    output wire [9*16-1:0]     i4_cost,
    output wire [9*4-1:0]      i4_order,       // modes by rising cost, unavailable ones last
    output wire [3:0]          i4_num_avail,

    // 16X16 AND CHROMA NEIGHBOURS
    output wire                i16_idle,
    input  wire                i16_start,
    input  wire                i16_avail_left,
    input  wire                i16_avail_top,
    input  wire                i16_avail_topleft,
    input  wire [16*8-1:0]     i16_top,
    input  wire [16*8-1:0]     i16_left,
    input  wire [7:0]          i16_topleft,
    input  wire [16*8-1:0]     c_top,          // Cb x=0..7 then Cr x=0..7
    input  wire [16*8-1:0]     c_left,         // Cb y=0..7 then Cr y=0..7
    input  wire [15:0]         c_topleft,      // Cb then Cr

    // 16X16 AND CHROMA SOURCE ROWS
    input  wire                i16_src_valid,
    output wire                i16_src_ready,
    input  wire [16*8-1:0]     i16_src_row,    // luma rows 0..15, then chroma rows 0..7 (Cb x=0..7, Cr x=0..7)

    // 16X16 AND CHROMA RESULTS
    output wire                i16_done,
    output wire [3:0]          i16_mode_avail,
    output wire [4*19-1:0]     i16_satd,
    output wire [4*2-1:0]      i16_order,
    output wire [2:0]          i16_num_avail,
    output wire [3:0]          c_mode_avail,
    output wire [4*19-1:0]     c_satd,         // Cb plus Cr
    output wire [4*2-1:0]      c_order,
    output wire [2:0]          c_num_avail,

    // 16X16 AND CHROMA PREDICTION READ
    input  wire                pred_rd_en,
    input  wire                pred_rd_chroma,
    input  wire [1:0]          pred_rd_mode,
    input  wire [3:0]          pred_rd_row,
    output wire [16*8-1:0]     pred_rd_data
);

    // INTRA 4X4 LANES
    gv_intra4 u_intra4 (
        .clk               (clk),
        .rst_n             (rst_n),
        .i4_valid          (i4_valid),
        .i4_nbr            (i4_nbr),
        .i4_avail_left     (i4_avail_left),
        .i4_avail_top      (i4_avail_top),
        .i4_avail_topleft  (i4_avail_topleft),
        .i4_avail_topright (i4_avail_topright),
        .i4_src            (i4_src),
        .i4_pred_mode      (i4_pred_mode),
        .i4_lambda         (i4_lambda),
        .i4_pred_valid     (i4_pred_valid),
        .i4_pred           (i4_pred),
        .i4_done           (i4_done),
        .i4_mode_avail     (i4_mode_avail),
        .i4_satd           (i4_satd),
        .i4_cost           (i4_cost),
        .i4_order          (i4_order),
        .i4_num_avail      (i4_num_avail)
    );

    // INTRA 16X16 AND CHROMA
    gv_intra16 u_intra16 (
        .clk               (clk),
        .rst_n             (rst_n),
        .i16_idle          (i16_idle),
        .i16_start         (i16_start),
        .i16_avail_left    (i16_avail_left),
        .i16_avail_top     (i16_avail_top),
        .i16_avail_topleft (i16_avail_topleft),
        .i16_top           (i16_top),
        .i16_left          (i16_left),
        .i16_topleft       (i16_topleft),
        .c_top             (c_top),
        .c_left            (c_left),
        .c_topleft         (c_topleft),
        .i16_src_valid     (i16_src_valid),
        .i16_src_ready     (i16_src_ready),
        .i16_src_row       (i16_src_row),
        .i16_done          (i16_done),
        .i16_mode_avail    (i16_mode_avail),
        .i16_satd          (i16_satd),
        .i16_order         (i16_order),
        .i16_num_avail     (i16_num_avail),
        .c_mode_avail      (c_mode_avail),
        .c_satd            (c_satd),
        .c_order           (c_order),
        .c_num_avail       (c_num_avail),
        .pred_rd_en        (pred_rd_en),
        .pred_rd_chroma    (pred_rd_chroma),
        .pred_rd_mode      (pred_rd_mode),
        .pred_rd_row       (pred_rd_row),
        .pred_rd_data      (pred_rd_data)
    );

endmodule
