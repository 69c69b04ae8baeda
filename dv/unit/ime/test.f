+incdir+rtl/include
dv/unit/ime/tb_ime.sv
dv/unit/ime/ime_model.c
rtl/common/gv_ram_1r1w.v
rtl/ime/gv_me_lambda.v
rtl/ime/gv_ime_sad.v
rtl/ime/gv_ime_mcost.v
rtl/ime/gv_ime_min.v
rtl/ime/gv_ime_subtype.v
rtl/ime/gv_ime_pred.v
rtl/ime/gv_ime.v
rtl/chk/gv_ime_chk.sv
rtl/common/gv_rst_pipe.v
