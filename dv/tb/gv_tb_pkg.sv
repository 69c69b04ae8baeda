package gv_tb_pkg;
`ifdef GV_MODEL
    import gvm_dpi_pkg::*;
`endif
    `include "gv_rng.svh"
    `include "gv_axi_mem.svh"
    `include "gv_axil_master.svh"
    `include "gv_venc_env.svh"
    `include "gv_error_bound.svh"
    `include "gv_reconf_sched.svh"
endpackage
