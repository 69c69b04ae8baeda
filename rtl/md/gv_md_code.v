// Block coding of the mode decision candidates through the transform and rate units
`include "gv_defs.vh"

module gv_md_code (
    input  wire          clk,
    input  wire          rst_n,

    // SCHEDULE
    input  wire [2:0]    phase,          // PH_INTER, PH_CHROMA or PH_I16 of gv_md
    input  wire          luma_want,      // a luma block is due
    input  wire          chroma_want,    // a chroma block is due
    input  wire          second_pass,    // DC-coded blocks with their dequantized DC
    input  wire [3:0]    blk,            // luma block, or chroma block in bits 2..0
    input  wire [1:0]    lwork,          // luma region of the candidate
    input  wire [1:0]    cbank,          // chroma region of the candidate
    input  wire          clear_luma,
    input  wire          clear_chroma,
    input  wire          load_chroma,    // intra candidates take the kept chroma
    input  wire          keep_chroma,    // the chroma candidate becomes the kept one
    input  wire          skip_bank,      // luma and chroma region of the P_Skip rows
    input  wire          skip_luma_valid,
    input  wire [3:0]    skip_luma_row,
    input  wire [127:0]  skip_luma_data,
    input  wire          skip_chroma_valid,
    input  wire [2:0]    skip_chroma_row,
    input  wire [127:0]  skip_chroma_data,   // Cb and Cr bytes interleaved
    input  wire          dc_clear_luma,
    input  wire          dc_clear_chroma,
    input  wire          drop,           // results of an abandoned macroblock
    output wire          main_issue,
    output wire          idle,
    output wire          empty,          // nothing outstanding, 4x4 trials included
    output wire          dcy_ready,
    output wire          dcc_ready,

    // MACROBLOCK
    input  wire [5:0]    qp,
    input  wire [4:0]    chroma_qp_offset,
    input  wire [2047:0] src_y,
    input  wire [1023:0] src_c,
    input  wire [2047:0] pred_y,
    input  wire [1023:0] pred_c,
    input  wire          avail_a,
    input  wire          avail_b,
    input  wire [19:0]   left_tc,
    input  wire [19:0]   top_tc,
    input  wire [19:0]   left_ctc,
    input  wire [19:0]   top_ctc,

    // INTRA 4X4 TRIALS
    input  wire          i4_valid,
    input  wire [5:0]    i4_tag,
    input  wire [127:0]  i4_src,
    input  wire [127:0]  i4_pred,
    input  wire [5:0]    i4_nc,
    output wire          i4_lvl_valid,
    output wire [1:0]    i4_lvl_slot,
    output wire [255:0]  i4_lvl_levels,
    output wire [4:0]    i4_lvl_tc,
    output wire          i4_res_valid,
    output wire [5:0]    i4_res_tag,
    output wire [127:0]  i4_res_pixels,
    output wire [19:0]   i4_res_ssd,
    output wire          i4_res_range_err,
    output wire [9:0]    i4_res_bits,
    output wire          i4_res_uncodable,

    // CANDIDATE
    output wire [134:0]  cand_tc_flat,
    output wire [161:0]  cand_nc_flat,
    output wire [269:0]  blk_bits_flat,
    output reg  [3:0]    l8_nz,
    output reg           cdc_nz,
    output reg           cac_nz,
    output reg  [9:0]    cdc_bits,
    output reg  [10:0]   cac_bits,
    output reg  [24:0]   luma_ssd,
    output reg  [23:0]   chroma_ssd,
    output reg           cand_bad,
    output reg           chroma_bad,

    // KEPT CHROMA
    output reg  [1:0]    cbest_cbp,
    output wire [49:0]   cbest_tc_flat,
    output wire [59:0]   cbest_nc_flat,

    // RECONSTRUCTION AND LEVELS
    input  wire          rec_y_sel,
    input  wire [1:0]    rec_c_sel,
    output wire [2047:0] rec_y_out,
    output wire [1023:0] rec_c_out,
    input  wire          lvl_rd_en,
    input  wire [6:0]    lvl_rd_addr,
    output wire [255:0]  lvl_rd_data
);

    localparam [2:0] PH_INTER  = 3'd1;
    localparam [2:0] PH_I16    = 3'd3;

    integer i;
    integer k;
    integer r;
    integer p;

    // BLOCK GEOMETRY
    /* verilator lint_off UNUSEDSIGNAL */
    // Each coordinate takes alternate bits of the block index
    function [1:0] blk_x;
        input [3:0] b;
        begin
            blk_x = {b[2], b[0]};
        end
    endfunction

    function [1:0] blk_y;
        input [3:0] b;
        begin
            blk_y = {b[3], b[1]};
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    function [3:0] blk_of;
        input [1:0] x;
        input [1:0] y;
        begin
            blk_of = {y[1], x[1], y[0], x[0]};
        end
    endfunction

    // 4x4 block of a 16-wide luma array
    function [127:0] luma_blk;
        input [2047:0] plane;
        input [1:0]    bx;
        input [1:0]    by;
        integer row;
        begin
            for (row = 0; row < 4; row = row + 1) begin
                luma_blk[32*row +: 32] = plane[8*(16*(4*by + row) + 4*bx) +: 32];
            end
        end
    endfunction

    // 4x4 block of an 8-wide chroma plane pair, Cb at 0..511 and Cr at 512..1023
    function [127:0] chroma_blk;
        input [1023:0] plane;
        input          cr;
        input          bx;
        input          by;
        integer row;
        begin
            for (row = 0; row < 4; row = row + 1) begin
                chroma_blk[32*row +: 32] = plane[512*cr + 8*(8*(4*by + row) + 4*bx) +: 32];
            end
        end
    endfunction

    // CANDIDATE STATE
    reg [4:0]    cand_tc [0:26];
    reg [5:0]    cand_nc [0:26];
    reg [9:0]    blk_bits [0:26];    // residual bits by GV_BLK index
    reg [4:0]    cbest_tc [0:9];
    reg [5:0]    cbest_nc [0:9];
    reg [9:0]    cbest_bits [0:9];
    reg [255:0]  dcy_deq;            // dcY by block position
    reg [127:0]  dcc_deq;            // dcC, Cb then Cr
    reg [2047:0] rec_y [0:1];
    reg [1023:0] rec_c [0:3];
    reg [23:0]   cbest_ssd;
    reg          cbest_bad;

    // BLOCK CODER
    // Tag of a block: bit 7 marks a 4x4 trial, bit 6 asks for the reconstruction, bit 5 for the
    // levels and rate, and bits 4..0 give the block index (GV_BLK numbering)
    localparam TAG_I4  = 7;
    localparam TAG_REC = 6;
    localparam TAG_LVL = 5;

    wire         cand_intra = (phase != PH_INTER);
    wire         pass_b  = second_pass;
    wire         l_want  = luma_want;
    wire         c_want  = chroma_want;
    wire [3:0]   lblk    = blk;
    wire         cblk_cr = blk[2];
    wire         cblk_x  = blk[0];
    wire         cblk_y  = blk[1];

    assign main_issue = (l_want || c_want) && !i4_valid;

    wire          tq_lvl_valid;
    wire [7:0]    tq_lvl_tag;
    wire [255:0]  tq_lvl_levels;
    wire [4:0]    tq_lvl_tc;
    wire          tq_rec_valid;
    wire [7:0]    tq_rec_tag;
    wire [127:0]  tq_rec_pixels;
    wire [19:0]   tq_rec_ssd;
    wire          tq_rec_range_err;
    wire [1:0]    rt_out_valid;
    wire [15:0]   rt_out_tag;
    wire [19:0]   rt_out_bits;
    wire [1:0]    rt_out_uncodable;

    reg          tq_in_valid;
    reg  [7:0]   tq_in_tag;
    reg  [1:0]   tq_in_kind;
    reg          tq_in_intra;
    reg  [127:0] tq_src_blk;
    reg  [127:0] tq_pred_blk;
    reg  [143:0] tq_residual;
    reg  [15:0]  tq_in_dc;

    always @* begin
        tq_in_valid = i4_valid || main_issue;
        tq_in_intra = cand_intra;
        tq_in_dc    = 16'd0;
        if (i4_valid) begin
            tq_in_tag   = {2'b10, i4_tag};
            tq_in_kind  = 2'd0;
            tq_in_intra = 1'b1;
            tq_src_blk  = i4_src;
            tq_pred_blk = i4_pred;
        end else if (c_want) begin
            tq_in_tag   = {1'b0, pass_b, !pass_b, 5'd19 + {2'd0, blk[2:0]}};
            tq_in_kind  = 2'd2;
            tq_src_blk  = chroma_blk(src_c, cblk_cr, cblk_x, cblk_y);
            tq_pred_blk = chroma_blk(pred_c, cblk_cr, cblk_x, cblk_y);
            tq_in_dc    = dcc_deq[16*blk[2:0] +: 16];
        end else if (phase == PH_I16) begin
            tq_in_tag   = {1'b0, pass_b, !pass_b, 1'b0, lblk};
            tq_in_kind  = 2'd1;
            tq_src_blk  = luma_blk(src_y, blk_x(lblk), blk_y(lblk));
            tq_pred_blk = luma_blk(pred_y, blk_x(lblk), blk_y(lblk));
            tq_in_dc    = dcy_deq[16*{blk_y(lblk), blk_x(lblk)} +: 16];
        end else begin
            tq_in_tag   = {3'b011, 1'b0, lblk};
            tq_in_kind  = 2'd0;
            tq_src_blk  = luma_blk(src_y, blk_x(lblk), blk_y(lblk));
            tq_pred_blk = luma_blk(pred_y, blk_x(lblk), blk_y(lblk));
        end
        for (i = 0; i < 16; i = i + 1) begin
            tq_residual[9*i +: 9] = {1'b0, tq_src_blk[8*i +: 8]} - {1'b0, tq_pred_blk[8*i +: 8]};
        end
    end

    wire          dc_go;
    wire [1:0]    dc_go_tag;              // 0 luma, 1 Cb, 2 Cr
    wire [255:0]  dc_go_coef;
    wire signed [15:0] tq_lvl_dc;
    wire          tq_dcq_valid;
    wire [7:0]    tq_dcq_tag;
    wire [255:0]  tq_dcq_levels;
    wire [4:0]    tq_dcq_tc;
    wire [255:0]  tq_dcq_deq;
    wire          tq_dcq_range_err;

    gv_tq #(
        .TAG_W (8)
    ) u_tq (
        .clk              (clk),
        .rst_n            (rst_n),
        .chroma_qp_offset (chroma_qp_offset),
        .in_valid         (tq_in_valid),
        .in_tag           (tq_in_tag),
        .in_kind          (tq_in_kind),
        .in_intra         (tq_in_intra),
        .in_qp            (qp),
        .in_residual      (tq_residual),
        .in_pred          (tq_pred_blk),
        .in_dc            (tq_in_dc),
        .lvl_valid        (tq_lvl_valid),
        .lvl_tag          (tq_lvl_tag),
        .lvl_levels       (tq_lvl_levels),
        .lvl_total_coeff  (tq_lvl_tc),
        .lvl_dc_coef      (tq_lvl_dc),
        .rec_valid        (tq_rec_valid),
        .rec_tag          (tq_rec_tag),
        .rec_pixels       (tq_rec_pixels),
        .rec_ssd          (tq_rec_ssd),
        .rec_range_err    (tq_rec_range_err),
        .dc_valid         (dc_go),
        .dc_tag           ({6'd0, dc_go_tag}),
        .dc_chroma        (dc_go_tag != 2'd0),
        .dc_intra         (cand_intra),
        .dc_qp            (qp),
        .dc_coef          (dc_go_coef),
        .dcq_valid        (tq_dcq_valid),
        .dcq_tag          (tq_dcq_tag),
        .dcq_levels       (tq_dcq_levels),
        .dcq_total_coeff  (tq_dcq_tc),
        .dcq_deq          (tq_dcq_deq),
        .dcq_range_err    (tq_dcq_range_err)
    );

    // RESULTS TAKEN
    // Results that return while an abandoned macroblock drains are counted but never written
    wire        lvl_take = tq_lvl_valid && !drop;
    wire        rec_take = tq_rec_valid && !drop;
    wire        dcq_take = tq_dcq_valid && !drop;

    // INTRA 4X4 RESULTS
    // A trial's rate leaves lane 0 in the same cycle as its reconstruction, twelve cycles after it entered
    assign i4_lvl_valid     = lvl_take && tq_lvl_tag[TAG_I4];
    assign i4_lvl_slot      = tq_lvl_tag[5:4];
    assign i4_lvl_levels    = tq_lvl_levels;
    assign i4_lvl_tc        = tq_lvl_tc;
    assign i4_res_valid     = rec_take && tq_rec_tag[TAG_I4];
    assign i4_res_tag       = tq_rec_tag[5:0];
    assign i4_res_pixels    = tq_rec_pixels;
    assign i4_res_ssd       = tq_rec_ssd;
    assign i4_res_range_err = tq_rec_range_err;
    assign i4_res_bits      = rt_out_bits[9:0];
    assign i4_res_uncodable = rt_out_uncodable[0];

    // LEVELS OF THE MAIN CANDIDATES
    wire        lv_main = lvl_take && !tq_lvl_tag[TAG_I4] && tq_lvl_tag[TAG_LVL];
    wire [4:0]  lv_blk = tq_lvl_tag[4:0];
    wire        lv_chroma = (lv_blk >= 5'd19);
    wire [2:0]  lv_cidx = lv_blk[2:0] - 3'd3;     // chroma blocks start at index 19
    wire [1:0]  lv_bx = blk_x(lv_blk[3:0]);
    wire [1:0]  lv_by = blk_y(lv_blk[3:0]);
    wire        lv_cr = lv_cidx[2];
    wire        lv_cx = lv_cidx[0];
    wire        lv_cy = lv_cidx[1];
    reg         lv_left_ok;
    reg         lv_top_ok;
    reg  [4:0]  lv_left_tc;
    reg  [4:0]  lv_top_tc;
    wire [5:0]  lv_nc;
    wire [5:0]  dc_nc;

    always @* begin
        if (lv_chroma) begin
            lv_left_ok = lv_cx || avail_a;
            lv_top_ok  = lv_cy || avail_b;
            lv_left_tc = lv_cx ? cand_tc[19 + 4*lv_cr + 2*lv_cy] : left_ctc[5*(2*lv_cr + lv_cy) +: 5];
            lv_top_tc  = lv_cy ? cand_tc[19 + 4*lv_cr + lv_cx] : top_ctc[5*(2*lv_cr + lv_cx) +: 5];
        end else begin
            lv_left_ok = (lv_bx != 2'd0) || avail_a;
            lv_top_ok  = (lv_by != 2'd0) || avail_b;
            lv_left_tc = (lv_bx != 2'd0) ? cand_tc[{1'b0, blk_of(lv_bx - 2'd1, lv_by)}] : left_tc[5*lv_by +: 5];
            lv_top_tc  = (lv_by != 2'd0) ? cand_tc[{1'b0, blk_of(lv_bx, lv_by - 2'd1)}] : top_tc[5*lv_bx +: 5];
        end
    end

    gv_rate_nc u_lv_nc (
        .avail_left (lv_left_ok),
        .avail_top  (lv_top_ok),
        .total_left (lv_left_tc),
        .total_top  (lv_top_tc),
        .chroma_dc  (1'b0),
        .nc         (lv_nc)
    );

    gv_rate_nc u_dc_nc (
        .avail_left (avail_a),
        .avail_top  (avail_b),
        .total_left (left_tc[4:0]),
        .total_top  (top_tc[4:0]),
        .chroma_dc  (1'b0),
        .nc         (dc_nc)
    );

    // DC PATHS
    reg  [255:0] dcin_y;
    reg  [127:0] dcin_c;
    reg          go_y_reg;
    reg          go_cb_reg;
    reg          go_cr_reg;
    reg          dcy_ready_reg;
    reg  [1:0]   dcc_count_reg;

    assign dc_go      = (go_y_reg || go_cb_reg || go_cr_reg) && !drop;
    assign dc_go_tag  = go_y_reg ? 2'd0 : go_cb_reg ? 2'd1 : 2'd2;
    assign dc_go_coef = go_y_reg ? dcin_y : go_cb_reg ? {192'd0, dcin_c[63:0]} : {192'd0, dcin_c[127:64]};

    wire        dq_luma = tq_dcq_valid && (tq_dcq_tag == 8'd0);
    wire        dq_luma_take = dcq_take && dq_luma;
    wire        dq_cr   = (tq_dcq_tag == 8'd2);

    // RATE LANES
    // Lane 0 takes every block as its levels leave the transform, lane 1 the DC blocks. The blocks of an
    // abandoned macroblock still pass through lane 0 and their rates are discarded. The counts of their
    // neighbours in the macroblock need not have been written (the drop stops the writes, and the
    // accumulators are not reset), so these blocks take an nC of 0. Lane 1 reads only the neighbours'
    // context, which holds committed counts wherever it is available.
    wire [1:0]   rt_in_valid = {tq_dcq_valid, tq_lvl_valid && (tq_lvl_tag[TAG_I4] || tq_lvl_tag[TAG_LVL])};
    wire [15:0]  rt_in_tag   = {3'd0, dq_luma ? 5'd16 : dq_cr ? 5'd18 : 5'd17, tq_lvl_tag};
    wire [1:0]   rt_kind0    = (!tq_lvl_tag[TAG_I4] && (lv_chroma || phase == PH_I16)) ? 2'd1 : 2'd0;
    wire [3:0]   rt_in_kind  = {dq_luma ? 2'd0 : 2'd2, rt_kind0};
    wire [5:0]   rt_nc0      = drop ? 6'd0 : tq_lvl_tag[TAG_I4] ? i4_nc : lv_nc;
    wire [11:0]  rt_in_nc    = {dq_luma ? dc_nc : 6'h3F, rt_nc0};

    /* verilator lint_off PINCONNECTEMPTY */
    // The total_coeff outputs repeat the transform's own count
    gv_rate #(
        .LANES (2),
        .TAG_W (8)
    ) u_rate (
        .clk             (clk),
        .rst_n           (rst_n),
        .in_valid        (rt_in_valid),
        .in_tag          (rt_in_tag),
        .in_kind         (rt_in_kind),
        .in_nc           (rt_in_nc),
        .in_levels       ({tq_dcq_levels, tq_lvl_levels}),
        .out_valid       (rt_out_valid),
        .out_tag         (rt_out_tag),
        .out_bits        (rt_out_bits),
        .out_total_coeff (),
        .out_uncodable   (rt_out_uncodable)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    wire [1:0]  rt_take = rt_out_valid & {2{!drop}};
    wire        rt_main = rt_take[0] && !rt_out_tag[TAG_I4];
    wire [4:0]  rt_blk  = rt_out_tag[4:0];
    wire        rt_dc_luma = rt_take[1] && (rt_out_tag[12:8] == 5'd16);
    wire        rec_main = rec_take && !tq_rec_tag[TAG_I4] && tq_rec_tag[TAG_REC];
    wire [4:0]  rec_blk = tq_rec_tag[4:0];
    wire        rec_chroma = (rec_blk >= 5'd19);
    wire [2:0]  rec_cidx = rec_blk[2:0] - 3'd3;

    // Results outstanding for the main candidate
    reg  [6:0]  inflight_reg;
    wire [6:0]  inflight_add = (main_issue ? {6'd0, tq_in_tag[TAG_REC]} + {6'd0, tq_in_tag[TAG_LVL]} : 7'd0) +
                               (dc_go ? 7'd2 : 7'd0);
    wire        rec_back = tq_rec_valid && !tq_rec_tag[TAG_I4] && tq_rec_tag[TAG_REC];
    wire        rt_back  = rt_out_valid[0] && !rt_out_tag[TAG_I4];
    wire [6:0]  inflight_sub = {6'd0, rec_back} + {6'd0, rt_back} + {6'd0, rt_out_valid[1]} + {6'd0, tq_dcq_valid};

    // 4x4 trials outstanding, each ending with its reconstruction
    reg  [3:0]  trials_reg;
    wire        trial_back = tq_rec_valid && tq_rec_tag[TAG_I4];

    always @(posedge clk) begin
        if (!rst_n) begin
            inflight_reg <= 7'd0;
            trials_reg   <= 4'd0;
        end else begin
            inflight_reg <= inflight_reg + inflight_add - inflight_sub;
            trials_reg   <= trials_reg + {3'd0, i4_valid} - {3'd0, trial_back};
        end
    end

    assign idle  = (inflight_reg == 7'd0);
    assign empty = idle && (trials_reg == 4'd0) && !go_y_reg && !go_cb_reg && !go_cr_reg;

    // WORK LEVEL RAM
    reg          wl_wr_en;
    reg  [6:0]   wl_wr_addr;
    reg  [255:0] wl_wr_data;

    always @* begin
        wl_wr_en = 1'b0;
        wl_wr_addr = {lv_chroma ? cbank : lwork, lv_blk};
        // AC blocks are stored with scan positions 1..15 in elements 0..14
        wl_wr_data = (rt_kind0 == 2'd1) ? {16'd0, tq_lvl_levels[255:16]} : tq_lvl_levels;
        if (dcq_take) begin
            wl_wr_en = 1'b1;
            wl_wr_addr = dq_luma ? {lwork, 5'd16} : {cbank, dq_cr ? 5'd18 : 5'd17};
            wl_wr_data = tq_dcq_levels;
        end else if (lv_main) begin
            wl_wr_en = 1'b1;
        end
    end

    gv_ram_1r1w #(
        .WIDTH (256),
        .DEPTH (128)
    ) u_work_lvl (
        .clk     (clk),
        .wr_en   (wl_wr_en),
        .wr_addr (wl_wr_addr),
        .wr_data (wl_wr_data),
        .rd_en   (lvl_rd_en),
        .rd_addr (lvl_rd_addr),
        .rd_data (lvl_rd_data)
    );

    // CANDIDATE ACCUMULATORS
    always @(posedge clk) begin
        // Candidate accumulators start clean
        if (clear_luma) begin
            l8_nz        <= 4'd0;
            luma_ssd     <= 25'd0;
            cand_bad     <= 1'b0;
            cand_tc[16]  <= 5'd0;
            cand_nc[16]  <= 6'd0;
        end
        if (clear_chroma) begin
            cdc_bits   <= 10'd0;
            cac_bits   <= 11'd0;
            cdc_nz     <= 1'b0;
            cac_nz     <= 1'b0;
            chroma_ssd <= 24'd0;
            chroma_bad <= 1'b0;
        end

        // Intra candidates take the chosen chroma
        if (load_chroma) begin
            cdc_nz     <= (cbest_cbp != 2'd0);
            cac_nz     <= (cbest_cbp == 2'd2);
            chroma_ssd <= cbest_ssd;
            chroma_bad <= cbest_bad;
            for (k = 0; k < 10; k = k + 1) begin
                cand_tc[17 + k]  <= cbest_tc[k];
                cand_nc[17 + k]  <= cbest_nc[k];
                blk_bits[17 + k] <= cbest_bits[k];
            end
        end

        // Levels of a block
        if (lv_main) begin
            cand_tc[lv_blk] <= tq_lvl_tc;
            cand_nc[lv_blk] <= lv_nc;
            if (tq_lvl_tc != 5'd0) begin
                if (lv_chroma) begin
                    cac_nz <= 1'b1;
                end else begin
                    l8_nz[lv_blk[3:2]] <= 1'b1;
                end
            end
            if (lv_chroma) begin
                dcin_c[16*lv_cidx +: 16] <= tq_lvl_dc;
            end else begin
                dcin_y[16*{lv_by, lv_bx} +: 16] <= tq_lvl_dc;
            end
        end

        // DC results
        if (dq_luma_take) begin
            dcy_deq     <= tq_dcq_deq;
            cand_tc[16] <= tq_dcq_tc;
            cand_nc[16] <= dc_nc;
        end
        if (dcq_take && !dq_luma) begin
            dcc_deq[64*dq_cr +: 64]    <= tq_dcq_deq[63:0];
            cand_tc[dq_cr ? 18 : 17]   <= tq_dcq_tc;
            cand_nc[dq_cr ? 18 : 17]   <= 6'h3F;
            if (tq_dcq_tc != 5'd0) begin
                cdc_nz <= 1'b1;
            end
        end

        // Block rates
        if (rt_main) begin
            blk_bits[rt_blk] <= rt_out_bits[9:0];
        end
        if (rt_take[1]) begin
            blk_bits[rt_out_tag[12:8]] <= rt_out_bits[19:10];
        end
        if (rt_main && rt_blk >= 5'd19) begin
            cac_bits <= cac_bits + {1'b0, rt_out_bits[9:0]};
        end
        if (rt_take[1] && !rt_dc_luma) begin
            cdc_bits <= cdc_bits + rt_out_bits[19:10];
        end

        // Reconstructed blocks
        // Each block position has its own write, which keeps wide shifters out of the sample arrays
        if (rec_main && !rec_chroma) begin
            luma_ssd <= luma_ssd + {5'd0, tq_rec_ssd};
        end
        for (p = 0; p < 16; p = p + 1) begin
            if (rec_main && !rec_chroma && rec_blk[3:0] == blk_of(p[1:0], p[3:2])) begin
                for (r = 0; r < 4; r = r + 1) begin
                    rec_y[lwork[0]][8*(16*(4*p[3:2] + r) + 4*p[1:0]) +: 32] <= tq_rec_pixels[32*r +: 32];
                end
            end
        end
        if (rec_main && rec_chroma) begin
            chroma_ssd <= chroma_ssd + {4'd0, tq_rec_ssd};
        end
        for (p = 0; p < 8; p = p + 1) begin
            if (rec_main && rec_chroma && rec_cidx == p[2:0]) begin
                for (r = 0; r < 4; r = r + 1) begin
                    rec_c[cbank][512*p[2] + 8*(8*(4*p[1] + r) + 4*p[0]) +: 32] <= tq_rec_pixels[32*r +: 32];
                end
            end
        end

        // The skip reconstruction is its prediction, written into its own region while other candidates are coded
        for (p = 0; p < 16; p = p + 1) begin
            if (skip_luma_valid && skip_luma_row == p[3:0]) begin
                rec_y[skip_bank][128*p +: 128] <= skip_luma_data;
            end
        end
        for (p = 0; p < 8; p = p + 1) begin
            if (skip_chroma_valid && skip_chroma_row == p[2:0]) begin
                for (k = 0; k < 8; k = k + 1) begin
                    rec_c[{1'b0, skip_bank}][8*(8*p + k) +: 8]       <= skip_chroma_data[16*k +: 8];
                    rec_c[{1'b0, skip_bank}][512 + 8*(8*p + k) +: 8] <= skip_chroma_data[16*k + 8 +: 8];
                end
            end
        end

        // Kept chroma
        if (keep_chroma) begin
            cbest_cbp <= cac_nz ? 2'd2 : cdc_nz ? 2'd1 : 2'd0;
            cbest_ssd <= chroma_ssd;
            cbest_bad <= chroma_bad;
            for (k = 0; k < 10; k = k + 1) begin
                cbest_tc[k]   <= cand_tc[17 + k];
                cbest_nc[k]   <= cand_nc[17 + k];
                cbest_bits[k] <= blk_bits[17 + k];
            end
        end

        // Invalid residuals
        if ((rt_main && rt_blk < 5'd16 && rt_out_uncodable[0]) || (rt_dc_luma && rt_out_uncodable[1]) ||
            (rec_main && !rec_chroma && tq_rec_range_err) || (dq_luma_take && tq_dcq_range_err)) begin
            cand_bad <= 1'b1;
        end
        if ((rt_main && rt_blk >= 5'd19 && rt_out_uncodable[0]) || (rt_take[1] && !rt_dc_luma && rt_out_uncodable[1]) ||
            (rec_main && rec_chroma && tq_rec_range_err) || (dcq_take && !dq_luma && tq_dcq_range_err)) begin
            chroma_bad <= 1'b1;
        end
    end

    // DC PATH CONTROL
    always @(posedge clk) begin
        if (!rst_n) begin
            go_y_reg      <= 1'b0;
            go_cb_reg     <= 1'b0;
            go_cr_reg     <= 1'b0;
            dcy_ready_reg <= 1'b0;
            dcc_count_reg <= 2'd0;
        end else begin
            if (go_y_reg) begin
                go_y_reg <= 1'b0;
            end else if (go_cb_reg) begin
                go_cb_reg <= 1'b0;
            end else if (go_cr_reg) begin
                go_cr_reg <= 1'b0;
            end
            if (lv_main && phase == PH_I16 && lv_blk == 5'd15) begin
                go_y_reg <= 1'b1;
            end
            if (lv_main && lv_blk == 5'd22) begin
                go_cb_reg <= 1'b1;
            end
            if (lv_main && lv_blk == 5'd26) begin
                go_cr_reg <= 1'b1;
            end

            if (dc_clear_luma) begin
                dcy_ready_reg <= 1'b0;
            end else if (dq_luma_take) begin
                dcy_ready_reg <= 1'b1;
            end
            if (dc_clear_chroma) begin
                dcc_count_reg <= 2'd0;
            end else if (dcq_take && !dq_luma) begin
                dcc_count_reg <= dcc_count_reg + 2'd1;
            end
        end
    end

    // FLAT VIEWS
    genvar gb;
    generate
        for (gb = 0; gb < 27; gb = gb + 1) begin : g_cand
            assign cand_tc_flat[5*gb +: 5]    = cand_tc[gb];
            assign cand_nc_flat[6*gb +: 6]    = cand_nc[gb];
            assign blk_bits_flat[10*gb +: 10] = blk_bits[gb];
        end
        for (gb = 0; gb < 10; gb = gb + 1) begin : g_cbest
            assign cbest_tc_flat[5*gb +: 5] = cbest_tc[gb];
            assign cbest_nc_flat[6*gb +: 6] = cbest_nc[gb];
        end
    endgenerate

    assign dcy_ready = dcy_ready_reg;
    assign dcc_ready = (dcc_count_reg == 2'd2);
    assign rec_y_out = rec_y[rec_y_sel];
    assign rec_c_out = rec_c[rec_c_sel];

endmodule
