[tasks]
stream
stream_reach
known

[options]
mode bmc
stream: depth 20
stream_reach: depth 20
known: depth 24
aigsmt none

[engines]
abc bmc3

[script]
stream: read_slang -D CHECK_COMMIT -D FV_NO_REUSE -I . gv_defs.vh gv_ram_1r1w.v gv_ctrl_cfg.v gv_ctrl_stream.v gv_ctrl_stream_fv.sv --top gv_ctrl_stream_fv
stream_reach: read_slang -D CHECK_COMMIT -D FV_NO_REUSE -D FV_REACH -I . gv_defs.vh gv_ram_1r1w.v gv_ctrl_cfg.v gv_ctrl_stream.v gv_ctrl_stream_fv.sv --top gv_ctrl_stream_fv
known: read_slang -D CHECK_COMMIT -D FV_NARROW -I . gv_defs.vh gv_ram_1r1w.v gv_ctrl_cfg.v gv_ctrl_stream.v gv_ctrl_stream_fv.sv --top gv_ctrl_stream_fv
prep
flatten
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/gv_defs.vh
../../rtl/common/gv_ram_1r1w.v
../../rtl/ctrl/gv_ctrl_cfg.v
../../rtl/ctrl/gv_ctrl_stream.v
gv_ctrl_stream_fv.sv
