#ifndef GV_MODEL_H
#define GV_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* CONSTANTS */
#define GVM_NUM_BLK      27   /* 0..15 luma, 16 I16 DC, 17/18 Cb/Cr DC, 19..22 Cb AC, 23..26 Cr AC */
#define GVM_BLK_I16DC    16
#define GVM_BLK_CBDC     17
#define GVM_BLK_CRDC     18
#define GVM_BLK_CBAC0    19
#define GVM_BLK_CRAC0    23
#define GVM_MB_LAYER_MAX 3200 /* macroblock_layer bit limit of a valid candidate */
#define GVM_CAVLC_INVALID (-1)
#define GVM_CABAC_CLASSES 12  /* signature classes of the CABAC bound checker */

enum gvm_mb_kind {
    GVM_KIND_SKIP = 0,
    GVM_KIND_P16X16,
    GVM_KIND_P16X8,
    GVM_KIND_P8X16,
    GVM_KIND_P8X8,
    GVM_KIND_I4,
    GVM_KIND_I16,
    GVM_KIND_PCM
};

enum gvm_entropy {
    GVM_ENTROPY_CAVLC = 0,   /* Constrained Baseline */
    GVM_ENTROPY_CABAC        /* Main */
};

/* Writer cycle counts of the bin bound. R4 is the rule of the algorithms note and the default, the
   others are study rules that MD does not use unless asked. */
enum gvm_bin_rule {
    GVM_BIN_RULE_BASE = 0,   /* one single bin an entry, bypass entries of up to 8 bins */
    GVM_BIN_RULE_R1,         /* bypass entries of up to 16 bins */
    GVM_BIN_RULE_R2,         /* R1 and pairs of single context-coded bins */
    GVM_BIN_RULE_R3,         /* R2 and the level entry */
    GVM_BIN_RULE_R4,         /* R3 with up to four single bins an entry, section Bin bound */
    GVM_BIN_RULE_NONE,       /* no bound, cycles counted as by R4 */
    GVM_BIN_RULES
};

enum gvm_frame_type {
    GVM_FRAME_AUTO = 0,  /* IDR on the first frame, at idr_period and on request, else P */
    GVM_FRAME_IDR,
    GVM_FRAME_I,         /* non-IDR I frame */
    GVM_FRAME_P
};

/* STREAM CONFIGURATION */
typedef struct gvm_config {
    int width;              /* luma pixels, even */
    int height;
    int level_idc;
    int qp;                 /* frame QP in constant-QP mode, first frame QP otherwise */
    int chroma_qp_offset;   /* -12..12 */
    int dbf_idc;            /* disable_deblocking_filter_idc 0..2 */
    int dbf_alpha;          /* slice_alpha_c0_offset_div2, -6..6 */
    int dbf_beta;           /* slice_beta_offset_div2, -6..6 */
    int slice_max_bytes;    /* 0 = one slice per frame */
    int ep_reserve;         /* bytes kept free for emulation prevention */
    int skip_threshold;     /* early-skip threshold T, 0 = off */
    int idr_period;         /* frames from one IDR to the next in GVM_FRAME_AUTO, 0 = only on request */
    int exhaustive;         /* 1 = every candidate, every mode */
    int rc_enable;          /* CBR, 0 = constant QP */
    int i_qp_offset;        /* added to the frame QP of I frames */
    int target_bits;        /* T, bits per frame */
    int bucket_bits;        /* B */
    int fullness_bits;      /* initial F */
    int qp_min;
    int qp_max;
    int dqp_max;            /* largest |mb_qp_delta| per MB */
    int mb_rc;              /* MB-level rate control (with CBR) */
    int inter_enable;       /* 0 = every frame intra, non-IDR frames are I */
    int entropy;            /* enum gvm_entropy */
    int cabac_init_idc;     /* 0..2, P slices of CABAC streams */
    int bin_rule;           /* enum gvm_bin_rule, R4 unless a study asks for another, no register */
} gvm_config;

