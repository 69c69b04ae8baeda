+incdir+rtl/include
dv/unit/intra/tb_intra.sv
dv/unit/intra/intra_model.c
rtl/md/gv_intra.v
rtl/md/gv_intra4.v
rtl/md/gv_intra16.v
rtl/md/gv_intra16_row.v
rtl/md/gv_satd4x4.v
rtl/chk/gv_intra4_chk.sv
rtl/chk/gv_intra16_chk.sv
