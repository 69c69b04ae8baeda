# The extra loop pass of the mutant writes grow_next[i][6], outside grow_next[i][5:1], and the write is ignored
# Both sides elaborate to the same logic, and their nets are matched by name
# The steps of the two unrolled suffixLength sums have internal names only, so both sides give them the same names
# Each step is then proved as its own partition. SAT did not finish either whole sum over eight coefficients

[gold]
read_verilog -sv -I rtl/include rtl/md/gv_cavlc_len.v
prep -top gv_cavlc_len
memory_map

[gate]
read_verilog -sv -I build/eqy/M19/rtl/include build/eqy/M19/rtl/md/gv_cavlc_len.v
prep -top gv_cavlc_len
memory_map

# Partial sums of the unrolled chains
[script]
cd gv_cavlc_len
rename $1\upper_sum_next[8:0] upper_sum_step1
rename $2\upper_sum_next[8:0] upper_sum_step2
rename $3\upper_sum_next[8:0] upper_sum_step3
rename $4\upper_sum_next[8:0] upper_sum_step4
rename $5\upper_sum_next[8:0] upper_sum_step5
rename $6\upper_sum_next[8:0] upper_sum_step6
rename $7\upper_sum_next[8:0] upper_sum_step7
rename $1\lower_sum_next[8:0] lower_sum_step1
rename $2\lower_sum_next[8:0] lower_sum_step2
rename $3\lower_sum_next[8:0] lower_sum_step3
rename $4\lower_sum_next[8:0] lower_sum_step4
rename $5\lower_sum_next[8:0] lower_sum_step5
rename $6\lower_sum_next[8:0] lower_sum_step6
rename $7\lower_sum_next[8:0] lower_sum_step7
cd ..

[strategy sat]
use sat
depth 5
timeout 120