void gvm_config_default(gvm_config *config);
/* Configuration check result of the control unit: 0 accepted, else the
   smallest failing check (1 size, 2 level, 3 QP, 4 CBR, 5 deblocking,
   6 chroma QP offset, 7 slice limit, 10 entropy coding); ring checks (8, 9) are not modelled */
int gvm_config_check(const gvm_config *config);

/* MACROBLOCK RESULT */
typedef struct gvm_mb {
    int kind;               /* enum gvm_mb_kind */
    int mb_type;            /* as coded in its slice type */
    int sub_type[4];        /* 0 8x8, 1 8x4, 2 4x8, 3 4x4 */
    int i4_mode[16];        /* Intra4x4PredMode per block, decoding order */
    int i4_code[16];        /* 8 = predicted mode used, 0..7 = rem_intra4x4_pred_mode */
    int i16_mode;
    int chroma_mode;
    int cbp;                /* bits 3..0 luma, 5..4 chroma */
    int qp;                 /* QP of the MB, QP_pred when no mb_qp_delta */
    int qp_delta;
    int has_qp_delta;
    int mv[16][2];          /* per 4x4 block in raster order, quarter pel */
    int n_mvd;
    int mvd[16][2];         /* syntax order */
    int levels[GVM_NUM_BLK][16]; /* scan order; Intra 16x16 and chroma AC hold scan 1..15 at 0..14;
                                    I_PCM holds its 384 samples, entry i of block b is sample 16*b + i */
    int total_coeff[GVM_NUM_BLK];
    int nc[GVM_NUM_BLK];    /* -1 for chroma DC */
    int slice_start;
    int slice_end;
    int slice_index;
    int skip_run;           /* skipped MBs before this coded MB in its slice */
    int end_run;            /* closing mb_skip_run, on the last MB of its slice (see record_end_run in gvm_dpi.c) */
    int est_bits;           /* ue(skip_run) plus macroblock_layer, 0 for a skipped MB */
    int end_bits;           /* bits of the closing mb_skip_run */
    int layer_bits;         /* macroblock_layer alone */
    int rc_bits;            /* mb_bits as reported to rate control */
    int rc_request;         /* q_i of the macroblock law */
    int oversize;           /* a lone MB over the slice limit */
    int early_skip;         /* IME raised early skip and MD honoured it */
    int64_t cost;           /* J of the chosen candidate, 16 * SSD + lambda * R */
    int ssd;
    int pcm[384];           /* I_PCM samples: luma raster, then Cb, then Cr */
    int amvd[16][2];        /* |mvd| of the partition covering each 4x4 block, raster order */
    int est_q8;             /* CABAC: estimated bits of the macroblock, 1/256 bit */
    int est_bins;           /* CABAC: bins of the macroblock */
    int est_cycles;         /* CABAC: writer cycles of the macroblock by the bin bound */
    int bound_rejects;      /* CABAC: candidates of the decision refused by the bin bound */
    int bound_pcm;          /* CABAC: I_PCM chosen where the bound refused a candidate of lower J */
    uint32_t cabac_sig[GVM_CABAC_CLASSES];      /* estimator signature per class */
    int cabac_count[GVM_CABAC_CLASSES][3];      /* context-coded, bypass and terminate bins per class */
} gvm_mb;

/* Integer motion estimation result for one MB (diagnostics and unit checks) */
typedef struct gvm_ime_result {
    int mv[41][2];          /* quarter pel, partition order 16x16, 16x8 x2, 8x16 x2, 8x8 x4, 8x4 x8, 4x8 x8, 4x4 x16 */
    int cost[41];           /* saturated to 16 bits like the result fields, sub-types use exact costs */
    int sub_type[4];
    int pred[2];
    int skip_mv[2];
    int early_skip;
} gvm_ime_result;

typedef struct gvm_fme_result {
    int mv[4][16][2];       /* per candidate, per 4x4 block in raster order */
    int cost[4];            /* saturated to 18 bits, the value the mode decision shortlist ranks */
    int sub_type[4];
} gvm_fme_result;

/* ENCODER */
typedef struct gvm_stream gvm_stream;

