[tasks]
order
prompt
hold
progress
progress_reach
rotate
reach

[options]
order: mode prove
prompt: mode prove
hold: mode prove
progress: mode prove
rotate: mode prove
progress_reach: mode bmc
progress_reach: depth 16
reach: mode cover
reach: depth 12

[engines]
order: abc pdr
prompt: abc pdr
hold: abc pdr
progress: abc pdr
progress_reach: smtbmc bitwuzla
rotate: abc pdr
reach: smtbmc bitwuzla

[script]
order: read_slang -D CHECK_ORDER -I . gv_defs.vh gv_rst_pipe.v gv_axi_wr_arb.v gv_axi_wr_arb_fv.sv --top gv_axi_wr_arb_fv
prompt: read_slang -D CHECK_PROMPT -I . gv_defs.vh gv_rst_pipe.v gv_axi_wr_arb.v gv_axi_wr_arb_fv.sv --top gv_axi_wr_arb_fv
hold: read_slang -D CHECK_HOLD -I . gv_defs.vh gv_rst_pipe.v gv_axi_wr_arb.v gv_axi_wr_arb_fv.sv --top gv_axi_wr_arb_fv
progress: read_slang -D CHECK_PROGRESS -I . gv_defs.vh gv_rst_pipe.v gv_axi_wr_arb.v gv_axi_wr_arb_fv.sv --top gv_axi_wr_arb_fv
progress_reach: read_slang -D CHECK_PROGRESS -G STALL_BOUND=4 -I . gv_defs.vh gv_rst_pipe.v gv_axi_wr_arb.v gv_axi_wr_arb_fv.sv --top gv_axi_wr_arb_fv
rotate: read_slang -D CHECK_ROTATE -I . gv_defs.vh gv_rst_pipe.v gv_axi_wr_arb.v gv_axi_wr_arb_fv.sv --top gv_axi_wr_arb_fv
reach: read_slang -D FV_COVER -I . gv_defs.vh gv_rst_pipe.v gv_axi_wr_arb.v gv_axi_wr_arb_fv.sv --top gv_axi_wr_arb_fv
prep
flatten
memory_map -formal
opt -fast
setundef -anyseq

[files]
../../rtl/include/gv_defs.vh
../../rtl/common/gv_rst_pipe.v
../../rtl/axi/gv_axi_wr_arb.v
gv_axi_wr_arb_fv.sv
