// Handshake, release and budget checks bound into gv_md
`include "gv_defs.vh"

module gv_md_chk #(
    parameter INTER_ENABLE = 1
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [`GV_NUM_SLOTS-1:0]     slot_kill,
    input wire [`GV_NUM_SLOTS-1:0]     busy,
    input wire                         in_valid,
    input wire                         in_ready,
    input wire                         bsw_valid,
    input wire                         bsw_ready,
    input wire [`GV_TOK_W-1:0]         bsw_tok,
    input wire                         bsw_buf,
    input wire [`GV_R_W-1:0]           bsw_hdr,
    input wire                         dbf_valid,
    input wire                         dbf_ready,
    input wire [`GV_TOK_W-1:0]         dbf_tok,
    input wire                         dbf_buf,
    input wire [`GV_F_W-1:0]           dbf_par,
    input wire                         done_valid,
    input wire [`GV_TOK_W-1:0]         done_tok,
    input wire                         src_release,
    input wire                         win_done,
    input wire                         mb_bits_valid,
    input wire                         win_rd_valid,
    input wire [4:0]                   state_reg,
    input wire                         skip_pend_reg,
    input wire [5:0]                   cnt_reg,
    input wire                         pframe,
    input wire [1:0]                   cand_idx,
    input wire [1:0]                   inter_step_reg,
    input wire                         skip_luma_valid,
    input wire [3:0]                   skip_luma_row,
    input wire                         skip_chroma_valid,
    input wire [2:0]                   skip_chroma_row,
    input wire                         i4_srch_valid,
    input wire                         i4_srch_done,
    input wire                         i16_idle,
    input wire [3:0]                   lanes_reg,
    input wire                         isrch_ready,
    input wire                         out_lvl_en,
    input wire                         out_rec_en,
    input wire                         out_commit
);

    localparam [4:0] S_IDLE  = 5'd0;
    localparam [4:0] S_LOAD  = 5'd1;
    localparam [4:0] S_PRED_RD = 5'd4;
    localparam [4:0] S_EVAL  = 5'd10;
    localparam [4:0] S_FINAL = 5'd19;
    localparam [4:0] S_ABORT = 5'd23;
    localparam MB_BUDGET = 640;

    default clocking cb @(posedge clk); endclocking

    // RESET AS THE UNIT TOOK IT
    // disable iff reads rst_n after the edge, when a one-cycle reset has
    // already ended. The copy taken at the edge turns that edge off as well.
    reg rst_sampled_reg;

    always @(posedge clk) begin
        rst_sampled_reg <= rst_n;
    end

    default disable iff (!rst_n || !rst_sampled_reg);

    wire bsw_killed = slot_kill[bsw_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]];
    wire dbf_killed = slot_kill[dbf_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]];
    wire done_killed = slot_kill[done_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]];

    // OUTPUT HANDSHAKES
    a_bsw_stable: assert property (bsw_valid && !bsw_ready && !bsw_killed
                                   |=> bsw_valid && $stable(bsw_tok) && $stable(bsw_buf) && $stable(bsw_hdr)
                                       || slot_kill != 0);
    a_dbf_stable: assert property (dbf_valid && !dbf_ready && !dbf_killed
                                   |=> dbf_valid && $stable(dbf_tok) && $stable(dbf_buf) && $stable(dbf_par)
                                       || slot_kill != 0);

    // A record is either a skip or coded, never both
    a_skip_coded: assert property (bsw_valid |-> !(bsw_hdr[`GV_R_SKIP] && (bsw_hdr[`GV_R_INTRA] || bsw_hdr[`GV_R_PCM])));
    a_skip_bits:  assert property (bsw_valid && bsw_hdr[`GV_R_SKIP] |-> bsw_hdr[`GV_R_EST_BITS_LSB +: 13] == 13'd0);

    // RELEASES AND DONE
    a_done_pulses: assert property (done_valid |-> src_release && mb_bits_valid);
    a_done_alone:  assert property (src_release || mb_bits_valid |-> done_valid);
    a_done_window: assert property (done_valid |-> win_done == (INTER_ENABLE != 0));
    a_done_kill:   assert property (done_valid |-> !done_killed);
    a_in_idle:     assert property (in_ready |-> state_reg == S_IDLE);
    a_busy:        assert property (state_reg != S_IDLE |-> busy != 0);

    // Without the inter path the window port stays quiet
    generate
        if (INTER_ENABLE == 0) begin : g_no_inter
            a_no_window: assert property (!win_rd_valid);
        end
    endgenerate

    // P_Skip holds the best cost before any comparison
    a_skip_first: assert property (state_reg == S_EVAL |-> !skip_pend_reg);

    // Every P macroblock codes its three shortlisted FME candidates in rising index order
    a_inter_order: assert property (state_reg == S_EVAL ##1 state_reg == S_PRED_RD |-> cand_idx > $past(cand_idx));
    a_inter_steps: assert property (inter_step_reg <= 2'd2);
    a_inter_three: assert property (state_reg == S_FINAL && pframe |-> inter_step_reg == 2'd2);

    // A P_Skip row is compared with a source row that is already loaded
    a_skip_src_y: assert property (state_reg == S_LOAD && skip_luma_valid |-> cnt_reg >= {2'd0, skip_luma_row} + 6'd2);
    a_skip_src_c: assert property (state_reg == S_LOAD && skip_chroma_valid |-> cnt_reg >= {3'd0, skip_chroma_row} + 6'd18);

    // Decision budget from acceptance to the final record or the abandon, output waits excluded
    a_budget: assert property (in_valid && in_ready && slot_kill == 0
                               |-> ##[1:MB_BUDGET] (state_reg == S_FINAL || state_reg == S_IDLE || state_reg == S_ABORT));

    // ABANDONED MACROBLOCK
    reg [3:0] srch_count;

    always @(posedge clk) begin
        if (!rst_n) begin
            srch_count <= 4'd0;
        end else begin
            srch_count <= srch_count + {3'd0, i4_srch_valid} - {3'd0, i4_srch_done};
        end
    end

    wire aborting = (state_reg == S_ABORT);

    a_abort_search: assert property (aborting |-> !i4_srch_valid);
    a_abort_output: assert property (aborting |-> !out_lvl_en && !out_rec_en && !out_commit);
    a_abort_skip:   assert property (aborting |-> !skip_luma_valid && !skip_chroma_valid);
    a_abort_ready:  assert property (aborting && !isrch_ready |=> !isrch_ready);
    a_abort_ends:   assert property ($fell(aborting) |-> i16_idle && srch_count == 4'd0);
    a_lanes_count:  assert property (i4_srch_done |-> lanes_reg != 4'd0);

endmodule

bind gv_md gv_md_chk #(
    .INTER_ENABLE (INTER_ENABLE)
) u_gv_md_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .slot_kill         (slot_kill),
    .busy              (busy),
    .in_valid          (in_valid),
    .in_ready          (in_ready),
    .bsw_valid         (bsw_valid),
    .bsw_ready         (bsw_ready),
    .bsw_tok           (bsw_tok),
    .bsw_buf           (bsw_buf),
    .bsw_hdr           (bsw_hdr),
    .dbf_valid         (dbf_valid),
    .dbf_ready         (dbf_ready),
    .dbf_tok           (dbf_tok),
    .dbf_buf           (dbf_buf),
    .dbf_par           (dbf_par),
    .done_valid        (done_valid),
    .done_tok          (done_tok),
    .src_release       (src_release),
    .win_done          (win_done),
    .mb_bits_valid     (mb_bits_valid),
    .win_rd_valid      (win_rd_valid),
    .state_reg         (u_seq.state_reg),
    .skip_pend_reg     (u_seq.skip_pend_reg),
    .cnt_reg           (u_seq.cnt_reg),
    .pframe            (u_seq.pframe),
    .cand_idx          (u_seq.cand_idx),
    .inter_step_reg    (u_seq.inter_step_reg),
    .skip_luma_valid   (u_cand.skip_luma_valid),
    .skip_luma_row     (u_cand.skip_luma_row),
    .skip_chroma_valid (u_cand.skip_chroma_valid),
    .skip_chroma_row   (u_cand.skip_chroma_row),
    .i4_srch_valid     (u_cand.i4_srch_valid),
    .i4_srch_done      (u_cand.i4_srch_done),
    .i16_idle          (i16_idle),
    .lanes_reg         (u_cand.u_isrch.lanes_reg),
    .isrch_ready       (isrch_ready),
    .out_lvl_en        (u_final.out_lvl_en),
    .out_rec_en        (u_final.out_rec_en),
    .out_commit        (u_final.out_commit)
);