gvm_stream *gvm_stream_new(void);
void gvm_stream_free(gvm_stream *stream);
/* Stream stop: the reference is released and the next frame is an IDR */
void gvm_stream_abort(gvm_stream *stream);
/* Abort plus cleared rate-control state */
void gvm_stream_reset(gvm_stream *stream);
/* Undoes the state changes of the last frame, for a frame that did not complete DONE */
void gvm_stream_drop_frame(gvm_stream *stream);
void gvm_stream_force_idr(gvm_stream *stream);
int gvm_stream_configure(gvm_stream *stream, const gvm_config *config);

/* Encodes one frame from W x H planes (I420 layout, separate Cb and Cr).
   Returns 0, or a negative value on a bad configuration. */
int gvm_encode_frame(gvm_stream *stream, const uint8_t *y, int y_stride,
                     const uint8_t *cb, const uint8_t *cr, int c_stride, int frame_type);

int gvm_frame_was_idr(const gvm_stream *stream);
int gvm_frame_is_p(const gvm_stream *stream);
int gvm_frame_qp(const gvm_stream *stream);
int gvm_frame_bits(const gvm_stream *stream);      /* Annex B bytes times eight */
int gvm_frame_slices(const gvm_stream *stream);
int gvm_frame_num(const gvm_stream *stream);
int gvm_frame_avg_qp(const gvm_stream *stream);      /* floor of the mean MB QP */
/* the frame's plan T' and the rate-control sums s_N and S_N of its macroblocks */
void gvm_frame_rc_sums(const gvm_stream *stream, int *plan, long long *spent, long long *scaled);
int gvm_frame_oversize_nals(const gvm_stream *stream);
int gvm_num_mbs(const gvm_stream *stream);
int gvm_width_mbs(const gvm_stream *stream);
int gvm_height_mbs(const gvm_stream *stream);
const gvm_mb *gvm_mb_result(const gvm_stream *stream, int mb);
const gvm_ime_result *gvm_ime(const gvm_stream *stream, int mb);
const gvm_fme_result *gvm_fme(const gvm_stream *stream, int mb);
const uint8_t *gvm_bytes(const gvm_stream *stream, int *count);
/* Deblocked MB-aligned reconstruction: plane 0 luma (16*WMB wide), 1 Cb, 2 Cr (8*WMB wide) */
const uint8_t *gvm_recon(const gvm_stream *stream, int plane, int *stride);
/* Writer bits minus estimated bits over the frame, 0 when the invariant holds. In CABAC
   streams, the macroblocks whose coded bins differ from the estimator's in some class. */
int gvm_bit_mismatch(const gvm_stream *stream);
/* CABAC: slices of the frame, and the real slice data bits minus the estimate, summed and worst */
void gvm_frame_cabac_error(const gvm_stream *stream, int *slices, long long *sum, int *worst);
/* CABAC: one slice of the last frame as written; returns 0 past the last slice */
int gvm_frame_slice(const gvm_stream *stream, int slice, int *mbs, int *bins, int *nal_bytes, int *zero_words);

/* DPI-C ENTRY POINTS (chandle plus int arguments only) */
void *gvm_dpi_new(void);
void gvm_dpi_free(void *handle);
void gvm_dpi_set(void *handle, const char *field, int value);
void gvm_dpi_put_sample(void *handle, int plane, int x, int y, int value);
int gvm_dpi_encode(void *handle, int frame_type);
int gvm_dpi_num_bytes(void *handle);
int gvm_dpi_byte(void *handle, int index);
int gvm_dpi_recon_sample(void *handle, int plane, int x, int y);
int gvm_dpi_mb_field(void *handle, int mb, const char *field, int index);
int gvm_dpi_frame_field(void *handle, const char *field);
void *gvm_dpi_rc_new(void);
void gvm_dpi_rc_free(void *handle);
int gvm_dpi_rc_request(void *handle, int stream, int intra, int qp, int qp_min, int qp_max, int i_qp_offset,
                       int cbr, int target, int bucket, int fullness, int mbs);
int gvm_dpi_rc_plan(void *handle);
void gvm_dpi_rc_start(void *handle, int slot, int stream, int frame_qp, int plan, int width, int height, int law,
                      int qp_min, int qp_max);
