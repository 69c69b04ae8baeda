+incdir+rtl/include
rtl/axi/gv_axi_wr_arb.v
rtl/bsw/gv_bsw.v
rtl/bsw/gv_bsw_cbp.v
rtl/bsw/gv_bsw_elem.v
rtl/bsw/gv_bsw_nal.v
rtl/bsw/gv_bsw_pack.v
rtl/bsw/gv_bsw_resid.v
rtl/bsw/gv_bsw_token.v
rtl/bsw/gv_bsw_vlc.v
rtl/common/gv_fifo.v
rtl/common/gv_ram_1r1w.v
rtl/common/gv_rst_hold.v
rtl/common/gv_rst_pipe.v
rtl/ctrl/gv_ctrl.v
rtl/ctrl/gv_ctrl_axil.v
rtl/ctrl/gv_ctrl_cfg.v
rtl/ctrl/gv_ctrl_regs.v
rtl/ctrl/gv_ctrl_seq.v
rtl/ctrl/gv_ctrl_slots.v
rtl/ctrl/gv_ctrl_stream.v
rtl/dbf/gv_dbf.v
rtl/dbf/gv_dbf_cqp.v
rtl/dbf/gv_dbf_filter.v
rtl/dbf/gv_dbf_tab.v
rtl/dbf/gv_dbf_wb.v
rtl/dbf/gv_dbf_work.v
rtl/fetch/gv_fetch.v
rtl/fetch/gv_fetch_q.v
rtl/fetch/gv_fetch_rd.v
rtl/md/gv_cavlc_len.v
rtl/md/gv_intra.v
rtl/md/gv_intra16.v
rtl/md/gv_intra16_row.v
rtl/md/gv_intra4.v
rtl/md/gv_intra4_avail.v
rtl/md/gv_md.v
rtl/md/gv_md_seq.v
rtl/md/gv_md_cand.v
rtl/md/gv_md_best.v
rtl/md/gv_md_final.v
rtl/md/gv_md_code.v
rtl/md/gv_md_ctx.v
rtl/md/gv_md_eval.v
rtl/md/gv_md_fit.v
rtl/md/gv_md_i4.v
rtl/md/gv_md_isrch.v
rtl/md/gv_md_mvd.v
rtl/md/gv_md_mvpred.v
rtl/md/gv_md_out.v
rtl/md/gv_md_pred.v
rtl/md/gv_md_qp.v
rtl/md/gv_md_qpbound.v
rtl/ime/gv_me_lambda.v
rtl/md/gv_md_rec.v
rtl/md/gv_rate.v
rtl/md/gv_rate_mb.v
rtl/md/gv_rate_nc.v
rtl/md/gv_rate_se_len.v
rtl/md/gv_rate_ue_len.v
rtl/md/gv_satd4x4.v
rtl/md/gv_tq.v
rtl/md/gv_tq_dc.v
rtl/md/gv_tq_param.v
rtl/odma/gv_odma.v
rtl/rc/gv_rc.v
rtl/rc/gv_rc_mb.v
rtl/rc/gv_rc_plan.v
rtl/rc/gv_rc_log2.v
rtl/top/gv_venc_top.v
