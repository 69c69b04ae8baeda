[tasks]
records
records_reach
progress
progress_reach
progress_reads
progress_reads_reach
progress_reads_enabled
stall

[options]
records: mode prove
records_reach: mode cover
records_reach: depth 18
progress: mode bmc
progress: depth 41
progress_reach: mode bmc
progress_reach: depth 41
progress_reach: aigsmt none
progress_reads: mode prove
progress_reads: depth 58
progress_reads_reach: mode bmc
progress_reads_reach: depth 70
progress_reads_reach: aigsmt none
progress_reads_enabled: mode bmc
progress_reads_enabled: depth 60
progress_reads_enabled: aigsmt none
stall: mode prove
stall: depth 20
stall: vcd off

[engines]
records: abc pdr
records_reach: smtbmc yices
progress: abc bmc3
progress_reach: abc bmc3
progress_reads: smtbmc yices
progress_reads_reach: abc bmc3
progress_reads_enabled: abc bmc3
stall: smtbmc bitwuzla

[script]
records: read_slang -D CHECK_JOBS -I . gv_defs.vh gv_ram_1r1w.v gv_ctrl_cfg.v gv_ctrl_stream.v gv_ctrl_stream_fv.sv --top gv_ctrl_stream_fv
records_reach: read_slang -D CHECK_JOBS -I . gv_defs.vh gv_ram_1r1w.v gv_ctrl_cfg.v gv_ctrl_stream.v gv_ctrl_stream_fv.sv --top gv_ctrl_stream_fv
progress: read_slang -D CHECK_PROGRESS -G WAIT_BOUND=16 -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_cfg.v gv_ctrl_stream.v gv_ctrl_fv.sv --top gv_ctrl_fv
progress_reach: read_slang -D CHECK_PROGRESS -D FV_REACH -G WAIT_BOUND=16 -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_cfg.v gv_ctrl_stream.v gv_ctrl_fv.sv --top gv_ctrl_fv
progress_reads: read_slang -D CHECK_PROGRESS -D CHECK_RECORDS -D FV_RECORD_INV -D FV_READS -D FV_ELIG_EVENTS -D FV_PROMPT -G NUM_STREAMS=1 -G RECORD_BOUND=52 -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_stream_abs.sv gv_ctrl_engine_fv.sv --top gv_ctrl_engine_fv
progress_reads_reach: read_slang -D CHECK_PROGRESS -D CHECK_RECORDS -D FV_RECORD_REACH -D FV_READS -D FV_ELIG_EVENTS -D FV_PROMPT -G NUM_STREAMS=1 -G RECORD_BOUND=52 -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_stream_abs.sv gv_ctrl_engine_fv.sv --top gv_ctrl_engine_fv
progress_reads_enabled: read_slang -D CHECK_PROGRESS -D FV_READS -D FV_HOLD_ENABLE -G WAIT_BOUND=16 -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_cfg.v gv_ctrl_stream.v gv_ctrl_fv.sv --top gv_ctrl_fv
stall: read_slang -D CHECK_STALL -D GV_FORMAL_INVARIANTS -G STALL_BOUND=16 -I . gv_defs.vh gv_rst_pipe.v gv_ram_1r1w.v gv_ctrl.v gv_ctrl_axil.v gv_ctrl_regs.v gv_ctrl_seq.v gv_ctrl_slots.v gv_ctrl_cfg.v gv_ctrl_stream.v gv_ctrl_stream_chk.sv gv_ctrl_fv.sv --top gv_ctrl_fv
prep
flatten
memory_map -formal
~stall: techmap
opt -fast
# the abstract stream context leaves its free choices undriven
progress_reads: setundef -undriven -anyseq
progress_reads_reach: setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/include/gv_defs.vh
../../rtl/common/gv_rst_pipe.v
../../rtl/common/gv_ram_1r1w.v
../../rtl/ctrl/gv_ctrl.v
../../rtl/ctrl/gv_ctrl_axil.v
../../rtl/ctrl/gv_ctrl_regs.v
../../rtl/ctrl/gv_ctrl_seq.v
../../rtl/ctrl/gv_ctrl_slots.v
../../rtl/ctrl/gv_ctrl_cfg.v
../../rtl/ctrl/gv_ctrl_stream.v
../../rtl/chk/gv_ctrl_stream_chk.sv
gv_ctrl_stream_fv.sv
gv_ctrl_fv.sv
gv_ctrl_stream_abs.sv
gv_ctrl_engine_fv.sv
