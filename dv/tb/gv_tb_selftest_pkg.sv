package gv_tb_selftest_pkg;
    import gv_tb_pkg::*;
    `include "gv_tb_axi_driver.svh"
endpackage
