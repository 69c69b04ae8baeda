[tasks]
atomic
atomic_reach
stream
stream_reach
known

[options]
atomic: mode prove
atomic: depth 3
atomic_reach: mode cover
atomic_reach: depth 20
stream: mode bmc
stream: depth 20
stream_reach: mode bmc
stream_reach: depth 20
known: mode bmc
known: depth 24
stream: aigsmt none
stream_reach: aigsmt none
known: aigsmt none

[engines]
atomic: smtbmc bitwuzla
atomic_reach: smtbmc bitwuzla
stream: abc bmc3
stream_reach: abc bmc3
known: abc bmc3

[script]
atomic: read_slang -D CHECK_ATOMIC -D GV_FORMAL_INVARIANTS -I . gv_defs.vh gv_ram_1r1w.v gv_ctrl_cfg.v gv_ctrl_stream.v gv_ctrl_stream_chk.sv gv_ctrl_stream_fv.sv --top gv_ctrl_stream_fv
atomic_reach: read_slang -D CHECK_ATOMIC -I . gv_defs.vh gv_ram_1r1w.v gv_ctrl_cfg.v gv_ctrl_stream.v gv_ctrl_stream_fv.sv --top gv_ctrl_stream_fv
stream: read_slang -D CHECK_COMMIT -D FV_NO_REUSE -I . gv_defs.vh gv_ram_1r1w.v gv_ctrl_cfg.v gv_ctrl_stream.v gv_ctrl_stream_fv.sv --top gv_ctrl_stream_fv
stream_reach: read_slang -D CHECK_COMMIT -D FV_NO_REUSE -D FV_REACH -I . gv_defs.vh gv_ram_1r1w.v gv_ctrl_cfg.v gv_ctrl_stream.v gv_ctrl_stream_fv.sv --top gv_ctrl_stream_fv
known: read_slang -D CHECK_COMMIT -D FV_NARROW -I . gv_defs.vh gv_ram_1r1w.v gv_ctrl_cfg.v gv_ctrl_stream.v gv_ctrl_stream_fv.sv --top gv_ctrl_stream_fv
prep
flatten
memory_map -formal
stream: techmap
stream_reach: techmap
known: techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/gv_defs.vh
../../rtl/common/gv_ram_1r1w.v
../../rtl/ctrl/gv_ctrl_cfg.v
../../rtl/ctrl/gv_ctrl_stream.v
../../rtl/chk/gv_ctrl_stream_chk.sv
gv_ctrl_stream_fv.sv
