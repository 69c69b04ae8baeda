# Only the slot table is compared, and every one of its inputs is left free.
# The used, kill and err flags stay unmatched and start at their reset value (zero),
# so the sequential proof keeps them as state of both sides.
# The mutant sets err of a slot when it is freed. Err is read only under the kill flag,
# kill is set only in a used slot, and a freed slot is used again only after a dispatch,
# which clears err on both sides.

[gold]
read_verilog -sv -I rtl/include rtl/ctrl/gv_ctrl_slots.v
prep -top gv_ctrl_slots
memory_map
setattr -set init 4'b0000 w:slot_used_reg w:slot_kill_reg w:slot_err_reg

[gate]
read_verilog -sv -I build/eqy/M04/rtl/include build/eqy/M04/rtl/ctrl/gv_ctrl_slots.v
prep -top gv_ctrl_slots
memory_map
setattr -set init 4'b0000 w:slot_used_reg w:slot_kill_reg w:slot_err_reg

[match gv_ctrl_slots]
gold-nomatch slot_used_reg
gold-nomatch slot_kill_reg
gold-nomatch slot_err_reg
gate-nomatch slot_used_reg
gate-nomatch slot_kill_reg
gate-nomatch slot_err_reg

# The port slot_used is the used flags under another name. It is bound so that it
# never becomes a cut input, which would let the used flags change freely.
[collect gv_ctrl_slots]
bind slot_used

[partition gv_ctrl_slots]
name slot_flags slot_used

[strategy sat]
use sat
depth 5
timeout 120

# The flag partition holds only with an invariant, so it goes to PDR directly
[strategy pdr]
use sby
engine abc pdr
pin gv_ctrl_slots.slot_flags
