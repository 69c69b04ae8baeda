+define+GV_MODEL
+incdir+dv/model
dv/model/gvm_dpi_pkg.sv
dv/model/gvm_bitstream.c
dv/model/gvm_dpi.c
dv/model/gvm_encoder.c
dv/model/gvm_rc.c
dv/model/gvm_tables.c
dv/model/gvm_units.c
-f dv/tb/tb_top.f
