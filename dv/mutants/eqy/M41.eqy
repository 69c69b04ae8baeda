# QP_pred never exceeds 51 from reset. The qp tasks of make formal prove it without a bound, in a chain
# from the commit check through rate control and the frame slots to the bound's predictor input
# (qp request, qp rate, qp slots and qp md). The mutant differs only where QP_pred is above
# 51 + DQP_MAX, so both sides are compared with QP_pred mapped onto 0..51, which leaves every legal
# value as it is.

[gold]
read_verilog -sv -I rtl/include rtl/md/gv_md_qpbound.v dv/mutants/eqy/gv_md_qpbound_legal.v
prep -flatten -top gv_md_qpbound_legal

[gate]
read_verilog -sv -I build/eqy/M41/rtl/include build/eqy/M41/rtl/md/gv_md_qpbound.v dv/mutants/eqy/gv_md_qpbound_legal.v
prep -flatten -top gv_md_qpbound_legal

# Internal nets are left unmatched, so the output is proved as one partition that sees the mapping
[match gv_md_qpbound_legal]
gold-nomatch legal_pred
gate-nomatch legal_pred
gold-nomatch u_bound.*
gate-nomatch u_bound.*

[strategy sat]
use sat
depth 1
timeout 120
