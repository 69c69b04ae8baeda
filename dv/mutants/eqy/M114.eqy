# The mutant resets the last-beat flag high. Reset also puts the arbiter in idle, where the flag
# reaches no output and is cleared before the next burst starts. The flag, the state and the
# wires that read them stay unmatched, so that they are state of both sides in the proof.
# The reset stage is read as a black box, so the unit reset is a free input and may come at any
# cycle. Both sides start in idle with the flag low.

[gold]
read_verilog -sv -lib rtl/common/gv_rst_pipe.v
read_verilog -sv -I rtl/include rtl/axi/gv_axi_wr_arb.v
prep -top gv_axi_wr_arb
setattr -set init 1'b0 w:state_reg w:w_done_reg

[gate]
read_verilog -sv -lib build/eqy/M114/rtl/common/gv_rst_pipe.v
read_verilog -sv -I build/eqy/M114/rtl/include build/eqy/M114/rtl/axi/gv_axi_wr_arb.v
prep -top gv_axi_wr_arb
setattr -set init 1'b0 w:state_reg w:w_done_reg

[match gv_axi_wr_arb]
gold-nomatch state_reg
gold-nomatch w_done_reg
gold-nomatch w_closed
gold-nomatch data_phase
gold-nomatch burst_phase
gate-nomatch state_reg
gate-nomatch w_done_reg
gate-nomatch w_closed
gate-nomatch data_phase
gate-nomatch burst_phase

[strategy sat]
use sat
depth 5
timeout 120

[strategy pdr]
use sby
engine abc pdr
