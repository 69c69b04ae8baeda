[tasks]
prove
reach
wrap
wrap_reach

[options]
mode bmc
prove: depth 18
reach: depth 18
wrap: depth 31
wrap_reach: depth 31
aigsmt none

[engines]
abc bmc3

[script]
prove: read_slang -I . gv_defs.vh gv_rst_pipe.v gv_fifo.v gv_odma.v gv_odma_ring_fv.sv -G SIZE0=32 --top gv_odma_ring_fv
reach: read_slang -D FV_REACH -I . gv_defs.vh gv_rst_pipe.v gv_fifo.v gv_odma.v gv_odma_ring_fv.sv -G SIZE0=32 --top gv_odma_ring_fv
wrap: read_slang -D FV_GUIDE -I . gv_defs.vh gv_rst_pipe.v gv_fifo.v gv_odma.v gv_odma_ring_fv.sv -G SIZE0=32 --top gv_odma_ring_fv
wrap_reach: read_slang -D FV_GUIDE -D FV_REACH -I . gv_defs.vh gv_rst_pipe.v gv_fifo.v gv_odma.v gv_odma_ring_fv.sv -G SIZE0=32 --top gv_odma_ring_fv
prep
flatten
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/gv_defs.vh
../../rtl/common/gv_rst_pipe.v
../../rtl/common/gv_fifo.v
../../rtl/odma/gv_odma.v
gv_odma_ring_fv.sv
