[gold]
read_verilog -sv -I rtl/include rtl/md/gv_cavlc_len.v
prep -top gv_cavlc_len
memory_map

[gate]
read_verilog -sv -I build/eqy/M19/rtl/include build/eqy/M19/rtl/md/gv_cavlc_len.v
prep -top gv_cavlc_len
memory_map

# The loop index ends one step later in the mutant and is read nowhere after the loop
[match gv_cavlc_len]
gold-nomatch s
gate-nomatch s

[strategy sat]
use sat
depth 5
timeout 120

[strategy pdr]
use sby
engine abc pdr
