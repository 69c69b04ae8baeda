rtl/md/gv_rate_cabac.v
rtl/md/gv_rate_cabac_scan.v
rtl/md/gv_rate_cabac_seq.v
rtl/md/gv_rate_cabac_sum.v
rtl/md/gv_rate_cabac_step.v
rtl/md/gv_rate_cabac_run.v
rtl/md/gv_rate_cabac_cost.v
