[tasks]
prove
reach
wrap
wrap_reach

[options]
prove: mode prove
prove: depth 2
reach: mode bmc
reach: depth 18
wrap: mode bmc
wrap: depth 31
wrap_reach: mode bmc
wrap_reach: depth 31
~prove: aigsmt none

[engines]
prove: smtbmc bitwuzla
~prove: abc bmc3

[script]
prove: read_slang -D GV_FORMAL_INVARIANTS -I . gv_defs.vh gv_rst_pipe.v gv_fifo.v gv_odma.v gv_odma_chk.sv gv_odma_ring_fv.sv -G SIZE0=32 --top gv_odma_ring_fv
reach: read_slang -D FV_REACH -I . gv_defs.vh gv_rst_pipe.v gv_fifo.v gv_odma.v gv_odma_ring_fv.sv -G SIZE0=32 --top gv_odma_ring_fv
wrap: read_slang -D FV_GUIDE -I . gv_defs.vh gv_rst_pipe.v gv_fifo.v gv_odma.v gv_odma_ring_fv.sv -G SIZE0=32 --top gv_odma_ring_fv
wrap_reach: read_slang -D FV_GUIDE -D FV_REACH -I . gv_defs.vh gv_rst_pipe.v gv_fifo.v gv_odma.v gv_odma_ring_fv.sv -G SIZE0=32 --top gv_odma_ring_fv
prep
flatten
memory_map -formal
~prove: techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/gv_defs.vh
../../rtl/common/gv_rst_pipe.v
../../rtl/common/gv_fifo.v
../../rtl/odma/gv_odma.v
../../rtl/chk/gv_odma_chk.sv
gv_odma_ring_fv.sv
