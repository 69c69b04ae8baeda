// Source and neighbour context of the macroblock under decision
module gv_md_ctx (
    input  wire          clk,
    input  wire          rst_n,

    // LOAD
    input  wire          load,           // read cycle cnt of the load sequence
    input  wire [5:0]    cnt,
    input  wire [6:0]    mb_x,
    input  wire [6:0]    mb_y,
    input  wire [13:0]   mbn,
    input  wire [6:0]    wmb,
    input  wire [13:0]   slice_first,
    input  wire [127:0]  src_rd_data,

    // FINAL CHOICE
    input  wire          commit,
    input  wire          fin_intra,
    input  wire [255:0]  lb_pix_wr,
    input  wire [136:0]  lb_info_wr,
    input  wire [127:0]  fin_left_y,
    input  wire [63:0]   fin_left_cb,
    input  wire [63:0]   fin_left_cr,
    input  wire [79:0]   fin_mv_right,
    input  wire [19:0]   fin_tc_right,
    input  wire [19:0]   fin_ctc_right,
    input  wire [15:0]   fin_modes_right,

    // SOURCE
    output reg  [2047:0] src_y,
    output reg  [1023:0] src_c,          // Cb at 0..511, Cr at 512..1023

    // NEIGHBOURS
    output reg           avail_a,
    output reg           avail_b,
    output reg           avail_c,
    output reg           avail_d,
    output reg  [127:0]  top_y,
    output reg  [63:0]   top_cb,
    output reg  [63:0]   top_cr,
    output reg  [31:0]   ar_y,
    output reg  [7:0]    al_y,
    output reg  [7:0]    al_cb,
    output reg  [7:0]    al_cr,
    output reg  [127:0]  left_y,
    output reg  [63:0]   left_cb,
    output reg  [63:0]   left_cr,
    output reg  [79:0]   top_mv,
    output reg           top_inter,
    output reg  [19:0]   ar_mv,
    output reg           ar_inter,
    output reg  [19:0]   al_mv,
    output reg           al_inter,
    output reg  [79:0]   left_mv,
    output reg           left_inter,
    output reg  [19:0]   top_tc,
    output reg  [19:0]   top_ctc,
    output reg  [19:0]   left_tc,
    output reg  [19:0]   left_ctc,
    output reg  [15:0]   top_modes,
    output reg  [15:0]   left_modes
);

    integer k;

    reg [23:0] above_corner;         // bottom-right samples of the MB above, Cr Cb Y
    reg [20:0] above_corner_mv;      // inter flag and bottom-right vector of the MB above

    // LINE BUFFERS
    localparam PIX_W  = 256;
    localparam INFO_W = 137;

    wire              lb_rd_en   = load && (cnt < 6'd2);
    wire [6:0]        lb_rd_addr = mb_x + {6'd0, cnt[0]};
    wire [PIX_W-1:0]  lb_pix_rd;
    wire [INFO_W-1:0] lb_info_rd;
    reg               lb_wr_en;

    always @(posedge clk) begin
        if (!rst_n) begin
            lb_wr_en <= 1'b0;
        end else begin
            lb_wr_en <= commit;
        end
    end

    gv_ram_1r1w #(
        .WIDTH (PIX_W),
        .DEPTH (128)
    ) u_line_pix (
        .clk     (clk),
        .wr_en   (lb_wr_en),
        .wr_addr (mb_x),
        .wr_data (lb_pix_wr),
        .rd_en   (lb_rd_en),
        .rd_addr (lb_rd_addr),
        .rd_data (lb_pix_rd)
    );

    gv_ram_1r1w #(
        .WIDTH (INFO_W),
        .DEPTH (128)
    ) u_line_info (
        .clk     (clk),
        .wr_en   (lb_wr_en),
        .wr_addr (mb_x),
        .wr_data (lb_info_wr),
        .rd_en   (lb_rd_en),
        .rd_addr (lb_rd_addr),
        .rd_data (lb_info_rd)
    );

    // SOURCE ROWS
    wire [3:0] load_row  = cnt[3:0] - 4'd1;      // row of the read issued last cycle
    wire [2:0] load_crow = cnt[2:0] - 3'd1;

    always @(posedge clk) begin
        if (load && cnt != 6'd0 && cnt <= 6'd24) begin
            if (cnt <= 6'd16) begin
                src_y[128*load_row +: 128] <= src_rd_data;
            end else begin
                for (k = 0; k < 8; k = k + 1) begin
                    src_c[8*(8*load_crow + k) +: 8]       <= src_rd_data[16*k +: 8];
                    src_c[512 + 8*(8*load_crow + k) +: 8] <= src_rd_data[16*k + 8 +: 8];
                end
            end
        end
    end

    // ABOVE, ABOVE RIGHT AND ABOVE LEFT
    always @(posedge clk) begin
        if (load && cnt == 6'd1) begin
            top_y     <= lb_pix_rd[127:0];
            top_cb    <= lb_pix_rd[191:128];
            top_cr    <= lb_pix_rd[255:192];
            top_mv    <= lb_info_rd[79:0];
            top_inter <= lb_info_rd[80];
            top_tc    <= lb_info_rd[100:81];
            top_ctc   <= lb_info_rd[120:101];
            top_modes <= lb_info_rd[136:121];
        end
        if (load && cnt == 6'd2) begin
            ar_y     <= lb_pix_rd[31:0];
            ar_mv    <= lb_info_rd[19:0];
            ar_inter <= lb_info_rd[80];
        end
        if (load && cnt == 6'd3) begin
            al_y     <= above_corner[7:0];
            al_cb    <= above_corner[15:8];
            al_cr    <= above_corner[23:16];
            al_mv    <= above_corner_mv[19:0];
            al_inter <= above_corner_mv[20];
            avail_a  <= (mb_x != 7'd0) && (mbn - 14'd1 >= slice_first);
            avail_b  <= (mb_y != 7'd0) && (mbn - {7'd0, wmb} >= slice_first);
            avail_c  <= (mb_y != 7'd0) && (mb_x + 7'd1 < wmb) && (mbn - {7'd0, wmb} + 14'd1 >= slice_first);
            avail_d  <= (mb_y != 7'd0) && (mb_x != 7'd0) && (mbn - {7'd0, wmb} - 14'd1 >= slice_first);
        end
    end

    // LEFT, FROM THE FINAL CHOICE
    always @(posedge clk) begin
        if (commit) begin
            left_y          <= fin_left_y;
            left_cb         <= fin_left_cb;
            left_cr         <= fin_left_cr;
            left_mv         <= fin_mv_right;
            left_inter      <= !fin_intra;
            left_tc         <= fin_tc_right;
            left_ctc        <= fin_ctc_right;
            left_modes      <= fin_modes_right;
            above_corner    <= {top_cr[63:56], top_cb[63:56], top_y[127:120]};
            above_corner_mv <= {top_inter, top_mv[79:60]};
        end
    end

endmodule
