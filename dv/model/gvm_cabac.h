#ifndef GVM_CABAC_H
#define GVM_CABAC_H

#include "gv_model.h"

#define GVM_CABAC_CTX        276   /* ctxIdx 0..275, end_of_slice_flag (276) has no state */
#define GVM_CABAC_TERM0      2     /* terminate bin 0, 1/256 bit */
#define GVM_CABAC_FLUSH      2560  /* terminate bin 1, flush and the bit that ends it */
#define GVM_CABAC_PCM_EXTRA  6     /* pcm_alignment_zero_bit and the restart as counted by the estimator */
#define GVM_CABAC_MB_BITS_Q8 (GVM_MB_LAYER_MAX * 256)
#define GVM_CABAC_BUDGET     640   /* writer cycles per macroblock */
#define GVM_CABAC_MB_CYCLES  4     /* writer cycles between two macroblocks */
#define GVM_CABAC_CTX_RUN    4     /* bins a cycle along a run on one context */
#define GVM_CABAC_BYPASS_RUN 8     /* bins a cycle along a bypass run, base rule */
#define GVM_CABAC_BYPASS_ENTRY 16  /* bins of one bypass entry of the coder */
#define GVM_CABAC_LEVEL_PREFIX 4   /* prefix bins of a level entry */
#define GVM_CABAC_MARGIN     4     /* arithmetic coder margin of the slice fit, bytes, plus 1 per 4,096 bits */

/* Signature classes, each with contexts of its own */
enum gvm_cabac_class {
    GVM_CLS_MB_TYPE = 0,   /* mb_skip_flag, mb_type, end_of_slice_flag */
    GVM_CLS_SUB_TYPE,
    GVM_CLS_LUMA_MODE,
    GVM_CLS_CHROMA_MODE,
    GVM_CLS_MVD,
    GVM_CLS_CBP,
    GVM_CLS_QP_DELTA,
    GVM_CLS_RESIDUAL       /* plus ctxBlockCat 0..4 */
};

typedef struct gvm_cabac_ctx {
    uint8_t state[GVM_CABAC_CTX];
    uint8_t mps[GVM_CABAC_CTX];
} gvm_cabac_ctx;

typedef struct gvm_cabac_engine {
    gvm_bitwriter *bw;
    uint32_t low, range;
    int outstanding;
    int first;
} gvm_cabac_engine;

/* Bin sink: estimates with the cost table, or codes through an engine */
typedef struct gvm_cabac_sink {
    gvm_cabac_ctx ctx;
    gvm_cabac_engine *engine;   /* NULL when estimating */
    int cost;                   /* 1/256 bit */
    int bins;
    int cycles;
    int rule;                   /* enum gvm_bin_rule */
    int run;                    /* kind of the bins the binarizer codes next */
    int entry, entry_bins, entry_ctx, entry_tail;  /* the coder entry that is open */
    uint32_t sig[GVM_CABAC_CLASSES];
    int count[GVM_CABAC_CLASSES][3];  /* context-coded, bypass, terminate */
} gvm_cabac_sink;

/* Neighbours of a macroblock in its slice */
typedef struct gvm_cabac_nbrs {
    const gvm_mb *a, *b;        /* left and top, NULL when unavailable */
    const gvm_mb *prev;         /* previous macroblock in decoding order, NULL at the slice start */
    int is_p;
} gvm_cabac_nbrs;

/* Flags of zero luma blocks held until their 8x8 has a coded block */
typedef struct gvm_cabac_pending {
    int blocks[4];
    int count;
    int coded;                  /* the 8x8 has a nonzero block so far */
} gvm_cabac_pending;

/* parts of gvm_cabac_mb */
#define GVM_CABAC_I4_LUMA_DONE 1    /* Intra 4x4 modes and luma residual already costed */

extern const uint16_t gvm_cabac_cost[128];
extern const uint8_t gvm_cabac_range_lps[64][4];
extern const uint8_t gvm_cabac_next_lps[64];

/* (m, n) of ctxIdx in column 0 (I slices) or 1 + cabac_init_idc; returns 0 when the table has no entry */
int gvm_cabac_mn(int ctx_idx, int column, int *m, int *n);
void gvm_cabac_init_ctx(gvm_cabac_ctx *ctx, int slice_qp, int is_p, int cabac_init_idc);

void gvm_cabac_sink_init(gvm_cabac_sink *sink, const gvm_cabac_ctx *ctx, gvm_cabac_engine *engine, int rule);
void gvm_cabac_sink_clear(gvm_cabac_sink *sink);
void gvm_cabac_engine_init(gvm_cabac_engine *engine, gvm_bitwriter *bw);

void gvm_cabac_bin(gvm_cabac_sink *sink, int cls, int ctx_idx, int bin);
void gvm_cabac_bypass(gvm_cabac_sink *sink, int cls, int bin);
void gvm_cabac_terminate(gvm_cabac_sink *sink, int cls, int bin);

/* Syntax elements */
void gvm_cabac_i4_mode(gvm_cabac_sink *sink, int code);
void gvm_cabac_block(gvm_cabac_sink *sink, int cat, const int *levels, int max_coeff, int cbf_inc);
int gvm_cabac_cbf_inc(const gvm_mb *mb, const gvm_cabac_nbrs *nb, int cat, int blk);
void gvm_cabac_chroma(gvm_cabac_sink *sink, const gvm_mb *mb, const gvm_cabac_nbrs *nb);
void gvm_cabac_chroma_mode(gvm_cabac_sink *sink, int mode, const gvm_cabac_nbrs *nb);
/* One Intra 4x4 block in decision order: its mode, then the pending flags and its own block.
   mb holds the total_coeff of the blocks decided before it. */
void gvm_cabac_i4_block(gvm_cabac_sink *sink, const gvm_cabac_pending *pending, const gvm_mb *mb,
                        const gvm_cabac_nbrs *nb, int blk, int code, const int levels[16], int total);
void gvm_cabac_pending_update(gvm_cabac_pending *pending, int blk, int total);
/* mb_skip_flag (P slices), macroblock_layer and end_of_slice_flag */
void gvm_cabac_mb(gvm_cabac_sink *sink, const gvm_mb *mb, const gvm_cabac_nbrs *nb, int parts, int end_of_slice);

#endif
