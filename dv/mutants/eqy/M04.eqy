# The stream contexts are unchanged and identical on both sides, so they are read as black boxes.
# The three slot flags are compared through the outputs only, and they start from their reset value
# (zero) because the mutant differs from the original only in states that no sequence from reset reaches.

[gold]
read_verilog -sv -I rtl/include -lib rtl/ctrl/gv_ctrl_stream.v
read_verilog -sv -I rtl/include rtl/ctrl/gv_ctrl_axil.v rtl/ctrl/gv_ctrl_regs.v rtl/ctrl/gv_ctrl_seq.v rtl/ctrl/gv_ctrl_slots.v rtl/ctrl/gv_ctrl.v
prep -top gv_ctrl
memory_map
setattr -set init 4'b0000 w:slot_used_reg w:slot_kill_reg w:slot_err_reg

[gate]
read_verilog -sv -I build/eqy/M04/rtl/include -lib build/eqy/M04/rtl/ctrl/gv_ctrl_stream.v
read_verilog -sv -I build/eqy/M04/rtl/include build/eqy/M04/rtl/ctrl/gv_ctrl_axil.v build/eqy/M04/rtl/ctrl/gv_ctrl_regs.v build/eqy/M04/rtl/ctrl/gv_ctrl_seq.v build/eqy/M04/rtl/ctrl/gv_ctrl_slots.v build/eqy/M04/rtl/ctrl/gv_ctrl.v
prep -top gv_ctrl
memory_map
setattr -set init 4'b0000 w:slot_used_reg w:slot_kill_reg w:slot_err_reg

[match gv_ctrl_slots]
gold-nomatch slot_used_reg
gold-nomatch slot_kill_reg
gold-nomatch slot_err_reg
gate-nomatch slot_used_reg
gate-nomatch slot_kill_reg
gate-nomatch slot_err_reg

[strategy sat]
use sat
depth 5
timeout 120

[strategy pdr]
use sby
engine abc pdr
