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
    localparam [4:0] S_I4SRCH   = 5'd16;
    localparam [4:0] S_I4TRY    = 5'd17;
    localparam [4:0] S_I4PUT    = 5'd18;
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

    // BIT-LENGTH HELPERS
    function [5:0] ue_len;
        input [15:0] v;
        reg [16:0] w;
        integer k;
        begin
            w = {1'b0, v} + 17'd1;
            ue_len = 6'd1;
            for (k = 1; k < 17; k = k + 1) begin
                if (w >= (17'd1 << k)) begin
                    ue_len = {k[4:0], 1'b1};
                end
            end
        end
    endfunction

    function [5:0] se_len;
        input signed [15:0] v;
        begin
            if (v > 0) begin
                se_len = ue_len(2 * v - 1);
            end else begin
                se_len = ue_len(-2 * v);
            end
        end
    endfunction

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

    function [5:0] nc_of;
        input       a_avail;
        input [4:0] a_tc;
        input       b_avail;
        input [4:0] b_tc;
        begin
            if (a_avail && b_avail) begin
                nc_of = ({1'b0, a_tc} + {1'b0, b_tc} + 6'd1) >> 1;
            end else if (a_avail) begin
                nc_of = {1'b0, a_tc};
            end else if (b_avail) begin
                nc_of = {1'b0, b_tc};
            end else begin
                nc_of = 6'd0;
            end
        end
    endfunction

    // 4x4 block of a 16-wide luma array
    function [127:0] luma_blk;
        input [2047:0] plane;
        input [1:0]    bx;
        input [1:0]    by;
        integer r;
        begin
            for (r = 0; r < 4; r = r + 1) begin
                luma_blk[32*r +: 32] = plane[8*(16*(4*by + r) + 4*bx) +: 32];
            end
        end
    endfunction

    // 4x4 block of an 8-wide chroma plane pair, Cb at 0..511 and Cr at 512..1023
    function [127:0] chroma_blk;
        input [1023:0] plane;
        input          cr;
        input          bx;
        input          by;
        integer r;
        begin
            for (r = 0; r < 4; r = r + 1) begin
                chroma_blk[32*r +: 32] = plane[512*cr + 8*(8*(4*by + r) + 4*bx) +: 32];
            end
        end
    endfunction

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
    reg [5:0]                qp_pred_reg;
    reg [13:0]               skip_run_reg;
    reg [13:0]               slice_first_reg;
    reg [13:0]               slice_idx_reg;
    reg [23:0]               slice_bits_reg;     // RBSP bits of the open slice
    reg [13:0]               end_run_reg;        // closing run of the previous slice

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
    wire [3:0]  qp_div;
    wire [2:0]  qp_mod;
    wire [3:0]  qpc_div;
    wire [2:0]  qpc_mod;

    gv_md_qp u_qp (
        .qp            (qp_reg),
        .chroma_offset (desc_reg[`GV_D_CQP_OFS_LSB +: 5]),
        .lambda_mode   (lambda_mode),
        .lambda_motion (lambda_motion),
        .qp_div        (qp_div),
        .qp_mod        (qp_mod),
        .qpc_div       (qpc_div),
        .qpc_mod       (qpc_mod)
    );

    // MACROBLOCK DATA
    reg [2047:0] src_y;
    reg [1023:0] src_c;
    reg [2047:0] pred_y;
    reg [1023:0] pred_c;
    reg [2047:0] rec_y [0:1];
    reg [1023:0] rec_c [0:3];

    // NEIGHBOUR CONTEXT
    reg         avail_a;
    reg         avail_b;
    reg         avail_c;
    reg         avail_d;
    reg [127:0] top_y;
    reg [63:0]  top_cb;
    reg [63:0]  top_cr;
    reg [31:0]  ar_y;
    reg [7:0]   al_y;
    reg [7:0]   al_cb;
    reg [7:0]   al_cr;
    reg [127:0] left_y;
    reg [63:0]  left_cb;
    reg [63:0]  left_cr;
    reg [79:0]  top_mv;
    reg         top_inter;
    reg [19:0]  ar_mv;
    reg         ar_inter;
    reg [19:0]  al_mv;
    reg         al_inter;
    reg [79:0]  left_mv;
    reg         left_inter;
    reg [19:0]  top_tc;
    reg [19:0]  top_ctc;
    reg [19:0]  left_tc;
    reg [19:0]  left_ctc;
    reg [15:0]  top_modes;
    reg [15:0]  left_modes;
    reg [23:0]  above_corner;        // bottom-right samples of the MB above, Cr Cb Y
    reg [20:0]  above_corner_mv;     // inter flag and bottom-right vector of the MB above

    // LINE BUFFERS
    localparam PIX_W  = 256;
    localparam INFO_W = 137;
    wire             lb_rd_en   = (state_reg == S_LOAD) && (cnt_reg < 6'd2);
    wire [6:0]       lb_rd_addr = mb_x + {6'd0, cnt_reg[0]};
    wire [PIX_W-1:0] lb_pix_rd;
    wire [INFO_W-1:0] lb_info_rd;
    reg              lb_wr_en;
    wire [PIX_W-1:0]  lb_pix_wr;
    wire [INFO_W-1:0] lb_info_wr;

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

    // CANDIDATE STATE
    reg [1:0]   lwork_reg;           // luma region and bank of the candidate being coded
    reg [1:0]   lbest_reg;
    reg [1:0]   cwork_reg;           // intra chroma region
    reg [1:0]   cbest_reg;
    reg [4:0]   cand_tc [0:26];
    reg [5:0]   cand_nc [0:26];
    reg [9:0]   l8_bits [0:3];
    reg [3:0]   l8_nz;
    reg [9:0]   ldc_bits;
    reg [9:0]   cdc_bits;
    reg [10:0]  cac_bits;
    reg         cdc_nz;
    reg         cac_nz;
    reg         cand_bad;
    reg         chroma_bad;
    reg [24:0]  luma_ssd;
    reg [23:0]  chroma_ssd;
    reg [63:0]  cand_i4;
    reg [63:0]  cand_i4_mode;        // actual modes, 4 bits per block in decoding order
    reg [6:0]   i4_mode_bits;
    reg [1:0]   cand_mode;           // Intra 16x16 or chroma mode under test
    reg [1:0]   cand_idx;            // FME candidate under test
    reg [351:0] cand_mvd;
    reg [4:0]   cand_nmvd;
    reg [511:0] dcy_deq;
    reg [255:0] dcc_deq;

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
    reg [4:0]   cbest_tc [0:9];
    reg [5:0]   cbest_nc [0:9];
    reg [1:0]   cbest_cbp;
    reg [9:0]   cbest_dc_bits;
    reg [10:0]  cbest_ac_bits;
    reg [23:0]  cbest_ssd;
    reg         cbest_bad;

    // Shortlists
    reg [1:0]   inter_first;
    reg [1:0]   inter_second;
    reg [3:0]   cmode_mask;
    reg [3:0]   lmode_mask;
    reg [18:0]  csatd [0:3];
    reg [18:0]  lsatd [0:3];
    reg         skip_honoured;
    reg [19:0]  skip_mv;

    // I4 block search
    reg [8:0]   i4_trials;
    reg [3:0]   i4_pm;
    reg [39:0]  i4_best_j;
    reg [3:0]   i4_best_mode;
    reg [255:0] i4_best_levels;
    reg [127:0] i4_best_rec;
    reg [4:0]   i4_best_tc;
    reg [9:0]   i4_best_bits;
    reg [19:0]  i4_best_ssd;
    reg         i4_best_bad;

    integer i;
    integer k;
    integer r;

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
    assign pred_rd_en     = (INTER_ENABLE != 0) && (state_reg == S_PRED_RD) && (cnt_reg < 6'd24);
    assign pred_rd_buf    = buf_reg;
    assign pred_rd_cand   = cand_idx;
    assign pred_rd_chroma = cnt_reg[4];
    assign pred_rd_row    = cnt_reg[3:0];

    // INTRA PREDICTION
    wire [1:0]   cpred_mode = (state_reg == S_CSATD) ? cnt_reg[1:0] : cand_mode;
    wire [1:0]   cpred_luma_mode = (cpred_mode == 2'd0) ? 2'd2 : (cpred_mode == 2'd1) ? 2'd1 :
                                   (cpred_mode == 2'd2) ? 2'd0 : 2'd3;
    wire [511:0] cpred_cb;
    wire [511:0] cpred_cr;
    wire         cpred_avail;
    wire         cpred_avail_cr;
    wire         cpred_ok = cpred_avail && cpred_avail_cr;
    wire [1:0]   lpred_mode = (state_reg == S_LSATD) ? cnt_reg[1:0] : cand_mode;
    wire [2047:0] lpred;
    wire         lpred_avail;

    gv_md_ipred #(
        .CHROMA (1)
    ) u_ipred_cb (
        .mode         (cpred_luma_mode),
        .top          (top_cb),
        .left         (left_cb),
        .corner       (al_cb),
        .top_avail    (avail_b),
        .left_avail   (avail_a),
        .corner_avail (avail_d),
        .pred         (cpred_cb),
        .avail        (cpred_avail)
    );

    gv_md_ipred #(
        .CHROMA (1)
    ) u_ipred_cr (
        .mode         (cpred_luma_mode),
        .top          (top_cr),
        .left         (left_cr),
        .corner       (al_cr),
        .top_avail    (avail_b),
        .left_avail   (avail_a),
        .corner_avail (avail_d),
        .pred         (cpred_cr),
        .avail        (cpred_avail_cr)
    );

    gv_md_ipred #(
        .CHROMA (0)
    ) u_ipred_luma (
        .mode         (lpred_mode),
        .top          (top_y),
        .left         (left_y),
        .corner       (al_y),
        .top_avail    (avail_b),
        .left_avail   (avail_a),
        .corner_avail (avail_d),
        .pred         (lpred),
        .avail        (lpred_avail)
    );

    // SATD OF WHOLE-MB PREDICTIONS
    wire [15:0] satd_l [0:15];
    wire [15:0] satd_c [0:7];
    reg  [18:0] satd_l_sum;
    reg  [18:0] satd_c_sum;
    wire [1023:0] cpred_both = {cpred_cr, cpred_cb};
    genvar gs;
    generate
        for (gs = 0; gs < 16; gs = gs + 1) begin : g_satd_l
            localparam integer BX = gs % 4;
            localparam integer BY = gs / 4;
            gv_md_satd u_satd (
                .src  (luma_blk(src_y, BX[1:0], BY[1:0])),
                .pred (luma_blk(lpred, BX[1:0], BY[1:0])),
                .satd (satd_l[gs])
            );
        end
        for (gs = 0; gs < 8; gs = gs + 1) begin : g_satd_c
            localparam integer CR = gs / 4;
            localparam integer CX = gs % 2;
            localparam integer CY = (gs / 2) % 2;
            gv_md_satd u_satd (
                .src  (chroma_blk(src_c, CR[0], CX[0], CY[0])),
                .pred (chroma_blk(cpred_both, CR[0], CX[0], CY[0])),
                .satd (satd_c[gs])
            );
        end
    endgenerate

    always @* begin
        satd_l_sum = 19'd0;
        for (i = 0; i < 16; i = i + 1) begin
            satd_l_sum = satd_l_sum + {3'd0, satd_l[i]};
        end
        satd_c_sum = 19'd0;
        for (i = 0; i < 8; i = i + 1) begin
            satd_c_sum = satd_c_sum + {3'd0, satd_c[i]};
        end
    end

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

    // I4 SEARCH
    wire [3:0]   i4_blk = cnt_reg[3:0];
    wire [3:0]   i4_pred_mode;
    wire [8:0]   i4_pick;
    wire [127:0] i4_try_pred;
    wire [3:0]   i4_try_mode;

    gv_md_i4 u_i4 (
        .blk           (i4_blk),
        .rec           (rec_y[lwork_reg[0]]),
        .src           (src_y),
        .top_y         (top_y),
        .ar_y          (ar_y),
        .left_y        (left_y),
        .al_y          (al_y),
        .avail_a       (avail_a),
        .avail_b       (avail_b),
        .avail_c       (avail_c),
        .avail_d       (avail_d),
        .cand_modes    (cand_i4_mode),
        .left_modes    (left_modes),
        .top_modes     (top_modes),
        .lambda_motion (lambda_motion),
        .try_mode      (i4_try_mode),
        .pred_mode     (i4_pred_mode),
        .pick          (i4_pick),
        .try_pred      (i4_try_pred)
    );

    assign i4_try_mode = i4_trials[0] ? 4'd0 : i4_trials[1] ? 4'd1 : i4_trials[2] ? 4'd2 :
                             i4_trials[3] ? 4'd3 : i4_trials[4] ? 4'd4 : i4_trials[5] ? 4'd5 :
                             i4_trials[6] ? 4'd6 : i4_trials[7] ? 4'd7 : 4'd8;

    // BLOCK CODER
    reg  [127:0] x_src;
    reg  [127:0] x_pred;
    reg          x_chroma;
    reg          x_ac_only;
    reg  [31:0]  x_dc;
    reg  [5:0]   x_nc;
    wire [255:0] x_levels;
    wire [127:0] x_recon;
    wire [19:0]  x_ssd;
    wire [4:0]   x_tc;
    wire         x_range_bad;
    wire [9:0]   x_bits;
    wire         x_bad;
    wire         cand_intra = (phase_reg != PH_INTER);

    wire         cblk_cr = cnt_reg[2];
    wire         cblk_x  = cnt_reg[0];
    wire         cblk_y  = cnt_reg[1];
    wire [1:0]   cbank   = (phase_reg == PH_CHROMA) ? cwork_reg : lwork_reg;
    wire [3:0]   lblk    = cnt_reg[3:0];

    always @* begin
        x_chroma = 1'b0;
        x_ac_only = 1'b0;
        x_dc = 32'd0;
        x_src = luma_blk(src_y, blk_x(lblk), blk_y(lblk));
        x_pred = luma_blk(pred_y, blk_x(lblk), blk_y(lblk));
        x_nc = nc_of((blk_x(lblk) != 2'd0) || avail_a,
                     (blk_x(lblk) != 2'd0) ? cand_tc[{1'b0, blk_of(blk_x(lblk) - 2'd1, blk_y(lblk))}] : left_tc[5*blk_y(lblk) +: 5],
                     (blk_y(lblk) != 2'd0) || avail_b,
                     (blk_y(lblk) != 2'd0) ? cand_tc[{1'b0, blk_of(blk_x(lblk), blk_y(lblk) - 2'd1)}] : top_tc[5*blk_x(lblk) +: 5]);
        if (state_reg == S_LBLK && phase_reg == PH_I16) begin
            x_ac_only = 1'b1;
            x_dc = dcy_deq[32*{blk_y(lblk), blk_x(lblk)} +: 32];
        end
        if (state_reg == S_I4TRY) begin
            x_pred = i4_try_pred;
        end
        if (state_reg == S_CBLK) begin
            x_chroma = 1'b1;
            x_ac_only = 1'b1;
            x_src = chroma_blk(src_c, cblk_cr, cblk_x, cblk_y);
            x_pred = chroma_blk(pred_c, cblk_cr, cblk_x, cblk_y);
            x_dc = dcc_deq[32*(4*cblk_cr + 2*cblk_y + cblk_x) +: 32];
            x_nc = nc_of(cblk_x || avail_a,
                         cblk_x ? cand_tc[19 + 4*cblk_cr + 2*cblk_y] : left_ctc[5*(2*cblk_cr + cblk_y) +: 5],
                         cblk_y || avail_b,
                         cblk_y ? cand_tc[19 + 4*cblk_cr + cblk_x] : top_ctc[5*(2*cblk_cr + cblk_x) +: 5]);
        end
    end

    gv_md_xform u_xform (
        .src         (x_src),
        .pred        (x_pred),
        .qp_div      (x_chroma ? qpc_div : qp_div),
        .qp_mod      (x_chroma ? qpc_mod : qp_mod),
        .intra       (cand_intra),
        .ac_only     (x_ac_only),
        .dc_deq      (x_dc),
        .levels      (x_levels),
        .recon       (x_recon),
        .ssd         (x_ssd),
        .total_coeff (x_tc),
        .range_bad   (x_range_bad)
    );

    gv_md_cavlc u_cavlc (
        .levels      (x_levels),
        .max_coeff   (x_ac_only ? 5'd15 : 5'd16),
        .nc          (x_nc),
        .bits        (x_bits),
        .invalid     (x_bad)
    );

    // DC TRANSFORMS
    reg  [207:0] dc_raw_in;
    wire [255:0] dc_levels;
    wire [511:0] dc_deq_out;
    wire [4:0]   dc_tc;
    wire         dc_range_bad;
    wire         dc_chroma = (state_reg == S_CDC);
    wire [5:0]   dc_nc = dc_chroma ? 6'h3F : nc_of(avail_a, left_tc[4:0], avail_b, top_tc[4:0]);
    wire [9:0]   dc_bits;
    wire         dc_bad;
    reg  [127:0] dc_blk_src;
    reg  [127:0] dc_blk_pred;
    reg  [12:0]  dc_sum;

    always @* begin
        dc_raw_in = 208'd0;
        for (k = 0; k < 16; k = k + 1) begin
            if (dc_chroma) begin
                dc_blk_src = chroma_blk(src_c, cnt_reg[0], k[0], k[1]);
                dc_blk_pred = chroma_blk(pred_c, cnt_reg[0], k[0], k[1]);
            end else begin
                dc_blk_src = luma_blk(src_y, k[1:0], k[3:2]);
                dc_blk_pred = luma_blk(pred_y, k[1:0], k[3:2]);
            end
            dc_sum = 13'd0;
            for (i = 0; i < 16; i = i + 1) begin
                dc_sum = dc_sum + {5'd0, dc_blk_src[8*i +: 8]} - {5'd0, dc_blk_pred[8*i +: 8]};
            end
            if (!dc_chroma || k < 4) begin
                dc_raw_in[13*k +: 13] = dc_sum;
            end
        end
    end

    gv_md_dc u_dc (
        .chroma      (dc_chroma),
        .dc_raw      (dc_raw_in),
        .qp_div      (dc_chroma ? qpc_div : qp_div),
        .qp_mod      (dc_chroma ? qpc_mod : qp_mod),
        .intra       (cand_intra),
        .levels      (dc_levels),
        .dc_deq      (dc_deq_out),
        .total_coeff (dc_tc),
        .range_bad   (dc_range_bad)
    );

    gv_md_cavlc u_cavlc_dc (
        .levels      (dc_levels),
        .max_coeff   (dc_chroma ? 5'd4 : 5'd16),
        .nc          (dc_nc),
        .bits        (dc_bits),
        .invalid     (dc_bad)
    );

    // WORK LEVEL RAM
    reg          wl_wr_en;
    reg  [6:0]   wl_wr_addr;
    reg  [255:0] wl_wr_data;
    wire         wl_rd_en = (state_reg == S_COPY);
    wire [6:0]   wl_rd_addr = {((cnt_reg < 6'd17) || !best_intra) ? lbest_reg : cbest_reg, cnt_reg[4:0]};
    wire [255:0] wl_rd_data;

    always @* begin
        wl_wr_en = 1'b0;
        wl_wr_addr = {lwork_reg, 5'd0};
        wl_wr_data = x_levels;
        case (state_reg)
            S_LDC: begin
                wl_wr_en = 1'b1;
                wl_wr_addr = {lwork_reg, 5'd16};
                wl_wr_data = dc_levels;
            end
            S_LBLK: begin
                wl_wr_en = 1'b1;
                wl_wr_addr = {lwork_reg, 1'b0, lblk};
            end
            S_CDC: begin
                wl_wr_en = 1'b1;
                wl_wr_addr = {cbank, 5'd17 + {4'd0, cnt_reg[0]}};
                wl_wr_data = dc_levels;
            end
            S_CBLK: begin
                wl_wr_en = 1'b1;
                wl_wr_addr = {cbank, 5'd19 + {2'd0, cnt_reg[2:0]}};
            end
            S_I4PUT: begin
                wl_wr_en = 1'b1;
                wl_wr_addr = {lwork_reg, 1'b0, lblk};
                wl_wr_data = i4_best_levels;
            end
            default: begin
                wl_wr_en = 1'b0;
            end
        endcase
    end

    gv_ram_1r1w #(
        .WIDTH (256),
        .DEPTH (128)
    ) u_work_lvl (
        .clk     (clk),
        .wr_en   (wl_wr_en),
        .wr_addr (wl_wr_addr),
        .wr_data (wl_wr_data),
        .rd_en   (wl_rd_en),
        .rd_addr (wl_rd_addr),
        .rd_data (wl_rd_data)
    );

    // CANDIDATE BITS AND COST
    wire [5:0]  ev_cbp;
    wire [4:0]  ev_mbtype;
    wire        ev_dqp;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [15:0] ev_bits;                     // a valid candidate fits 13 bits
    wire signed [7:0] dqp_value;             // mb_qp_delta fits 7 bits
    /* verilator lint_on UNUSEDSIGNAL */
    wire [39:0] ev_j;
    wire        ev_valid;

    gv_md_bits u_bits (
        .phase        (phase_reg),
        .pframe       (pframe),
        .cand_idx     (cand_idx),
        .cur_sub      (cur_sub),
        .cand_mvd     (cand_mvd),
        .cand_nmvd    (cand_nmvd),
        .cand_mode    (cand_mode),
        .chroma_mode  (cbest_mode),
        .i4_mode_bits (i4_mode_bits),
        .l8_nz        (l8_nz),
        .l8_bits      ({l8_bits[3], l8_bits[2], l8_bits[1], l8_bits[0]}),
        .ldc_bits     (ldc_bits),
        .cdc_bits     (cdc_bits),
        .cac_bits     (cac_bits),
        .cdc_nz       (cdc_nz),
        .cac_nz       (cac_nz),
        .cand_bad     (cand_bad),
        .chroma_bad   (chroma_bad),
        .luma_ssd     (luma_ssd),
        .chroma_ssd   (chroma_ssd),
        .qp           (qp_reg),
        .qp_pred      (qp_pred_reg),
        .skip_run     (skip_run_reg),
        .lambda_mode  (lambda_mode),
        .ev_cbp       (ev_cbp),
        .ev_mbtype    (ev_mbtype),
        .ev_dqp       (ev_dqp),
        .ev_bits      (ev_bits),
        .ev_j         (ev_j),
        .ev_valid     (ev_valid),
        .dqp_value    (dqp_value)
    );

    // Chroma choice cost
    wire [1:0]  cc_cbpc = cac_nz ? 2'd2 : cdc_nz ? 2'd1 : 2'd0;
    wire [15:0] cc_bits = {10'd0, ue_len({14'd0, cand_mode})} + ((cc_cbpc != 2'd0) ? {6'd0, cdc_bits} : 16'd0) +
                          ((cc_cbpc == 2'd2) ? {5'd0, cac_bits} : 16'd0);
    wire [39:0] cc_j = {12'd0, chroma_ssd, 4'd0} + ({23'd0, lambda_mode} * {24'd0, cc_bits});

    // I4 trial cost
    wire [9:0]  i4_try_bits = x_bits + ((i4_try_mode == i4_pm) ? 10'd1 : 10'd4);
    wire [39:0] i4_try_j = {16'd0, x_ssd, 4'd0} + ({23'd0, lambda_mode} * {30'd0, i4_try_bits});

    // SKIP COMPENSATION
    wire        smc_idle;
    wire        smc_done;
    wire        smc_luma_valid;
    wire [3:0]  smc_luma_row;
    wire [127:0] smc_luma_data;
    wire        smc_chroma_valid;
    wire [2:0]  smc_chroma_row;
    wire [127:0] smc_chroma_data;
    wire        smc_start = (state_reg == S_PREP) && pframe;
    wire        smc_abort = (state_reg == S_ABORT);

    generate
        if (INTER_ENABLE != 0) begin : g_skipmc
            gv_md_skipmc u_skipmc (
                .clk           (clk),
                .rst_n         (rst_n),
                .start         (smc_start),
                .abort         (smc_abort),
                .mv            (skip_vector),
                .idle          (smc_idle),
                .done          (smc_done),
                .win_rd_valid  (win_rd_valid),
                .win_rd_ready  (win_rd_ready),
                .win_rd_chroma (win_rd_chroma),
                .win_rd_dy     (win_rd_dy),
                .win_rd_dx     (win_rd_dx),
                .win_rd_rvalid (win_rd_rvalid),
                .win_rd_data   (win_rd_data),
                .luma_valid    (smc_luma_valid),
                .luma_row      (smc_luma_row),
                .luma_data     (smc_luma_data),
                .chroma_valid  (smc_chroma_valid),
                .chroma_row    (smc_chroma_row),
                .chroma_data   (smc_chroma_data)
            );
        end else begin : g_no_skipmc
            /* verilator lint_off UNUSEDSIGNAL */
            // Without the inter path the window port is tied off
            wire unused_window = &{1'b0, win_rd_ready, win_rd_rvalid, win_rd_data, skip_vector, smc_start, smc_abort};
            /* verilator lint_on UNUSEDSIGNAL */
            assign smc_idle         = 1'b1;
            assign smc_done         = 1'b0;
            assign win_rd_valid     = 1'b0;
            assign win_rd_chroma    = 1'b0;
            assign win_rd_dy        = 7'd0;
            assign win_rd_dx        = 8'd0;
            assign smc_luma_valid   = 1'b0;
            assign smc_luma_row     = 4'd0;
            assign smc_luma_data    = 128'd0;
            assign smc_chroma_valid = 1'b0;
            assign smc_chroma_row   = 3'd0;
            assign smc_chroma_data  = 128'd0;
        end
    endgenerate

    // Distortion of skip rows as they arrive
    reg [19:0] row_ssd_l;
    reg [19:0] row_ssd_c;
    reg signed [9:0] row_diff;

    always @* begin
        row_ssd_l = 20'd0;
        row_ssd_c = 20'd0;
        for (k = 0; k < 16; k = k + 1) begin
            row_diff = $signed({2'd0, src_y[8*(16*smc_luma_row + k) +: 8]}) - $signed({2'd0, smc_luma_data[8*k +: 8]});
            row_ssd_l = row_ssd_l + row_diff * row_diff;
            row_diff = $signed({2'd0, src_c[512*k[0] + 8*(8*smc_chroma_row + k/2) +: 8]}) -
                       $signed({2'd0, smc_chroma_data[8*k +: 8]});
            row_ssd_c = row_ssd_c + row_diff * row_diff;
        end
    end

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
    wire         final_pcm = !best_valid;
    wire [2047:0] final_y = final_pcm ? src_y : rec_y[lbest_reg[0]];
    wire [1023:0] final_c = final_pcm ? src_c : rec_c[best_intra ? cbest_reg : lbest_reg];
    reg  [4:0]   copy_blk_d;
    reg          copy_lvl_d;

    always @* begin
        out_lvl_en = 1'b0;
        out_lvl_blk = copy_blk_d;
        out_lvl_data = wl_rd_data;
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
    wire accept = (state_reg == S_IDLE) && smc_idle && in_valid;
    assign in_ready = (state_reg == S_IDLE) && smc_idle;

    reg [3:0] l_ok;
    reg [3:0] c_ok;

    // Slice header length
    reg [15:0] hdr_len;
    wire [5:0] hdr_qp = qp_pred_reg;                // slice QP is QP_pred of the first MB
    wire [1:0] dbf_idc = desc_reg[`GV_D_DBF_IDC_LSB +: 2];

    always @* begin
        hdr_len = {10'd0, ue_len({2'd0, mbn})} + {10'd0, ue_len(pframe ? 16'd5 : 16'd7)} + 16'd1 + 16'd16;
        if (desc_reg[`GV_D_IDR]) begin
            hdr_len = hdr_len + {10'd0, ue_len(desc_reg[`GV_D_IDR_ID_LSB +: 16])} + 16'd2;
        end else begin
            hdr_len = hdr_len + 16'd1;
        end
        if (pframe) begin
            hdr_len = hdr_len + 16'd2;
        end
        hdr_len = hdr_len + {10'd0, se_len({10'd0, hdr_qp} - 16'd26)} + {10'd0, ue_len({14'd0, dbf_idc})};
        if (dbf_idc != 2'd1) begin
            hdr_len = hdr_len + {10'd0, se_len({{12{desc_reg[`GV_D_DBF_ALPHA_LSB+3]}}, desc_reg[`GV_D_DBF_ALPHA_LSB +: 4]})} +
                      {10'd0, se_len({{12{desc_reg[`GV_D_DBF_BETA_LSB+3]}}, desc_reg[`GV_D_DBF_BETA_LSB +: 4]})};
        end
    end

    // PCM bits at the current position
    wire [4:0]  pcm_mbtype = pframe ? 5'd30 : 5'd25;
    wire [5:0]  pcm_run_len = pframe ? ue_len({2'd0, skip_run_reg}) : 6'd0;
    wire [5:0]  pcm_type_len = ue_len({11'd0, pcm_mbtype});
    wire [2:0]  pcm_pos = slice_bits_reg[2:0] + pcm_run_len[2:0] + pcm_type_len[2:0];
    wire [2:0]  pcm_align = 3'd0 - pcm_pos;
    wire [12:0] pcm_bits = {7'd0, pcm_run_len} + {7'd0, pcm_type_len} + {10'd0, pcm_align} + 13'd3072;

    // Final record values
    wire        fin_skip   = best_valid && best_skip;
    wire        fin_intra  = final_pcm || best_intra;
    wire        fin_dqp    = !final_pcm && best_dqp;
    wire [5:0]  fin_qp     = fin_dqp ? qp_reg : qp_pred_reg;
    wire [12:0] fin_bits   = final_pcm ? pcm_bits : best_bits;
    wire [13:0] run_after  = fin_skip ? skip_run_reg + 14'd1 : 14'd0;
    wire        frame_last = tok_reg[`GV_TOK_FRM_LAST];
    wire        new_slice  = (mbn == slice_first_reg) && (mbn != 14'd0);
    // A skipped last MB that also opens a slice has two closing runs, and the record keeps its own
    wire [13:0] end_run    = (frame_last && pframe && run_after != 14'd0) ? run_after :
                             new_slice ? end_run_reg : 14'd0;
    wire [5:0]  end_bits   = (end_run != 14'd0) ? ue_len({2'd0, end_run}) : 6'd0;

    // SLICE FIT
    wire [15:0] slice_max   = desc_reg[`GV_D_SLICE_MAX_LSB +: 16];
    wire [15:0] slice_limit = slice_max - {8'd0, desc_reg[`GV_D_EP_RES_LSB +: 8]};
    wire [5:0]  close_len   = (run_after != 14'd0) ? ue_len({2'd0, run_after}) : 6'd0;
    wire [23:0] close_bits  = slice_bits_reg + {11'd0, fin_skip ? 13'd0 : fin_bits} + {18'd0, close_len} + 24'd1;
    wire [23:0] close_bytes = 24'd1 + ((close_bits + 24'd7) >> 3);
    wire        slice_over  = (slice_max != 16'd0) && (close_bytes > {8'd0, slice_limit});
    wire        refit       = slice_over && (mbn != slice_first_reg);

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
            qp_pred_reg     <= 6'd0;
            skip_run_reg    <= 14'd0;
            slice_first_reg <= 14'd0;
            slice_idx_reg   <= 14'd0;
            slice_bits_reg  <= 24'd0;
            end_run_reg     <= 14'd0;
            lb_wr_en        <= 1'b0;
            out_commit      <= 1'b0;
            copy_lvl_d      <= 1'b0;
            best_valid      <= 1'b0;
        end else begin
            lb_wr_en   <= 1'b0;
            out_commit <= 1'b0;
            copy_lvl_d <= 1'b0;

            if (state_reg != S_IDLE && state_reg != S_ABORT && killed) begin
                state_reg <= S_ABORT;
            end else begin
                case (state_reg)
                    S_IDLE: begin
                        if (accept && !slot_kill[in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]]) begin
                            state_reg <= S_LOAD;
                            cnt_reg   <= 6'd0;
                            if (in_tok[`GV_TOK_FRM_FIRST]) begin
                                qp_pred_reg     <= desc_flat[in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]*`GV_D_W + `GV_D_QP_LSB +: 6];
                                skip_run_reg    <= 14'd0;
                                slice_first_reg <= 14'd0;
                                slice_idx_reg   <= 14'd0;
                            end
                        end
                    end

                    S_LOAD: begin
                        cnt_reg <= cnt_reg + 6'd1;
                        if (cnt_reg == 6'd24) begin
                            state_reg <= S_PREP;
                            if (tok_reg[`GV_TOK_FRM_FIRST]) begin
                                slice_bits_reg <= {8'd0, hdr_len};
                            end
                        end
                    end

                    S_PREP: begin
                        cnt_reg  <= 6'd0;
                        best_valid <= 1'b0;
                        best_j   <= J_NONE;
                        cbest_j  <= J_NONE;
                        skip_mv  <= skip_vector;
                        skip_honoured <= pframe && res_reg[`GV_FR_ESKIP] &&
                                         (skip_vector == res_reg[`GV_FR_SKIPMV_LSB +: 20]);
                        if (pframe) begin
                            phase_reg <= PH_SKIP;
                            state_reg <= S_SKIP;
                        end else begin
                            phase_reg <= PH_CHROMA;
                            state_reg <= S_CSATD;
                        end
                    end

                    S_SKIP: begin
                        if (smc_done) begin
                            // P_Skip is the first candidate and always valid
                            best_valid  <= 1'b1;
                            best_skip   <= 1'b1;
                            best_intra  <= 1'b0;
                            best_i16    <= 1'b0;
                            best_mbtype <= 5'd0;
                            best_cbp    <= 6'd0;
                            best_dqp    <= 1'b0;
                            best_nmvd   <= 5'd0;
                            best_bits   <= 13'd0;
                            best_j      <= {11'd0, luma_ssd + {1'b0, chroma_ssd}, 4'd0};
                            best_mv     <= {16{skip_mv}};
                            for (k = 0; k < 27; k = k + 1) begin
                                best_tc[k] <= 5'd0;
                                best_nc[k] <= 6'd0;
                            end
                            lwork_reg <= lbest_reg;
                            lbest_reg <= lwork_reg;
                            phase_reg <= PH_INTER;
                            state_reg <= S_PRED_RD;
                            cand_idx  <= inter_first;
                            sub_reg   <= 1'b0;
                            cnt_reg   <= 6'd0;
                        end
                    end

                    S_PRED_RD: begin
                        cnt_reg <= cnt_reg + 6'd1;
                        if (cnt_reg == 6'd24) begin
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
                            state_reg <= S_LBLK;
                        end
                    end

                    S_LDC: begin
                        state_reg <= S_LBLK;
                        cnt_reg   <= 6'd0;
                    end

                    S_LBLK: begin
                        cnt_reg <= cnt_reg + 6'd1;
                        if (cnt_reg == 6'd15) begin
                            cnt_reg <= 6'd0;
                            if (phase_reg == PH_INTER) begin
                                state_reg <= S_CDC;
                            end else begin
                                state_reg <= S_EVAL;
                            end
                        end
                    end

                    S_CDC: begin
                        cnt_reg <= cnt_reg + 6'd1;
                        if (cnt_reg == 6'd1) begin
                            cnt_reg   <= 6'd0;
                            state_reg <= S_CBLK;
                        end
                    end

                    S_CBLK: begin
                        cnt_reg <= cnt_reg + 6'd1;
                        if (cnt_reg == 6'd7) begin
                            cnt_reg   <= 6'd0;
                            state_reg <= (phase_reg == PH_CHROMA) ? S_CEVAL : S_EVAL;
                        end
                    end

                    S_EVAL: begin
                        cnt_reg <= 6'd0;
                        if (ev_valid && ev_j < best_j) begin
                            best_valid   <= 1'b1;
                            best_j       <= ev_j;
                            best_skip    <= 1'b0;
                            best_intra   <= (phase_reg != PH_INTER);
                            best_i16     <= (phase_reg == PH_I16);
                            best_mbtype  <= ev_mbtype;
                            best_sub     <= (phase_reg == PH_INTER && cand_idx == `GV_CAND_8X8) ? cur_sub : 8'd0;
                            best_i4      <= cand_i4;
                            best_i4_mode <= cand_i4_mode;
                            best_cbp     <= ev_cbp;
                            best_dqp     <= ev_dqp;
                            best_nmvd    <= (phase_reg == PH_INTER) ? cand_nmvd : 5'd0;
                            best_mvd     <= cand_mvd;
                            best_mv      <= (phase_reg == PH_INTER) ? cur_mv : 320'd0;
                            best_bits    <= ev_bits[12:0];
                            for (k = 0; k < 27; k = k + 1) begin
                                best_tc[k] <= cand_tc[k];
                                best_nc[k] <= cand_nc[k];
                            end
                            lwork_reg <= lbest_reg;
                            lbest_reg <= lwork_reg;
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
                                phase_reg <= PH_CHROMA;
                                state_reg <= S_CSATD;
                            end
                        end else if (phase_reg == PH_I16 && !sub_reg && lmode_mask != 4'd0) begin
                            sub_reg   <= 1'b1;
                            cand_mode <= lowest_set(lmode_mask[2:0]);
                            lmode_mask[lowest_set(lmode_mask[2:0])] <= 1'b0;
                            cnt_reg   <= 6'd2;
                            state_reg <= S_LSET;
                        end else if (phase_reg == PH_I16) begin
                            phase_reg <= PH_I4;
                            state_reg <= S_I4SRCH;
                        end else begin
                            state_reg <= S_FINAL;
                        end
                    end

                    S_CSATD: begin
                        cnt_reg <= cnt_reg + 6'd1;
                        csatd[cnt_reg[1:0]] <= satd_c_sum;
                        c_ok[cnt_reg[1:0]] <= cpred_ok;
                        if (cnt_reg == 6'd3) begin
                            state_reg <= S_CSET;
                            sub_reg   <= 1'b0;
                            cnt_reg   <= 6'd0;
                            cmode_mask <= 4'd0;
                        end
                    end

                    S_CSET: begin
                        // The first pass through here only builds the shortlist
                        if (cnt_reg == 6'd0 && !sub_reg) begin
                            cmode_mask <= two_best(c_ok, {csatd[3], csatd[2], csatd[1], csatd[0]});
                            cnt_reg <= 6'd1;
                        end else if (cnt_reg == 6'd1) begin
                            cand_mode <= lowest_set(cmode_mask[2:0]);
                            cmode_mask[lowest_set(cmode_mask[2:0])] <= 1'b0;
                            cnt_reg <= 6'd2;
                        end else begin
                            cnt_reg   <= 6'd0;
                            state_reg <= S_CDC;
                        end
                    end

                    S_CEVAL: begin
                        if (cc_j < cbest_j) begin
                            cbest_j       <= cc_j;
                            cbest_mode    <= cand_mode;
                            cbest_cbp     <= cc_cbpc;
                            cbest_dc_bits <= cdc_bits;
                            cbest_ac_bits <= cac_bits;
                            cbest_ssd     <= chroma_ssd;
                            cbest_bad     <= chroma_bad;
                            for (k = 0; k < 10; k = k + 1) begin
                                cbest_tc[k] <= cand_tc[17 + k];
                                cbest_nc[k] <= cand_nc[17 + k];
                            end
                            cwork_reg <= cbest_reg;
                            cbest_reg <= cwork_reg;
                        end
                        if (!sub_reg && cmode_mask != 4'd0) begin
                            sub_reg <= 1'b1;
                            cnt_reg <= 6'd1;
                            state_reg <= S_CSET;
                        end else begin
                            phase_reg <= PH_I16;
                            state_reg <= S_LSATD;
                            cnt_reg   <= 6'd0;
                            sub_reg   <= 1'b0;
                        end
                    end

                    S_LSATD: begin
                        cnt_reg <= cnt_reg + 6'd1;
                        lsatd[cnt_reg[1:0]] <= satd_l_sum;
                        l_ok[cnt_reg[1:0]] <= lpred_avail;
                        if (cnt_reg == 6'd3) begin
                            cnt_reg   <= 6'd0;
                            state_reg <= S_LSET;
                        end
                    end

                    S_LSET: begin
                        if (cnt_reg == 6'd0) begin
                            lmode_mask <= two_best(l_ok, {lsatd[3], lsatd[2], lsatd[1], lsatd[0]});
                            cnt_reg <= 6'd1;
                        end else if (cnt_reg == 6'd1) begin
                            cand_mode <= lowest_set(lmode_mask[2:0]);
                            lmode_mask[lowest_set(lmode_mask[2:0])] <= 1'b0;
                            cnt_reg <= 6'd2;
                        end else begin
                            cnt_reg   <= 6'd0;
                            state_reg <= S_LDC;
                        end
                    end

                    S_I4SRCH: begin
                        i4_trials <= i4_pick;
                        i4_pm     <= i4_pred_mode;
                        i4_best_j <= J_NONE;
                        state_reg <= S_I4TRY;
                    end

                    S_I4TRY: begin
                        i4_trials[i4_try_mode] <= 1'b0;
                        if (i4_try_j < i4_best_j) begin
                            i4_best_j      <= i4_try_j;
                            i4_best_mode   <= i4_try_mode;
                            i4_best_levels <= x_levels;
                            i4_best_rec    <= x_recon;
                            i4_best_tc     <= x_tc;
                            i4_best_bits   <= x_bits;
                            i4_best_ssd    <= x_ssd;
                            i4_best_bad    <= x_bad || x_range_bad;
                        end
                        if ((i4_trials & ~(9'd1 << i4_try_mode)) == 9'd0) begin
                            state_reg <= S_I4PUT;
                        end
                    end

                    S_I4PUT: begin
                        cnt_reg <= cnt_reg + 6'd1;
                        if (cnt_reg == 6'd15) begin
                            cnt_reg   <= 6'd0;
                            state_reg <= S_EVAL;
                        end else begin
                            state_reg <= S_I4SRCH;
                        end
                    end

                    S_FINAL: begin
                        if (refit) begin
                            // Close the slice before this MB and decide it again as the first of a new one
                            end_run_reg     <= skip_run_reg;
                            skip_run_reg    <= 14'd0;
                            slice_first_reg <= mbn;
                            slice_idx_reg   <= slice_idx_reg + 14'd1;
                            slice_bits_reg  <= {8'd0, hdr_len};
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
                        lb_wr_en       <= 1'b1;
                        qp_pred_reg    <= fin_qp;
                        skip_run_reg   <= run_after;
                        slice_bits_reg <= slice_bits_reg + {11'd0, fin_bits};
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

    // Shortlist of FME candidates by cost, ties to the lower index
    /* verilator lint_off UNUSEDSIGNAL */
    wire [3:0] inter_mask = two_best(4'hF, {fc[3][`GV_FC_COST_LSB +: 18], 1'b0, fc[2][`GV_FC_COST_LSB +: 18], 1'b0,
                                            fc[1][`GV_FC_COST_LSB +: 18], 1'b0, fc[0][`GV_FC_COST_LSB +: 18], 1'b0});
    /* verilator lint_on UNUSEDSIGNAL */
    wire [2:0] inter_rest = inter_mask[2:0] & ~(3'd1 << lowest_set(inter_mask[2:0]));

    // TOKEN CAPTURE AND DATA PATH REGISTERS
    wire [3:0] load_row  = cnt_reg[3:0] - 4'd1;     // row of the read issued last cycle
    wire [2:0] load_crow = cnt_reg[2:0] - 3'd1;
    always @(posedge clk) begin
        if (accept) begin
            tok_reg      <= in_tok;
            src_slot_reg <= in_src_slot;
            res_reg      <= in_res;
            buf_reg      <= in_buf;
            desc_reg     <= desc_flat[in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]*`GV_D_W +: `GV_D_W];
            qp_reg       <= rc_mb_qp[in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]*`GV_QP_W +: `GV_QP_W];
        end

        // Source rows
        if (state_reg == S_LOAD && cnt_reg != 6'd0 && cnt_reg <= 6'd24) begin
            if (cnt_reg <= 6'd16) begin
                src_y[128*load_row +: 128] <= src_rd_data;
            end else begin
                for (k = 0; k < 8; k = k + 1) begin
                    src_c[8*(8*load_crow + k) +: 8]       <= src_rd_data[16*k +: 8];
                    src_c[512 + 8*(8*load_crow + k) +: 8] <= src_rd_data[16*k + 8 +: 8];
                end
            end
        end

        // Context of the MB above and above right
        if (state_reg == S_LOAD && cnt_reg == 6'd1) begin
            top_y     <= lb_pix_rd[127:0];
            top_cb    <= lb_pix_rd[191:128];
            top_cr    <= lb_pix_rd[255:192];
            top_mv    <= lb_info_rd[79:0];
            top_inter <= lb_info_rd[80];
            top_tc    <= lb_info_rd[100:81];
            top_ctc   <= lb_info_rd[120:101];
            top_modes <= lb_info_rd[136:121];
        end
        if (state_reg == S_LOAD && cnt_reg == 6'd2) begin
            ar_y     <= lb_pix_rd[31:0];
            ar_mv    <= lb_info_rd[19:0];
            ar_inter <= lb_info_rd[80];
        end
        if (state_reg == S_LOAD && cnt_reg == 6'd3) begin
            al_y     <= above_corner[7:0];
            al_cb    <= above_corner[15:8];
            al_cr    <= above_corner[23:16];
            al_mv    <= above_corner_mv[19:0];
            al_inter <= above_corner_mv[20];
            avail_a  <= (mb_x != 7'd0) && (mbn - 14'd1 >= slice_first_reg);
            avail_b  <= (mb_y != 7'd0) && (mbn - {7'd0, wmb} >= slice_first_reg);
            avail_c  <= (mb_y != 7'd0) && (mb_x + 7'd1 < wmb) && (mbn - {7'd0, wmb} + 14'd1 >= slice_first_reg);
            avail_d  <= (mb_y != 7'd0) && (mb_x != 7'd0) && (mbn - {7'd0, wmb} - 14'd1 >= slice_first_reg);
        end

        // Shortlist of FME candidates
        if (state_reg == S_PREP) begin
            inter_first  <= lowest_set(inter_mask[2:0]);
            inter_second <= lowest_set(inter_rest[2:0]);
        end

        // Intra predictions under test
        if (state_reg == S_CSET && cnt_reg == 6'd2) begin
            pred_c <= {cpred_cr, cpred_cb};
        end
        if (state_reg == S_LSET && cnt_reg == 6'd2) begin
            pred_y <= lpred;
        end

        // Skip prediction rows
        if (state_reg == S_PREP) begin
            luma_ssd   <= 25'd0;
            chroma_ssd <= 24'd0;
        end
        if (state_reg == S_SKIP && smc_luma_valid) begin
            pred_y[128*smc_luma_row +: 128] <= smc_luma_data;
            luma_ssd <= luma_ssd + {5'd0, row_ssd_l};
        end
        if (state_reg == S_SKIP && smc_chroma_valid) begin
            for (k = 0; k < 8; k = k + 1) begin
                pred_c[8*(8*smc_chroma_row + k) +: 8]       <= smc_chroma_data[16*k +: 8];
                pred_c[512 + 8*(8*smc_chroma_row + k) +: 8] <= smc_chroma_data[16*k + 8 +: 8];
            end
            chroma_ssd <= chroma_ssd + {4'd0, row_ssd_c};
        end

        // The skip reconstruction is its prediction
        if (state_reg == S_SKIP && smc_done) begin
            rec_y[lwork_reg[0]] <= pred_y;
            rec_c[lwork_reg]    <= pred_c;
        end

        // FME prediction rows
        if (state_reg == S_PRED_RD && cnt_reg != 6'd0) begin
            if (cnt_reg <= 6'd16) begin
                pred_y[128*load_row +: 128] <= pred_rd_data;
            end else begin
                for (k = 0; k < 8; k = k + 1) begin
                    pred_c[8*(8*load_crow + k) +: 8]       <= pred_rd_data[16*k +: 8];
                    pred_c[512 + 8*(8*load_crow + k) +: 8] <= pred_rd_data[16*k + 8 +: 8];
                end
            end
        end

        // Candidate accumulators start clean
        if (state_reg == S_PRED_RD || state_reg == S_LSET || (state_reg == S_I4SRCH && cnt_reg == 6'd0 && phase_reg == PH_I4 &&
                                                              i4_blk == 4'd0)) begin
            for (k = 0; k < 4; k = k + 1) begin
                l8_bits[k] <= 10'd0;
            end
            l8_nz        <= 4'd0;
            ldc_bits     <= 10'd0;
            luma_ssd     <= 25'd0;
            cand_bad     <= 1'b0;
            cand_i4      <= 64'd0;
            cand_i4_mode <= 64'd0;
            i4_mode_bits <= 7'd0;
            cand_tc[16]  <= 5'd0;
            cand_nc[16]  <= 6'd0;
        end
        if (state_reg == S_PRED_RD || state_reg == S_CSET) begin
            cdc_bits   <= 10'd0;
            cac_bits   <= 11'd0;
            cdc_nz     <= 1'b0;
            cac_nz     <= 1'b0;
            chroma_ssd <= 24'd0;
            chroma_bad <= 1'b0;
        end

        // Intra candidates take the chosen chroma
        if (state_reg == S_LSET || (state_reg == S_I4SRCH && i4_blk == 4'd0)) begin
            cdc_bits   <= cbest_dc_bits;
            cac_bits   <= cbest_ac_bits;
            cdc_nz     <= (cbest_cbp != 2'd0);
            cac_nz     <= (cbest_cbp == 2'd2);
            chroma_ssd <= cbest_ssd;
            chroma_bad <= cbest_bad;
            for (k = 0; k < 10; k = k + 1) begin
                cand_tc[17 + k] <= cbest_tc[k];
                cand_nc[17 + k] <= cbest_nc[k];
            end
        end

        // Luma DC
        if (state_reg == S_LDC) begin
            dcy_deq     <= dc_deq_out;
            ldc_bits    <= dc_bits;
            cand_tc[16] <= dc_tc;
            cand_nc[16] <= dc_nc;
            if (dc_bad || dc_range_bad) begin
                cand_bad <= 1'b1;
            end
        end

        // Luma blocks
        if (state_reg == S_LBLK) begin
            cand_tc[{1'b0, lblk}] <= x_tc;
            cand_nc[{1'b0, lblk}] <= x_nc;
            l8_bits[lblk[3:2]] <= l8_bits[lblk[3:2]] + x_bits;
            if (x_tc != 5'd0) begin
                l8_nz[lblk[3:2]] <= 1'b1;
            end
            if (x_bad || x_range_bad) begin
                cand_bad <= 1'b1;
            end
            luma_ssd <= luma_ssd + {5'd0, x_ssd};
            for (r = 0; r < 4; r = r + 1) begin
                rec_y[lwork_reg[0]][8*(16*(4*blk_y(lblk) + r) + 4*blk_x(lblk)) +: 32] <= x_recon[32*r +: 32];
            end
        end

        // Chroma DC
        if (state_reg == S_CDC) begin
            dcc_deq[128*cnt_reg[0] +: 128] <= dc_deq_out[127:0];
            cand_tc[5'd17 + {4'd0, cnt_reg[0]}] <= dc_tc;
            cand_nc[5'd17 + {4'd0, cnt_reg[0]}] <= 6'h3F;
            cdc_bits <= cdc_bits + dc_bits;
            if (dc_tc != 5'd0) begin
                cdc_nz <= 1'b1;
            end
            if (dc_bad || dc_range_bad) begin
                chroma_bad <= 1'b1;
            end
        end

        // Chroma AC
        if (state_reg == S_CBLK) begin
            cand_tc[5'd19 + {2'd0, cnt_reg[2:0]}] <= x_tc;
            cand_nc[5'd19 + {2'd0, cnt_reg[2:0]}] <= x_nc;
            cac_bits <= cac_bits + {1'b0, x_bits};
            if (x_tc != 5'd0) begin
                cac_nz <= 1'b1;
            end
            if (x_bad || x_range_bad) begin
                chroma_bad <= 1'b1;
            end
            chroma_ssd <= chroma_ssd + {4'd0, x_ssd};
            for (r = 0; r < 4; r = r + 1) begin
                rec_c[cbank][512*cblk_cr + 8*(8*(4*cblk_y + r) + 4*cblk_x) +: 32] <= x_recon[32*r +: 32];
            end
        end

        // I4 block commit
        if (state_reg == S_I4PUT) begin
            cand_tc[{1'b0, lblk}] <= i4_best_tc;
            cand_nc[{1'b0, lblk}] <= x_nc;
            l8_bits[lblk[3:2]] <= l8_bits[lblk[3:2]] + i4_best_bits;
            if (i4_best_tc != 5'd0) begin
                l8_nz[lblk[3:2]] <= 1'b1;
            end
            if (i4_best_bad) begin
                cand_bad <= 1'b1;
            end
            luma_ssd <= luma_ssd + {5'd0, i4_best_ssd};
            cand_i4_mode[4*lblk +: 4] <= i4_best_mode;
            if (i4_best_mode == i4_pm) begin
                cand_i4[4*lblk +: 4] <= 4'd8;
                i4_mode_bits <= i4_mode_bits + 7'd1;
            end else begin
                cand_i4[4*lblk +: 4] <= (i4_best_mode < i4_pm) ? i4_best_mode : i4_best_mode - 4'd1;
                i4_mode_bits <= i4_mode_bits + 7'd4;
            end
            for (r = 0; r < 4; r = r + 1) begin
                rec_y[lwork_reg[0]][8*(16*(4*blk_y(lblk) + r) + 4*blk_x(lblk)) +: 32] <= i4_best_rec[32*r +: 32];
            end
        end
    end

    // RECORD, DEBLOCKING PARAMETERS AND CONTEXT OF THE FINAL CHOICE
    wire [134:0]       best_tc_flat;
    wire [161:0]       best_nc_flat;
    wire [49:0]        cbest_tc_flat;
    wire [59:0]        cbest_nc_flat;
    wire [`GV_R_W-1:0] rec_hdr;
    wire [`GV_F_W-1:0] rec_par;
    wire [79:0]        fin_mv_bottom;
    wire [127:0]       fin_left_y;
    wire [63:0]        fin_left_cb;
    wire [63:0]        fin_left_cr;
    wire [79:0]        fin_mv_right;
    wire [19:0]        fin_tc_right;
    wire [19:0]        fin_ctc_right;
    wire [15:0]        fin_modes_right;

    genvar gb;
    generate
        for (gb = 0; gb < 27; gb = gb + 1) begin : g_best_flat
            assign best_tc_flat[5*gb +: 5] = best_tc[gb];
            assign best_nc_flat[6*gb +: 6] = best_nc[gb];
        end
        for (gb = 0; gb < 10; gb = gb + 1) begin : g_cbest_flat
            assign cbest_tc_flat[5*gb +: 5] = cbest_tc[gb];
            assign cbest_nc_flat[6*gb +: 6] = cbest_nc[gb];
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
        .dqp          (dqp_value[6:0]),
        .slice_start  (mbn == slice_first_reg),
        .slice_end    (frame_last),
        .skip_run     (skip_run_reg),
        .end_run      (end_run),
        .end_bits     (end_bits),
        .oversize     (slice_over),
        .slice_idx    (slice_idx_reg),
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
        if (state_reg == S_DONE) begin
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
    assign mb_bits       = (fin_skip ? 13'd0 : fin_bits) + {7'd0, end_bits};

    reg [`GV_NUM_SLOTS-1:0] own_busy;
    always @* begin
        own_busy = {`GV_NUM_SLOTS{1'b0}};
        if (state_reg != S_IDLE) begin
            own_busy[slot] = 1'b1;
        end
    end
    assign busy = own_busy | out_busy;

endmodule
