+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests
dv/tb/gv_axil_if.sv
dv/tb/gv_axi_if.sv
dv/tb/gv_tb_pkg.sv
dv/tb/tb_top.sv
dv/tb/gv_regs_dpi.c
