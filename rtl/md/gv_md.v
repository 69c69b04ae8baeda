// Mode decision: decides, reconstructs and records one macroblock at a time
`include "gv_defs.vh"

module gv_md #(
    parameter INTER_ENABLE = 1
) (
    input  wire                                clk,
    input  wire                                rst_n,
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

    // STATES
    localparam [4:0] S_IDLE     = 5'd0;
    localparam [4:0] S_LOAD     = 5'd1;
    localparam [4:0] S_PREP     = 5'd2;
    localparam [4:0] S_SKIP     = 5'd3;
    localparam [4:0] S_PRED_RD  = 5'd4;
    localparam [4:0] S_MVD      = 5'd5;
    localparam [4:0] S_LDC      = 5'd6;
    localparam [4:0] S_LBLK     = 5'd7;
    localparam [4:0] S_CDC      = 5'd8;
    localparam [4:0] S_CBLK     = 5'd9;
    localparam [4:0] S_EVAL     = 5'd10;
    localparam [4:0] S_CSATD    = 5'd11;
    localparam [4:0] S_CSET     = 5'd12;
    localparam [4:0] S_CEVAL    = 5'd13;
    localparam [4:0] S_LSATD    = 5'd14;
    localparam [4:0] S_LSET     = 5'd15;
    localparam [4:0] S_I4WAIT   = 5'd16;
    localparam [4:0] S_DRAIN    = 5'd17;
    localparam [4:0] S_MBRATE   = 5'd18;
    localparam [4:0] S_FINAL    = 5'd19;
    localparam [4:0] S_WAIT_OUT = 5'd20;
    localparam [4:0] S_COPY     = 5'd21;
    localparam [4:0] S_DONE     = 5'd22;
    localparam [4:0] S_ABORT    = 5'd23;

    // CANDIDATE PHASES
    localparam [2:0] PH_SKIP   = 3'd0;
    localparam [2:0] PH_INTER  = 3'd1;
    localparam [2:0] PH_CHROMA = 3'd2;
    localparam [2:0] PH_I16    = 3'd3;
    localparam [2:0] PH_I4     = 3'd4;

    localparam [39:0] J_NONE = 40'hFF_FFFF_FFFF;

    // The P_Skip vector is known once the neighbours are loaded. Its first row needs at least six window
    // reads, so it always arrives after the source row it is compared with.
    localparam [5:0] SKIP_START = 6'd4;

    // TOKEN AND FRAME STATE
    reg [4:0]                state_reg;
    reg [2:0]                phase_reg;
    reg [5:0]                cnt_reg;
    reg                      sub_reg;            // second candidate of a shortlist
    reg [`GV_TOK_W-1:0]      tok_reg;
    reg [`GV_SRC_SLOT_W-1:0] src_slot_reg;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [`GV_FR_W-1:0]       res_reg;            // FME's estimated predictor is replaced by the exact one
    reg                      buf_reg;
    reg [`GV_D_W-1:0]        desc_reg;           // most descriptor fields belong to other units
    /* verilator lint_on UNUSEDSIGNAL */
    reg [5:0]                qp_reg;             // rate control QP of this MB
    wire [5:0]               qp_pred;            // slice state, kept by the slice fit
    wire [13:0]              skip_run;
    wire [13:0]              slice_first;
    wire [13:0]              slice_idx;

    wire [`GV_SLOT_W-1:0] slot   = tok_reg[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];
    wire [6:0]            mb_x   = tok_reg[`GV_TOK_MBX_LSB +: 7];
    wire [6:0]            mb_y   = tok_reg[`GV_TOK_MBY_LSB +: 7];
    wire [13:0]           mbn    = tok_reg[`GV_TOK_MBN_LSB +: 14];
    wire                  pframe = (INTER_ENABLE != 0) && desc_reg[`GV_D_PFRAME];
    wire [6:0]            wmb    = desc_reg[`GV_D_WMB_LSB +: 7];
    wire                  killed = slot_kill[slot];

    // QP CONSTANTS
    wire [16:0] lambda_mode;
    wire [8:0]  lambda_motion;

    gv_md_qp u_qp (
        .qp            (qp_reg),
        .lambda_mode   (lambda_mode),
        .lambda_motion (lambda_motion)
    );

    // MACROBLOCK DATA
    wire [2047:0] pred_y;
    wire [1023:0] pred_c;

    // SOURCE AND NEIGHBOUR CONTEXT
    wire [2047:0] src_y;
    wire [1023:0] src_c;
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
    wire [255:0]  lb_pix_wr;
    wire [136:0]  lb_info_wr;
    wire          fin_intra;
    wire [127:0]  fin_left_y;
    wire [63:0]   fin_left_cb;
    wire [63:0]   fin_left_cr;
    wire [79:0]   fin_mv_right;
    wire [19:0]   fin_tc_right;
    wire [19:0]   fin_ctc_right;
    wire [15:0]   fin_modes_right;

    gv_md_ctx u_ctx (
        .clk             (clk),
        .rst_n           (rst_n),
        .load            (state_reg == S_LOAD),
        .cnt             (cnt_reg),
        .mb_x            (mb_x),
        .mb_y            (mb_y),
        .mbn             (mbn),
        .wmb             (wmb),
        .slice_first     (slice_first),
        .src_rd_data     (src_rd_data),
        .commit          (state_reg == S_DONE),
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

    // CANDIDATE STATE
    reg [1:0]   lwork_reg;           // luma region and bank of the candidate being coded
    reg [1:0]   lbest_reg;
    reg [1:0]   cwork_reg;           // intra chroma region
    reg [1:0]   cbest_reg;
    reg [1:0]   cand_mode;           // Intra 16x16 or chroma mode under test
    reg [1:0]   cand_idx;            // FME candidate under test
    reg [351:0] cand_mvd;
    reg [4:0]   cand_nmvd;
    reg         pass_reg;            // second pass of DC-coded blocks
    reg         best_from_i4;

    // Best macroblock candidate
    reg [39:0]  best_j;
    reg         best_valid;
    reg         best_skip;
    reg         best_intra;
    reg         best_i16;
    reg [4:0]   best_mbtype;
    reg [7:0]   best_sub;
    reg [63:0]  best_i4;
    reg [63:0]  best_i4_mode;
    reg [5:0]   best_cbp;
    reg         best_dqp;
    reg [4:0]   best_nmvd;
    reg [351:0] best_mvd;
    reg [319:0] best_mv;
    reg [4:0]   best_tc [0:26];
    reg [5:0]   best_nc [0:26];
    reg [12:0]  best_bits;           // skip run code and macroblock_layer

    // Best intra chroma
    reg [39:0]  cbest_j;
    reg [1:0]   cbest_mode;

    // Shortlists
    reg [1:0]   inter_second;
    reg [3:0]   cmode_mask;
    reg [3:0]   lmode_mask;
    reg         skip_honoured;
    reg         skip_pend_reg;       // P_Skip compensation still running
    reg         skip_bank_reg;

    integer k;

    // FME CANDIDATES
    wire [`GV_FC_W-1:0] fc [0:3];
    genvar gc;
    generate
        for (gc = 0; gc < 4; gc = gc + 1) begin : g_fc
            assign fc[gc] = res_reg[`GV_FR_CAND_LSB + gc*`GV_FC_W +: `GV_FC_W];
        end
    endgenerate
    wire [319:0] cur_mv  = fc[cand_idx][`GV_FC_MV_LSB +: 320];
    wire [7:0]   cur_sub = fc[cand_idx][`GV_FC_SUB_LSB +: 8];

    // VECTOR DIFFERENCES AND P_SKIP VECTOR
    wire               part_valid;
    wire [4:0]         part_total;
    wire signed [10:0] mvd_x;
    wire signed [10:0] mvd_y;
    wire [19:0]        skip_vector;

    gv_md_mvd u_mvd (
        .cand_idx    (cand_idx),
        .cand_mv     (cur_mv),
        .cand_sub    (cur_sub),
        .part        (cnt_reg),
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

    // SOURCE, PREDICTION AND CONTEXT READS
    assign src_rd_en      = (state_reg == S_LOAD) && (cnt_reg < 6'd24);
    assign src_rd_slot    = src_slot_reg;
    assign src_rd_chroma  = cnt_reg[4];
    assign src_rd_row     = cnt_reg[3:0];

    // The first FME candidate is read beside the source, and its chroma rows again once the intra chroma
    // modes have sent their last block. The second is read once the first has sent its last block.
    reg        next_active_reg;
    reg        next_done_reg;
    reg  [4:0] next_row_reg;
    reg  [1:0] next_cand_reg;
    reg        pred_take_reg;
    reg  [4:0] pred_take_row;
    wire       pred_load = pframe && (state_reg == S_LOAD) && (cnt_reg != 6'd0) && (cnt_reg <= 6'd24);
    wire [4:0] pred_row  = pred_load ? cnt_reg[4:0] - 5'd1 : next_row_reg;

    assign pred_rd_en     = (INTER_ENABLE != 0) && (pred_load || next_active_reg);
    assign pred_rd_buf    = buf_reg;
    assign pred_rd_cand   = pred_load ? cand_idx : next_cand_reg;
    assign pred_rd_chroma = pred_row[4];
    assign pred_rd_row    = pred_row[3:0];

    // INTRA 4X4 CANDIDATE
    wire          i4_start;
    wire          eskip_now;
    wire          i16_idle;
    wire          i4_cancel = (state_reg == S_ABORT);
    wire          i4_done_mb;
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
    wire [63:0]   i4_codes;
    wire [63:0]   i4_modes;
    wire [79:0]   i4_tc_flat;
    wire [95:0]   i4_nc_flat;
    wire [2047:0] i4_rec;
    wire [255:0]  i4_lvl_rd_data;

    wire [1:0]    i4_lvl_slot;
    wire [255:0]  i4_lvl_levels;
    wire [4:0]    i4_lvl_tc;
    wire [5:0]    i4_res_tag;
    wire [127:0]  i4_res_pixels;
    wire [19:0]   i4_res_ssd;
    wire          i4_res_range_err;
    wire [9:0]    i4_res_bits;
    wire          i4_res_uncodable;

    // The 4x4 candidate runs beside the others from the start of the decision
    assign eskip_now = pframe && res_reg[`GV_FR_ESKIP] && (skip_vector == res_reg[`GV_FR_SKIPMV_LSB +: 20]);
    assign i4_start  = (state_reg == S_PREP) && i16_idle && !eskip_now;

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
        .lvl_rd_en       (state_reg == S_COPY),
        .lvl_rd_blk      (cnt_reg[3:0]),
        .lvl_rd_data     (i4_lvl_rd_data)
    );

    // INTRA SEARCH
    // The 16x16 and chroma search runs beside the other candidates
    wire          isrch_ready;
    wire [3:0]    i16_pick;
    wire [3:0]    c_pick;
    wire          ird_en;
    wire [3:0]    ird_row = cnt_reg[3:0] - 4'd2;
    wire [127:0]  ird_data;
    wire [3:0]    ird_row_in = cnt_reg[3:0] - 4'd4;   // row of the read issued two cycles ago

    assign ird_en = ((state_reg == S_CSET) && (cnt_reg >= 6'd2) && (cnt_reg < 6'd10)) ||
                    ((state_reg == S_LSET) && (cnt_reg >= 6'd2) && (cnt_reg < 6'd18));

    gv_md_isrch u_isrch (
        .clk          (clk),
        .rst_n        (rst_n),
        .start        ((state_reg == S_PREP) && i16_idle),
        .idle         (i16_idle),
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
        .rd_chroma    (state_reg == S_CSET),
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

    // Two lowest costs of four, ties to the lower index
    function [3:0] two_best;
        input [3:0]  ok;
        input [75:0] cost;
        integer m;
        integer n;
        integer rank;
        begin
            two_best = 4'd0;
            for (m = 0; m < 4; m = m + 1) begin
                rank = 0;
                for (n = 0; n < 4; n = n + 1) begin
                    if (ok[n] && (cost[19*n +: 19] < cost[19*m +: 19] ||
                                  (cost[19*n +: 19] == cost[19*m +: 19] && n < m))) begin
                        rank = rank + 1;
                    end
                end
                if (ok[m] && rank < 2) begin
                    two_best[m] = 1'b1;
                end
            end
        end
    endfunction

    function [1:0] lowest_set;
        input [2:0] mask;
        begin
            lowest_set = mask[0] ? 2'd0 : mask[1] ? 2'd1 : mask[2] ? 2'd2 : 2'd3;
        end
    endfunction

    // Shortlist of FME candidates by cost, ties to the lower index
    /* verilator lint_off UNUSEDSIGNAL */
    wire [3:0] inter_mask = two_best(4'hF, {fc[3][`GV_FC_COST_LSB +: 18], 1'b0, fc[2][`GV_FC_COST_LSB +: 18], 1'b0,
                                            fc[1][`GV_FC_COST_LSB +: 18], 1'b0, fc[0][`GV_FC_COST_LSB +: 18], 1'b0});
    /* verilator lint_on UNUSEDSIGNAL */
    wire [2:0] inter_rest = inter_mask[2:0] & ~(3'd1 << lowest_set(inter_mask[2:0]));

    // PREDICTION
    wire          smc_idle;
    wire          smc_done;
    wire          skip_go = (state_reg == S_LOAD) && (cnt_reg == SKIP_START) && pframe;
    wire [24:0]   skip_ssd_l;
    wire [23:0]   skip_ssd_c;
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
        .skip_abort        (state_reg == S_ABORT),
        .skip_take         (state_reg != S_ABORT),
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
        .fme_en            (pred_take_reg),
        .fme_row           (pred_take_row),
        .fme_data          (pred_rd_data),
        .intra_luma_en     ((state_reg == S_LSET) && (cnt_reg >= 6'd4) && (cnt_reg < 6'd20)),
        .intra_chroma_en   ((state_reg == S_CSET) && (cnt_reg >= 6'd4) && (cnt_reg < 6'd12)),
        .intra_row         (ird_row_in),
        .intra_data        (ird_data),
        .src_y             (src_y),
        .src_c             (src_c),
        .pred_y            (pred_y),
        .pred_c            (pred_c)
    );

    // CANDIDATE CODING
    wire         chroma_keep;
    wire         l_want = (state_reg == S_LBLK) && (cnt_reg < 6'd16);
    wire         c_want = (state_reg == S_CBLK) && (cnt_reg < 6'd8);
    wire [1:0]   cbank  = (phase_reg == PH_CHROMA) ? cwork_reg : lwork_reg;
    wire         main_issue;
    wire         code_idle;
    wire         dcy_ready;
    wire         dcc_ready;
    wire [134:0] cand_tc_flat;
    wire [161:0] cand_nc_flat;
    wire [269:0] blk_bits_flat;
    wire [3:0]   l8_nz;
    wire         cdc_nz;
    wire         cac_nz;
    wire [9:0]   cdc_bits;
    wire [10:0]  cac_bits;
    wire [24:0]  luma_ssd;
    wire [23:0]  chroma_ssd;
    wire         cand_bad;
    wire         chroma_bad;
    wire [1:0]   cbest_cbp;
    wire [49:0]  cbest_tc_flat;
    wire [59:0]  cbest_nc_flat;
    wire [2047:0] rec_y_best;
    wire [1023:0] rec_c_best;
    wire         wl_rd_en = (state_reg == S_COPY);
    wire [6:0]   wl_rd_addr = {((cnt_reg < 6'd17) || !best_intra) ? lbest_reg : cbest_reg, cnt_reg[4:0]};
    wire [255:0] wl_rd_data;

    gv_md_code u_code (
        .clk               (clk),
        .rst_n             (rst_n),
        .phase             (phase_reg),
        .luma_want         (l_want),
        .chroma_want       (c_want),
        .second_pass       (pass_reg),
        .blk               (cnt_reg[3:0]),
        .lwork             (lwork_reg),
        .cbank             (cbank),
        .clear_luma        (state_reg == S_MVD || state_reg == S_LSET || state_reg == S_I4WAIT),
        .clear_chroma      (state_reg == S_MVD || state_reg == S_CSET),
        .load_chroma       (state_reg == S_LSET || state_reg == S_I4WAIT),
        .keep_chroma       (chroma_keep),
        .skip_bank         (skip_bank_reg),
        .skip_luma_valid   (skip_luma_valid),
        .skip_luma_row     (skip_luma_row),
        .skip_luma_data    (skip_luma_data),
        .skip_chroma_valid (skip_chroma_valid),
        .skip_chroma_row   (skip_chroma_row),
        .skip_chroma_data  (skip_chroma_data),
        .dc_clear_luma     (state_reg == S_LSET),
        .dc_clear_chroma   (state_reg == S_MVD || state_reg == S_CSET),
        .main_issue        (main_issue),
        .idle              (code_idle),
        .dcy_ready         (dcy_ready),
        .dcc_ready         (dcc_ready),
        .qp                (qp_reg),
        .chroma_qp_offset  (desc_reg[`GV_D_CQP_OFS_LSB +: 5]),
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
        .rec_y_sel         (lbest_reg[0]),
        .rec_c_sel         (best_intra ? cbest_reg : lbest_reg),
        .rec_y_out         (rec_y_best),
        .rec_c_out         (rec_c_best),
        .lvl_rd_en         (wl_rd_en),
        .lvl_rd_addr       (wl_rd_addr),
        .lvl_rd_data       (wl_rd_data)
    );

    // CANDIDATE BITS AND COST
    wire [5:0]  ev_cbp;
    wire [4:0]  ev_mbtype;
    wire        ev_dqp;
    wire signed [6:0] dqp_value;
    wire [12:0] ev_bits;
    wire [39:0] ev_j;
    wire        ev_valid;
    wire        ev_done;
    reg         ev_sent_reg;
    wire        ev_start = (state_reg == S_MBRATE) && !ev_sent_reg;
    wire        ev_i4 = (phase_reg == PH_I4);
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
            ev_sent_reg <= (state_reg == S_MBRATE) && !ev_done;
        end
    end

    gv_md_eval u_eval (
        .clk         (clk),
        .rst_n       (rst_n),
        .start       (ev_start),
        .done        (ev_done),
        .phase       (phase_reg),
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
        .qp          (qp_reg),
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

    // Chroma choice cost
    wire [1:0]  cc_cbpc = cac_nz ? 2'd2 : cdc_nz ? 2'd1 : 2'd0;
    wire [15:0] cc_mode_len = (cand_mode == 2'd0) ? 16'd1 : (cand_mode == 2'd3) ? 16'd5 : 16'd3;
    wire [15:0] cc_bits = cc_mode_len + ((cc_cbpc != 2'd0) ? {6'd0, cdc_bits} : 16'd0) +
                          ((cc_cbpc == 2'd2) ? {5'd0, cac_bits} : 16'd0);
    wire [39:0] cc_j = {12'd0, chroma_ssd, 4'd0} + ({23'd0, lambda_mode} * {24'd0, cc_bits});
    assign      chroma_keep = (state_reg == S_CEVAL) && (cc_j < cbest_j);

    // ACCEPTANCE
    wire accept = (state_reg == S_IDLE) && smc_idle && in_valid;
    assign in_ready = (state_reg == S_IDLE) && smc_idle;

    // SLICE FIT
    wire        final_pcm;
    wire        fin_skip;
    wire        fin_dqp;
    wire [5:0]  fin_qp;
    wire [12:0] fin_bits;
    wire [4:0]  pcm_mbtype;
    wire [12:0] pcm_bits;
    reg  [12:0] pcm_bits_reg;
    reg  [39:0] pcm_j_reg;
    reg         pcm_pick_reg;
    wire [13:0] end_run;
    wire [5:0]  end_bits;
    wire [5:0]  own_bits;
    wire        slice_over;
    wire        refit;
    wire        frame_last = tok_reg[`GV_TOK_FRM_LAST];
    wire        frame_start = accept && !slot_kill[in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]] && in_tok[`GV_TOK_FRM_FIRST];

    assign fin_intra = final_pcm || best_intra;

    // MACROBLOCK QP
    // A re-decided MB opens a slice whose QP is the frame QP, so its QP is bounded again around that
    wire [`GV_D_W-1:0] in_desc    = desc_flat[in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]*`GV_D_W +: `GV_D_W];
    wire               refit_take = (state_reg == S_FINAL) && refit;
    reg  [5:0]         qp_req_reg;
    wire [5:0]         qp_bounded;

    gv_md_qpbound u_qpbound (
        .qp_req  (refit_take ? qp_req_reg : rc_mb_qp[in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]*`GV_QP_W +: `GV_QP_W]),
        .qp_pred (refit_take ? desc_reg[`GV_D_QP_LSB +: 6] : frame_start ? in_desc[`GV_D_QP_LSB +: 6] : qp_pred),
        .dqp_max (refit_take ? desc_reg[`GV_D_DQP_MAX_LSB +: 3] : in_desc[`GV_D_DQP_MAX_LSB +: 3]),
        .qp      (qp_bounded)
    );

    gv_md_fit u_fit (
        .clk         (clk),
        .rst_n       (rst_n),
        .frame_start (frame_start),
        .frame_qp    (in_desc[`GV_D_QP_LSB +: 6]),
        .header_load (state_reg == S_LOAD && cnt_reg == 6'd24 && tok_reg[`GV_TOK_FRM_FIRST]),
        .refit_take  (refit_take),
        .commit      (state_reg == S_DONE),
        .desc        (desc_reg),
        .pframe      (pframe),
        .mbn         (mbn),
        .frame_last  (frame_last),
        .qp          (qp_reg),
        .pcm_pick    (pcm_pick_reg),
        .best_skip   (best_skip),
        .best_dqp    (best_dqp),
        .best_bits   (best_bits),
        .qp_pred     (qp_pred),
        .skip_run    (skip_run),
        .slice_first (slice_first),
        .slice_idx   (slice_idx),
        .fin_pcm     (final_pcm),
        .fin_skip    (fin_skip),
        .fin_dqp     (fin_dqp),
        .fin_qp      (fin_qp),
        .fin_bits    (fin_bits),
        .pcm_mbtype  (pcm_mbtype),
        .pcm_bits    (pcm_bits),
        .end_run     (end_run),
        .end_bits    (end_bits),
        .own_bits    (own_bits),
        .slice_over  (slice_over),
        .refit       (refit)
    );

    // OUTPUT BUFFERS
    wire         out_free_valid;
    reg          out_lvl_en;
    reg  [4:0]   out_lvl_blk;
    reg  [255:0] out_lvl_data;
    reg          out_rec_en;
    reg  [4:0]   out_rec_row;
    reg  [127:0] out_rec_data;
    reg          out_commit;
    reg  [`GV_R_W-1:0] hdr_reg;
    reg  [`GV_F_W-1:0] par_reg;
    wire [`GV_NUM_SLOTS-1:0] out_busy;

    gv_md_out u_out (
        .clk           (clk),
        .rst_n         (rst_n),
        .slot_kill     (slot_kill),
        .busy          (out_busy),
        .free_valid    (out_free_valid),
        .lvl_wr_en     (out_lvl_en),
        .lvl_wr_blk    (out_lvl_blk),
        .lvl_wr_data   (out_lvl_data),
        .rec_wr_en     (out_rec_en),
        .rec_wr_row    (out_rec_row),
        .rec_wr_data   (out_rec_data),
        .commit        (out_commit),
        .commit_tok    (tok_reg),
        .commit_hdr    (hdr_reg),
        .commit_par    (par_reg),
        .bsw_valid     (bsw_valid),
        .bsw_ready     (bsw_ready),
        .bsw_tok       (bsw_tok),
        .bsw_buf       (bsw_buf),
        .bsw_hdr       (bsw_hdr),
        .lvl_rd_en     (lvl_rd_en),
        .lvl_rd_buf    (lvl_rd_buf),
        .lvl_rd_blk    (lvl_rd_blk),
        .lvl_rd_data   (lvl_rd_data),
        .bsw_release   (bsw_release),
        .dbf_valid     (dbf_valid),
        .dbf_ready     (dbf_ready),
        .dbf_tok       (dbf_tok),
        .dbf_buf       (dbf_buf),
        .dbf_par       (dbf_par),
        .rec_rd_en     (rec_rd_en),
        .rec_rd_buf    (rec_rd_buf),
        .rec_rd_chroma (rec_rd_chroma),
        .rec_rd_row    (rec_rd_row),
        .rec_rd_data   (rec_rd_data),
        .dbf_release   (dbf_release)
    );

    // Final reconstruction and record sources
    wire [2047:0] final_y = final_pcm ? src_y : best_from_i4 ? i4_rec : rec_y_best;
    wire [1023:0] final_c = final_pcm ? src_c : rec_c_best;
    reg  [4:0]   copy_blk_d;
    reg          copy_lvl_d;

    always @* begin
        out_lvl_en = 1'b0;
        out_lvl_blk = copy_blk_d;
        out_lvl_data = (best_from_i4 && copy_blk_d < 5'd16) ? i4_lvl_rd_data : wl_rd_data;
        out_rec_en = 1'b0;
        out_rec_row = cnt_reg[4:0];
        out_rec_data = 128'd0;
        if (state_reg == S_COPY) begin
            // PCM samples go into the level buffer, one byte per 16-bit level
            if (final_pcm) begin
                out_lvl_en = (cnt_reg < 6'd24);
                out_lvl_blk = cnt_reg[4:0];
                for (k = 0; k < 16; k = k + 1) begin
                    if (cnt_reg < 6'd16) begin
                        out_lvl_data[16*k +: 16] = {8'd0, src_y[8*(16*cnt_reg[3:0] + k) +: 8]};
                    end else begin
                        out_lvl_data[16*k +: 16] = {8'd0, src_c[512*cnt_reg[2] + 128*cnt_reg[1:0] + 8*k +: 8]};
                    end
                end
            end else begin
                out_lvl_en = copy_lvl_d;
            end
            out_rec_en = (cnt_reg < 6'd24);
            for (k = 0; k < 16; k = k + 1) begin
                if (cnt_reg < 6'd16) begin
                    out_rec_data[8*k +: 8] = final_y[8*(16*cnt_reg[3:0] + k) +: 8];
                end else begin
                    out_rec_data[8*k +: 8] = final_c[512*k[0] + 8*(8*cnt_reg[2:0] + k/2) +: 8];
                end
            end
        end
    end

    // MAIN SEQUENCE
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg       <= S_IDLE;
            phase_reg       <= PH_SKIP;
            cnt_reg         <= 6'd0;
            sub_reg         <= 1'b0;
            lwork_reg       <= 2'd0;
            lbest_reg       <= 2'd1;
            cwork_reg       <= 2'd2;
            cbest_reg       <= 2'd3;
            out_commit      <= 1'b0;
            copy_lvl_d      <= 1'b0;
            best_valid      <= 1'b0;
            skip_pend_reg   <= 1'b0;
            pcm_pick_reg    <= 1'b0;
        end else begin
            out_commit <= 1'b0;
            copy_lvl_d <= 1'b0;

            // P_Skip cost, ahead of the first comparison
            if (skip_go) begin
                skip_pend_reg <= 1'b1;
                skip_bank_reg <= lwork_reg[0];
            end
            if (smc_done) begin
                best_j        <= {11'd0, skip_ssd_l + {1'b0, skip_ssd_c}, 4'd0};
                skip_pend_reg <= 1'b0;
            end

            if (state_reg != S_IDLE && state_reg != S_ABORT && killed) begin
                state_reg <= S_ABORT;
            end else begin
                case (state_reg)
                    S_IDLE: begin
                        skip_pend_reg <= 1'b0;
                        if (accept && !slot_kill[in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]]) begin
                            state_reg <= S_LOAD;
                            cnt_reg   <= 6'd0;
                        end
                    end

                    S_LOAD: begin
                        cnt_reg <= cnt_reg + 6'd1;
                        if (cnt_reg == 6'd0) begin
                            cand_idx <= lowest_set(inter_mask[2:0]);
                        end
                        if (cnt_reg == 6'd24) begin
                            state_reg <= S_PREP;
                        end
                    end

                    S_PREP: if (i16_idle) begin
                        cnt_reg       <= 6'd0;
                        best_valid    <= 1'b0;
                        cbest_j       <= J_NONE;
                        skip_honoured <= eskip_now;
                        if (pframe) begin
                            // P_Skip is the first candidate and always valid. Its cost follows when the
                            // compensation ends, and the chroma modes and the first FME candidate are
                            // coded in the meantime.
                            best_valid    <= 1'b1;
                            best_skip     <= 1'b1;
                            best_intra    <= 1'b0;
                            best_i16      <= 1'b0;
                            best_mbtype   <= 5'd0;
                            best_cbp      <= 6'd0;
                            best_dqp      <= 1'b0;
                            best_nmvd     <= 5'd0;
                            best_bits     <= 13'd0;
                            best_from_i4  <= 1'b0;
                            best_mv       <= {16{skip_vector}};
                            for (k = 0; k < 27; k = k + 1) begin
                                best_tc[k] <= 5'd0;
                                best_nc[k] <= 6'd0;
                            end
                            lwork_reg     <= lbest_reg;
                            lbest_reg     <= lwork_reg;
                            sub_reg       <= 1'b0;
                            if (eskip_now) begin
                                phase_reg <= PH_INTER;
                                state_reg <= S_MVD;
                            end else begin
                                phase_reg <= PH_CHROMA;
                                state_reg <= S_CSATD;
                            end
                        end else begin
                            best_j    <= J_NONE;
                            phase_reg <= PH_CHROMA;
                            state_reg <= S_CSATD;
                        end
                    end

                    S_SKIP: begin
                        if (!skip_pend_reg) begin
                            state_reg <= S_EVAL;
                        end
                    end

                    S_PRED_RD: begin
                        if (next_done_reg) begin
                            cnt_reg   <= 6'd0;
                            state_reg <= S_MVD;
                        end
                    end

                    S_MVD: begin
                        cnt_reg <= cnt_reg + 6'd1;
                        if (part_valid) begin
                            cand_mvd[22*cnt_reg[3:0] +: 22] <= {mvd_y, mvd_x};
                        end
                        if (cnt_reg + 6'd1 >= {1'b0, part_total}) begin
                            cand_nmvd <= part_total;
                            cnt_reg   <= 6'd0;
                            pass_reg  <= 1'b0;
                            state_reg <= S_LBLK;
                        end
                    end

                    S_LDC: begin
                        if (dcy_ready) begin
                            cnt_reg   <= 6'd0;
                            pass_reg  <= 1'b1;
                            state_reg <= S_LBLK;
                        end
                    end

                    S_LBLK: begin
                        if (main_issue) begin
                            cnt_reg <= cnt_reg + 6'd1;
                            if (cnt_reg == 6'd15) begin
                                cnt_reg <= 6'd0;
                                if (phase_reg == PH_INTER) begin
                                    state_reg <= S_CBLK;
                                end else if (!pass_reg) begin
                                    state_reg <= S_LDC;
                                end else begin
                                    state_reg <= S_DRAIN;
                                end
                            end
                        end
                    end

                    S_CDC: begin
                        if (dcc_ready) begin
                            cnt_reg   <= 6'd0;
                            pass_reg  <= 1'b1;
                            state_reg <= S_CBLK;
                        end
                    end

                    S_CBLK: begin
                        if (main_issue) begin
                            cnt_reg <= cnt_reg + 6'd1;
                            if (cnt_reg == 6'd7) begin
                                cnt_reg   <= 6'd0;
                                state_reg <= pass_reg ? S_DRAIN : S_CDC;
                            end
                        end
                    end

                    S_DRAIN: begin
                        if (code_idle) begin
                            state_reg <= (phase_reg == PH_CHROMA) ? S_CEVAL : S_MBRATE;
                        end
                    end

                    S_EVAL: begin
                        cnt_reg <= 6'd0;

                        // I_PCM against the best so far, ties to the other candidate
                        if (ev_valid && ev_j < best_j) begin
                            pcm_pick_reg <= (pcm_j_reg < ev_j);
                        end else begin
                            pcm_pick_reg <= !best_valid || (pcm_j_reg < best_j);
                        end

                        if (ev_valid && ev_j < best_j) begin
                            best_valid   <= 1'b1;
                            best_j       <= ev_j;
                            best_skip    <= 1'b0;
                            best_intra   <= (phase_reg != PH_INTER);
                            best_i16     <= (phase_reg == PH_I16);
                            best_mbtype  <= ev_mbtype;
                            best_sub     <= (phase_reg == PH_INTER && cand_idx == `GV_CAND_8X8) ? cur_sub : 8'd0;
                            best_i4      <= ev_i4 ? i4_codes : 64'd0;
                            best_i4_mode <= ev_i4 ? i4_modes : 64'd0;
                            best_from_i4 <= ev_i4;
                            best_cbp     <= ev_cbp;
                            best_dqp     <= ev_dqp;
                            best_nmvd    <= (phase_reg == PH_INTER) ? cand_nmvd : 5'd0;
                            best_mvd     <= cand_mvd;
                            best_mv      <= (phase_reg == PH_INTER) ? cur_mv : 320'd0;
                            best_bits    <= ev_bits;
                            for (k = 0; k < 27; k = k + 1) begin
                                if (ev_i4 && k < 16) begin
                                    best_tc[k] <= i4_tc_flat[5*k +: 5];
                                    best_nc[k] <= i4_nc_flat[6*k +: 6];
                                end else begin
                                    best_tc[k] <= cand_tc_flat[5*k +: 5];
                                    best_nc[k] <= cand_nc_flat[6*k +: 6];
                                end
                            end
                            // The 4x4 candidate keeps its levels and samples in its own unit
                            if (!ev_i4) begin
                                lwork_reg <= lbest_reg;
                                lbest_reg <= lwork_reg;
                            end
                        end

                        // Next candidate
                        if (phase_reg == PH_INTER && !sub_reg) begin
                            sub_reg   <= 1'b1;
                            cand_idx  <= inter_second;
                            state_reg <= S_PRED_RD;
                        end else if (phase_reg == PH_INTER) begin
                            if (skip_honoured) begin
                                state_reg <= S_FINAL;
                            end else begin
                                phase_reg <= PH_I16;
                                state_reg <= S_LSATD;
                                sub_reg   <= 1'b0;
                            end
                        end else if (phase_reg == PH_I16 && !sub_reg && lmode_mask != 4'd0) begin
                            sub_reg   <= 1'b1;
                            cand_mode <= lowest_set(lmode_mask[2:0]);
                            lmode_mask[lowest_set(lmode_mask[2:0])] <= 1'b0;
                            cnt_reg   <= 6'd2;
                            state_reg <= S_LSET;
                        end else if (phase_reg == PH_I16) begin
                            phase_reg <= PH_I4;
                            state_reg <= S_I4WAIT;
                        end else begin
                            state_reg <= S_FINAL;
                        end
                    end

                    S_CSATD: begin
                        if (isrch_ready) begin
                            cmode_mask <= c_pick;
                            state_reg  <= S_CSET;
                            sub_reg    <= 1'b0;
                            cnt_reg    <= 6'd1;
                        end
                    end

                    S_CSET: begin
                        if (cnt_reg == 6'd1) begin
                            cand_mode <= lowest_set(cmode_mask[2:0]);
                            cmode_mask[lowest_set(cmode_mask[2:0])] <= 1'b0;
                            cnt_reg <= 6'd2;
                        end else begin
                            cnt_reg <= cnt_reg + 6'd1;
                            if (cnt_reg == 6'd11) begin
                                cnt_reg   <= 6'd0;
                                pass_reg  <= 1'b0;
                                state_reg <= S_CBLK;
                            end
                        end
                    end

                    S_CEVAL: begin
                        if (cc_j < cbest_j) begin
                            cbest_j       <= cc_j;
                            cbest_mode    <= cand_mode;
                            cwork_reg <= cbest_reg;
                            cbest_reg <= cwork_reg;
                        end
                        if (!sub_reg && cmode_mask != 4'd0) begin
                            sub_reg <= 1'b1;
                            cnt_reg <= 6'd1;
                            state_reg <= S_CSET;
                        end else if (pframe) begin
                            phase_reg <= PH_INTER;
                            state_reg <= S_PRED_RD;
                            cnt_reg   <= 6'd0;
                            sub_reg   <= 1'b0;
                        end else begin
                            phase_reg <= PH_I16;
                            state_reg <= S_LSATD;
                            cnt_reg   <= 6'd0;
                            sub_reg   <= 1'b0;
                        end
                    end

                    S_LSATD: begin
                        lmode_mask <= i16_pick;
                        cnt_reg    <= 6'd1;
                        state_reg  <= S_LSET;
                    end

                    S_LSET: begin
                        if (cnt_reg == 6'd1) begin
                            cand_mode <= lowest_set(lmode_mask[2:0]);
                            lmode_mask[lowest_set(lmode_mask[2:0])] <= 1'b0;
                            cnt_reg <= 6'd2;
                        end else begin
                            cnt_reg <= cnt_reg + 6'd1;
                            if (cnt_reg == 6'd19) begin
                                cnt_reg   <= 6'd0;
                                pass_reg  <= 1'b0;
                                state_reg <= S_LBLK;
                            end
                        end
                    end

                    S_I4WAIT: begin
                        if (i4_done_mb) begin
                            state_reg <= S_MBRATE;
                        end
                    end

                    S_MBRATE: begin
                        if (ev_done) begin
                            state_reg <= skip_pend_reg ? S_SKIP : S_EVAL;
                        end
                    end

                    S_FINAL: begin
                        if (refit) begin
                            // Close the slice before this MB and decide it again as the first of a new one
                            cnt_reg         <= 6'd0;
                            state_reg       <= S_LOAD;
                        end else begin
                            state_reg <= S_WAIT_OUT;
                        end
                    end

                    S_WAIT_OUT: begin
                        if (out_free_valid) begin
                            cnt_reg   <= 6'd0;
                            state_reg <= S_COPY;
                        end
                    end

                    S_COPY: begin
                        cnt_reg    <= cnt_reg + 6'd1;
                        copy_blk_d <= cnt_reg[4:0];
                        copy_lvl_d <= (cnt_reg < 6'd27);
                        if (cnt_reg == 6'd27) begin
                            state_reg <= S_DONE;
                        end
                    end

                    S_DONE: begin
                        out_commit     <= 1'b1;
                        state_reg      <= S_IDLE;
                    end

                    default: begin
                        // S_ABORT waits for outstanding window reads
                        if (smc_idle) begin
                            state_reg <= S_IDLE;
                        end
                    end
                endcase
            end
        end
    end

    // FME PREDICTION AFTER THE LOAD
    wire last_issue   = (state_reg == S_CBLK) && pass_reg && main_issue && (cnt_reg == 6'd7) && !killed;
    wire next_chroma  = last_issue && pframe && (phase_reg == PH_CHROMA) && (sub_reg || cmode_mask == 4'd0);
    wire next_start   = next_chroma || (last_issue && (phase_reg == PH_INTER) && !sub_reg);

    always @(posedge clk) begin
        if (!rst_n) begin
            next_active_reg <= 1'b0;
            next_done_reg   <= 1'b0;
            next_row_reg    <= 5'd0;
            next_cand_reg   <= 2'd0;
            pred_take_reg   <= 1'b0;
        end else begin
            pred_take_reg <= pred_rd_en;
            if (next_start) begin
                next_active_reg <= 1'b1;
                next_done_reg   <= 1'b0;
                next_row_reg    <= next_chroma ? 5'd16 : 5'd0;
                next_cand_reg   <= next_chroma ? cand_idx : inter_second;
            end else if (state_reg == S_ABORT) begin
                next_active_reg <= 1'b0;
            end else if (next_active_reg) begin
                next_row_reg <= next_row_reg + 5'd1;
                if (next_row_reg == 5'd23) begin
                    next_active_reg <= 1'b0;
                    next_done_reg   <= 1'b1;
                end
            end
        end
        pred_take_row <= pred_row;
    end

    // TOKEN CAPTURE AND DATA PATH REGISTERS
    always @(posedge clk) begin
        if (accept) begin
            tok_reg      <= in_tok;
            src_slot_reg <= in_src_slot;
            res_reg      <= in_res;
            buf_reg      <= in_buf;
            desc_reg     <= in_desc;
            qp_req_reg   <= rc_mb_qp[in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]*`GV_QP_W +: `GV_QP_W];
        end
        if (accept || refit_take) begin
            qp_reg <= qp_bounded;
        end

        // Shortlist of FME candidates
        if (state_reg == S_LOAD && cnt_reg == 6'd0) begin
            inter_second <= lowest_set(inter_rest[2:0]);
        end

        // I_PCM cost at the current slice position
        pcm_bits_reg <= pcm_bits;
        pcm_j_reg    <= {23'd0, lambda_mode} * {27'd0, pcm_bits_reg};
    end

    // RECORD, DEBLOCKING PARAMETERS AND CONTEXT OF THE FINAL CHOICE
    wire [134:0]       best_tc_flat;
    wire [161:0]       best_nc_flat;
    wire [`GV_R_W-1:0] rec_hdr;
    wire [`GV_F_W-1:0] rec_par;
    wire [79:0]        fin_mv_bottom;

    genvar gb;
    generate
        for (gb = 0; gb < 27; gb = gb + 1) begin : g_best_flat
            assign best_tc_flat[5*gb +: 5] = best_tc[gb];
            assign best_nc_flat[6*gb +: 6] = best_nc[gb];
        end
    endgenerate

    gv_md_rec u_rec (
        .final_pcm    (final_pcm),
        .fin_skip     (fin_skip),
        .fin_intra    (fin_intra),
        .fin_dqp      (fin_dqp),
        .fin_qp       (fin_qp),
        .fin_bits     (fin_bits),
        .best_intra   (best_intra),
        .best_i16     (best_i16),
        .best_mbtype  (best_mbtype),
        .pcm_mbtype   (pcm_mbtype),
        .best_sub     (best_sub),
        .best_i4      (best_i4),
        .best_i4_mode (best_i4_mode),
        .best_cbp     (best_cbp),
        .best_nmvd    (best_nmvd),
        .best_mvd     (best_mvd),
        .best_mv      (best_mv),
        .best_tc      (best_tc_flat),
        .best_nc      (best_nc_flat),
        .cbest_mode   (cbest_mode),
        .cbest_cbp    (cbest_cbp),
        .cbest_tc     (cbest_tc_flat),
        .cbest_nc     (cbest_nc_flat),
        .dqp          (dqp_value),
        .slice_start  (mbn == slice_first),
        .slice_end    (frame_last),
        .skip_run     (skip_run),
        .end_run      (end_run),
        .end_bits     (end_bits),
        .oversize     (slice_over),
        .slice_idx    (slice_idx),
        .final_y      (final_y),
        .final_c      (final_c),
        .hdr          (rec_hdr),
        .par          (rec_par),
        .lb_pix       (lb_pix_wr),
        .lb_info      (lb_info_wr),
        .mv_bottom    (fin_mv_bottom),
        .left_y       (fin_left_y),
        .left_cb      (fin_left_cb),
        .left_cr      (fin_left_cr),
        .mv_right     (fin_mv_right),
        .tc_right     (fin_tc_right),
        .ctc_right    (fin_ctc_right),
        .modes_right  (fin_modes_right)
    );

    always @(posedge clk) begin
        if (state_reg == S_FINAL) begin
            hdr_reg <= rec_hdr;
            par_reg <= rec_par;
        end
    end

    // RELEASES, DONE AND BITS
    wire finish = (state_reg == S_DONE) && !killed;
    assign src_release   = finish;
    assign pred_release  = finish && pframe;
    assign win_done      = finish && (INTER_ENABLE != 0);
    assign done_valid    = finish;
    assign done_tok      = tok_reg;
    assign done_info     = {!fin_intra, fin_mv_bottom};
    assign mb_bits_valid = finish;
    assign mb_bits_slot  = slot;
    assign mb_bits       = (fin_skip ? 13'd0 : fin_bits) + {7'd0, end_bits} + {7'd0, own_bits};

    reg [`GV_NUM_SLOTS-1:0] own_busy;
    always @* begin
        own_busy = {`GV_NUM_SLOTS{1'b0}};
        if (state_reg != S_IDLE) begin
            own_busy[slot] = 1'b1;
        end
    end
    assign busy = own_busy | out_busy;

endmodule
