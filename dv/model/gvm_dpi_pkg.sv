package gvm_dpi_pkg;

  // ENCODER
  import "DPI-C" function chandle gvm_dpi_new();
  import "DPI-C" function void gvm_dpi_free(input chandle handle);
  import "DPI-C" function void gvm_dpi_set(input chandle handle, input string field, input int value);
  import "DPI-C" function void gvm_dpi_put_sample(input chandle handle, input int plane, input int x,
                                                  input int y, input int value);
  import "DPI-C" function int gvm_dpi_encode(input chandle handle, input int frame_type);
  import "DPI-C" function int gvm_dpi_num_bytes(input chandle handle);
  import "DPI-C" function int gvm_dpi_byte(input chandle handle, input int index);
  import "DPI-C" function int gvm_dpi_recon_sample(input chandle handle, input int plane, input int x,
                                                   input int y);
  import "DPI-C" function int gvm_dpi_mb_field(input chandle handle, input int mb, input string field,
                                               input int index);
  import "DPI-C" function int gvm_dpi_frame_field(input chandle handle, input string field);
  import "DPI-C" function int gvm_dpi_cabac_entries(input chandle handle, input int mb);
  import "DPI-C" function int gvm_dpi_cabac_entry(input chandle handle, input int mb, input int index,
                                                  input string field);

  // RATE CONTROL ALONE
  import "DPI-C" function chandle gvm_dpi_rc_new();
  import "DPI-C" function void gvm_dpi_rc_free(input chandle handle);
  import "DPI-C" function int gvm_dpi_rc_request(input chandle handle, input int stream, input int intra,
                                                 input int qp, input int qp_min, input int qp_max,
                                                 input int i_qp_offset, input int cbr, input int target,
                                                 input int bucket, input int fullness, input int mbs);
  import "DPI-C" function int gvm_dpi_rc_plan(input chandle handle);
  import "DPI-C" function void gvm_dpi_rc_start(input chandle handle, input int slot, input int stream,
                                               input int frame_qp, input int plan, input int width,
                                               input int height, input int law, input int qp_min,
                                               input int qp_max);
  import "DPI-C" function int gvm_dpi_rc_mb_qp(input chandle handle, input int slot);
  import "DPI-C" function void gvm_dpi_rc_report(input chandle handle, input int slot, input int bits,
                                                input int qp);
  import "DPI-C" function void gvm_dpi_rc_update(input chandle handle, input int stream, input int slot,
                                                input int bits, input int intra);
  import "DPI-C" function void gvm_dpi_rc_clear(input chandle handle, input int stream);
  import "DPI-C" function longint gvm_dpi_rc_field(input chandle handle, input int stream, input string field);
  import "DPI-C" function longint gvm_dpi_rc_slot_field(input chandle handle, input int slot,
                                                        input string field);
  import "DPI-C" function int gvm_dpi_rc_log2(input longint x);

  // Frame types of gvm_dpi_encode
  localparam int GVM_FRAME_AUTO = 0;
  localparam int GVM_FRAME_IDR = 1;
  localparam int GVM_FRAME_I = 2;
  localparam int GVM_FRAME_P = 3;

  // TRANSFORM AND QUANTIZATION (4x4 arrays in raster order)
  import "DPI-C" function void gvm_fwd4x4(input int in_blk[16], output int out_blk[16]);
  import "DPI-C" function int gvm_inv4x4(input int in_blk[16], output int out_blk[16]);
  import "DPI-C" function void gvm_hadamard4x4(input int in_blk[16], output int out_blk[16]);
  import "DPI-C" function void gvm_hadamard2x2(input int in_blk[4], output int out_blk[4]);
  import "DPI-C" function int gvm_quant(input int coef, input int qp, input int pos, input int intra);
  import "DPI-C" function int gvm_quant_dc_luma(input int coef, input int qp, input int intra);
  import "DPI-C" function int gvm_quant_dc_chroma(input int coef, input int qpc, input int intra);
  import "DPI-C" function int gvm_dequant(input int level, input int qp, input int pos);
  import "DPI-C" function int gvm_dequant_dc_luma(input int levels[16], input int qp, output int out_blk[16]);
  import "DPI-C" function int gvm_dequant_dc_chroma(input int levels[4], input int qpc, output int out_blk[4]);
  import "DPI-C" function int gvm_chroma_qp(input int qp, input int offset);
  import "DPI-C" function int gvm_tq_block(input int src[16], input int pred[16], input int qp, input int intra,
                                           input int dc, output int levels[16], output int recon[16]);

  // BIT COUNTING
  import "DPI-C" function int gvm_ue_len(input int unsigned value);
  import "DPI-C" function int gvm_se_len(input int value);
  import "DPI-C" function int gvm_nc(input int avail_left, input int n_left, input int avail_top, input int n_top);
  import "DPI-C" function int gvm_cavlc_bits(input int coef[16], input int max_coeff, input int nc,
                                             output int total_coeff, output int trailing_ones);
  import "DPI-C" function int gvm_coeff_token_len(input int total_coeff, input int trailing_ones, input int nc);

  // DISTORTION
  import "DPI-C" function int gvm_satd4x4(input int diff[16]);

  // INTRA PREDICTION
  import "DPI-C" function void gvm_pred_intra4x4(input int mode, input int top[8], input int left[4],
                                                 input int corner, input int have_top, input int have_top_right,
                                                 input int have_left, input int have_corner, output int out_blk[16]);
  import "DPI-C" function void gvm_pred_intra16x16(input int mode, input int top[16], input int left[16],
                                                   input int corner, input int have_top, input int have_left,
                                                   input int have_corner, output int out_blk[256]);
  import "DPI-C" function void gvm_pred_chroma(input int mode, input int top[8], input int left[8],
                                               input int corner, input int have_top, input int have_left,
                                               input int have_corner, output int out_blk[64]);

  // MOTION VECTOR PREDICTION
  import "DPI-C" function void gvm_mvpred(input int avail_a, input int ref_a, input int mv_a[2],
                                          input int avail_b, input int ref_b, input int mv_b[2],
                                          input int avail_c, input int ref_c, input int mv_c[2],
                                          input int avail_d, input int ref_d, input int mv_d[2],
                                          input int shape, input int part, output int out_mv[2]);
  import "DPI-C" function void gvm_pskip_mv(input int avail_a, input int ref_a, input int mv_a[2],
                                            input int avail_b, input int ref_b, input int mv_b[2],
                                            input int avail_c, input int ref_c, input int mv_c[2],
                                            input int avail_d, input int ref_d, input int mv_d[2],
                                            output int out_mv[2]);

  // DEBLOCKING
  import "DPI-C" function void gvm_dbf_line(inout int p[4], inout int q[4], input int bs, input int qp_av,
                                            input int alpha_div2, input int beta_div2, input int chroma);
  import "DPI-C" function int gvm_dbf_bs(input int mb_edge, input int intra_p, input int intra_q,
                                         input int nz_p, input int nz_q, input int mv_p[2], input int mv_q[2]);

  // CABAC ESTIMATOR, ONE RESIDUAL BLOCK
  import "DPI-C" function void gvm_dpi_cabac_block(input int cat, input int levels[16], input int cbf_inc,
                                                   input int coded, inout int states[44], inout int sig,
                                                   output int rate, output int ctx_bins,
                                                   output int bypass_bins, output int entries);
  import "DPI-C" function void gvm_dpi_cabac_init(input int cat, input int slice_qp, input int is_p,
                                                  input int cabac_init_idc, output int states[44]);

endpackage
