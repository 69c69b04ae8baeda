+incdir+dv/tb
dv/tb/gv_axil_if.sv
dv/tb/gv_axi_if.sv
dv/tb/gv_tb_pkg.sv
dv/tb/gv_tb_selftest_pkg.sv
dv/tb/gv_tb_axil_regs.sv
dv/tb/tb_selftest.sv
dv/tb/gv_regs_dpi.c
