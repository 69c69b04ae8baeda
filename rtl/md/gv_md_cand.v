// Candidate data path of mode decision: context, predictions, intra search, block coding and rates
`include "gv_defs.vh"

module gv_md_cand #(
    parameter INTER_ENABLE = 1
) (
    input  wire                   clk,
    input  wire                   rst_n,

    // SEQUENCE
    input  wire [4:0]             state,
    input  wire [2:0]             phase,
    input  wire [5:0]             cnt,
    input  wire                   pass,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`GV_TOK_W-1:0]   tok,
    input  wire [`GV_D_W-1:0]     desc,              // most descriptor fields belong to other units
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   pframe,
    input  wire [5:0]             qp,
    input  wire [16:0]            lambda_mode,
    input  wire [8:0]             lambda_motion,
    input  wire [5:0]             qp_pred,
    input  wire [13:0]            skip_run,
    input  wire [13:0]            slice_first,
    input  wire [1:0]             cand_mode,
    input  wire [1:0]             cand_idx,
    input  wire [351:0]           cand_mvd,
    input  wire [4:0]             cand_nmvd,
    input  wire [319:0]           cur_mv,
    input  wire [7:0]             cur_sub,
    input  wire                   skip_go,
    input  wire                   i4_start,

    // SOURCE, FME PREDICTION AND WINDOW
    input  wire [127:0]           src_rd_data,
    input  wire                   pred_take,
    input  wire [4:0]             pred_take_row,
    input  wire [127:0]           pred_rd_data,
    output wire                   win_rd_valid,
    input  wire                   win_rd_ready,
    output wire                   win_rd_chroma,
    output wire [6:0]             win_rd_dy,
    output wire [7:0]             win_rd_dx,
    input  wire                   win_rd_rvalid,
    input  wire [255:0]           win_rd_data,

    // REGIONS AND CHOICES
    input  wire [1:0]             lwork,
    input  wire [1:0]             lbest,
    input  wire [1:0]             cwork,
    input  wire [1:0]             cbest,
    input  wire                   skip_bank,
    input  wire                   chroma_keep,
    input  wire                   best_intra,
    input  wire [1:0]             cbest_mode,

    // CONTEXT OF THE FINAL CHOICE
    input  wire                   fin_intra,
    input  wire [255:0]           lb_pix_wr,
    input  wire [136:0]           lb_info_wr,
    input  wire [127:0]           fin_left_y,
    input  wire [63:0]            fin_left_cb,
    input  wire [63:0]            fin_left_cr,
    input  wire [79:0]            fin_mv_right,
    input  wire [19:0]            fin_tc_right,
    input  wire [19:0]            fin_ctc_right,
    input  wire [15:0]            fin_modes_right,

    // MACROBLOCK AND MOTION VECTORS
    output wire [2047:0]          src_y,
    output wire [1023:0]          src_c,
    output wire [19:0]            skip_vector,
    output wire                   part_valid,
    output wire [4:0]             part_total,
    output wire signed [10:0]     mvd_x,
    output wire signed [10:0]     mvd_y,

    // STATUS
    output wire                   smc_idle,
    output wire                   smc_done,
    output wire [24:0]            skip_ssd_l,
    output wire [23:0]            skip_ssd_c,
    output wire                   i16_idle,
    output wire                   isrch_ready,
    output wire                   isrch_empty,
    output wire [3:0]             i16_pick,
    output wire [3:0]             c_pick,
    output wire                   i4_done_mb,
    output wire                   main_issue,
    output wire                   code_idle,
    output wire                   code_empty,
    output wire                   dcy_ready,
    output wire                   dcc_ready,

    // CANDIDATE BITS AND COST
    output wire [5:0]             ev_cbp,
    output wire [4:0]             ev_mbtype,
    output wire                   ev_dqp,
    output wire signed [6:0]      dqp_value,
    output wire [12:0]            ev_bits,
    output wire [39:0]            ev_j,
    output wire                   ev_valid,
    output wire                   ev_done,
    output wire [63:0]            i4_codes,
    output wire [63:0]            i4_modes,
    output wire [79:0]            i4_tc_flat,
    output wire [95:0]            i4_nc_flat,
    output wire [134:0]           cand_tc_flat,
    output wire [161:0]           cand_nc_flat,
    output wire                   cdc_nz,
    output wire                   cac_nz,
    output wire [9:0]             cdc_bits,
    output wire [10:0]            cac_bits,
    output wire [23:0]            chroma_ssd,
    output wire [1:0]             cbest_cbp,
    output wire [49:0]            cbest_tc_flat,
    output wire [59:0]            cbest_nc_flat,

    // RECONSTRUCTIONS AND LEVELS
    output wire [2047:0]          i4_rec,
    output wire [255:0]           i4_lvl_rd_data,
    output wire [2047:0]          rec_y_best,
    output wire [1023:0]          rec_c_best,
    output wire [255:0]           wl_rd_data
);

    `include "gv_md_states.vh"

    wire [6:0]  mb_x = tok[`GV_TOK_MBX_LSB +: 7];
    wire [6:0]  mb_y = tok[`GV_TOK_MBY_LSB +: 7];
    wire [13:0] mbn  = tok[`GV_TOK_MBN_LSB +: 14];
    wire [6:0]  wmb  = desc[`GV_D_WMB_LSB +: 7];

    // MACROBLOCK DATA
    wire [2047:0] pred_y;
    wire [1023:0] pred_c;

    // SOURCE AND NEIGHBOUR CONTEXT
    wire          avail_a;
    wire          avail_b;
    wire          avail_c;
    wire          avail_d;
    wire [127:0]  top_y;
    wire [63:0]   top_cb;
    wire [63:0]   top_cr;
    wire [31:0]   ar_y;
    wire [7:0]    al_y;
    wire [7:0]    al_cb;
    wire [7:0]    al_cr;
    wire [127:0]  left_y;
    wire [63:0]   left_cb;
    wire [63:0]   left_cr;
    wire [79:0]   top_mv;
    wire          top_inter;
    wire [19:0]   ar_mv;
    wire          ar_inter;
    wire [19:0]   al_mv;
    wire          al_inter;
    wire [79:0]   left_mv;
    wire          left_inter;
    wire [19:0]   top_tc;
    wire [19:0]   top_ctc;
    wire [19:0]   left_tc;
    wire [19:0]   left_ctc;
    wire [15:0]   top_modes;
    wire [15:0]   left_modes;

    gv_md_ctx u_ctx (
        .clk             (clk),
        .rst_n           (rst_n),
        .load            (state == S_LOAD),
        .cnt             (cnt),
        .mb_x            (mb_x),
        .mb_y            (mb_y),
        .mbn             (mbn),
        .wmb             (wmb),
        .slice_first     (slice_first),
        .src_rd_data     (src_rd_data),
        .commit          (state == S_DONE),
        .fin_intra       (fin_intra),
        .lb_pix_wr       (lb_pix_wr),
        .lb_info_wr      (lb_info_wr),
        .fin_left_y      (fin_left_y),
        .fin_left_cb     (fin_left_cb),
        .fin_left_cr     (fin_left_cr),
        .fin_mv_right    (fin_mv_right),
        .fin_tc_right    (fin_tc_right),
        .fin_ctc_right   (fin_ctc_right),
        .fin_modes_right (fin_modes_right),
        .src_y           (src_y),
        .src_c           (src_c),
        .avail_a         (avail_a),
        .avail_b         (avail_b),
        .avail_c         (avail_c),
        .avail_d         (avail_d),
        .top_y           (top_y),
        .top_cb          (top_cb),
        .top_cr          (top_cr),
        .ar_y            (ar_y),
        .al_y            (al_y),
        .al_cb           (al_cb),
        .al_cr           (al_cr),
        .left_y          (left_y),
        .left_cb         (left_cb),
        .left_cr         (left_cr),
        .top_mv          (top_mv),
        .top_inter       (top_inter),
        .ar_mv           (ar_mv),
        .ar_inter        (ar_inter),
        .al_mv           (al_mv),
        .al_inter        (al_inter),
        .left_mv         (left_mv),
        .left_inter      (left_inter),
        .top_tc          (top_tc),
        .top_ctc         (top_ctc),
        .left_tc         (left_tc),
        .left_ctc        (left_ctc),
        .top_modes       (top_modes),
        .left_modes      (left_modes)
    );

    // VECTOR DIFFERENCES AND P_SKIP VECTOR

    gv_md_mvd u_mvd (
        .cand_idx    (cand_idx),
        .cand_mv     (cur_mv),
        .cand_sub    (cur_sub),
        .part        (cnt),
        .avail_a     (avail_a),
        .avail_b     (avail_b),
        .avail_c     (avail_c),
        .avail_d     (avail_d),
        .left_mv     (left_mv),
        .left_inter  (left_inter),
        .top_mv      (top_mv),
        .top_inter   (top_inter),
        .ar_mv       (ar_mv),
        .ar_inter    (ar_inter),
        .al_mv       (al_mv),
        .al_inter    (al_inter),
        .part_valid  (part_valid),
        .part_total  (part_total),
        .mvd_x       (mvd_x),
        .mvd_y       (mvd_y),
        .skip_vector (skip_vector)
    );

    // INTRA 4X4 CANDIDATE
    wire          i4_cancel = (state == S_ABORT);
    wire          i4_srch_valid;
    wire [103:0]  i4_nbr;
    wire          i4_left_ok;
    wire          i4_top_ok;
    wire          i4_corner_ok;
    wire          i4_tr_ok;
    wire [127:0]  i4_src;
    wire [3:0]    i4_pred_mode;
    wire          i4_srch_done;
    wire [35:0]   i4_order;
    wire [3:0]    i4_num_avail;
    wire [1151:0] i4_preds;
    wire          i4_tq_valid;
    wire [5:0]    i4_tq_tag;
    wire [127:0]  i4_tq_src;
    wire [127:0]  i4_tq_pred;
    wire [5:0]    i4_nc;
    wire          i4_lvl_valid;
    wire          i4_res_valid;
    wire [159:0]  i4_blk_bits;
    wire [3:0]    i4_l8_nz;
    wire [24:0]   i4_ssd;
    wire          i4_bad;

    wire [1:0]    i4_lvl_slot;
    wire [255:0]  i4_lvl_levels;
    wire [4:0]    i4_lvl_tc;
    wire [5:0]    i4_res_tag;
    wire [127:0]  i4_res_pixels;
    wire [19:0]   i4_res_ssd;
    wire          i4_res_range_err;
    wire [9:0]    i4_res_bits;
    wire          i4_res_uncodable;

    gv_md_i4 u_i4 (
        .clk             (clk),
        .rst_n           (rst_n),
        .start           (i4_start),
        .cancel          (i4_cancel),
        .done            (i4_done_mb),
        .src             (src_y),
        .top_y           (top_y),
        .ar_y            (ar_y),
        .left_y          (left_y),
        .al_y            (al_y),
        .avail_a         (avail_a),
        .avail_b         (avail_b),
        .avail_c         (avail_c),
        .avail_d         (avail_d),
        .left_modes      (left_modes),
        .top_modes       (top_modes),
        .left_tc         (left_tc),
        .top_tc          (top_tc),
        .lambda_mode     (lambda_mode),
        .srch_valid      (i4_srch_valid),
        .srch_nbr        (i4_nbr),
        .srch_left       (i4_left_ok),
        .srch_top        (i4_top_ok),
        .srch_corner     (i4_corner_ok),
        .srch_topright   (i4_tr_ok),
        .srch_src        (i4_src),
        .srch_pred_mode  (i4_pred_mode),
        .srch_done       (i4_srch_done),
        .srch_order      (i4_order),
        .srch_num_avail  (i4_num_avail),
        .srch_pred       (i4_preds),
        .tq_valid        (i4_tq_valid),
        .tq_tag          (i4_tq_tag),
        .tq_src          (i4_tq_src),
        .tq_pred         (i4_tq_pred),
        .blk_nc          (i4_nc),
        .lvl_valid       (i4_lvl_valid),
        .lvl_slot        (i4_lvl_slot),
        .lvl_levels      (i4_lvl_levels),
        .lvl_total_coeff (i4_lvl_tc),
        .res_valid       (i4_res_valid),
        .res_tag         (i4_res_tag),
        .res_pixels      (i4_res_pixels),
        .res_ssd         (i4_res_ssd),
        .res_range_err   (i4_res_range_err),
        .res_bits        (i4_res_bits),
        .res_uncodable   (i4_res_uncodable),
        .blk_bits        (i4_blk_bits),
        .l8_nz           (i4_l8_nz),
        .ssd             (i4_ssd),
        .bad             (i4_bad),
        .i4_codes        (i4_codes),
        .i4_modes        (i4_modes),
        .tc_flat         (i4_tc_flat),
        .nc_flat         (i4_nc_flat),
        .rec             (i4_rec),
        .lvl_rd_en       (state == S_COPY),
        .lvl_rd_blk      (cnt[3:0]),
        .lvl_rd_data     (i4_lvl_rd_data)
    );

    // INTRA SEARCH
    // The 16x16 and chroma search runs beside the other candidates
    wire          ird_en;
    wire [3:0]    ird_row = cnt[3:0] - 4'd2;
    wire [127:0]  ird_data;
    wire [3:0]    ird_row_in = cnt[3:0] - 4'd4;   // row of the read issued two cycles ago

    assign ird_en = ((state == S_CSET) && (cnt >= 6'd2) && (cnt < 6'd10)) ||
                    ((state == S_LSET) && (cnt >= 6'd2) && (cnt < 6'd18));

    gv_md_isrch u_isrch (
        .clk          (clk),
        .rst_n        (rst_n),
        .start        ((state == S_PREP) && i16_idle),
        .drop         (state == S_ABORT),
        .idle         (i16_idle),
        .empty        (isrch_empty),
        .ready        (isrch_ready),
        .i16_pick     (i16_pick),
        .c_pick       (c_pick),
        .src_y        (src_y),
        .src_c        (src_c),
        .avail_a      (avail_a),
        .avail_b      (avail_b),
        .avail_d      (avail_d),
        .top_y        (top_y),
        .left_y       (left_y),
        .al_y         (al_y),
        .top_cb       (top_cb),
        .top_cr       (top_cr),
        .left_cb      (left_cb),
        .left_cr      (left_cr),
        .al_cb        (al_cb),
        .al_cr        (al_cr),
        .rd_en        (ird_en),
        .rd_chroma    (state == S_CSET),
        .rd_mode      (cand_mode),
        .rd_row       (ird_row),
        .rd_data      (ird_data),
        .i4_valid     (i4_srch_valid),
        .i4_nbr       (i4_nbr),
        .i4_left      (i4_left_ok),
        .i4_top       (i4_top_ok),
        .i4_corner    (i4_corner_ok),
        .i4_topright  (i4_tr_ok),
        .i4_src       (i4_src),
        .i4_pred_mode (i4_pred_mode),
        .i4_lambda    (lambda_motion),
        .i4_done      (i4_srch_done),
        .i4_order     (i4_order),
        .i4_num_avail (i4_num_avail),
        .i4_pred      (i4_preds)
    );

    // PREDICTION
    wire          skip_luma_valid;
    wire [3:0]    skip_luma_row;
    wire [127:0]  skip_luma_data;
    wire          skip_chroma_valid;
    wire [2:0]    skip_chroma_row;
    wire [127:0]  skip_chroma_data;

    gv_md_pred #(
        .INTER_ENABLE (INTER_ENABLE)
    ) u_pred (
        .clk               (clk),
        .rst_n             (rst_n),
        .skip_start        (skip_go),
        .skip_abort        (state == S_ABORT),
        .skip_take         (state != S_ABORT),
        .skip_vector       (skip_vector),
        .skip_idle         (smc_idle),
        .skip_done         (smc_done),
        .skip_ssd_l        (skip_ssd_l),
        .skip_ssd_c        (skip_ssd_c),
        .skip_luma_valid   (skip_luma_valid),
        .skip_luma_row     (skip_luma_row),
        .skip_luma_data    (skip_luma_data),
        .skip_chroma_valid (skip_chroma_valid),
        .skip_chroma_row   (skip_chroma_row),
        .skip_chroma_data  (skip_chroma_data),
        .win_rd_valid      (win_rd_valid),
        .win_rd_ready      (win_rd_ready),
        .win_rd_chroma     (win_rd_chroma),
        .win_rd_dy         (win_rd_dy),
        .win_rd_dx         (win_rd_dx),
        .win_rd_rvalid     (win_rd_rvalid),
        .win_rd_data       (win_rd_data),
        .fme_en            (pred_take),
        .fme_row           (pred_take_row),
        .fme_data          (pred_rd_data),
        .intra_luma_en     ((state == S_LSET) && (cnt >= 6'd4) && (cnt < 6'd20)),
        .intra_chroma_en   ((state == S_CSET) && (cnt >= 6'd4) && (cnt < 6'd12)),
        .intra_row         (ird_row_in),
        .intra_data        (ird_data),
        .src_y             (src_y),
        .src_c             (src_c),
        .pred_y            (pred_y),
        .pred_c            (pred_c)
    );

    // CANDIDATE CODING
    wire         l_want = (state == S_LBLK) && (cnt < 6'd16);
    wire         c_want = (state == S_CBLK) && (cnt < 6'd8);
    wire [1:0]   cbank  = (phase == PH_CHROMA) ? cwork : lwork;
    wire [269:0] blk_bits_flat;
    wire [3:0]   l8_nz;
    wire [24:0]  luma_ssd;
    wire         cand_bad;
    wire         chroma_bad;
    wire         wl_rd_en = (state == S_COPY);
    wire [6:0]   wl_rd_addr = {((cnt < 6'd17) || !best_intra) ? lbest : cbest, cnt[4:0]};

    gv_md_code u_code (
        .clk               (clk),
        .rst_n             (rst_n),
        .phase             (phase),
        .luma_want         (l_want),
        .chroma_want       (c_want),
        .second_pass       (pass),
        .blk               (cnt[3:0]),
        .lwork             (lwork),
        .cbank             (cbank),
        .clear_luma        (state == S_MVD || state == S_LSET || state == S_I4WAIT),
        .clear_chroma      (state == S_MVD || state == S_CSET),
        .load_chroma       (state == S_LSET || state == S_I4WAIT),
        .keep_chroma       (chroma_keep),
        .skip_bank         (skip_bank),
        .skip_luma_valid   (skip_luma_valid),
        .skip_luma_row     (skip_luma_row),
        .skip_luma_data    (skip_luma_data),
        .skip_chroma_valid (skip_chroma_valid),
        .skip_chroma_row   (skip_chroma_row),
        .skip_chroma_data  (skip_chroma_data),
        .dc_clear_luma     (state == S_LSET),
        .dc_clear_chroma   (state == S_MVD || state == S_CSET),
        .drop              (state == S_ABORT),
        .main_issue        (main_issue),
        .idle              (code_idle),
        .empty             (code_empty),
        .dcy_ready         (dcy_ready),
        .dcc_ready         (dcc_ready),
        .qp                (qp),
        .chroma_qp_offset  (desc[`GV_D_CQP_OFS_LSB +: 5]),
        .src_y             (src_y),
        .src_c             (src_c),
        .pred_y            (pred_y),
        .pred_c            (pred_c),
        .avail_a           (avail_a),
        .avail_b           (avail_b),
        .left_tc           (left_tc),
        .top_tc            (top_tc),
        .left_ctc          (left_ctc),
        .top_ctc           (top_ctc),
        .i4_valid          (i4_tq_valid),
        .i4_tag            (i4_tq_tag),
        .i4_src            (i4_tq_src),
        .i4_pred           (i4_tq_pred),
        .i4_nc             (i4_nc),
        .i4_lvl_valid      (i4_lvl_valid),
        .i4_lvl_slot       (i4_lvl_slot),
        .i4_lvl_levels     (i4_lvl_levels),
        .i4_lvl_tc         (i4_lvl_tc),
        .i4_res_valid      (i4_res_valid),
        .i4_res_tag        (i4_res_tag),
        .i4_res_pixels     (i4_res_pixels),
        .i4_res_ssd        (i4_res_ssd),
        .i4_res_range_err  (i4_res_range_err),
        .i4_res_bits       (i4_res_bits),
        .i4_res_uncodable  (i4_res_uncodable),
        .cand_tc_flat      (cand_tc_flat),
        .cand_nc_flat      (cand_nc_flat),
        .blk_bits_flat     (blk_bits_flat),
        .l8_nz             (l8_nz),
        .cdc_nz            (cdc_nz),
        .cac_nz            (cac_nz),
        .cdc_bits          (cdc_bits),
        .cac_bits          (cac_bits),
        .luma_ssd          (luma_ssd),
        .chroma_ssd        (chroma_ssd),
        .cand_bad          (cand_bad),
        .chroma_bad        (chroma_bad),
        .cbest_cbp         (cbest_cbp),
        .cbest_tc_flat     (cbest_tc_flat),
        .cbest_nc_flat     (cbest_nc_flat),
        .rec_y_sel         (lbest[0]),
        .rec_c_sel         (best_intra ? cbest : lbest),
        .rec_y_out         (rec_y_best),
        .rec_c_out         (rec_c_best),
        .lvl_rd_en         (wl_rd_en),
        .lvl_rd_addr       (wl_rd_addr),
        .lvl_rd_data       (wl_rd_data)
    );

    // CANDIDATE BITS AND COST
    reg         ev_sent_reg;
    wire        ev_start = (state == S_MBRATE) && !ev_sent_reg;
    wire        ev_i4 = (phase == PH_I4);
    wire [269:0] ev_blk_bits;

    genvar gv;
    generate
        for (gv = 0; gv < 27; gv = gv + 1) begin : g_ev_bits
            if (gv < 16) begin : g_luma
                assign ev_blk_bits[10*gv +: 10] = ev_i4 ? i4_blk_bits[10*gv +: 10] : blk_bits_flat[10*gv +: 10];
            end else begin : g_other
                assign ev_blk_bits[10*gv +: 10] = blk_bits_flat[10*gv +: 10];
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            ev_sent_reg <= 1'b0;
        end else begin
            ev_sent_reg <= (state == S_MBRATE) && !ev_done;
        end
    end

    gv_md_eval u_eval (
        .clk         (clk),
        .rst_n       (rst_n),
        .start       (ev_start),
        .done        (ev_done),
        .phase       (phase),
        .pframe      (pframe),
        .cand_idx    (cand_idx),
        .cur_sub     (cur_sub),
        .cand_mvd    (cand_mvd),
        .cand_nmvd   (cand_nmvd),
        .cand_mode   (cand_mode),
        .chroma_mode (cbest_mode),
        .i4_codes    (ev_i4 ? i4_codes : 64'd0),
        .l8_nz       (ev_i4 ? i4_l8_nz : l8_nz),
        .cdc_nz      (cdc_nz),
        .cac_nz      (cac_nz),
        .blk_bits    (ev_blk_bits),
        .cand_bad    (ev_i4 ? i4_bad : cand_bad),
        .chroma_bad  (chroma_bad),
        .luma_ssd    (ev_i4 ? i4_ssd : luma_ssd),
        .chroma_ssd  (chroma_ssd),
        .qp          (qp),
        .qp_pred     (qp_pred),
        .skip_run    (skip_run),
        .lambda_mode (lambda_mode),
        .ev_cbp      (ev_cbp),
        .ev_mbtype   (ev_mbtype),
        .ev_dqp      (ev_dqp),
        .dqp_value   (dqp_value),
        .ev_bits     (ev_bits),
        .ev_j        (ev_j),
        .ev_valid    (ev_valid)
    );

endmodule
