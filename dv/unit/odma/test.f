+incdir+rtl/include
dv/unit/odma/tb_odma.sv
rtl/odma/gv_odma.v
rtl/common/gv_fifo.v
rtl/chk/gv_fifo_chk.sv
rtl/chk/gv_odma_chk.sv
rtl/common/gv_rst_pipe.v
