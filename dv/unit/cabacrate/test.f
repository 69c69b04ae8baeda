dv/model/gvm_dpi_pkg.sv
dv/model/gvm_bitstream.c
dv/model/gvm_dpi.c
dv/model/gvm_encoder.c
dv/model/gvm_rc.c
dv/model/gvm_tables.c
dv/model/gvm_units.c
dv/unit/cabacrate/tb_cabacrate.sv
rtl/md/gv_rate_cabac.v
rtl/md/gv_rate_cabac_scan.v
rtl/md/gv_rate_cabac_seq.v
rtl/md/gv_rate_cabac_sum.v
rtl/md/gv_rate_cabac_step.v
rtl/md/gv_rate_cabac_run.v
rtl/md/gv_rate_cabac_cost.v
rtl/chk/gv_rate_cabac_chk.sv
