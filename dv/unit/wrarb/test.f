+incdir+rtl/include
dv/unit/wrarb/tb_wrarb.sv
rtl/axi/gv_axi_wr_arb.v
rtl/chk/gv_axi_wr_arb_chk.sv
rtl/common/gv_rst_pipe.v