int gvm_dpi_rc_mb_qp(void *handle, int slot);
void gvm_dpi_rc_report(void *handle, int slot, int bits, int qp);
void gvm_dpi_rc_update(void *handle, int stream, int slot, int bits, int intra);
void gvm_dpi_rc_clear(void *handle, int stream);
long long gvm_dpi_rc_field(void *handle, int stream, const char *field);
long long gvm_dpi_rc_slot_field(void *handle, int slot, const char *field);
int gvm_dpi_rc_log2(long long x);

/* UNIT FUNCTIONS: transforms and quantization (4x4 arrays in raster order) */
void gvm_fwd4x4(const int in[16], int out[16]);
/* The inverse paths return 1 when d, e, f, g, h, dcY or dcC leave
   -32768..32767 (a candidate with such a reconstruction is invalid), else 0 */
int gvm_inv4x4(const int in[16], int out[16]);           /* includes (x + 32) >> 6 */
void gvm_hadamard4x4(const int in[16], int out[16]);     /* unnormalized, no shift */
void gvm_hadamard2x2(const int in[4], int out[4]);
int gvm_quant(int coef, int qp, int pos, int intra);
int gvm_quant_dc_luma(int coef, int qp, int intra);      /* coef already shifted >> 1 */
int gvm_quant_dc_chroma(int coef, int qpc, int intra);
int gvm_dequant(int level, int qp, int pos);
int gvm_dequant_dc_luma(const int levels[16], int qp, int out[16]);    /* clause 8.5.10 */
int gvm_dequant_dc_chroma(const int levels[4], int qpc, int out[4]);
int gvm_chroma_qp(int qp, int offset);
/* One 4x4 block through forward transform, quantization, dequantization and
   inverse transform: levels in scan order, reconstruction clipped to 0..255.
   With dc >= 0 the block is an Intra 16x16 or chroma AC block: scan position
   0 is left out of the levels (scan 1..15 at 0..14) and dc is used as the
   dequantized DC. Returns total_coeff, or -1 when the reconstruction leaves
   the range of the inverse paths. */
int gvm_tq_block(const int src[16], const int pred[16], int qp, int intra, int dc,
                 int levels[16], int recon[16]);
extern const uint8_t gvm_zigzag[16];                     /* scan index to raster index */

/* UNIT FUNCTIONS: bit counting */
int gvm_ue_len(unsigned value);
int gvm_se_len(int value);
int gvm_nc(int avail_left, int n_left, int avail_top, int n_top);
/* Bits of one residual block in scan order with max_coeff 4, 15 or 16 entries,
   nc = -1 for chroma DC. Returns GVM_CAVLC_INVALID when a level needs a
   level_prefix above 15. */
int gvm_cavlc_bits(const int *coef, int max_coeff, int nc, int *total_coeff, int *trailing_ones);
int gvm_coeff_token_len(int total_coeff, int trailing_ones, int nc);

/* UNIT FUNCTIONS: distortion */
int gvm_sad(const uint8_t *a, int a_stride, const uint8_t *b, int b_stride, int width, int height);
int gvm_satd4x4(const int diff[16]);                     /* (sum |H D H|) >> 1 */
int gvm_satd(const uint8_t *a, int a_stride, const uint8_t *b, int b_stride, int width, int height);
int gvm_ssd(const uint8_t *a, int a_stride, const uint8_t *b, int b_stride, int width, int height);

/* UNIT FUNCTIONS: inter prediction on a clamped plane (clause 8.4.2.2) */
int gvm_luma_sample(const uint8_t *ref, int stride, int plane_w, int plane_h,
                    int x, int y, int xfrac, int yfrac);
void gvm_luma_mc(const uint8_t *ref, int stride, int plane_w, int plane_h,
                 int x, int y, int mvx, int mvy, int width, int height, uint8_t *out, int out_stride);
void gvm_chroma_mc(const uint8_t *ref, int stride, int plane_w, int plane_h,
                   int x, int y, int mvx, int mvy, int width, int height, uint8_t *out, int out_stride);

/* UNIT FUNCTIONS: intra prediction (clause 8.3). top[] holds 8 samples for
   4x4 (with top right), left[] the column, corner the top-left sample. */
