rtl/bsw/gv_bsw_cabac.v
rtl/bsw/gv_bsw_cabac_bin.v
rtl/bsw/gv_bsw_cabac_ctx.v
rtl/bsw/gv_bsw_cabac_rom.v
rtl/bsw/gv_bsw_cabac_tab.v
rtl/bsw/gv_bsw_cabac_range.v
rtl/bsw/gv_bsw_cabac_low.v
