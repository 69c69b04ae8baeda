+incdir+rtl/include
dv/unit/dbf/tb_dbf.sv
rtl/dbf/gv_dbf.v
rtl/dbf/gv_dbf_wb.v
rtl/dbf/gv_dbf_work.v
rtl/dbf/gv_dbf_filter.v
rtl/dbf/gv_dbf_tab.v
rtl/dbf/gv_dbf_cqp.v
rtl/common/gv_fifo.v
rtl/common/gv_ram_1r1w.v
rtl/chk/gv_fifo_chk.sv
rtl/chk/gv_dbf_chk.sv
rtl/common/gv_rst_pipe.v
