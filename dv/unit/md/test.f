+incdir+rtl/include
dv/unit/md/tb_md.sv
dv/unit/md/md_model.c
rtl/md/gv_md.v
rtl/md/gv_md_qp.v
rtl/md/gv_md_bits.v
rtl/md/gv_md_xform.v
rtl/md/gv_md_dc.v
rtl/md/gv_md_cavlc.v
rtl/md/gv_md_ipred.v
rtl/md/gv_md_i4.v
rtl/md/gv_md_i4pred.v
rtl/md/gv_md_satd.v
rtl/md/gv_md_mvd.v
rtl/md/gv_md_mvpred.v
rtl/md/gv_md_skipmc.v
rtl/md/gv_md_rec.v
rtl/md/gv_md_out.v
rtl/fme/gv_interp_luma.v
rtl/fme/gv_interp_chroma.v
rtl/common/gv_ram_1r1w.v
rtl/chk/gv_md_chk.sv
