+incdir+rtl/include
+define+GV_TB_SINGLE
dv/unit/ctrl/tb_ctrl.sv
rtl/ctrl/gv_ctrl_axil.v
rtl/ctrl/gv_ctrl_cfg.v
rtl/ctrl/gv_ctrl_regs.v
rtl/ctrl/gv_ctrl_seq.v
rtl/ctrl/gv_ctrl_slots.v
rtl/ctrl/gv_ctrl_stream.v
rtl/ctrl/gv_ctrl.v
rtl/chk/gv_ctrl_cfg_chk.sv
rtl/chk/gv_ctrl_chk.sv
rtl/chk/gv_ctrl_stream_chk.sv
rtl/common/gv_rst_pipe.v
