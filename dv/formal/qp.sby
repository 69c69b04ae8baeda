[tasks]
request
rate
slots
md

[options]
mode prove
request: depth 6
rate: aigsmt none

[engines]
request: smtbmc bitwuzla
rate: abc pdr
slots: abc pdr
md: abc pdr

[script]
request: read_slang -D CHECK_QP_REQUEST -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_cfg.v gv_ctrl_stream.v gv_ctrl_qp_fv.sv --top gv_ctrl_qp_fv
rate: read_slang -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_rc.v gv_rc_log2.v gv_rc_mb.v gv_rc_plan.v gv_rc_qp_fv.sv --top gv_rc_qp_fv
slots: read_slang -D CHECK_QP_SLOTS -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_cfg.v gv_ctrl_stream.v gv_ctrl_qp_fv.sv --top gv_ctrl_qp_fv
md: read_slang -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ram_1p.v gv_fifo.v gv_cavlc_len.v gv_intra.v gv_intra16.v gv_intra16_row.v gv_intra4.v gv_intra4_avail.v gv_md.v gv_md_seq.v gv_md_cand.v gv_md_best.v gv_md_final.v gv_md_code.v gv_md_ctx.v gv_md_eval.v gv_md_fit.v gv_md_i4.v gv_md_isrch.v gv_md_mvd.v gv_md_mvpred.v gv_md_out.v gv_md_pred.v gv_md_qp.v gv_md_qpbound.v gv_md_rec.v gv_md_skipmc.v gv_rate.v gv_rate_mb.v gv_rate_nc.v gv_rate_se_len.v gv_rate_ue_len.v gv_satd4x4.v gv_tq.v gv_tq_dc.v gv_tq_param.v gv_me_lambda.v gv_interp_luma.v gv_interp_chroma.v gv_md_qp_fv.sv --top gv_md_qp_fv
# A cut output takes a free value in every cycle, which only adds behaviour. The request task cuts
# the engine's read turn, the job word and the slot table, and md the candidate, best-choice,
# output-buffer and record units.
request: cutpoint w:u_dut.rd_go w:u_dut.job_rd_data w:u_dut.u_slots.free_slot w:u_dut.u_slots.free_found w:u_dut.u_slots.slot_used w:u_dut.u_slots.slot_kill w:u_dut.u_slots.desc_flat w:u_dut.u_slots.slot_mbs w:u_dut.u_slots.cpl_found w:u_dut.u_slots.cpl_pick_qp_sum w:u_dut.u_slots.cpl_slot w:u_dut.u_slots.cpl_status w:u_dut.u_slots.cpl_stream w:u_dut.u_slots.cpl_intra w:u_dut.u_slots.cpl_nmb w:u_dut.u_slots.cpl_bits w:u_dut.u_slots.cpl_bytes w:u_dut.u_slots.cpl_offset w:u_dut.u_slots.cpl_oversize
md: cutpoint w:u_dut.u_cand.win_rd_valid w:u_dut.u_cand.win_rd_chroma w:u_dut.u_cand.win_rd_dy w:u_dut.u_cand.win_rd_dx w:u_dut.u_cand.src_y w:u_dut.u_cand.src_c w:u_dut.u_cand.skip_vector w:u_dut.u_cand.part_valid w:u_dut.u_cand.part_total w:u_dut.u_cand.mvd_x w:u_dut.u_cand.mvd_y w:u_dut.u_cand.smc_idle w:u_dut.u_cand.smc_done w:u_dut.u_cand.skip_ssd_l w:u_dut.u_cand.skip_ssd_c w:u_dut.u_cand.i16_idle w:u_dut.u_cand.isrch_ready w:u_dut.u_cand.isrch_empty w:u_dut.u_cand.i16_pick w:u_dut.u_cand.c_pick w:u_dut.u_cand.i4_done_mb w:u_dut.u_cand.main_issue w:u_dut.u_cand.code_idle w:u_dut.u_cand.code_empty w:u_dut.u_cand.dcy_ready w:u_dut.u_cand.dcc_ready w:u_dut.u_cand.ev_cbp w:u_dut.u_cand.ev_mbtype w:u_dut.u_cand.ev_dqp w:u_dut.u_cand.dqp_value w:u_dut.u_cand.ev_bits w:u_dut.u_cand.ev_j w:u_dut.u_cand.ev_valid w:u_dut.u_cand.ev_done w:u_dut.u_cand.i4_codes w:u_dut.u_cand.i4_modes w:u_dut.u_cand.i4_tc_flat w:u_dut.u_cand.i4_nc_flat w:u_dut.u_cand.cand_tc_flat w:u_dut.u_cand.cand_nc_flat w:u_dut.u_cand.cdc_nz w:u_dut.u_cand.cac_nz w:u_dut.u_cand.cdc_bits w:u_dut.u_cand.cac_bits w:u_dut.u_cand.chroma_ssd w:u_dut.u_cand.cbest_cbp w:u_dut.u_cand.cbest_tc_flat w:u_dut.u_cand.cbest_nc_flat w:u_dut.u_cand.i4_rec w:u_dut.u_cand.i4_lvl_rd_data w:u_dut.u_cand.rec_y_best w:u_dut.u_cand.rec_c_best w:u_dut.u_cand.wl_rd_data
md: cutpoint w:u_dut.u_best.coded w:u_dut.u_best.lbest_reg w:u_dut.u_best.region w:u_dut.u_best.cbest_reg w:u_dut.u_best.skip_bank_reg w:u_dut.u_best.chroma_keep w:u_dut.u_best.best_skip w:u_dut.u_best.best_intra w:u_dut.u_best.best_i16 w:u_dut.u_best.best_mbtype w:u_dut.u_best.best_sub w:u_dut.u_best.best_i4 w:u_dut.u_best.best_i4_mode w:u_dut.u_best.best_cbp w:u_dut.u_best.best_dqp w:u_dut.u_best.best_nmvd w:u_dut.u_best.best_mvd w:u_dut.u_best.best_mv w:u_dut.u_best.best_tc_flat w:u_dut.u_best.best_nc_flat w:u_dut.u_best.macroblock_layer w:u_dut.u_best.best_from_i4 w:u_dut.u_best.cbest_mode w:u_dut.u_best.pcm_pick_reg
md: cutpoint w:u_dut.u_final.u_out.busy w:u_dut.u_final.u_out.free_valid w:u_dut.u_final.u_out.bsw_valid w:u_dut.u_final.u_out.bsw_tok w:u_dut.u_final.u_out.bsw_buf w:u_dut.u_final.u_out.bsw_hdr w:u_dut.u_final.u_out.lvl_rd_data w:u_dut.u_final.u_out.dbf_valid w:u_dut.u_final.u_out.dbf_tok w:u_dut.u_final.u_out.dbf_buf w:u_dut.u_final.u_out.dbf_par w:u_dut.u_final.u_out.rec_rd_data
md: cutpoint w:u_dut.u_final.u_rec.hdr w:u_dut.u_final.u_rec.par w:u_dut.u_final.u_rec.lb_pix w:u_dut.u_final.u_rec.lb_info w:u_dut.u_final.u_rec.mv_bottom w:u_dut.u_final.u_rec.left_y w:u_dut.u_final.u_rec.left_cb w:u_dut.u_final.u_rec.left_cr w:u_dut.u_final.u_rec.mv_right w:u_dut.u_final.u_rec.tc_right w:u_dut.u_final.u_rec.ctc_right w:u_dut.u_final.u_rec.modes_right
prep
flatten
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/gv_defs.vh
../../rtl/include/gv_md_states.vh
../../rtl/common/gv_rst_pipe.v
../../rtl/common/gv_ram_1r1w.v
../../rtl/common/gv_ram_1p.v
../../rtl/common/gv_fifo.v
../../rtl/ctrl/gv_ctrl.v
../../rtl/ctrl/gv_ctrl_axil.v
../../rtl/ctrl/gv_ctrl_regs.v
../../rtl/ctrl/gv_ctrl_seq.v
../../rtl/ctrl/gv_ctrl_slots.v
../../rtl/ctrl/gv_ctrl_cfg.v
../../rtl/ctrl/gv_ctrl_stream.v
../../rtl/rc/gv_rc.v
../../rtl/rc/gv_rc_log2.v
../../rtl/rc/gv_rc_mb.v
../../rtl/rc/gv_rc_plan.v
../../rtl/md/gv_cavlc_len.v
../../rtl/md/gv_intra.v
../../rtl/md/gv_intra16.v
../../rtl/md/gv_intra16_row.v
../../rtl/md/gv_intra4.v
../../rtl/md/gv_intra4_avail.v
../../rtl/md/gv_md.v
../../rtl/md/gv_md_seq.v
../../rtl/md/gv_md_cand.v
../../rtl/md/gv_md_best.v
../../rtl/md/gv_md_final.v
../../rtl/md/gv_md_code.v
../../rtl/md/gv_md_ctx.v
../../rtl/md/gv_md_eval.v
../../rtl/md/gv_md_fit.v
../../rtl/md/gv_md_i4.v
../../rtl/md/gv_md_isrch.v
../../rtl/md/gv_md_mvd.v
../../rtl/md/gv_md_mvpred.v
../../rtl/md/gv_md_out.v
../../rtl/md/gv_md_pred.v
../../rtl/md/gv_md_qp.v
../../rtl/md/gv_md_qpbound.v
../../rtl/md/gv_md_rec.v
../../rtl/md/gv_md_skipmc.v
../../rtl/md/gv_rate.v
../../rtl/md/gv_rate_mb.v
../../rtl/md/gv_rate_nc.v
../../rtl/md/gv_rate_se_len.v
../../rtl/md/gv_rate_ue_len.v
../../rtl/md/gv_satd4x4.v
../../rtl/md/gv_tq.v
../../rtl/md/gv_tq_dc.v
../../rtl/md/gv_tq_param.v
../../rtl/ime/gv_me_lambda.v
../../rtl/fme/gv_interp_luma.v
../../rtl/fme/gv_interp_chroma.v
gv_ctrl_qp_fv.sv
gv_rc_qp_fv.sv
gv_md_qp_fv.sv
