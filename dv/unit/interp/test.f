+incdir+rtl/include
dv/unit/interp/tb_interp.sv
dv/unit/interp/interp_model.c
rtl/fme/gv_interp_luma.v
rtl/fme/gv_interp_chroma.v
