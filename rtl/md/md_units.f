rtl/md/gv_tq.v
rtl/md/gv_tq_param.v
rtl/md/gv_tq_dc.v
rtl/md/gv_rate.v
rtl/md/gv_cavlc_len.v
rtl/md/gv_rate_nc.v
rtl/md/gv_rate_mb.v
rtl/md/gv_rate_ue_len.v
rtl/md/gv_rate_se_len.v
rtl/md/gv_intra.v
rtl/md/gv_intra4.v
rtl/md/gv_intra16.v
rtl/md/gv_intra16_row.v
rtl/md/gv_satd4x4.v
rtl/md/gv_intra4_avail.v
