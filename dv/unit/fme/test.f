+incdir+rtl/include
dv/unit/fme/tb_fme.sv
dv/unit/fme/fme_model.c
rtl/common/gv_ram_1r1w.v
rtl/ime/gv_me_lambda.v
rtl/fme/gv_interp_luma.v
rtl/fme/gv_interp_chroma.v
rtl/fme/gv_fme_satd.v
rtl/fme/gv_fme_seq.v
rtl/fme/gv_fme_buf.v
rtl/fme/gv_fme_chroma.v
rtl/fme/gv_fme_copy.v
rtl/fme/gv_fme_pick.v
rtl/fme/gv_fme_geometry.v
rtl/fme/gv_fme_jobs.v
rtl/fme/gv_fme_setup.v
rtl/fme/gv_fme_steps.v
rtl/fme/gv_fme_src.v
rtl/fme/gv_fme_table.v
rtl/fme/gv_fme_result.v
rtl/fme/gv_fme_rows.v
rtl/fme/gv_fme_lanes.v
rtl/fme/gv_fme.v
rtl/chk/gv_fme_chk.sv
rtl/common/gv_rst_pipe.v
