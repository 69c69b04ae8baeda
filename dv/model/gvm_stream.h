#ifndef GVM_STREAM_H
#define GVM_STREAM_H

#include "gv_model.h"
#include "gvm_cabac.h"

/* Shortlist sizes of the pruned mode decision */
#define GVM_K_INTER 3
#define GVM_K_I16   2
#define GVM_K_C     2
#define GVM_K_I4    4

#define GVM_RC_ROWS 128

/* Slice of the last frame as the writer closed it (CABAC streams) */
typedef struct gvm_slice_info {
    int first_mb, mbs;
    int bins;
    int nal_bytes;          /* NumBytesInNALunit with the cabac_zero_words */
    int zero_words;
    int est_bits;           /* ceil((sum of est_q8 + GVM_CABAC_FLUSH) / 256) */
    int real_bits;          /* slice data from the first arithmetic bit to the end of the flush */
} gvm_slice_info;

typedef struct gvm_rc_state {
    int initialised;
    int64_t fullness;           /* F, bits */
    int complexity[2];          /* C_P and C_I, Q4 */
    int complexity_valid[2];
    int profile_valid;
    int profile_width, profile_height;
    int64_t profile_total;      /* RT */
    uint32_t profile[GVM_RC_ROWS];

    /* recorded at dispatch, taken by the slot at frame start */
    int frame_is_i;
    int frame_cbr;
    uint32_t frame_target;
    uint32_t frame_bucket;
} gvm_rc_state;

/* sums of a slot after k reports */
typedef struct gvm_rc_sums {
    int reported;               /* k */
    int64_t spent;              /* s_k */
    int64_t scaled;             /* S_k */
    uint64_t planned;           /* P_k */
} gvm_rc_sums;

typedef struct gvm_rc_frame {
    int law;
    int frame_qp;
    uint32_t plan;              /* T' */
    int width, height, mbs;
    int qp_min, qp_max;
    int is_i, cbr;
    uint32_t target, bucket;
    int use_profile;
    uint32_t old_rows[GVM_RC_ROWS];
    int64_t old_total;
    uint64_t plan_total;        /* P_N */
    gvm_rc_sums current;
    gvm_rc_sums lagged;         /* one report behind */
    int64_t row_sum;
    int64_t new_total;
} gvm_rc_frame;

struct gvm_stream {
    gvm_config config;
    int configured;
    int wmb, hmb, nmb;

    /* PLANES (MB-aligned) */
    uint8_t *src[3];
    uint8_t *rec[3];        /* unfiltered reconstruction of the current frame */
    uint8_t *out[3];        /* deblocked reconstruction */
    uint8_t *ref[3];
    uint8_t *phase[16];     /* quarter-pel luma planes of the reference, with margin */
    int pw, ph;
    int have_ref;

    /* PER MACROBLOCK */
    gvm_mb *mbs;
    gvm_ime_result *ime;
    gvm_fme_result *fme;
    int *have_search;

    /* STREAM STATE */
    int frame_count;
    int frame_num;
    int idr_pic_id;
    int idr_pending;
    int frames_since_idr;
    gvm_rc_state rc;
    gvm_rc_frame rc_frame;
    uint32_t rc_plan;

    /* STATE BEFORE THE LAST FRAME */
    struct {
        int frame_num, idr_pic_id, idr_pending, frames_since_idr, have_ref;
        gvm_rc_state rc;
        uint8_t *ref[3];
    } saved;

    /* FRAME RESULT */
    int is_idr, is_p, frame_qp, slices, coded_frame_num, oversize_nals;
    uint8_t *bytes;
    int nbytes, capacity;
    int bit_mismatch;
    gvm_slice_info *slice_info;
    int bound_rejects;
    int64_t refused_cost;   /* lowest J the bin bound refused in the current decision */
};

/* Writes the frame from the macroblock records again, with the writer's checks */
void gvm_write_frame(gvm_stream *s);

void rc_init(gvm_stream *s);
int rc_frame_qp(gvm_stream *s);
void rc_frame_start(gvm_stream *s);
int rc_mb_request(gvm_stream *s, int n);
int rc_mb_qp(gvm_stream *s, int n, int qp_pred);
void rc_mb_done(gvm_stream *s, int n, int bits, int qp);
void rc_frame_done(gvm_stream *s, int frame_bits);
void rc_frame_dropped(gvm_stream *s);

int gvm_rc_log2(uint64_t x);
int64_t gvm_rc_scale(int bits, int qp, int frame_qp);
int gvm_rc_request(gvm_rc_state *rc, const gvm_config *cfg, int intra, int mbs, uint32_t *plan);
void gvm_rc_frame_start(gvm_rc_frame *f, gvm_rc_state *rc, int frame_qp, uint32_t plan, int width, int height,
                        int law, int qp_min, int qp_max);
int gvm_rc_mb_request(const gvm_rc_frame *f);
void gvm_rc_mb_report(gvm_rc_frame *f, gvm_rc_state *rc, int bits, int qp);
void gvm_rc_update(gvm_rc_state *rc, const gvm_rc_frame *f, uint32_t frame_bits, int intra);

#endif
