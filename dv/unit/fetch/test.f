+incdir+rtl/include
dv/unit/fetch/tb_fetch.sv
rtl/fetch/gv_fetch.v
rtl/fetch/gv_fetch_q.v
rtl/fetch/gv_fetch_rd.v
rtl/fetch/gv_fetch_win.v
rtl/fetch/gv_fetch_win_addr.v
rtl/fetch/gv_fetch_win_align.v
rtl/common/gv_fifo.v
rtl/common/gv_ram_1r1w.v
rtl/chk/gv_fifo_chk.sv
rtl/chk/gv_fetch_chk.sv
rtl/chk/gv_fetch_win_chk.sv
rtl/common/gv_rst_pipe.v