void gvm_pred_intra4x4(int mode, const int top[8], const int left[4], int corner,
                       int have_top, int have_top_right, int have_left, int have_corner, int out[16]);
void gvm_pred_intra16x16(int mode, const int top[16], const int left[16], int corner,
                         int have_top, int have_left, int have_corner, int out[256]);
void gvm_pred_chroma(int mode, const int top[8], const int left[8], int corner,
                     int have_top, int have_left, int have_corner, int out[64]);
int gvm_intra4x4_mode_ok(int mode, int have_top, int have_left, int have_corner);
int gvm_intra16x16_mode_ok(int mode, int have_top, int have_left, int have_corner);
int gvm_chroma_mode_ok(int mode, int have_top, int have_left, int have_corner);

/* UNIT FUNCTIONS: motion vector prediction (clause 8.4.1). Neighbour ref is
   -1 for intra or unavailable, available flag separate. shape: 0 16x16 or
   sub-partition (median only), 1 16x8, 2 8x16; part is the partition index. */
void gvm_mv_median(const int a[2], const int b[2], const int c[2], int out[2]);
void gvm_mvpred(int avail_a, int ref_a, const int mv_a[2],
                int avail_b, int ref_b, const int mv_b[2],
                int avail_c, int ref_c, const int mv_c[2],
                int avail_d, int ref_d, const int mv_d[2],
                int shape, int part, int out[2]);
void gvm_pskip_mv(int avail_a, int ref_a, const int mv_a[2],
                  int avail_b, int ref_b, const int mv_b[2],
                  int avail_c, int ref_c, const int mv_c[2],
                  int avail_d, int ref_d, const int mv_d[2], int out[2]);

/* UNIT FUNCTIONS: deblocking of one line across an edge (clause 8.7.2).
   p[0] = p0 .. p[3] = p3, likewise q. qp_av is the averaged QP (chroma QP
   for chroma lines). */
void gvm_dbf_line(int p[4], int q[4], int bs, int qp_av, int alpha_div2, int beta_div2, int chroma);
int gvm_dbf_bs(int mb_edge, int intra_p, int intra_q, int nz_p, int nz_q,
               const int mv_p[2], const int mv_q[2]);

/* BITSTREAM WRITER */
typedef struct gvm_bitwriter {
    uint8_t *data;          /* NULL counts bits only */
    int capacity;
    int bits;
} gvm_bitwriter;

void gvm_bw_init(gvm_bitwriter *bw, int count_only);
void gvm_bw_free(gvm_bitwriter *bw);
void gvm_bw_put(gvm_bitwriter *bw, uint32_t value, int length);
void gvm_bw_ue(gvm_bitwriter *bw, unsigned value);
void gvm_bw_se(gvm_bitwriter *bw, int value);
void gvm_bw_trailing(gvm_bitwriter *bw);
/* Writes CAVLC of a block, returns its bits or GVM_CAVLC_INVALID */
int gvm_bw_residual(gvm_bitwriter *bw, const int *coef, int max_coeff, int nc);
void gvm_write_sps(gvm_bitwriter *bw, const gvm_config *config);
void gvm_write_pps(gvm_bitwriter *bw, const gvm_config *config);
void gvm_write_slice_header(gvm_bitwriter *bw, const gvm_config *config, int first_mb,
                            int is_p, int is_idr, int frame_num, int idr_pic_id, int slice_qp);
/* macroblock_layer of a coded MB; returns bits, or GVM_CAVLC_INVALID */
int gvm_write_mb_layer(gvm_bitwriter *bw, const gvm_mb *mb);
/* Appends a start code, the NAL header and the RBSP with emulation prevention */
int gvm_nal_append(uint8_t **out, int *out_len, int *out_cap, int nal_type,
                   const uint8_t *rbsp, int rbsp_bytes);

/* Constant tables */
extern const int gvm_lambda_mode_q4[52];
extern const int gvm_lambda_motion_q2[52];
extern const int gvm_qstep_q4[52];

#ifdef __cplusplus
}
#endif

#endif
