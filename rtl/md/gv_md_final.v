// Slice fit, record and output copy of the final mode decision choice
`include "gv_defs.vh"

module gv_md_final #(
    parameter INTER_ENABLE = 1
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [`GV_NUM_SLOTS-1:0]            slot_kill,
    output wire [`GV_NUM_SLOTS-1:0]            out_busy,

    // SEQUENCE
    input  wire [4:0]                          state,
    input  wire [5:0]                          cnt,
    input  wire                                killed,
    input  wire [`GV_TOK_W-1:0]                tok,
    input  wire [`GV_D_W-1:0]                  desc,
    input  wire                                pframe,
    input  wire [5:0]                          qp,
    input  wire                                frame_start,
    input  wire [5:0]                          frame_qp,
    output wire                                out_free_valid,

    // SLICE STATE
    output wire [5:0]                          qp_pred,
    output wire [13:0]                         skip_run,
    output wire [13:0]                         slice_first,
    output wire                                refit,
    output wire [12:0]                         pcm_bits,

    // BEST CANDIDATE
    input  wire                                pcm_pick,
    input  wire                                best_skip,
    input  wire                                best_intra,
    input  wire                                best_i16,
    input  wire [4:0]                          best_mbtype,
    input  wire [7:0]                          best_sub,
    input  wire [63:0]                         best_i4,
    input  wire [63:0]                         best_i4_mode,
    input  wire [5:0]                          best_cbp,
    input  wire                                best_dqp,
    input  wire [4:0]                          best_nmvd,
    input  wire [351:0]                        best_mvd,
    input  wire [319:0]                        best_mv,
    input  wire [134:0]                        best_tc_flat,
    input  wire [161:0]                        best_nc_flat,
    input  wire [12:0]                         best_bits,
    input  wire                                best_from_i4,
    input  wire [1:0]                          cbest_mode,
    input  wire [1:0]                          cbest_cbp,
    input  wire [49:0]                         cbest_tc_flat,
    input  wire [59:0]                         cbest_nc_flat,
    input  wire signed [6:0]                   dqp_value,

    // SAMPLES AND LEVELS
    input  wire [2047:0]                       src_y,
    input  wire [1023:0]                       src_c,
    input  wire [2047:0]                       i4_rec,
    input  wire [2047:0]                       rec_y_best,
    input  wire [1023:0]                       rec_c_best,
    input  wire [255:0]                        i4_lvl_rd_data,
    input  wire [255:0]                        wl_rd_data,

    // CONTEXT OF THE FINAL CHOICE
    output wire                                fin_intra,
    output wire [255:0]                        lb_pix_wr,
    output wire [136:0]                        lb_info_wr,
    output wire [127:0]                        fin_left_y,
    output wire [63:0]                         fin_left_cb,
    output wire [63:0]                         fin_left_cr,
    output wire [79:0]                         fin_mv_right,
    output wire [19:0]                         fin_tc_right,
    output wire [19:0]                         fin_ctc_right,
    output wire [15:0]                         fin_modes_right,

    // RELEASES, DONE AND BITS
    output wire                                src_release,
    output wire                                pred_release,
    output wire                                win_done,
    output wire                                done_valid,
    output wire [`GV_TOK_W-1:0]                done_tok,
    output wire [`GV_MDI_W-1:0]                done_info,
    output wire                                mb_bits_valid,
    output wire [`GV_SLOT_W-1:0]               mb_bits_slot,
    output wire [12:0]                         mb_bits,
    output wire [5:0]                          mb_bits_qp,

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

    `include "gv_md_states.vh"

    wire [`GV_SLOT_W-1:0] slot = tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];
    wire [13:0]           mbn  = tok[`GV_TOK_MBN_LSB +: 14];

    integer k;

    // SLICE FIT
    wire        final_pcm;
    wire        fin_skip;
    wire        fin_dqp;
    wire [5:0]  fin_qp;
    wire [12:0] fin_bits;
    wire [4:0]  pcm_mbtype;
    wire [13:0] end_run;
    wire [5:0]  end_bits;
    wire [5:0]  own_bits;
    wire        slice_over;
    wire [13:0] slice_idx;
    wire        frame_last = tok[`GV_TOK_FRM_LAST];

    assign fin_intra = final_pcm || best_intra;
    wire        refit_take = (state == S_FINAL) && refit;

    gv_md_fit u_fit (
        .clk         (clk),
        .rst_n       (rst_n),
        .frame_start (frame_start),
        .frame_qp    (frame_qp),
        .header_load (state == S_LOAD && cnt == 6'd24 && tok[`GV_TOK_FRM_FIRST]),
        .refit_take  (refit_take),
        .commit      (state == S_DONE),
        .desc        (desc),
        .pframe      (pframe),
        .mbn         (mbn),
        .frame_last  (frame_last),
        .qp          (qp),
        .pcm_pick    (pcm_pick),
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
    reg          out_lvl_en;
    reg  [4:0]   out_lvl_blk;
    reg  [255:0] out_lvl_data;
    reg          out_rec_en;
    reg  [4:0]   out_rec_row;
    reg  [127:0] out_rec_data;
    reg          out_commit;
    reg  [`GV_R_W-1:0] hdr_reg;
    reg  [`GV_F_W-1:0] par_reg;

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
        .commit_tok    (tok),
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
        out_rec_row = cnt[4:0];
        out_rec_data = 128'd0;
        if (state == S_COPY) begin
            // PCM samples go into the level buffer, one byte per 16-bit level
            if (final_pcm) begin
                out_lvl_en = (cnt < 6'd24);
                out_lvl_blk = cnt[4:0];
                for (k = 0; k < 16; k = k + 1) begin
                    if (cnt < 6'd16) begin
                        out_lvl_data[16*k +: 16] = {8'd0, src_y[8*(16*cnt[3:0] + k) +: 8]};
                    end else begin
                        out_lvl_data[16*k +: 16] = {8'd0, src_c[512*cnt[2] + 128*cnt[1:0] + 8*k +: 8]};
                    end
                end
            end else begin
                out_lvl_en = copy_lvl_d;
            end
            out_rec_en = (cnt < 6'd24);
            for (k = 0; k < 16; k = k + 1) begin
                if (cnt < 6'd16) begin
                    out_rec_data[8*k +: 8] = final_y[8*(16*cnt[3:0] + k) +: 8];
                end else begin
                    out_rec_data[8*k +: 8] = final_c[512*k[0] + 8*(8*cnt[2:0] + k/2) +: 8];
                end
            end
        end
    end

    // COPY SEQUENCE
    // Levels come from a RAM one cycle after their address, so their write trails the copy count
    always @(posedge clk) begin
        if (!rst_n) begin
            out_commit <= 1'b0;
            copy_lvl_d <= 1'b0;
        end else begin
            out_commit <= (state == S_DONE) && !killed;
            copy_lvl_d <= (state == S_COPY) && !killed && (cnt < 6'd27);
        end
        if (state == S_COPY && !killed) begin
            copy_blk_d <= cnt[4:0];
        end
    end

    // RECORD, DEBLOCKING PARAMETERS AND CONTEXT OF THE FINAL CHOICE
    wire [`GV_R_W-1:0] rec_hdr;
    wire [`GV_F_W-1:0] rec_par;
    wire [79:0]        fin_mv_bottom;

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
        if (state == S_FINAL) begin
            hdr_reg <= rec_hdr;
            par_reg <= rec_par;
        end
    end

    // RELEASES, DONE AND BITS
    wire finish = (state == S_DONE) && !killed;
    assign src_release   = finish;
    assign pred_release  = finish && pframe;
    assign win_done      = finish && (INTER_ENABLE != 0);
    assign done_valid    = finish;
    assign done_tok      = tok;
    assign done_info     = {!fin_intra, fin_mv_bottom};
    assign mb_bits_valid = finish;
    assign mb_bits_slot  = slot;
    assign mb_bits       = (fin_skip ? 13'd0 : fin_bits) + {7'd0, end_bits} + {7'd0, own_bits};
    assign mb_bits_qp    = hdr_reg[`GV_R_QP_LSB +: 6];

endmodule
