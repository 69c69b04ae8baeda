dv/model/gvm_dpi_pkg.sv
dv/model/gvm_bitstream.c
dv/model/gvm_dpi.c
dv/model/gvm_encoder.c
dv/model/gvm_rc.c
dv/model/gvm_tables.c
dv/model/gvm_units.c
dv/unit/cabacrate/tb_cabacrate.sv
-f rtl/md/gv_rate_cabac.f
rtl/chk/gv_rate_cabac_chk.sv
