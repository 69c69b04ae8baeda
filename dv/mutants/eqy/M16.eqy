# Sub-modules are unchanged and identical on both sides, so they are read as black boxes.

[gold]
read_verilog -sv -I rtl/include -lib rtl/md/gv_tq_param.v rtl/md/gv_tq_dc.v
read_verilog -sv -I rtl/include rtl/md/gv_tq.v
prep -top gv_tq
memory_map

[gate]
read_verilog -sv -I build/eqy/M16/rtl/include -lib build/eqy/M16/rtl/md/gv_tq_param.v build/eqy/M16/rtl/md/gv_tq_dc.v
read_verilog -sv -I build/eqy/M16/rtl/include build/eqy/M16/rtl/md/gv_tq.v
prep -top gv_tq
memory_map

# The loop index ends one step later in the mutant and is read nowhere after the loop
[match gv_tq]
gold-nomatch k
gate-nomatch k

[strategy sat]
use sat
depth 5
timeout 120

# Multiplier partitions on which SAT did not finish go straight to PDR, which merges the identical products
[strategy pdr]
use sby
engine abc pdr
pin gv_tq.scaled
pin gv_tq.prod_next.0
pin gv_tq.prod_next.1
pin gv_tq.prod_next.2
pin gv_tq.prod_next.3
pin gv_tq.prod_next.4
pin gv_tq.prod_next.5
pin gv_tq.prod_next.6
pin gv_tq.prod_next.7
pin gv_tq.prod_next.8
pin gv_tq.prod_next.9
pin gv_tq.prod_next.10
pin gv_tq.prod_next.11
pin gv_tq.prod_next.12
pin gv_tq.prod_next.13
pin gv_tq.prod_next.14
pin gv_tq.prod_next.15
pin gv_tq.square.0
pin gv_tq.square.1
pin gv_tq.square.2
pin gv_tq.square.3
pin gv_tq.square.4
pin gv_tq.square.5
pin gv_tq.square.6
pin gv_tq.square.7
pin gv_tq.square.8
pin gv_tq.square.9
pin gv_tq.square.10
pin gv_tq.square.11
pin gv_tq.square.12
pin gv_tq.square.13
pin gv_tq.square.14
pin gv_tq.square.15
pin gv_tq.square.16
pin gv_tq.square.17
pin gv_tq.square_10.0
pin gv_tq.square_10.1
pin gv_tq.square_10.2
pin gv_tq.square_10.3
pin gv_tq.square_10.4
pin gv_tq.square_10.5
pin gv_tq.square_10.6
pin gv_tq.square_10.7
pin gv_tq.square_10.8
pin gv_tq.square_10.9
pin gv_tq.square_10.10
pin gv_tq.square_10.11
pin gv_tq.square_10.12
pin gv_tq.square_10.13
pin gv_tq.square_10.14
pin gv_tq.square_10.15
pin gv_tq.square_next.0
pin gv_tq.square_next.1
pin gv_tq.square_next.2
pin gv_tq.square_next.3
pin gv_tq.square_next.4
pin gv_tq.square_next.5
pin gv_tq.square_next.6
pin gv_tq.square_next.7
pin gv_tq.square_next.8
pin gv_tq.square_next.9
pin gv_tq.square_next.10
pin gv_tq.square_next.11
pin gv_tq.square_next.12
pin gv_tq.square_next.13
pin gv_tq.square_next.14
pin gv_tq.square_next.15
