+incdir+rtl/include
dv/unit/rate/tb_rate.sv
dv/unit/rate/rate_model.c
rtl/md/gv_rate.v
rtl/md/gv_cavlc_len.v
rtl/md/gv_rate_nc.v
rtl/md/gv_rate_mb.v
rtl/md/gv_rate_ue_len.v
rtl/md/gv_rate_se_len.v
rtl/chk/gv_cavlc_len_chk.sv
