+incdir+rtl/include
dv/model/gvm_dpi_pkg.sv
dv/model/gvm_bitstream.c
dv/model/gvm_dpi.c
dv/model/gvm_encoder.c
dv/model/gvm_rc.c
dv/model/gvm_tables.c
dv/model/gvm_units.c
dv/unit/cabacbins/tb_cabacbins.sv
rtl/bsw/gv_bsw_cabac_bins.v
rtl/bsw/gv_bsw_cabac_bins_nbr.v
rtl/bsw/gv_bsw_cabac_bins_blk.v
rtl/bsw/gv_bsw_cabac_bins_sig.v
rtl/bsw/gv_bsw_cabac.v
rtl/bsw/gv_bsw_cabac_bin.v
rtl/bsw/gv_bsw_cabac_ctx.v
rtl/bsw/gv_bsw_cabac_rom.v
rtl/bsw/gv_bsw_cabac_tab.v
rtl/bsw/gv_bsw_cabac_range.v
rtl/bsw/gv_bsw_cabac_low.v
rtl/chk/gv_bsw_cabac_chk.sv
rtl/chk/gv_bsw_cabac_bins_chk.sv
rtl/common/gv_ram_1r1w.v
