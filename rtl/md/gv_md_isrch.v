// Intra search of the macroblock: 16x16 and chroma shortlists, prediction rows, 4x4 lanes
module gv_md_isrch (
    input  wire          clk,
    input  wire          rst_n,

    // WHOLE-MACROBLOCK SEARCH
    input  wire          start,
    input  wire          drop,           // results of an abandoned macroblock
    output wire          idle,
    output wire          empty,          // no search of any kind running
    output reg           ready,          // results of this search are in
    output reg  [3:0]    i16_pick,       // the two available modes of lowest SATD
    output reg  [3:0]    c_pick,
    input  wire [2047:0] src_y,
    input  wire [1023:0] src_c,          // Cb at 0..511, Cr at 512..1023
    input  wire          avail_a,
    input  wire          avail_b,
    input  wire          avail_d,
    input  wire [127:0]  top_y,
    input  wire [127:0]  left_y,
    input  wire [7:0]    al_y,
    input  wire [63:0]   top_cb,
    input  wire [63:0]   top_cr,
    input  wire [63:0]   left_cb,
    input  wire [63:0]   left_cr,
    input  wire [7:0]    al_cb,
    input  wire [7:0]    al_cr,

    // PREDICTION ROWS
    input  wire          rd_en,
    input  wire          rd_chroma,
    input  wire [1:0]    rd_mode,
    input  wire [3:0]    rd_row,
    output wire [127:0]  rd_data,

    // INTRA 4X4 LANES
    input  wire          i4_valid,
    input  wire [103:0]  i4_nbr,
    input  wire          i4_left,
    input  wire          i4_top,
    input  wire          i4_corner,
    input  wire          i4_topright,
    input  wire [127:0]  i4_src,
    input  wire [3:0]    i4_pred_mode,
    input  wire [8:0]    i4_lambda,
    output wire          i4_done,
    output wire [35:0]   i4_order,
    output wire [3:0]    i4_num_avail,
    output wire [1151:0] i4_pred
);

    // SOURCE ROW STREAM
    // Rows are taken from the source registers, which hold until the next macroblock's load
    reg         active_reg;
    reg  [4:0]  row_reg;
    wire        row_ready;
    reg  [127:0] row_data;
    wire        done;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the first two places of each ranking make the shortlist
    wire [7:0]  i16_order;
    wire [7:0]  c_order;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [2:0]  i16_num_avail;
    wire [2:0]  c_num_avail;

    always @* begin
        if (row_reg < 5'd16) begin
            row_data = src_y[128*row_reg[3:0] +: 128];
        end else begin
            row_data = {src_c[512 + 64*row_reg[2:0] +: 64], src_c[64*row_reg[2:0] +: 64]};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg <= 1'b0;
            row_reg    <= 5'd0;
            ready      <= 1'b0;
        end else begin
            if (start) begin
                active_reg <= 1'b1;
                row_reg    <= 5'd0;
                ready      <= 1'b0;
            end else if (active_reg && row_ready) begin
                row_reg <= row_reg + 5'd1;
                if (row_reg == 5'd23) begin
                    active_reg <= 1'b0;
                end
            end
            if (done && !drop) begin
                ready <= 1'b1;
            end
        end
    end

    // 4x4 searches in the lanes
    reg  [3:0]  lanes_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            lanes_reg <= 4'd0;
        end else begin
            lanes_reg <= lanes_reg + {3'd0, i4_valid} - {3'd0, i4_done};
        end
    end

    assign empty = idle && (lanes_reg == 4'd0);

    // SHORTLISTS
    // Entries of an order past its count of available modes are undefined
    always @* begin
        i16_pick = 4'd0;
        c_pick   = 4'd0;
        if (i16_num_avail != 3'd0) begin
            i16_pick[i16_order[1:0]] = 1'b1;
        end
        if (i16_num_avail > 3'd1) begin
            i16_pick[i16_order[3:2]] = 1'b1;
        end
        if (c_num_avail != 3'd0) begin
            c_pick[c_order[1:0]] = 1'b1;
        end
        if (c_num_avail > 3'd1) begin
            c_pick[c_order[3:2]] = 1'b1;
        end
    end

    /* verilator lint_off PINCONNECTEMPTY */
    // Costs and SATDs are not needed beside the rankings
    gv_intra u_intra (
        .clk               (clk),
        .rst_n             (rst_n),
        .i4_valid          (i4_valid),
        .i4_nbr            (i4_nbr),
        .i4_avail_left     (i4_left),
        .i4_avail_top      (i4_top),
        .i4_avail_topleft  (i4_corner),
        .i4_avail_topright (i4_topright),
        .i4_src            (i4_src),
        .i4_pred_mode      (i4_pred_mode),
        .i4_lambda         (i4_lambda),
        .i4_pred_valid     (),
        .i4_pred           (i4_pred),
        .i4_done           (i4_done),
        .i4_mode_avail     (),
        .i4_satd           (),
        .i4_cost           (),
        .i4_order          (i4_order),
        .i4_num_avail      (i4_num_avail),
        .i16_idle          (idle),
        .i16_start         (start),
        .i16_avail_left    (avail_a),
        .i16_avail_top     (avail_b),
        .i16_avail_topleft (avail_d),
        .i16_top           (top_y),
        .i16_left          (left_y),
        .i16_topleft       (al_y),
        .c_top             ({top_cr, top_cb}),
        .c_left            ({left_cr, left_cb}),
        .c_topleft         ({al_cr, al_cb}),
        .i16_src_valid     (active_reg),
        .i16_src_ready     (row_ready),
        .i16_src_row       (row_data),
        .i16_done          (done),
        .i16_mode_avail    (),
        .i16_satd          (),
        .i16_order         (i16_order),
        .i16_num_avail     (i16_num_avail),
        .c_mode_avail      (),
        .c_satd            (),
        .c_order           (c_order),
        .c_num_avail       (c_num_avail),
        .pred_rd_en        (rd_en),
        .pred_rd_chroma    (rd_chroma),
        .pred_rd_mode      (rd_mode),
        .pred_rd_row       (rd_row),
        .pred_rd_data      (rd_data)
    );
    /* verilator lint_on PINCONNECTEMPTY */

endmodule
