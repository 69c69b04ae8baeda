+incdir+rtl/include
dv/unit/tq/tb_tq.sv
dv/unit/tq/tq_model.c
rtl/md/gv_tq.v
rtl/md/gv_tq_param.v
rtl/md/gv_tq_dc.v
rtl/chk/gv_tq_chk.sv
