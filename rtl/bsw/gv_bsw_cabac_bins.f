+incdir+rtl/include
rtl/bsw/gv_bsw_cabac_bins.v
rtl/bsw/gv_bsw_cabac_bins_nbr.v
rtl/bsw/gv_bsw_cabac_bins_blk.v
rtl/bsw/gv_bsw_cabac_bins_sig.v
rtl/bsw/gv_bsw_cabac_ctx.v
rtl/bsw/gv_bsw_cabac_rom.v
rtl/common/gv_ram_1r1w.v
