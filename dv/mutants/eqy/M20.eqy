# Sub-modules are unchanged and identical on both sides, so they are read as black boxes.

[gold]
read_verilog -sv -I rtl/include -lib rtl/md/gv_satd4x4.v
read_verilog -sv -I rtl/include rtl/md/gv_intra4.v
prep -top gv_intra4
memory_map

[gate]
read_verilog -sv -I build/eqy/M20/rtl/include -lib build/eqy/M20/rtl/md/gv_satd4x4.v
read_verilog -sv -I build/eqy/M20/rtl/include build/eqy/M20/rtl/md/gv_intra4.v
prep -top gv_intra4
memory_map

# The loop index ends one step later in the mutant and is read nowhere after the loop
[match gv_intra4]
gold-nomatch m
gate-nomatch m

[strategy sat]
use sat
depth 5
timeout 120

[strategy pdr]
use sby
engine abc pdr
