+incdir+rtl/include
dv/unit/md/tb_md.sv
dv/unit/md/md_model.c
rtl/md/gv_md.v
rtl/md/gv_md_seq.v
rtl/md/gv_md_cand.v
rtl/md/gv_md_best.v
rtl/md/gv_md_final.v
rtl/md/gv_md_qp.v
rtl/md/gv_md_qpbound.v
rtl/ime/gv_me_lambda.v
rtl/md/gv_md_eval.v
rtl/md/gv_md_code.v
rtl/md/gv_md_ctx.v
rtl/md/gv_md_fit.v
rtl/md/gv_md_isrch.v
rtl/md/gv_md_pred.v
rtl/md/gv_md_i4.v
rtl/md/gv_md_mvd.v
rtl/md/gv_md_mvpred.v
rtl/md/gv_md_skipmc.v
rtl/md/gv_md_rec.v
rtl/md/gv_md_out.v
rtl/md/gv_tq.v
rtl/md/gv_tq_param.v
rtl/md/gv_tq_dc.v
rtl/md/gv_rate.v
rtl/md/gv_cavlc_len.v
rtl/md/gv_rate_nc.v
rtl/md/gv_rate_mb.v
rtl/md/gv_rate_ue_len.v
rtl/md/gv_rate_se_len.v
rtl/md/gv_intra.v
rtl/md/gv_intra4.v
rtl/md/gv_intra16.v
rtl/md/gv_intra16_row.v
rtl/md/gv_satd4x4.v
rtl/md/gv_intra4_avail.v
rtl/fme/gv_interp_luma.v
rtl/fme/gv_interp_chroma.v
rtl/common/gv_ram_1r1w.v
rtl/chk/gv_md_chk.sv
rtl/chk/gv_md_seq_chk.sv
rtl/chk/gv_intra4_chk.sv
rtl/chk/gv_intra16_chk.sv
rtl/chk/gv_tq_chk.sv
rtl/chk/gv_cavlc_len_chk.sv
rtl/chk/gv_md_code_chk.sv
rtl/chk/gv_md_drop_chk.sv
rtl/chk/gv_md_i4_chk.sv
rtl/chk/gv_md_out_chk.sv
rtl/common/gv_rst_pipe.v
