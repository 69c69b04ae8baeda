[tasks]
slots
slots_reach
progress
progress_reach

[options]
slots: mode bmc
slots: depth 41
progress: mode bmc
progress: depth 61
slots_reach: mode bmc
slots_reach: depth 41
progress_reach: mode bmc
progress_reach: depth 61
aigsmt none

[engines]
slots: abc bmc3
progress: abc bmc3
slots_reach: abc bmc3
progress_reach: abc bmc3

[script]
slots: read_slang -D CHECK_SLOTS -I . gv_defs.vh gv_rst_pipe.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_stream_abs.sv gv_ctrl_engine_fv.sv --top gv_ctrl_engine_fv
slots_reach: read_slang -D CHECK_SLOTS -D FV_REACH -I . gv_defs.vh gv_rst_pipe.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_stream_abs.sv gv_ctrl_engine_fv.sv --top gv_ctrl_engine_fv
progress: read_slang -D CHECK_PROGRESS -G FLIGHT_BOUND=36 -I . gv_defs.vh gv_rst_pipe.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_stream_abs.sv gv_ctrl_engine_fv.sv --top gv_ctrl_engine_fv
progress_reach: read_slang -D CHECK_PROGRESS -G FLIGHT_BOUND=35 -I . gv_defs.vh gv_rst_pipe.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_stream_abs.sv gv_ctrl_engine_fv.sv --top gv_ctrl_engine_fv
prep
flatten
memory_map -formal
techmap
opt -fast
setundef -undriven -anyseq

[files]
../../rtl/include/gv_defs.vh
../../rtl/common/gv_rst_pipe.v
../../rtl/ctrl/gv_ctrl.v
../../rtl/ctrl/gv_ctrl_axil.v
../../rtl/ctrl/gv_ctrl_regs.v
../../rtl/ctrl/gv_ctrl_seq.v
../../rtl/ctrl/gv_ctrl_slots.v
gv_ctrl_stream_abs.sv
gv_ctrl_engine_fv.sv
