package gv_tb_selftest_pkg;
    import gv_tb_pkg::*;
    `include "gv_tb_axi_driver.svh"
    `include "gv_tb_rule_plants.svh"
endpackage
