#ifndef GVM_STREAM_H
#define GVM_STREAM_H

#include "gv_model.h"

/* Shortlist sizes of the pruned mode decision */
#define GVM_K_INTER 3
#define GVM_K_I16   2
#define GVM_K_C     2
#define GVM_K_I4    4

typedef struct gvm_rc_state {
    int initialised;
    int64_t fullness;       /* F, bits */
    int base_qp;            /* QB */
    int frame_is_i;

    /* recorded at dispatch for the update */
    int frame_cbr;
    uint32_t frame_target;
    uint32_t frame_bucket;
    int frame_qp_min, frame_qp_max;

    /* macroblock law */
    int mb_reported;
    int64_t spent;          /* s(i-1) */
    int64_t spent_lag;      /* s(i-2) */
} gvm_rc_state;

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
};

void rc_init(gvm_stream *s);
int rc_frame_qp(gvm_stream *s);
void rc_frame_start(gvm_stream *s);
int rc_mb_request(gvm_stream *s, int n);
int rc_mb_qp(gvm_stream *s, int n, int qp_pred);
void rc_mb_done(gvm_stream *s, int n, int bits);
void rc_frame_done(gvm_stream *s, int frame_bits);

int gvm_rc_request(gvm_rc_state *rc, const gvm_config *cfg, int intra);
void gvm_rc_update(gvm_rc_state *rc, uint32_t frame_bits);
int gvm_rc_mb_request(int frame_qp, int qp_min, int qp_max, uint32_t target, int mbs, int index, int64_t spent);

#endif
