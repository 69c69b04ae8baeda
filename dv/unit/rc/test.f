+incdir+rtl/include
dv/unit/rc/tb_rc.sv
rtl/rc/gv_rc.v
rtl/rc/gv_rc_mb.v
rtl/chk/gv_rc_chk.sv
