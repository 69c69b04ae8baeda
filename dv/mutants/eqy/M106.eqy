# The mutant also takes the block fields (tag, final states, bin and entry counts) on every busy
# cycle and on idle cycles. The sum stages read them only from a chunk that is valid and last:
# m_states and the other fields are written under valid_3 and last_3, from registers that were
# taken under last_2 and, one cycle before, under c_last with c_valid. Both sides take the fields
# in the cycle before every such chunk, so the fields are compared as read, through a wrapper
# that passes them only under c_valid and c_last. The tables are identical on both sides and
# read as black boxes.

[gold]
read_verilog -sv -lib rtl/md/gv_rate_cabac_step.v rtl/md/gv_rate_cabac_run.v
read_verilog -sv rtl/md/gv_rate_cabac_seq.v dv/mutants/eqy/gv_rate_cabac_seq_read.v
prep -flatten -top gv_rate_cabac_seq_read
setattr -set init 1'b0 w:u_seq.c_valid

[gate]
read_verilog -sv -lib build/eqy/M106/rtl/md/gv_rate_cabac_step.v build/eqy/M106/rtl/md/gv_rate_cabac_run.v
read_verilog -sv build/eqy/M106/rtl/md/gv_rate_cabac_seq.v dv/mutants/eqy/gv_rate_cabac_seq_read.v
prep -flatten -top gv_rate_cabac_seq_read
setattr -set init 1'b0 w:u_seq.c_valid

# The fields and the two flags that gate their reading form one partition with its own state
[match gv_rate_cabac_seq_read]
gold-nomatch c_valid
gold-nomatch u_seq.c_valid
gold-nomatch c_last
gold-nomatch u_seq.c_last
gold-nomatch c_tag
gold-nomatch u_seq.c_tag
gold-nomatch c_states
gold-nomatch u_seq.c_states
gold-nomatch c_ctx_bins
gold-nomatch u_seq.c_ctx_bins
gold-nomatch c_entries
gold-nomatch u_seq.c_entries
gate-nomatch c_valid
gate-nomatch u_seq.c_valid
gate-nomatch c_last
gate-nomatch u_seq.c_last
gate-nomatch c_tag
gate-nomatch u_seq.c_tag
gate-nomatch c_states
gate-nomatch u_seq.c_states
gate-nomatch c_ctx_bins
gate-nomatch u_seq.c_ctx_bins
gate-nomatch c_entries
gate-nomatch u_seq.c_entries

[strategy sat]
use sat
depth 5
timeout 600

# The state vector partitions are wide and identical on both sides, so they go straight to PDR,
# whose structural hashing merges them
[strategy pdr]
use sby
engine abc pdr
pin gv_rate_cabac_seq_read.u_seq.states_next
pin gv_rate_cabac_seq_read.u_seq.states_reg
