+incdir+rtl/include
dv/model/gvm_dpi_pkg.sv
dv/model/gvm_bitstream.c
dv/model/gvm_dpi.c
dv/model/gvm_encoder.c
dv/model/gvm_rc.c
dv/model/gvm_tables.c
dv/model/gvm_units.c
dv/unit/rc/tb_rc.sv
rtl/rc/gv_rc.v
rtl/rc/gv_rc_mb.v
rtl/chk/gv_rc_chk.sv
rtl/common/gv_rst_pipe.v
