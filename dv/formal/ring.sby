[tasks]
prove
reach

[options]
mode bmc
prove: depth 15
reach: depth 15
aigsmt none

[engines]
abc bmc3

[script]
prove: read_slang -I . gv_defs.vh gv_fifo.v gv_odma.v gv_odma_ring_fv.sv --top gv_odma_ring_fv
reach: read_slang -D FV_REACH -I . gv_defs.vh gv_fifo.v gv_odma.v gv_odma_ring_fv.sv --top gv_odma_ring_fv
prep
flatten
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/gv_defs.vh
../../rtl/common/gv_fifo.v
../../rtl/odma/gv_odma.v
gv_odma_ring_fv.sv
