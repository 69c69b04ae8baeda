[tasks]
slots
slots_reach
progress
progress_reach
reads
reads_reach
latency
latency_read
latency_reach
write_reach

[options]
slots: mode bmc
slots: depth 41
progress: mode bmc
progress: depth 85
slots_reach: mode bmc
slots_reach: depth 41
progress_reach: mode bmc
progress_reach: depth 75
reads: mode bmc
reads: depth 105
reads_reach: mode bmc
reads_reach: depth 95
latency: mode bmc
latency: depth 130
latency_read: mode prove
latency_reach: mode bmc
latency_reach: depth 130
write_reach: mode bmc
write_reach: depth 130
aigsmt none

[engines]
slots: abc bmc3
progress: abc bmc3
slots_reach: abc bmc3
progress_reach: abc bmc3
reads: abc bmc3
reads_reach: abc bmc3
latency: abc bmc3
latency_read: abc pdr
latency_reach: abc bmc3
write_reach: abc bmc3

[script]
slots: read_slang -D CHECK_SLOTS -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_stream_abs.sv gv_ctrl_engine_fv.sv --top gv_ctrl_engine_fv
slots_reach: read_slang -D CHECK_SLOTS -D FV_REACH -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_stream_abs.sv gv_ctrl_engine_fv.sv --top gv_ctrl_engine_fv
progress: read_slang -D CHECK_PROGRESS -G FLIGHT_BOUND=70 -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_stream_abs.sv gv_ctrl_engine_fv.sv --top gv_ctrl_engine_fv
progress_reach: read_slang -D CHECK_PROGRESS -G FLIGHT_BOUND=60 -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_stream_abs.sv gv_ctrl_engine_fv.sv --top gv_ctrl_engine_fv
reads: read_slang -D CHECK_PROGRESS -D FV_READS -G FLIGHT_BOUND=90 -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_stream_abs.sv gv_ctrl_engine_fv.sv --top gv_ctrl_engine_fv
reads_reach: read_slang -D CHECK_PROGRESS -D FV_READS -G FLIGHT_BOUND=80 -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_stream_abs.sv gv_ctrl_engine_fv.sv --top gv_ctrl_engine_fv
latency: read_slang -D CHECK_LATENCY -D FV_READS -G NUM_STREAMS=4 -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_stream_abs.sv gv_ctrl_engine_fv.sv --top gv_ctrl_engine_fv
latency_read: read_slang -D CHECK_LATENCY -D FV_READS -D FV_READ_ONLY -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_stream_abs.sv gv_ctrl_engine_fv.sv --top gv_ctrl_engine_fv
latency_reach: read_slang -D CHECK_LATENCY -D FV_READS -D FV_LONGEST_READ -G NUM_STREAMS=4 -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_stream_abs.sv gv_ctrl_engine_fv.sv --top gv_ctrl_engine_fv
write_reach: read_slang -D CHECK_LATENCY -D FV_READS -D FV_LONGEST -G NUM_STREAMS=4 -G WRITE_BOUND=37 -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_stream_abs.sv gv_ctrl_engine_fv.sv --top gv_ctrl_engine_fv
prep
flatten
memory_map -formal
techmap
opt -fast
setundef -undriven -anyseq

[files]
../../rtl/include/gv_defs.vh
../../rtl/common/gv_rst_pipe.v
../../rtl/common/gv_ram_1r1w.v
../../rtl/ctrl/gv_ctrl.v
../../rtl/ctrl/gv_ctrl_axil.v
../../rtl/ctrl/gv_ctrl_regs.v
../../rtl/ctrl/gv_ctrl_seq.v
../../rtl/ctrl/gv_ctrl_slots.v
gv_ctrl_stream_abs.sv
gv_ctrl_engine_fv.sv
