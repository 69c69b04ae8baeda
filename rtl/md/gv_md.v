// Mode decision: decides, reconstructs and records one macroblock at a time
`include "gv_defs.vh"

module gv_md #(
    parameter INTER_ENABLE = 1
) (
    input  wire                                clk,
    input  wire                                rst_in_n,
    input  wire [`GV_NUM_SLOTS*`GV_D_W-1:0]    desc_flat,
    input  wire [`GV_NUM_SLOTS-1:0]            slot_kill,
    output wire [`GV_NUM_SLOTS-1:0]            busy,

    // INPUT TOKEN
    input  wire                                in_valid,
    output wire                                in_ready,
    input  wire [`GV_TOK_W-1:0]                in_tok,
    input  wire [`GV_SRC_SLOT_W-1:0]           in_src_slot,
    input  wire [`GV_FR_W-1:0]                 in_res,
    input  wire                                in_buf,

    // FME PREDICTIONS
    output wire                                pred_rd_en,
    output wire                                pred_rd_buf,
    output wire [1:0]                          pred_rd_cand,
    output wire                                pred_rd_chroma,
    output wire [3:0]                          pred_rd_row,
    input  wire [127:0]                        pred_rd_data,
    output wire                                pred_release,

    // SOURCE
    output wire                                src_rd_en,
    output wire [`GV_SRC_SLOT_W-1:0]           src_rd_slot,
    output wire                                src_rd_chroma,
    output wire [3:0]                          src_rd_row,
    input  wire [127:0]                        src_rd_data,
    output wire                                src_release,

    // WINDOW
    output wire                                win_rd_valid,
    input  wire                                win_rd_ready,
    output wire                                win_rd_chroma,
    output wire [6:0]                          win_rd_dy,
    output wire [7:0]                          win_rd_dx,
    input  wire                                win_rd_rvalid,
    input  wire [255:0]                        win_rd_data,
    output wire                                win_done,

    // RATE CONTROL
    input  wire [`GV_NUM_SLOTS*`GV_QP_W-1:0]   rc_mb_qp,
    output wire                                mb_bits_valid,
    output wire [`GV_SLOT_W-1:0]               mb_bits_slot,
    output wire [12:0]                         mb_bits,

    // DONE BROADCAST
    output wire                                done_valid,
    output wire [`GV_TOK_W-1:0]                done_tok,
    output wire [`GV_MDI_W-1:0]                done_info,

    // BITSTREAM WRITER
    output wire                                bsw_valid,
    input  wire                                bsw_ready,
    output wire [`GV_TOK_W-1:0]                bsw_tok,
    output wire                                bsw_buf,
    output wire [`GV_R_W-1:0]                  bsw_hdr,
    input  wire                                lvl_rd_en,
    input  wire                                lvl_rd_buf,
    input  wire [`GV_BLK_W-1:0]                lvl_rd_blk,
    output wire [255:0]                        lvl_rd_data,
    input  wire                                bsw_release,

    // DEBLOCKING
    output wire                                dbf_valid,
    input  wire                                dbf_ready,
    output wire [`GV_TOK_W-1:0]                dbf_tok,
    output wire                                dbf_buf,
    output wire [`GV_F_W-1:0]                  dbf_par,
    input  wire                                rec_rd_en,
    input  wire                                rec_rd_buf,
    input  wire                                rec_rd_chroma,
    input  wire [3:0]                          rec_rd_row,
    output wire [127:0]                        rec_rd_data,
    input  wire                                dbf_release
);

    // UNIT RESET
    wire rst_n;

    gv_rst_pipe u_rst_pipe (
        .clk       (clk),
        .rst_in_n  (rst_in_n),
        .rst_out_n (rst_n)
    );

    // SEQUENCE
    wire [4:0]           state;
    wire [2:0]           phase;
    wire [5:0]           cnt;
    wire                 pass;
    wire [`GV_TOK_W-1:0] tok;
    wire [`GV_D_W-1:0]   desc;
    wire [5:0]           qp;
    wire                 pframe;
    wire                 killed;
    wire                 frame_start;
    wire [5:0]           frame_qp;
    wire [16:0]          lambda_mode;
    wire [8:0]           lambda_motion;
    wire                 pred_take;
    wire [4:0]           pred_take_row;
    wire [1:0]           cand_mode;
    wire [1:0]           cand_idx;
    wire [351:0]         cand_mvd;
    wire [4:0]           cand_nmvd;
    wire [319:0]         cur_mv;
    wire [7:0]           cur_sub;
    wire                 skip_go;
    wire                 i4_start;
    wire [`GV_NUM_SLOTS-1:0] seq_busy;

    // CANDIDATE DATA PATH
    wire [2047:0]        src_y;
    wire [1023:0]        src_c;
    wire [19:0]          skip_vector;
    wire                 part_valid;
    wire [4:0]           part_total;
    wire signed [10:0]   mvd_x;
    wire signed [10:0]   mvd_y;
    wire                 smc_idle;
    wire                 smc_done;
    wire [24:0]          skip_ssd_l;
    wire [23:0]          skip_ssd_c;
    wire                 i16_idle;
    wire                 isrch_ready;
    wire                 isrch_empty;
    wire [3:0]           i16_pick;
    wire [3:0]           c_pick;
    wire                 i4_done_mb;
    wire                 main_issue;
    wire                 code_idle;
    wire                 code_empty;
    wire                 dcy_ready;
    wire                 dcc_ready;
    wire [5:0]           ev_cbp;
    wire [4:0]           ev_mbtype;
    wire                 ev_dqp;
    wire signed [6:0]    dqp_value;
    wire [12:0]          ev_bits;
    wire [39:0]          ev_j;
    wire                 ev_valid;
    wire                 ev_done;
    wire [63:0]          i4_codes;
    wire [63:0]          i4_modes;
    wire [79:0]          i4_tc_flat;
    wire [95:0]          i4_nc_flat;
    wire [134:0]         cand_tc_flat;
    wire [161:0]         cand_nc_flat;
    wire                 cdc_nz;
    wire                 cac_nz;
    wire [9:0]           cdc_bits;
    wire [10:0]          cac_bits;
    wire [23:0]          chroma_ssd;
    wire [1:0]           cbest_cbp;
    wire [49:0]          cbest_tc_flat;
    wire [59:0]          cbest_nc_flat;
    wire [2047:0]        i4_rec;
    wire [255:0]         i4_lvl_rd_data;
    wire [2047:0]        rec_y_best;
    wire [1023:0]        rec_c_best;
    wire [255:0]         wl_rd_data;

    // BEST CANDIDATE
    wire [1:0]           lwork;
    wire [1:0]           lbest;
    wire [1:0]           cwork;
    wire [1:0]           cbest;
    wire                 skip_bank;
    wire                 chroma_keep;
    wire                 best_skip;
    wire                 best_intra;
    wire                 best_i16;
    wire [4:0]           best_mbtype;
    wire [7:0]           best_sub;
    wire [63:0]          best_i4;
    wire [63:0]          best_i4_mode;
    wire [5:0]           best_cbp;
    wire                 best_dqp;
    wire [4:0]           best_nmvd;
    wire [351:0]         best_mvd;
    wire [319:0]         best_mv;
    wire [134:0]         best_tc_flat;
    wire [161:0]         best_nc_flat;
    wire [12:0]          best_bits;
    wire                 best_from_i4;
    wire [1:0]           cbest_mode;
    wire                 pcm_pick;

    // FINAL CHOICE
    wire [5:0]           qp_pred;
    wire [13:0]          skip_run;
    wire [13:0]          slice_first;
    wire                 refit;
    wire [12:0]          pcm_bits;
    wire                 out_free_valid;
    wire [`GV_NUM_SLOTS-1:0] out_busy;
    wire                 fin_intra;
    wire [255:0]         lb_pix_wr;
    wire [136:0]         lb_info_wr;
    wire [127:0]         fin_left_y;
    wire [63:0]          fin_left_cb;
    wire [63:0]          fin_left_cr;
    wire [79:0]          fin_mv_right;
    wire [19:0]          fin_tc_right;
    wire [19:0]          fin_ctc_right;
    wire [15:0]          fin_modes_right;

    gv_md_seq #(
        .INTER_ENABLE (INTER_ENABLE)
    ) u_seq (
        .clk            (clk),
        .rst_n          (rst_n),
        .desc_flat      (desc_flat),
        .slot_kill      (slot_kill),
        .busy           (seq_busy),
        .in_valid       (in_valid),
        .in_ready       (in_ready),
        .in_tok         (in_tok),
        .in_src_slot    (in_src_slot),
        .in_res         (in_res),
        .in_buf         (in_buf),
        .rc_mb_qp       (rc_mb_qp),
        .src_rd_en      (src_rd_en),
        .src_rd_slot    (src_rd_slot),
        .src_rd_chroma  (src_rd_chroma),
        .src_rd_row     (src_rd_row),
        .pred_rd_en     (pred_rd_en),
        .pred_rd_buf    (pred_rd_buf),
        .pred_rd_cand   (pred_rd_cand),
        .pred_rd_chroma (pred_rd_chroma),
        .pred_rd_row    (pred_rd_row),
        .pred_take_reg  (pred_take),
        .pred_take_row  (pred_take_row),
        .state_reg      (state),
        .phase_reg      (phase),
        .cnt_reg        (cnt),
        .pass_reg       (pass),
        .tok_reg        (tok),
        .desc_reg       (desc),
        .qp_reg         (qp),
        .pframe         (pframe),
        .killed         (killed),
        .frame_start    (frame_start),
        .frame_qp       (frame_qp),
        .lambda_mode    (lambda_mode),
        .lambda_motion  (lambda_motion),
        .cand_mode      (cand_mode),
        .cand_idx       (cand_idx),
        .cand_mvd       (cand_mvd),
        .cand_nmvd      (cand_nmvd),
        .cur_mv         (cur_mv),
        .cur_sub        (cur_sub),
        .skip_go        (skip_go),
        .i4_start       (i4_start),
        .skip_vector    (skip_vector),
        .part_valid     (part_valid),
        .part_total     (part_total),
        .mvd_x          (mvd_x),
        .mvd_y          (mvd_y),
        .smc_idle       (smc_idle),
        .smc_done       (smc_done),
        .i16_idle       (i16_idle),
        .isrch_ready    (isrch_ready),
        .isrch_empty    (isrch_empty),
        .i16_pick       (i16_pick),
        .c_pick         (c_pick),
        .main_issue     (main_issue),
        .code_idle      (code_idle),
        .code_empty     (code_empty),
        .dcy_ready      (dcy_ready),
        .dcc_ready      (dcc_ready),
        .i4_done_mb     (i4_done_mb),
        .ev_done        (ev_done),
        .qp_pred        (qp_pred),
        .refit          (refit),
        .out_free_valid (out_free_valid)
    );

    gv_md_cand #(
        .INTER_ENABLE (INTER_ENABLE)
    ) u_cand (
        .clk             (clk),
        .rst_n           (rst_n),
        .state           (state),
        .phase           (phase),
        .cnt             (cnt),
        .pass            (pass),
        .tok             (tok),
        .desc            (desc),
        .pframe          (pframe),
        .qp              (qp),
        .lambda_mode     (lambda_mode),
        .lambda_motion   (lambda_motion),
        .qp_pred         (qp_pred),
        .skip_run        (skip_run),
        .slice_first     (slice_first),
        .cand_mode       (cand_mode),
        .cand_idx        (cand_idx),
        .cand_mvd        (cand_mvd),
        .cand_nmvd       (cand_nmvd),
        .cur_mv          (cur_mv),
        .cur_sub         (cur_sub),
        .skip_go         (skip_go),
        .i4_start        (i4_start),
        .src_rd_data     (src_rd_data),
        .pred_take       (pred_take),
        .pred_take_row   (pred_take_row),
        .pred_rd_data    (pred_rd_data),
        .win_rd_valid    (win_rd_valid),
        .win_rd_ready    (win_rd_ready),
        .win_rd_chroma   (win_rd_chroma),
        .win_rd_dy       (win_rd_dy),
        .win_rd_dx       (win_rd_dx),
        .win_rd_rvalid   (win_rd_rvalid),
        .win_rd_data     (win_rd_data),
        .lwork           (lwork),
        .lbest           (lbest),
        .cwork           (cwork),
        .cbest           (cbest),
        .skip_bank       (skip_bank),
        .chroma_keep     (chroma_keep),
        .best_intra      (best_intra),
        .cbest_mode      (cbest_mode),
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
        .skip_vector     (skip_vector),
        .part_valid      (part_valid),
        .part_total      (part_total),
        .mvd_x           (mvd_x),
        .mvd_y           (mvd_y),
        .smc_idle        (smc_idle),
        .smc_done        (smc_done),
        .skip_ssd_l      (skip_ssd_l),
        .skip_ssd_c      (skip_ssd_c),
        .i16_idle        (i16_idle),
        .isrch_ready     (isrch_ready),
        .isrch_empty     (isrch_empty),
        .i16_pick        (i16_pick),
        .c_pick          (c_pick),
        .i4_done_mb      (i4_done_mb),
        .main_issue      (main_issue),
        .code_idle       (code_idle),
        .code_empty      (code_empty),
        .dcy_ready       (dcy_ready),
        .dcc_ready       (dcc_ready),
        .ev_cbp          (ev_cbp),
        .ev_mbtype       (ev_mbtype),
        .ev_dqp          (ev_dqp),
        .dqp_value       (dqp_value),
        .ev_bits         (ev_bits),
        .ev_j            (ev_j),
        .ev_valid        (ev_valid),
        .ev_done         (ev_done),
        .i4_codes        (i4_codes),
        .i4_modes        (i4_modes),
        .i4_tc_flat      (i4_tc_flat),
        .i4_nc_flat      (i4_nc_flat),
        .cand_tc_flat    (cand_tc_flat),
        .cand_nc_flat    (cand_nc_flat),
        .cdc_nz          (cdc_nz),
        .cac_nz          (cac_nz),
        .cdc_bits        (cdc_bits),
        .cac_bits        (cac_bits),
        .chroma_ssd      (chroma_ssd),
        .cbest_cbp       (cbest_cbp),
        .cbest_tc_flat   (cbest_tc_flat),
        .cbest_nc_flat   (cbest_nc_flat),
        .i4_rec          (i4_rec),
        .i4_lvl_rd_data  (i4_lvl_rd_data),
        .rec_y_best      (rec_y_best),
        .rec_c_best      (rec_c_best),
        .wl_rd_data      (wl_rd_data)
    );

    gv_md_best u_best (
        .clk           (clk),
        .rst_n         (rst_n),
        .state         (state),
        .phase         (phase),
        .killed        (killed),
        .i16_idle      (i16_idle),
        .pframe        (pframe),
        .lambda_mode   (lambda_mode),
        .skip_go       (skip_go),
        .smc_done      (smc_done),
        .skip_ssd_l    (skip_ssd_l),
        .skip_ssd_c    (skip_ssd_c),
        .skip_vector   (skip_vector),
        .cand_idx      (cand_idx),
        .cand_mode     (cand_mode),
        .cand_mvd      (cand_mvd),
        .cand_nmvd     (cand_nmvd),
        .cur_mv        (cur_mv),
        .cur_sub       (cur_sub),
        .ev_valid      (ev_valid),
        .ev_j          (ev_j),
        .ev_mbtype     (ev_mbtype),
        .ev_cbp        (ev_cbp),
        .ev_dqp        (ev_dqp),
        .ev_bits       (ev_bits),
        .i4_codes      (i4_codes),
        .i4_modes      (i4_modes),
        .i4_tc_flat    (i4_tc_flat),
        .i4_nc_flat    (i4_nc_flat),
        .cand_tc_flat  (cand_tc_flat),
        .cand_nc_flat  (cand_nc_flat),
        .cdc_nz        (cdc_nz),
        .cac_nz        (cac_nz),
        .cdc_bits      (cdc_bits),
        .cac_bits      (cac_bits),
        .chroma_ssd    (chroma_ssd),
        .pcm_bits      (pcm_bits),
        .lwork_reg     (lwork),
        .lbest_reg     (lbest),
        .cwork_reg     (cwork),
        .cbest_reg     (cbest),
        .skip_bank_reg (skip_bank),
        .chroma_keep   (chroma_keep),
        .best_skip     (best_skip),
        .best_intra    (best_intra),
        .best_i16      (best_i16),
        .best_mbtype   (best_mbtype),
        .best_sub      (best_sub),
        .best_i4       (best_i4),
        .best_i4_mode  (best_i4_mode),
        .best_cbp      (best_cbp),
        .best_dqp      (best_dqp),
        .best_nmvd     (best_nmvd),
        .best_mvd      (best_mvd),
        .best_mv       (best_mv),
        .best_tc_flat  (best_tc_flat),
        .best_nc_flat  (best_nc_flat),
        .best_bits     (best_bits),
        .best_from_i4  (best_from_i4),
        .cbest_mode    (cbest_mode),
        .pcm_pick_reg  (pcm_pick)
    );

    gv_md_final #(
        .INTER_ENABLE (INTER_ENABLE)
    ) u_final (
        .clk             (clk),
        .rst_n           (rst_n),
        .slot_kill       (slot_kill),
        .out_busy        (out_busy),
        .state           (state),
        .cnt             (cnt),
        .killed          (killed),
        .tok             (tok),
        .desc            (desc),
        .pframe          (pframe),
        .qp              (qp),
        .frame_start     (frame_start),
        .frame_qp        (frame_qp),
        .out_free_valid  (out_free_valid),
        .qp_pred         (qp_pred),
        .skip_run        (skip_run),
        .slice_first     (slice_first),
        .refit           (refit),
        .pcm_bits        (pcm_bits),
        .pcm_pick        (pcm_pick),
        .best_skip       (best_skip),
        .best_intra      (best_intra),
        .best_i16        (best_i16),
        .best_mbtype     (best_mbtype),
        .best_sub        (best_sub),
        .best_i4         (best_i4),
        .best_i4_mode    (best_i4_mode),
        .best_cbp        (best_cbp),
        .best_dqp        (best_dqp),
        .best_nmvd       (best_nmvd),
        .best_mvd        (best_mvd),
        .best_mv         (best_mv),
        .best_tc_flat    (best_tc_flat),
        .best_nc_flat    (best_nc_flat),
        .best_bits       (best_bits),
        .best_from_i4    (best_from_i4),
        .cbest_mode      (cbest_mode),
        .cbest_cbp       (cbest_cbp),
        .cbest_tc_flat   (cbest_tc_flat),
        .cbest_nc_flat   (cbest_nc_flat),
        .dqp_value       (dqp_value),
        .src_y           (src_y),
        .src_c           (src_c),
        .i4_rec          (i4_rec),
        .rec_y_best      (rec_y_best),
        .rec_c_best      (rec_c_best),
        .i4_lvl_rd_data  (i4_lvl_rd_data),
        .wl_rd_data      (wl_rd_data),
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
        .src_release     (src_release),
        .pred_release    (pred_release),
        .win_done        (win_done),
        .done_valid      (done_valid),
        .done_tok        (done_tok),
        .done_info       (done_info),
        .mb_bits_valid   (mb_bits_valid),
        .mb_bits_slot    (mb_bits_slot),
        .mb_bits         (mb_bits),
        .bsw_valid       (bsw_valid),
        .bsw_ready       (bsw_ready),
        .bsw_tok         (bsw_tok),
        .bsw_buf         (bsw_buf),
        .bsw_hdr         (bsw_hdr),
        .lvl_rd_en       (lvl_rd_en),
        .lvl_rd_buf      (lvl_rd_buf),
        .lvl_rd_blk      (lvl_rd_blk),
        .lvl_rd_data     (lvl_rd_data),
        .bsw_release     (bsw_release),
        .dbf_valid       (dbf_valid),
        .dbf_ready       (dbf_ready),
        .dbf_tok         (dbf_tok),
        .dbf_buf         (dbf_buf),
        .dbf_par         (dbf_par),
        .rec_rd_en       (rec_rd_en),
        .rec_rd_buf      (rec_rd_buf),
        .rec_rd_chroma   (rec_rd_chroma),
        .rec_rd_row      (rec_rd_row),
        .rec_rd_data     (rec_rd_data),
        .dbf_release     (dbf_release)
    );

    assign busy = seq_busy | out_busy;

endmodule
