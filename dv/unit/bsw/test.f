+incdir+rtl/include
dv/unit/bsw/tb_bsw.sv
dv/unit/bsw/bsw_model.c
dv/model/gvm_bitstream.c
dv/model/gvm_tables.c
dv/model/gvm_units.c
rtl/bsw/gv_bsw.v
rtl/bsw/gv_bsw_elem.v
rtl/bsw/gv_bsw_resid.v
rtl/bsw/gv_bsw_pack.v
rtl/bsw/gv_bsw_nal.v
rtl/bsw/gv_bsw_cbp.v
rtl/bsw/gv_bsw_token.v
rtl/bsw/gv_bsw_vlc.v
rtl/common/gv_fifo.v
rtl/chk/gv_fifo_chk.sv
rtl/chk/gv_bsw_chk.sv
rtl/common/gv_rst_pipe.v
