+incdir+rtl/include
dv/unit/tables/tb_tables.sv
rtl/ime/gv_me_lambda.v
rtl/md/gv_md_qp.v
rtl/dbf/gv_dbf_tab.v
rtl/dbf/gv_dbf_cqp.v
