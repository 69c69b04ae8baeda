#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gvm_internal.h"
#include "gvm_stream.h"

#define MARGIN 64          /* luma margin of the interpolated reference planes */
#define SEARCH_X 32
#define SEARCH_Y 16
#define GVM_FME_COST_MAX 0x3FFFF  /* 18-bit saturated candidate cost that mode decision ranks */

/* Partition geometry in 4x4 units, in the order of the 41 IME partitions */
static const uint8_t part_x[41] = {
    0, 0, 0, 0, 2, 0, 2, 0, 2,
    0, 0, 2, 2, 0, 0, 2, 2,
    0, 1, 2, 3, 0, 1, 2, 3,
    0, 1, 0, 1, 2, 3, 2, 3, 0, 1, 0, 1, 2, 3, 2, 3
};
static const uint8_t part_y[41] = {
    0, 0, 2, 0, 0, 0, 0, 2, 2,
    0, 1, 0, 1, 2, 3, 2, 3,
    0, 0, 0, 0, 2, 2, 2, 2,
    0, 0, 1, 1, 0, 0, 1, 1, 2, 2, 3, 3, 2, 2, 3, 3
};
static const uint8_t part_w[41] = {
    4, 4, 4, 2, 2, 2, 2, 2, 2,
    2, 2, 2, 2, 2, 2, 2, 2,
    1, 1, 1, 1, 1, 1, 1, 1,
    1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1
};
static const uint8_t part_h[41] = {
    4, 2, 2, 4, 4, 2, 2, 2, 2,
    1, 1, 1, 1, 1, 1, 1, 1,
    2, 2, 2, 2, 2, 2, 2, 2,
    1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1
};

static const int half_offsets[8][2] = {
    { -2, -2 }, { 0, -2 }, { 2, -2 }, { -2, 0 }, { 2, 0 }, { -2, 2 }, { 0, 2 }, { 2, 2 }
};

static const int raster_to_blk[16] = { 0, 1, 4, 5, 2, 3, 6, 7, 8, 9, 12, 13, 10, 11, 14, 15 };

/* Partitions of a sub-type within 8x8 number k, as IME partition indices */
static int sub_parts(int k, int sub_type, int out[4])
{
    switch (sub_type) {
    case 0: out[0] = 5 + k; return 1;
    case 1: out[0] = 9 + 2 * k; out[1] = 10 + 2 * k; return 2;
    case 2: out[0] = 17 + 2 * k; out[1] = 18 + 2 * k; return 2;
    default:
        for (int i = 0; i < 4; i++)
            out[i] = 25 + 4 * k + i;
        return 4;
    }
}

/* Partitions of an inter candidate in syntax order */
static int cand_parts(int cand, const int sub_type[4], int out[16])
{
    int count = 0;
    switch (cand) {
    case 0: out[0] = 0; return 1;
    case 1: out[0] = 1; out[1] = 2; return 2;
    case 2: out[0] = 3; out[1] = 4; return 2;
    default:
        for (int k = 0; k < 4; k++)
            count += sub_parts(k, sub_type[k], out + count);
        return count;
    }
}

static int mcost(int lambda_motion, int mvx, int mvy, const int pred[2])
{
    return (lambda_motion * (gvm_se_len(mvx - pred[0]) + gvm_se_len(mvy - pred[1]))) >> 2;
}

static int is_intra_kind(int kind)
{
    return kind == GVM_KIND_I4 || kind == GVM_KIND_I16 || kind == GVM_KIND_PCM;
}

/* CONFIGURATION AND STREAM STATE */
void gvm_config_default(gvm_config *config)
{
    memset(config, 0, sizeof(*config));
    config->width = 176;
    config->height = 144;
    config->level_idc = 30;
    config->qp = 26;
    config->dbf_idc = 0;
    config->qp_min = 0;
    config->qp_max = 51;
    config->dqp_max = 2;
    config->inter_enable = 1;
    config->bin_rule = GVM_BIN_RULE_R4;
}

int gvm_config_check(const gvm_config *c)
{
    static const int levels[16] = { 10, 11, 12, 13, 20, 21, 22, 30, 31, 32, 40, 41, 42, 50, 51, 52 };
    int level_ok = 0;

    for (int i = 0; i < 16; i++)
        level_ok |= c->level_idc == levels[i];
    if (c->width < 16 || c->width > 1920 || c->height < 16 || c->height > 1920 || (c->width & 1) ||
        (c->height & 1) || ((c->width + 15) / 16) * ((c->height + 15) / 16) > 8704)
        return 1;
    if (!level_ok)
        return 2;
    if (c->qp < 0 || c->qp > 51 || c->qp_min < 0 || c->qp_min > 51 || c->qp_max < 0 || c->qp_max > 51 ||
        c->qp_min > c->qp_max)
        return 3;
    if (c->rc_enable && (c->target_bits == 0 || c->bucket_bits == 0 ||
                         (uint32_t)c->fullness_bits > (uint32_t)c->bucket_bits))
        return 4;
    if (c->dbf_idc < 0 || c->dbf_idc > 2 || c->dbf_alpha < -6 || c->dbf_alpha > 6 || c->dbf_beta < -6 ||
        c->dbf_beta > 6)
        return 5;
    if (c->chroma_qp_offset < -12 || c->chroma_qp_offset > 12)
        return 6;
    if (c->slice_max_bytes != 0 && c->slice_max_bytes < c->ep_reserve + 64)
        return 7;
    if (c->entropy < 0 || c->entropy > 1 || c->cabac_init_idc < 0 || c->cabac_init_idc > 2 || c->bin_rule < 0 ||
        c->bin_rule >= GVM_BIN_RULES)
        return 10;
    return 0;
}

static void free_frame_buffers(gvm_stream *s)
{
    for (int p = 0; p < 3; p++) {
        free(s->src[p]);
        free(s->rec[p]);
        free(s->out[p]);
        free(s->ref[p]);
        free(s->saved.ref[p]);
        s->src[p] = s->rec[p] = s->out[p] = s->ref[p] = s->saved.ref[p] = NULL;
    }
    for (int i = 0; i < 16; i++) {
        free(s->phase[i]);
        s->phase[i] = NULL;
    }
    free(s->mbs);
    free(s->ime);
    free(s->fme);
    free(s->have_search);
    free(s->slice_info);
    s->slice_info = NULL;
    s->mbs = NULL;
    s->ime = NULL;
    s->fme = NULL;
    s->have_search = NULL;
}

gvm_stream *gvm_stream_new(void)
{
    gvm_stream *s = (gvm_stream *)calloc(1, sizeof(*s));
    gvm_config_default(&s->config);
    return s;
}

void gvm_stream_free(gvm_stream *s)
{
    if (!s)
        return;
    free_frame_buffers(s);
    free(s->bytes);
    free(s);
}

void gvm_stream_abort(gvm_stream *s)
{
    s->have_ref = 0;
    s->idr_pending = 1;
}

void gvm_stream_reset(gvm_stream *s)
{
    gvm_stream_abort(s);
    rc_init(s);
}

void gvm_stream_force_idr(gvm_stream *s)
{
    s->idr_pending = 1;
}

void gvm_stream_drop_frame(gvm_stream *s)
{
    if (!s->configured || !s->saved.ref[0])
        return;
    s->frame_num = s->saved.frame_num;
    s->idr_pic_id = s->saved.idr_pic_id;
    s->idr_pending = s->saved.idr_pending;
    s->frames_since_idr = s->saved.frames_since_idr;
    s->have_ref = s->saved.have_ref;
    s->rc = s->saved.rc;
    rc_frame_dropped(s);
    for (int p = 0; p < 3; p++)
        memcpy(s->ref[p], s->saved.ref[p], (size_t)(p ? 64 : 256) * s->nmb);
}

int gvm_stream_configure(gvm_stream *s, const gvm_config *config)
{
    int sequence_change;

    if (gvm_config_check(config))
        return -1;

    sequence_change = !s->configured || config->width != s->config.width ||
                      config->height != s->config.height || config->level_idc != s->config.level_idc ||
                      config->chroma_qp_offset != s->config.chroma_qp_offset ||
                      config->entropy != s->config.entropy;
    s->config = *config;
    if (!sequence_change)
        return 0;

    free_frame_buffers(s);
    s->wmb = (config->width + 15) / 16;
    s->hmb = (config->height + 15) / 16;
    s->nmb = s->wmb * s->hmb;
    for (int p = 0; p < 3; p++) {
        size_t size = p == 0 ? (size_t)256 * s->nmb : (size_t)64 * s->nmb;
        s->src[p] = (uint8_t *)calloc(size, 1);
        s->rec[p] = (uint8_t *)calloc(size, 1);
        s->out[p] = (uint8_t *)calloc(size, 1);
        s->ref[p] = (uint8_t *)calloc(size, 1);
        s->saved.ref[p] = (uint8_t *)calloc(size, 1);
    }
    s->pw = 16 * s->wmb + 2 * MARGIN;
    s->ph = 16 * s->hmb + 2 * MARGIN;
    for (int i = 0; i < 16; i++)
        s->phase[i] = (uint8_t *)calloc((size_t)s->pw * s->ph, 1);
    s->mbs = (gvm_mb *)calloc((size_t)s->nmb, sizeof(gvm_mb));
    s->ime = (gvm_ime_result *)calloc((size_t)s->nmb, sizeof(gvm_ime_result));
    s->fme = (gvm_fme_result *)calloc((size_t)s->nmb, sizeof(gvm_fme_result));
    s->have_search = (int *)calloc((size_t)s->nmb, sizeof(int));
    s->slice_info = (gvm_slice_info *)calloc((size_t)s->nmb, sizeof(gvm_slice_info));
    s->configured = 1;
    s->have_ref = 0;
    s->idr_pending = 1;
    return 0;
}

/* REFERENCE PLANES */
static inline int tap6(int e, int f, int g, int h, int i, int j)
{
    return e - 5 * f + 20 * g + 20 * h - 5 * i + j;
}

static inline int clip_pel(int value)
{
    return value < 0 ? 0 : (value > 255 ? 255 : value);
}

/* Separable form of clause 8.4.2.2.1 over the padded plane. Reads past the
   padded plane clamp to it, which equals clamping to the picture because
   the padding repeats the edge samples. */
static void build_phases(gvm_stream *s)
{
    int w = 16 * s->wmb, h = 16 * s->hmb, pw = s->pw, ph = s->ph;
    size_t size = (size_t)pw * ph;
    uint8_t *full = s->phase[0];
    int *hraw = (int *)malloc(size * sizeof(int));
    uint8_t *b = (uint8_t *)malloc(size), *hv = (uint8_t *)malloc(size), *j = (uint8_t *)malloc(size);

#define F(x, y) full[gvm_clip((y), 0, ph - 1) * pw + gvm_clip((x), 0, pw - 1)]
#define HR(x, y) hraw[gvm_clip((y), 0, ph - 1) * pw + (x)]
    for (int y = 0; y < ph; y++)
        for (int x = 0; x < pw; x++)
            full[y * pw + x] = s->ref[0][gvm_clip(y - MARGIN, 0, h - 1) * w + gvm_clip(x - MARGIN, 0, w - 1)];
    for (int y = 0; y < ph; y++)
        for (int x = 0; x < pw; x++) {
            int raw = tap6(F(x - 2, y), F(x - 1, y), F(x, y), F(x + 1, y), F(x + 2, y), F(x + 3, y));
            hraw[y * pw + x] = raw;
            b[y * pw + x] = (uint8_t)clip_pel((raw + 16) >> 5);
            hv[y * pw + x] = (uint8_t)clip_pel(
                (tap6(F(x, y - 2), F(x, y - 1), F(x, y), F(x, y + 1), F(x, y + 2), F(x, y + 3)) + 16) >> 5);
        }
    for (int y = 0; y < ph; y++)
        for (int x = 0; x < pw; x++)
            j[y * pw + x] = (uint8_t)clip_pel(
                (tap6(HR(x, y - 2), HR(x, y - 1), HR(x, y), HR(x, y + 1), HR(x, y + 2), HR(x, y + 3)) + 512) >> 10);

    /* QUARTER POSITIONS */
    for (int y = 0; y < ph; y++)
        for (int x = 0; x < pw; x++) {
            int at = y * pw + x;
            int xr = x + 1 < pw ? at + 1 : at, yd = y + 1 < ph ? at + pw : at;
            int G = full[at], B = b[at], H = hv[at], J = j[at], M = hv[xr], S = b[yd];
            s->phase[1][at] = (uint8_t)((G + B + 1) >> 1);
            s->phase[2][at] = (uint8_t)B;
            s->phase[3][at] = (uint8_t)((full[xr] + B + 1) >> 1);
            s->phase[4][at] = (uint8_t)((G + H + 1) >> 1);
            s->phase[5][at] = (uint8_t)((B + H + 1) >> 1);
            s->phase[6][at] = (uint8_t)((B + J + 1) >> 1);
            s->phase[7][at] = (uint8_t)((B + M + 1) >> 1);
            s->phase[8][at] = (uint8_t)H;
            s->phase[9][at] = (uint8_t)((H + J + 1) >> 1);
            s->phase[10][at] = (uint8_t)J;
            s->phase[11][at] = (uint8_t)((J + M + 1) >> 1);
            s->phase[12][at] = (uint8_t)((full[yd] + H + 1) >> 1);
            s->phase[13][at] = (uint8_t)((H + S + 1) >> 1);
            s->phase[14][at] = (uint8_t)((J + S + 1) >> 1);
            s->phase[15][at] = (uint8_t)((M + S + 1) >> 1);
        }
#undef F
#undef HR
    free(hraw);
    free(b);
    free(hv);
    free(j);
}

static int luma_ref(const gvm_stream *s, int x, int y, int mvx, int mvy)
{
    int xi = x + (mvx >> 2) + MARGIN, yi = y + (mvy >> 2) + MARGIN;
    if (xi < 0 || yi < 0 || xi >= s->pw || yi >= s->ph)
        return gvm_luma_sample(s->ref[0], 16 * s->wmb, 16 * s->wmb, 16 * s->hmb,
                               x + (mvx >> 2), y + (mvy >> 2), mvx & 3, mvy & 3);
    return s->phase[(mvy & 3) * 4 + (mvx & 3)][yi * s->pw + xi];
}

static void luma_pred_block(const gvm_stream *s, int x, int y, int w, int h, int mvx, int mvy,
                            uint8_t *out, int stride)
{
    for (int row = 0; row < h; row++)
        for (int col = 0; col < w; col++)
            out[row * stride + col] = (uint8_t)luma_ref(s, x + col, y + row, mvx, mvy);
}

/* MACROBLOCK CONTEXT */
typedef struct mbctx {
    gvm_stream *s;
    int n, mbx, mby;
    int is_p;
    int slice_first;
    int qp, qpc, qp_pred;
    int skip_run;
    int slice_bits;
    int nb[4];              /* A, B, C, D in this slice, -1 when unavailable */
    int lambda_mode, lambda_motion;
    int k_inter, k_i16, k_c, k_i4;
    uint8_t sy[256], scb[64], scr[64];
    int cabac;                      /* CABAC stream */
    const gvm_cabac_ctx *committed; /* context states after the previous macroblock */
    gvm_cabac_nbrs cnb;
    gvm_cabac_ctx chosen;           /* states after the chosen candidate */
} mbctx;

typedef struct cand {
    gvm_mb mb;
    uint8_t y[256], cb[64], cr[64];
    int valid;
    int range_error;
    int rate;
    int ssd;
    int64_t cost;
    gvm_cabac_sink sink;
} cand;

static int nb_in_picture(const gvm_stream *s, int mbx, int mby, int which)
{
    static const int dx[4] = { -1, 0, 1, -1 }, dy[4] = { 0, -1, -1, -1 };
    int x = mbx + dx[which], y = mby + dy[which];
    if (x < 0 || y < 0 || x >= s->wmb)
        return -1;
    return y * s->wmb + x;
}

static void setup_ctx(mbctx *c, gvm_stream *s, int n, int slice_first, int is_p)
{
    int wy = 16 * s->wmb, wc = 8 * s->wmb;

    c->s = s;
    c->n = n;
    c->mbx = n % s->wmb;
    c->mby = n / s->wmb;
    c->is_p = is_p;
    c->slice_first = slice_first;
    for (int i = 0; i < 4; i++) {
        int m = nb_in_picture(s, c->mbx, c->mby, i);
        c->nb[i] = (m >= 0 && m >= slice_first) ? m : -1;
    }
    c->cabac = s->config.entropy == GVM_ENTROPY_CABAC;
    c->cnb.a = c->nb[0] >= 0 ? &s->mbs[c->nb[0]] : NULL;
    c->cnb.b = c->nb[1] >= 0 ? &s->mbs[c->nb[1]] : NULL;
    c->cnb.prev = n > slice_first ? &s->mbs[n - 1] : NULL;
    c->cnb.is_p = is_p;
    for (int y = 0; y < 16; y++)
        memcpy(c->sy + 16 * y, s->src[0] + (16 * c->mby + y) * wy + 16 * c->mbx, 16);
    for (int y = 0; y < 8; y++) {
        memcpy(c->scb + 8 * y, s->src[1] + (8 * c->mby + y) * wc + 8 * c->mbx, 8);
        memcpy(c->scr + 8 * y, s->src[2] + (8 * c->mby + y) * wc + 8 * c->mbx, 8);
    }
    if (s->config.exhaustive) {
        c->k_inter = 4;
        c->k_i16 = 4;
        c->k_c = 4;
        c->k_i4 = 9;
    } else {
        c->k_inter = GVM_K_INTER;
        c->k_i16 = GVM_K_I16;
        c->k_c = GVM_K_C;
        c->k_i4 = GVM_K_I4;
    }
}

static void set_qp(mbctx *c, int qp)
{
    c->qp = qp;
    c->qpc = gvm_chroma_qp(qp, c->s->config.chroma_qp_offset);
    c->lambda_mode = gvm_lambda_mode_q4[qp];
}

/* NEIGHBOUR DATA */
static int luma_tc_nb(const mbctx *c, const int cur_tc[16], int bx, int by, int *avail)
{
    int m;
    if (bx >= 0 && by >= 0) {
        *avail = 1;
        return cur_tc[by * 4 + bx];
    }
    m = bx < 0 ? c->nb[0] : c->nb[1];
    if (m < 0) {
        *avail = 0;
        return 0;
    }
    *avail = 1;
    return c->s->mbs[m].total_coeff[raster_to_blk[(by & 3) * 4 + (bx & 3)]];
}

static int chroma_tc_nb(const mbctx *c, const int cur_tc[4], int plane, int bx, int by, int *avail)
{
    int m;
    if (bx >= 0 && by >= 0) {
        *avail = 1;
        return cur_tc[by * 2 + bx];
    }
    m = bx < 0 ? c->nb[0] : c->nb[1];
    if (m < 0) {
        *avail = 0;
        return 0;
    }
    *avail = 1;
    return c->s->mbs[m].total_coeff[GVM_BLK_CBAC0 + 4 * plane + (by & 1) * 2 + (bx & 1)];
}

static int luma_nc(const mbctx *c, const int cur_tc[16], int bx, int by)
{
    int avail_a, avail_b;
    int na = luma_tc_nb(c, cur_tc, bx - 1, by, &avail_a);
    int nb = luma_tc_nb(c, cur_tc, bx, by - 1, &avail_b);
    return gvm_nc(avail_a, na, avail_b, nb);
}

static int chroma_nc(const mbctx *c, const int cur_tc[4], int plane, int bx, int by)
{
    int avail_a, avail_b;
    int na = chroma_tc_nb(c, cur_tc, plane, bx - 1, by, &avail_a);
    int nb = chroma_tc_nb(c, cur_tc, plane, bx, by - 1, &avail_b);
    return gvm_nc(avail_a, na, avail_b, nb);
}

/* Neighbour intra 4x4 mode for mode prediction: -1 when unavailable */
static int i4_mode_nb(const mbctx *c, const int cur_mode[16], int bx, int by)
{
    int m;
    const gvm_mb *rec;
    if (bx >= 0 && by >= 0)
        return cur_mode[by * 4 + bx];
    m = bx < 0 ? c->nb[0] : c->nb[1];
    if (m < 0)
        return -1;
    rec = &c->s->mbs[m];
    if (rec->kind != GVM_KIND_I4)
        return 2;
    return rec->i4_mode[raster_to_blk[(by & 3) * 4 + (bx & 3)]];
}

typedef struct mvstate {
    int mv[16][2];
    int decoded[16];
} mvstate;

static void mv_nb(const mbctx *c, const mvstate *st, int bx, int by, int *avail, int *ref, int mv[2])
{
    int m;
    const gvm_mb *rec;

    *avail = 0;
    *ref = -1;
    mv[0] = mv[1] = 0;
    if (bx >= 0 && bx < 4 && by >= 0) {
        if (st->decoded[by * 4 + bx]) {
            *avail = 1;
            *ref = 0;
            mv[0] = st->mv[by * 4 + bx][0];
            mv[1] = st->mv[by * 4 + bx][1];
        }
        return;
    }
    if (by >= 0 && bx >= 4)
        return;
    if (by < 0)
        m = bx < 0 ? c->nb[3] : (bx >= 4 ? c->nb[2] : c->nb[1]);
    else
        m = c->nb[0];
    if (m < 0)
        return;
    rec = &c->s->mbs[m];
    *avail = 1;
    if (is_intra_kind(rec->kind))
        return;
    *ref = 0;
    mv[0] = rec->mv[(by & 3) * 4 + (bx & 3)][0];
    mv[1] = rec->mv[(by & 3) * 4 + (bx & 3)][1];
}

static void part_mvpred(const mbctx *c, const mvstate *st, int x, int y, int w, int shape, int part, int out[2])
{
    int aa, ra, ma[2], ab, rb, mb[2], ac, rc, mc[2], ad, rd, md[2];
    mv_nb(c, st, x - 1, y, &aa, &ra, ma);
    mv_nb(c, st, x, y - 1, &ab, &rb, mb);
    mv_nb(c, st, x + w, y - 1, &ac, &rc, mc);
    mv_nb(c, st, x - 1, y - 1, &ad, &rd, md);
    gvm_mvpred(aa, ra, ma, ab, rb, mb, ac, rc, mc, ad, rd, md, shape, part, out);
}

static void exact_skip_mv(const mbctx *c, int out[2])
{
    mvstate st;
    int aa, ra, ma[2], ab, rb, mb[2], ac, rc, mc[2], ad, rd, md[2];
    memset(&st, 0, sizeof(st));
    mv_nb(c, &st, -1, 0, &aa, &ra, ma);
    mv_nb(c, &st, 0, -1, &ab, &rb, mb);
    mv_nb(c, &st, 4, -1, &ac, &rc, mc);
    mv_nb(c, &st, -1, -1, &ad, &rd, md);
    gvm_pskip_mv(aa, ra, ma, ab, rb, mb, ac, rc, mc, ad, rd, md, out);
}

/* INTEGER MOTION ESTIMATION */
static void ime_mb(gvm_stream *s, mbctx *c, int search_qp)
{
    gvm_ime_result *r = &s->ime[c->n];
    int lambda = gvm_lambda_motion_q2[search_qp];
    int picture_nb[4];
    int avail[4], ref[4], mv[4][2];
    static const int blk_raster_of[4] = { 12, 12, 12, 15 };

    memset(r, 0, sizeof(*r));
    for (int i = 0; i < 4; i++)
        picture_nb[i] = nb_in_picture(s, c->mbx, c->mby, i);

    /* ESTIMATED PREDICTOR */
    for (int i = 0; i < 4; i++) {
        int m = picture_nb[i];
        avail[i] = m >= 0;
        ref[i] = -1;
        mv[i][0] = mv[i][1] = 0;
        if (m < 0)
            continue;
        if (i == 0) {
            ref[i] = 0;
            mv[i][0] = s->ime[m].mv[0][0];
            mv[i][1] = s->ime[m].mv[0][1];
        } else if (!is_intra_kind(s->mbs[m].kind)) {
            ref[i] = 0;
            mv[i][0] = s->mbs[m].mv[blk_raster_of[i]][0];
            mv[i][1] = s->mbs[m].mv[blk_raster_of[i]][1];
        }
    }
    gvm_mvpred(avail[0], ref[0], mv[0], avail[1], ref[1], mv[1], avail[2], ref[2], mv[2],
               avail[3], ref[3], mv[3], 0, 0, r->pred);
    if (!avail[0] || !avail[1] || (mv[0][0] == 0 && mv[0][1] == 0) ||
        (ref[1] == 0 && mv[1][0] == 0 && mv[1][1] == 0)) {
        r->skip_mv[0] = r->skip_mv[1] = 0;
    } else {
        r->skip_mv[0] = r->pred[0];
        r->skip_mv[1] = r->pred[1];
    }

    /* FULL SEARCH */
    for (int p = 0; p < 41; p++)
        r->cost[p] = 0x7FFFFFFF;
    for (int dy = -SEARCH_Y; dy <= SEARCH_Y; dy++)
        for (int dx = -SEARCH_X; dx <= SEARCH_X; dx++) {
            int sad4[16] = { 0 }, sad[41];
            int mc = mcost(lambda, 4 * dx, 4 * dy, r->pred);
            for (int y = 0; y < 16; y++) {
                const uint8_t *row = s->phase[0] + (16 * c->mby + y + dy + MARGIN) * s->pw + 16 * c->mbx + dx + MARGIN;
                const uint8_t *cur = c->sy + 16 * y;
                int *acc = sad4 + (y >> 2) * 4;
                for (int bx = 0; bx < 4; bx++) {
                    const uint8_t *a = cur + 4 * bx, *b = row + 4 * bx;
                    acc[bx] += gvm_abs(a[0] - b[0]) + gvm_abs(a[1] - b[1]) + gvm_abs(a[2] - b[2]) + gvm_abs(a[3] - b[3]);
                }
            }

            /* PARTITION SUMS */
            for (int k = 0; k < 4; k++) {
                int a = (k >> 1) * 8 + (k & 1) * 2;
                int b0 = sad4[a], b1 = sad4[a + 1], b2 = sad4[a + 4], b3 = sad4[a + 5];
                sad[25 + 4 * k] = b0;
                sad[26 + 4 * k] = b1;
                sad[27 + 4 * k] = b2;
                sad[28 + 4 * k] = b3;
                sad[9 + 2 * k] = b0 + b1;
                sad[10 + 2 * k] = b2 + b3;
                sad[17 + 2 * k] = b0 + b2;
                sad[18 + 2 * k] = b1 + b3;
                sad[5 + k] = b0 + b1 + b2 + b3;
            }
            sad[1] = sad[5] + sad[6];
            sad[2] = sad[7] + sad[8];
            sad[3] = sad[5] + sad[7];
            sad[4] = sad[6] + sad[8];
            sad[0] = sad[1] + sad[2];

            for (int p = 0; p < 41; p++) {
                int cost = sad[p] + mc;
                if (cost < r->cost[p]) {
                    r->cost[p] = cost;
                    r->mv[p][0] = 4 * dx;
                    r->mv[p][1] = 4 * dy;
                }
            }
        }

    /* SUB-TYPES */
    {
        int sub_cost[4][4], parts[4];
        for (int k = 0; k < 4; k++)
            for (int t = 0; t < 4; t++) {
                int count = sub_parts(k, t, parts);
                sub_cost[k][t] = 0;
                for (int i = 0; i < count; i++)
                    sub_cost[k][t] += r->cost[parts[i]];
            }
        if (s->config.level_idc >= 31) {
            static const int vectors[4] = { 1, 2, 2, 4 };
            int best = 0x7FFFFFFF;
            for (int combo = 0; combo < 256; combo++) {
                int t[4] = { (combo >> 6) & 3, (combo >> 4) & 3, (combo >> 2) & 3, combo & 3 };
                int count = 0, cost = 0;
                for (int k = 0; k < 4; k++) {
                    count += vectors[t[k]];
                    cost += sub_cost[k][t[k]];
                }
                if (count <= 8 && cost < best) {
                    best = cost;
                    for (int k = 0; k < 4; k++)
                        r->sub_type[k] = t[k];
                }
            }
        } else {
            for (int k = 0; k < 4; k++) {
                r->sub_type[k] = 0;
                for (int t = 1; t < 4; t++)
                    if (sub_cost[k][t] < sub_cost[k][r->sub_type[k]])
                        r->sub_type[k] = t;
            }
        }
    }

    /* Sub-types use the exact costs, the result fields hold 16 bits */
    for (int p = 0; p < 41; p++)
        r->cost[p] = r->cost[p] > 0xFFFF ? 0xFFFF : r->cost[p];

    /* EARLY SKIP */
    r->early_skip = 0;
    if (s->config.skip_threshold > 0 && (r->skip_mv[0] & 3) == 0 && (r->skip_mv[1] & 3) == 0 &&
        gvm_abs(r->skip_mv[0]) <= 4 * SEARCH_X && gvm_abs(r->skip_mv[1]) <= 4 * SEARCH_Y) {
        uint8_t pred[256];
        luma_pred_block(s, 16 * c->mbx, 16 * c->mby, 16, 16, r->skip_mv[0], r->skip_mv[1], pred, 16);
        if ((int64_t)gvm_sad(c->sy, 16, pred, 16, 16, 16) * 16 <
            (int64_t)s->config.skip_threshold * gvm_qstep_q4[search_qp])
            r->early_skip = 1;
    }
}

/* QUARTER-PEL REFINEMENT */
static int part_satd(const gvm_stream *s, const mbctx *c, int p, int mvx, int mvy)
{
    int sum = 0;
    for (int by = part_y[p]; by < part_y[p] + part_h[p]; by++)
        for (int bx = part_x[p]; bx < part_x[p] + part_w[p]; bx++) {
            int diff[16];
            for (int i = 0; i < 16; i++) {
                int x = 4 * bx + (i & 3), y = 4 * by + (i >> 2);
                diff[i] = c->sy[y * 16 + x] - luma_ref(s, 16 * c->mbx + x, 16 * c->mby + y, mvx, mvy);
            }
            sum += gvm_satd4x4(diff);
        }
    return sum;
}

static int refine_part(const gvm_stream *s, const mbctx *c, int p, int lambda, int best[2])
{
    const gvm_ime_result *ir = &s->ime[c->n];
    int best_cost;

    best[0] = ir->mv[p][0];
    best[1] = ir->mv[p][1];
    best_cost = part_satd(s, c, p, best[0], best[1]) + mcost(lambda, best[0], best[1], ir->pred);
    for (int step = 2; step >= 1; step--) {
        int centre[2] = { best[0], best[1] };
        for (int o = 0; o < 8; o++) {
            int mx = centre[0] + half_offsets[o][0] * step / 2;
            int my = centre[1] + half_offsets[o][1] * step / 2;
            int cost = part_satd(s, c, p, mx, my) + mcost(lambda, mx, my, ir->pred);
            if (cost < best_cost) {
                best_cost = cost;
                best[0] = mx;
                best[1] = my;
            }
        }
    }
    return best_cost;
}

static void fme_mb(gvm_stream *s, mbctx *c, int search_qp)
{
    const gvm_ime_result *ir = &s->ime[c->n];
    gvm_fme_result *fr = &s->fme[c->n];
    int lambda = gvm_lambda_motion_q2[search_qp];

    memset(fr, 0, sizeof(*fr));
    for (int k = 0; k < 4; k++)
        fr->sub_type[k] = ir->sub_type[k];
    for (int which = 0; which < 4; which++) {
        int parts[16];
        int count = cand_parts(which, ir->sub_type, parts);
        fr->cost[which] = 0;
        for (int i = 0; i < count; i++) {
            int p = parts[i];
            int best[2];
            int best_cost = refine_part(s, c, p, lambda, best);
            fr->cost[which] += best_cost;
            if (fr->cost[which] > GVM_FME_COST_MAX)
                fr->cost[which] = GVM_FME_COST_MAX;
            for (int by = part_y[p]; by < part_y[p] + part_h[p]; by++)
                for (int bx = part_x[p]; bx < part_x[p] + part_w[p]; bx++) {
                    fr->mv[which][by * 4 + bx][0] = best[0];
                    fr->mv[which][by * 4 + bx][1] = best[1];
                }
        }
    }
}

/* RESIDUAL CODING */
static int code_block4(const int src[16], const int pred[16], int qp, int intra, int levels[16], int recon[16],
                       int *range_error)
{
    int total = gvm_tq_block(src, pred, qp, intra, -1, levels, recon);
    if (total >= 0)
        return total;

    /* An out-of-range block makes its candidate invalid, so its reconstruction is never used */
    *range_error = 1;
    total = 0;
    for (int k = 0; k < 16; k++)
        total += levels[k] != 0;
    for (int i = 0; i < 16; i++)
        recon[i] = pred[i];
    return total;
}

/* Chroma residual of both planes; returns cbp chroma (0..2) */
static int code_chroma(const mbctx *c, const uint8_t *pred_cb, const uint8_t *pred_cr, int intra,
                       gvm_mb *mb, uint8_t *rec_cb, uint8_t *rec_cr, int *range_error)
{
    int any_dc = 0, any_ac = 0;
    int coef[2][4][16];

    for (int plane = 0; plane < 2; plane++) {
        const uint8_t *src = plane ? c->scr : c->scb;
        const uint8_t *pred = plane ? pred_cr : pred_cb;
        int dc[4], dc_t[4];
        for (int b = 0; b < 4; b++) {
            int diff[16];
            for (int i = 0; i < 16; i++) {
                int x = 4 * (b & 1) + (i & 3), y = 4 * (b >> 1) + (i >> 2);
                diff[i] = src[y * 8 + x] - pred[y * 8 + x];
            }
            gvm_fwd4x4(diff, coef[plane][b]);
            dc[b] = coef[plane][b][0];
            for (int k = 1; k < 16; k++) {
                int pos = gvm_zigzag[k];
                int level = gvm_quant(coef[plane][b][pos], c->qpc, pos, intra);
                mb->levels[GVM_BLK_CBAC0 + 4 * plane + b][k - 1] = level;
                any_ac |= level != 0;
            }
            mb->levels[GVM_BLK_CBAC0 + 4 * plane + b][15] = 0;
        }
        gvm_hadamard2x2(dc, dc_t);
        for (int i = 0; i < 4; i++) {
            mb->levels[GVM_BLK_CBDC + plane][i] = gvm_quant_dc_chroma(dc_t[i], c->qpc, intra);
            any_dc |= mb->levels[GVM_BLK_CBDC + plane][i] != 0;
        }
        for (int i = 4; i < 16; i++)
            mb->levels[GVM_BLK_CBDC + plane][i] = 0;
    }

    for (int plane = 0; plane < 2; plane++) {
        const uint8_t *pred = plane ? pred_cr : pred_cb;
        uint8_t *rec = plane ? rec_cr : rec_cb;
        int dcq[4];
        *range_error |= gvm_dequant_dc_chroma(mb->levels[GVM_BLK_CBDC + plane], c->qpc, dcq);
        for (int b = 0; b < 4; b++) {
            int deq[16], res[16];
            int *levels = mb->levels[GVM_BLK_CBAC0 + 4 * plane + b];
            deq[0] = dcq[b];
            for (int k = 1; k < 16; k++) {
                int pos = gvm_zigzag[k];
                deq[pos] = any_ac ? gvm_dequant(levels[k - 1], c->qpc, pos) : 0;
            }
            *range_error |= gvm_inv4x4(deq, res);
            for (int i = 0; i < 16; i++) {
                int x = 4 * (b & 1) + (i & 3), y = 4 * (b >> 1) + (i >> 2);
                rec[y * 8 + x] = (uint8_t)gvm_clip(pred[y * 8 + x] + res[i], 0, 255);
            }
        }
    }

    for (int b = 0; b < 2; b++) {
        int total = 0;
        for (int i = 0; i < 4; i++)
            total += mb->levels[GVM_BLK_CBDC + b][i] != 0;
        mb->total_coeff[GVM_BLK_CBDC + b] = total;
    }
    for (int b = GVM_BLK_CBAC0; b < GVM_NUM_BLK; b++) {
        int total = 0;
        for (int i = 0; i < 15; i++)
            total += mb->levels[b][i] != 0;
        mb->total_coeff[b] = total;
    }
    return any_ac ? 2 : (any_dc ? 1 : 0);
}

static void chroma_nc_all(const mbctx *c, gvm_mb *mb)
{
    mb->nc[GVM_BLK_CBDC] = mb->nc[GVM_BLK_CRDC] = -1;
    for (int plane = 0; plane < 2; plane++) {
        int cur[4];
        for (int b = 0; b < 4; b++)
            cur[b] = mb->total_coeff[GVM_BLK_CBAC0 + 4 * plane + b];
        for (int b = 0; b < 4; b++)
            mb->nc[GVM_BLK_CBAC0 + 4 * plane + b] = chroma_nc(c, cur, plane, b & 1, b >> 1);
    }
}

static void luma_nc_all(const mbctx *c, gvm_mb *mb)
{
    int cur[16];
    for (int blk = 0; blk < 16; blk++)
        cur[gvm_blk_y[blk] * 4 + gvm_blk_x[blk]] = mb->total_coeff[blk];
    for (int blk = 0; blk < 16; blk++)
        mb->nc[blk] = luma_nc(c, cur, gvm_blk_x[blk], gvm_blk_y[blk]);
    mb->nc[GVM_BLK_I16DC] = mb->kind == GVM_KIND_I16 ? mb->nc[0] : 0;
}

/* Chroma syntax and residual bits, as charged to the chroma mode decision */
static int chroma_bits(const gvm_mb *mb, int cbp_chroma)
{
    int bits = 0;
    if (cbp_chroma >= 1)
        for (int p = 0; p < 2; p++)
            bits += gvm_cavlc_bits(mb->levels[GVM_BLK_CBDC + p], 4, -1, NULL, NULL);
    if (cbp_chroma == 2)
        for (int b = GVM_BLK_CBAC0; b < GVM_NUM_BLK; b++)
            bits += gvm_cavlc_bits(mb->levels[b], 15, mb->nc[b], NULL, NULL);
    return bits;
}

static int chroma_level_ok(const gvm_mb *mb, int cbp_chroma)
{
    if (cbp_chroma >= 1)
        for (int p = 0; p < 2; p++)
            if (gvm_cavlc_bits(mb->levels[GVM_BLK_CBDC + p], 4, -1, NULL, NULL) < 0)
                return 0;
    if (cbp_chroma == 2)
        for (int b = GVM_BLK_CBAC0; b < GVM_NUM_BLK; b++)
            if (gvm_cavlc_bits(mb->levels[b], 15, mb->nc[b], NULL, NULL) < 0)
                return 0;
    return 1;
}

/* CABAC estimate of a finished candidate. An Intra 4x4 candidate brings the sink of its
   block search, which has costed its modes and luma blocks already. */
static void cabac_rate(const mbctx *c, cand *cd, int luma_done)
{
    gvm_mb *mb = &cd->mb;

    if (!luma_done)
        gvm_cabac_sink_init(&cd->sink, c->committed, NULL, c->s->config.bin_rule);
    gvm_cabac_mb(&cd->sink, mb, &c->cnb, luma_done ? GVM_CABAC_I4_LUMA_DONE : 0, 0);
    mb->est_q8 = cd->sink.cost;
    mb->est_bins = cd->sink.bins;
    mb->est_cycles = cd->sink.cycles;
    memcpy(mb->cabac_sig, cd->sink.sig, sizeof(mb->cabac_sig));
    memcpy(mb->cabac_count, cd->sink.count, sizeof(mb->cabac_count));
    mb->est_bits = (cd->sink.cost + 128) >> 8;
    mb->layer_bits = mb->est_bits;
    cd->rate = mb->est_bits;
}

static int64_t cabac_cost(const mbctx *c, int ssd, int rate_q8)
{
    return 4096 * (int64_t)ssd + (int64_t)c->lambda_mode * rate_q8;
}

/* Cost of a finished candidate: QP, nC, bits, SSD and J */
static void finish_cand(const mbctx *c, cand *cd)
{
    gvm_mb *mb = &cd->mb;
    gvm_bitwriter bw;
    int layer;

    if (mb->cbp == 0 && mb->kind != GVM_KIND_I16) {
        mb->qp = c->qp_pred;
        mb->qp_delta = 0;
        mb->has_qp_delta = 0;
    } else {
        mb->qp = c->qp;
        mb->qp_delta = c->qp - c->qp_pred;
        mb->has_qp_delta = 1;
    }
    luma_nc_all(c, mb);
    chroma_nc_all(c, mb);

    if (c->cabac) {
        cabac_rate(c, cd, mb->kind == GVM_KIND_I4);
        cd->valid = !cd->range_error && mb->est_q8 <= GVM_CABAC_MB_BITS_Q8 &&
                    (mb->est_cycles <= GVM_CABAC_BUDGET || c->s->config.bin_rule == GVM_BIN_RULE_NONE);
        cd->ssd = gvm_ssd(cd->y, 16, c->sy, 16, 16, 16) + gvm_ssd(cd->cb, 8, c->scb, 8, 8, 8) +
                  gvm_ssd(cd->cr, 8, c->scr, 8, 8, 8);
        cd->cost = cabac_cost(c, cd->ssd, mb->est_q8);
        if (!cd->range_error && mb->est_q8 <= GVM_CABAC_MB_BITS_Q8 && !cd->valid) {
            c->s->bound_rejects++;
            if (cd->cost < c->s->refused_cost)
                c->s->refused_cost = cd->cost;
        }
        mb->cost = cd->cost;
        mb->ssd = cd->ssd;
        return;
    }

    gvm_bw_init(&bw, 1);
    bw.bits = c->slice_bits + (c->is_p ? gvm_ue_len((unsigned)c->skip_run) : 0);
    layer = gvm_write_mb_layer(&bw, mb);
    cd->valid = layer >= 0 && layer <= GVM_MB_LAYER_MAX && !cd->range_error;
    mb->layer_bits = layer;
    cd->rate = layer + (c->is_p ? gvm_ue_len((unsigned)c->skip_run) : 0);
    cd->ssd = gvm_ssd(cd->y, 16, c->sy, 16, 16, 16) + gvm_ssd(cd->cb, 8, c->scb, 8, 8, 8) +
              gvm_ssd(cd->cr, 8, c->scr, 8, 8, 8);
    cd->cost = 16 * (int64_t)cd->ssd + (int64_t)c->lambda_mode * cd->rate;
    mb->est_bits = cd->rate;
    mb->cost = cd->cost;
    mb->ssd = cd->ssd;
}

static void code_luma_inter(const mbctx *c, const uint8_t *pred, cand *cd)
{
    gvm_mb *mb = &cd->mb;
    int cbp = 0;
    for (int blk = 0; blk < 16; blk++) {
        int bx = 4 * gvm_blk_x[blk], by = 4 * gvm_blk_y[blk];
        int src[16], prd[16], rec[16];
        for (int i = 0; i < 16; i++) {
            src[i] = c->sy[(by + (i >> 2)) * 16 + bx + (i & 3)];
            prd[i] = pred[(by + (i >> 2)) * 16 + bx + (i & 3)];
        }
        mb->total_coeff[blk] = code_block4(src, prd, c->qp, 0, mb->levels[blk], rec, &cd->range_error);
        if (mb->total_coeff[blk])
            cbp |= 1 << (blk >> 2);
        for (int i = 0; i < 16; i++)
            cd->y[(by + (i >> 2)) * 16 + bx + (i & 3)] = (uint8_t)rec[i];
    }
    mb->cbp = cbp;
}

/* INTER CANDIDATES */
static void eval_skip(const mbctx *c, cand *cd)
{
    gvm_stream *s = c->s;
    gvm_mb *mb = &cd->mb;
    int mv[2];

    memset(cd, 0, sizeof(*cd));
    exact_skip_mv(c, mv);
    mb->kind = GVM_KIND_SKIP;
    for (int i = 0; i < 16; i++) {
        mb->mv[i][0] = mv[0];
        mb->mv[i][1] = mv[1];
    }
    luma_pred_block(s, 16 * c->mbx, 16 * c->mby, 16, 16, mv[0], mv[1], cd->y, 16);
    gvm_chroma_mc(s->ref[1], 8 * s->wmb, 8 * s->wmb, 8 * s->hmb, 8 * c->mbx, 8 * c->mby, mv[0], mv[1], 8, 8, cd->cb, 8);
    gvm_chroma_mc(s->ref[2], 8 * s->wmb, 8 * s->wmb, 8 * s->hmb, 8 * c->mbx, 8 * c->mby, mv[0], mv[1], 8, 8, cd->cr, 8);
    mb->qp = c->qp_pred;
    cd->valid = 1;
    cd->rate = 0;
    cd->ssd = gvm_ssd(cd->y, 16, c->sy, 16, 16, 16) + gvm_ssd(cd->cb, 8, c->scb, 8, 8, 8) +
              gvm_ssd(cd->cr, 8, c->scr, 8, 8, 8);
    cd->cost = 16 * (int64_t)cd->ssd;
    if (c->cabac) {
        cabac_rate(c, cd, 0);
        cd->cost = cabac_cost(c, cd->ssd, mb->est_q8);
    }
    mb->cost = cd->cost;
    mb->ssd = cd->ssd;
}

static void eval_inter_with(const mbctx *c, int which, const int sub_type[4], const int mv[16][2], cand *cd)
{
    gvm_stream *s = c->s;
    gvm_mb *mb = &cd->mb;
    mvstate st;
    int parts[16], count;
    uint8_t pred[256], pcb[64], pcr[64];

    memset(cd, 0, sizeof(*cd));
    memset(&st, 0, sizeof(st));
    mb->kind = GVM_KIND_P16X16 + which;
    mb->mb_type = which;
    if (which == 3)
        for (int k = 0; k < 4; k++)
            mb->sub_type[k] = sub_type[k];
    for (int i = 0; i < 16; i++) {
        mb->mv[i][0] = mv[i][0];
        mb->mv[i][1] = mv[i][1];
    }

    /* VECTOR DIFFERENCES IN SYNTAX ORDER */
    count = cand_parts(which, sub_type, parts);
    for (int i = 0; i < count; i++) {
        int p = parts[i], pred_mv[2];
        int shape = which == 1 ? 1 : (which == 2 ? 2 : 0);
        int x = part_x[p], y = part_y[p];
        part_mvpred(c, &st, x, y, part_w[p], shape, i, pred_mv);
        mb->mvd[i][0] = mb->mv[y * 4 + x][0] - pred_mv[0];
        mb->mvd[i][1] = mb->mv[y * 4 + x][1] - pred_mv[1];
        for (int by = y; by < y + part_h[p]; by++)
            for (int bx = x; bx < x + part_w[p]; bx++) {
                mb->amvd[by * 4 + bx][0] = gvm_abs(mb->mvd[i][0]);
                mb->amvd[by * 4 + bx][1] = gvm_abs(mb->mvd[i][1]);
                st.decoded[by * 4 + bx] = 1;
                st.mv[by * 4 + bx][0] = mb->mv[by * 4 + bx][0];
                st.mv[by * 4 + bx][1] = mb->mv[by * 4 + bx][1];
            }
    }
    mb->n_mvd = count;

    /* PREDICTION */
    for (int b = 0; b < 16; b++) {
        int bx = b & 3, by = b >> 2;
        int mvx = mb->mv[b][0], mvy = mb->mv[b][1];
        luma_pred_block(s, 16 * c->mbx + 4 * bx, 16 * c->mby + 4 * by, 4, 4, mvx, mvy, pred + 64 * by + 4 * bx, 16);
        gvm_chroma_mc(s->ref[1], 8 * s->wmb, 8 * s->wmb, 8 * s->hmb, 8 * c->mbx + 2 * bx, 8 * c->mby + 2 * by,
                      mvx, mvy, 2, 2, pcb + 16 * by + 2 * bx, 8);
        gvm_chroma_mc(s->ref[2], 8 * s->wmb, 8 * s->wmb, 8 * s->hmb, 8 * c->mbx + 2 * bx, 8 * c->mby + 2 * by,
                      mvx, mvy, 2, 2, pcr + 16 * by + 2 * bx, 8);
    }

    /* RESIDUAL */
    code_luma_inter(c, pred, cd);
    mb->cbp |= code_chroma(c, pcb, pcr, 0, mb, cd->cb, cd->cr, &cd->range_error) << 4;
    finish_cand(c, cd);
}

static void eval_inter(const mbctx *c, int which, cand *cd)
{
    const gvm_fme_result *fr = &c->s->fme[c->n];
    eval_inter_with(c, which, fr->sub_type, (const int(*)[2])fr->mv[which], cd);
}

/* EXHAUSTIVE P8x8: every sub-type of every 8x8, each partition refined as FME
   refines it, within the vector limit of level_idc 31 and up */
static void eval_p8x8_all(const mbctx *c, cand *best, cand *trial)
{
    static const int vectors[4] = { 1, 2, 2, 4 };
    int refined[41][2];
    int lambda = gvm_lambda_motion_q2[c->s->frame_qp];
    int have = 0;

    for (int p = 5; p < 41; p++)
        refine_part(c->s, c, p, lambda, refined[p]);
    for (int combo = 0; combo < 256; combo++) {
        int sub_type[4] = { (combo >> 6) & 3, (combo >> 4) & 3, (combo >> 2) & 3, combo & 3 };
        int mv[16][2], parts[4], count = 0;
        for (int k = 0; k < 4; k++) {
            int n = sub_parts(k, sub_type[k], parts);
            count += vectors[sub_type[k]];
            for (int i = 0; i < n; i++)
                for (int by = part_y[parts[i]]; by < part_y[parts[i]] + part_h[parts[i]]; by++)
                    for (int bx = part_x[parts[i]]; bx < part_x[parts[i]] + part_w[parts[i]]; bx++) {
                        mv[by * 4 + bx][0] = refined[parts[i]][0];
                        mv[by * 4 + bx][1] = refined[parts[i]][1];
                    }
        }
        if (c->s->config.level_idc >= 31 && count > 8)
            continue;
        eval_inter_with(c, 3, sub_type, (const int(*)[2])mv, trial);
        if (trial->valid && (!have || trial->cost < best->cost)) {
            *best = *trial;
            have = 1;
        }
    }
    best->valid = have;
}

/* INTRA NEIGHBOUR SAMPLES */
static int rec_luma(const mbctx *c, int x, int y)
{
    return c->s->rec[0][(16 * c->mby + y) * 16 * c->s->wmb + 16 * c->mbx + x];
}

static int rec_chroma(const mbctx *c, int plane, int x, int y)
{
    return c->s->rec[1 + plane][(8 * c->mby + y) * 8 * c->s->wmb + 8 * c->mbx + x];
}

static void chroma_edges(const mbctx *c, int plane, int top[8], int left[8], int *corner)
{
    for (int i = 0; i < 8; i++) {
        top[i] = c->nb[1] >= 0 ? rec_chroma(c, plane, i, -1) : 0;
        left[i] = c->nb[0] >= 0 ? rec_chroma(c, plane, -1, i) : 0;
    }
    *corner = c->nb[3] >= 0 ? rec_chroma(c, plane, -1, -1) : 0;
}

/* Chroma mode decision shared by both intra candidates */
static void decide_chroma(const mbctx *c, cand *best, cand every[4])
{
    int top[2][8], left[2][8], corner[2];
    int have_top = c->nb[1] >= 0, have_left = c->nb[0] >= 0, have_corner = c->nb[3] >= 0;
    int satd[4], order[4], count = 0;
    int64_t best_cost = -1;

    for (int p = 0; p < 2; p++)
        chroma_edges(c, p, top[p], left[p], &corner[p]);

    /* SHORTLIST BY SATD */
    for (int mode = 0; mode < 4; mode++) {
        satd[mode] = -1;
        if (!gvm_chroma_mode_ok(mode, have_top, have_left, have_corner))
            continue;
        satd[mode] = 0;
        for (int p = 0; p < 2; p++) {
            int pred[64];
            uint8_t pred8[64];
            gvm_pred_chroma(mode, top[p], left[p], corner[p], have_top, have_left, have_corner, pred);
            for (int i = 0; i < 64; i++)
                pred8[i] = (uint8_t)pred[i];
            satd[mode] += gvm_satd(p ? c->scr : c->scb, 8, pred8, 8, 8, 8);
        }
        order[count++] = mode;
    }
    for (int i = 0; i < count; i++)
        for (int j = i + 1; j < count; j++)
            if (satd[order[j]] < satd[order[i]] || (satd[order[j]] == satd[order[i]] && order[j] < order[i])) {
                int t = order[i];
                order[i] = order[j];
                order[j] = t;
            }
    if (count > c->k_c)
        count = c->k_c;

    /* FULL CODING IN MODE ORDER */
    for (int mode = 0; mode < 4; mode++) {
        int listed = 0, cbp_c, bits;
        int pred[2][64];
        uint8_t pcb[64], pcr[64];
        cand trial;
        int64_t cost;
        for (int i = 0; i < count; i++)
            listed |= order[i] == mode;
        if (!listed)
            continue;
        memset(&trial.mb, 0, sizeof(trial.mb));
        for (int p = 0; p < 2; p++)
            gvm_pred_chroma(mode, top[p], left[p], corner[p], have_top, have_left, have_corner, pred[p]);
        for (int i = 0; i < 64; i++) {
            pcb[i] = (uint8_t)pred[0][i];
            pcr[i] = (uint8_t)pred[1][i];
        }
        trial.range_error = 0;
        cbp_c = code_chroma(c, pcb, pcr, 1, &trial.mb, trial.cb, trial.cr, &trial.range_error);
        chroma_nc_all(c, &trial.mb);
        if (c->cabac) {
            gvm_cabac_sink *sink = &trial.sink;
            if (trial.range_error)
                continue;
            trial.mb.kind = GVM_KIND_I4;
            trial.mb.cbp = cbp_c << 4;
            gvm_cabac_sink_init(sink, c->committed, NULL, c->s->config.bin_rule);
            gvm_cabac_chroma_mode(sink, mode, &c->cnb);
            gvm_cabac_chroma(sink, &trial.mb, &c->cnb);
            cost = cabac_cost(c, gvm_ssd(trial.cb, 8, c->scb, 8, 8, 8) + gvm_ssd(trial.cr, 8, c->scr, 8, 8, 8),
                              sink->cost);
        } else {
            if (!chroma_level_ok(&trial.mb, cbp_c) || trial.range_error)
                continue;
            bits = gvm_ue_len((unsigned)mode) + chroma_bits(&trial.mb, cbp_c);
            cost = 16 * (int64_t)(gvm_ssd(trial.cb, 8, c->scb, 8, 8, 8) + gvm_ssd(trial.cr, 8, c->scr, 8, 8, 8)) +
                   (int64_t)c->lambda_mode * bits;
        }
        if (every) {
            every[mode] = trial;
            every[mode].mb.chroma_mode = mode;
            every[mode].mb.cbp = cbp_c << 4;
            every[mode].valid = 1;
        }
        if (best_cost < 0 || cost < best_cost) {
            best_cost = cost;
            *best = trial;
            best->mb.chroma_mode = mode;
            best->mb.cbp = cbp_c << 4;
        }
    }
    best->valid = best_cost >= 0;
}

static void copy_chroma(const cand *from, cand *to)
{
    memcpy(to->cb, from->cb, 64);
    memcpy(to->cr, from->cr, 64);
    to->mb.chroma_mode = from->mb.chroma_mode;
    to->mb.cbp = (to->mb.cbp & 15) | (from->mb.cbp & 0x30);
    for (int b = GVM_BLK_CBDC; b < GVM_NUM_BLK; b++) {
        memcpy(to->mb.levels[b], from->mb.levels[b], sizeof(from->mb.levels[b]));
        to->mb.total_coeff[b] = from->mb.total_coeff[b];
    }
}

/* INTRA 16x16 */
static void eval_i16(const mbctx *c, int mode, const cand *chroma, cand *cd)
{
    gvm_mb *mb = &cd->mb;
    int top[16], left[16], corner, pred[256];
    int coef[16][16], dc[16], dc_t[16], dcq[16];
    int any_ac = 0, is_p = c->is_p;

    memset(cd, 0, sizeof(*cd));
    for (int i = 0; i < 16; i++) {
        top[i] = c->nb[1] >= 0 ? rec_luma(c, i, -1) : 0;
        left[i] = c->nb[0] >= 0 ? rec_luma(c, -1, i) : 0;
    }
    corner = c->nb[3] >= 0 ? rec_luma(c, -1, -1) : 0;
    gvm_pred_intra16x16(mode, top, left, corner, c->nb[1] >= 0, c->nb[0] >= 0, c->nb[3] >= 0, pred);

    /* FORWARD */
    for (int b = 0; b < 16; b++) {
        int bx = 4 * (b & 3), by = 4 * (b >> 2), diff[16];
        for (int i = 0; i < 16; i++)
            diff[i] = c->sy[(by + (i >> 2)) * 16 + bx + (i & 3)] - pred[(by + (i >> 2)) * 16 + bx + (i & 3)];
        gvm_fwd4x4(diff, coef[b]);
        dc[b] = coef[b][0];
    }
    gvm_hadamard4x4(dc, dc_t);
    for (int k = 0; k < 16; k++)
        mb->levels[GVM_BLK_I16DC][k] = gvm_quant_dc_luma(dc_t[gvm_zigzag[k]] >> 1, c->qp, 1);
    for (int blk = 0; blk < 16; blk++) {
        int b = gvm_blk_y[blk] * 4 + gvm_blk_x[blk], total = 0;
        for (int k = 1; k < 16; k++) {
            int pos = gvm_zigzag[k];
            mb->levels[blk][k - 1] = gvm_quant(coef[b][pos], c->qp, pos, 1);
            total += mb->levels[blk][k - 1] != 0;
        }
        mb->levels[blk][15] = 0;
        mb->total_coeff[blk] = total;
        any_ac |= total != 0;
    }
    {
        int total = 0;
        for (int k = 0; k < 16; k++)
            total += mb->levels[GVM_BLK_I16DC][k] != 0;
        mb->total_coeff[GVM_BLK_I16DC] = total;
    }

    /* RECONSTRUCTION */
    {
        int raster_levels[16];
        for (int k = 0; k < 16; k++)
            raster_levels[gvm_zigzag[k]] = mb->levels[GVM_BLK_I16DC][k];
        cd->range_error |= gvm_dequant_dc_luma(raster_levels, c->qp, dcq);
    }
    for (int blk = 0; blk < 16; blk++) {
        int bx = gvm_blk_x[blk], by = gvm_blk_y[blk];
        int deq[16], res[16];
        deq[0] = dcq[by * 4 + bx];
        for (int k = 1; k < 16; k++)
            deq[gvm_zigzag[k]] = any_ac ? gvm_dequant(mb->levels[blk][k - 1], c->qp, gvm_zigzag[k]) : 0;
        cd->range_error |= gvm_inv4x4(deq, res);
        for (int i = 0; i < 16; i++) {
            int x = 4 * bx + (i & 3), y = 4 * by + (i >> 2);
            cd->y[y * 16 + x] = (uint8_t)gvm_clip(pred[y * 16 + x] + res[i], 0, 255);
        }
    }

    mb->kind = GVM_KIND_I16;
    mb->i16_mode = mode;
    mb->cbp = any_ac ? 15 : 0;
    copy_chroma(chroma, cd);
    mb->mb_type = (is_p ? 5 : 0) + 1 + mode + 4 * (mb->cbp >> 4) + (any_ac ? 12 : 0);
    finish_cand(c, cd);
}

/* INTRA 4x4 */
static void eval_i4(const mbctx *c, const cand *chroma, cand *cd)
{
    gvm_mb *mb = &cd->mb;
    int cur_mode[16], cur_tc[16];
    int cbp = 0;
    gvm_cabac_pending pending;

    memset(cd, 0, sizeof(*cd));
    memset(&pending, 0, sizeof(pending));
    cd->valid = 1;
    if (c->cabac) {
        mb->kind = GVM_KIND_I4;
        gvm_cabac_sink_init(&cd->sink, c->committed, NULL, c->s->config.bin_rule);
    }
    for (int blk = 0; blk < 16; blk++) {
        int bx = gvm_blk_x[blk], by = gvm_blk_y[blk];
        int x0 = 4 * bx, y0 = 4 * by;
        int top[8], left[4], corner = 0;
        int have_top, have_left, have_corner, have_tr;
        int mode_a = i4_mode_nb(c, cur_mode, bx - 1, by);
        int mode_b = i4_mode_nb(c, cur_mode, bx, by - 1);
        int predicted = (mode_a < 0 || mode_b < 0) ? 2 : (mode_a < mode_b ? mode_a : mode_b);
        int src[16], satd[9], order[9], count = 0;
        int nc = luma_nc(c, cur_tc, bx, by);
        int64_t best_cost = -1;
        int best_mode = -1, best_levels[16], best_rec[16], best_tc = 0;
        gvm_cabac_sink best_sink, trial_sink;

        /* NEIGHBOUR SAMPLES */
        have_top = by > 0 || c->nb[1] >= 0;
        have_left = bx > 0 || c->nb[0] >= 0;
        have_corner = (bx > 0 && by > 0) || (bx == 0 && by > 0 && c->nb[0] >= 0) ||
                      (by == 0 && bx > 0 && c->nb[1] >= 0) || (bx == 0 && by == 0 && c->nb[3] >= 0);
        if (by == 0)
            have_tr = bx < 3 ? c->nb[1] >= 0 : c->nb[2] >= 0;
        else
            have_tr = bx < 3 && raster_to_blk[(by - 1) * 4 + bx + 1] < blk;
        for (int i = 0; i < 8; i++) {
            int x = x0 + i, y = y0 - 1;
            top[i] = 0;
            if (i < 4 ? have_top : have_tr)
                top[i] = (y >= 0) ? cd->y[y * 16 + x] : rec_luma(c, x, y);
        }
        for (int i = 0; i < 4; i++)
            left[i] = have_left ? (x0 > 0 ? cd->y[(y0 + i) * 16 + x0 - 1] : rec_luma(c, -1, y0 + i)) : 0;
        if (have_corner)
            corner = (x0 > 0 && y0 > 0) ? cd->y[(y0 - 1) * 16 + x0 - 1] : rec_luma(c, x0 - 1, y0 - 1);
        for (int i = 0; i < 16; i++)
            src[i] = c->sy[(y0 + (i >> 2)) * 16 + x0 + (i & 3)];

        /* RANKING */
        for (int mode = 0; mode < 9; mode++) {
            int pred[16], diff[16];
            if (!gvm_intra4x4_mode_ok(mode, have_top, have_left, have_corner))
                continue;
            gvm_pred_intra4x4(mode, top, left, corner, have_top, have_tr, have_left, have_corner, pred);
            for (int i = 0; i < 16; i++)
                diff[i] = src[i] - pred[i];
            satd[mode] = gvm_satd4x4(diff) + ((c->lambda_motion * (mode == predicted ? 1 : 4)) >> 2);
            order[count++] = mode;
        }
        for (int i = 0; i < count; i++)
            for (int j = i + 1; j < count; j++)
                if (satd[order[j]] < satd[order[i]] || (satd[order[j]] == satd[order[i]] && order[j] < order[i])) {
                    int t = order[i];
                    order[i] = order[j];
                    order[j] = t;
                }
        if (count > c->k_i4)
            count = c->k_i4;

        /* FULL CODING IN MODE ORDER */
        for (int mode = 0; mode < 9; mode++) {
            int listed = 0, pred[16], levels[16], rec[16], tc, bits, ssd = 0;
            int64_t cost;
            for (int i = 0; i < count; i++)
                listed |= order[i] == mode;
            if (!listed)
                continue;
            int range_error = 0;
            gvm_pred_intra4x4(mode, top, left, corner, have_top, have_tr, have_left, have_corner, pred);
            tc = code_block4(src, pred, c->qp, 1, levels, rec, &range_error);
            for (int i = 0; i < 16; i++)
                ssd += (rec[i] - src[i]) * (rec[i] - src[i]);
            if (c->cabac) {
                if (range_error)
                    continue;
                trial_sink = cd->sink;
                gvm_cabac_i4_block(&trial_sink, &pending, mb, &c->cnb, blk,
                                   mode == predicted ? 8 : (mode < predicted ? mode : mode - 1), levels, tc);
                cost = cabac_cost(c, ssd, trial_sink.cost - cd->sink.cost);
            } else {
                bits = gvm_cavlc_bits(levels, 16, nc, NULL, NULL);
                if (bits < 0 || range_error)
                    continue;
                bits += mode == predicted ? 1 : 4;
                cost = 16 * (int64_t)ssd + (int64_t)c->lambda_mode * bits;
            }
            if (best_cost < 0 || cost < best_cost) {
                best_cost = cost;
                best_mode = mode;
                best_tc = tc;
                if (c->cabac)
                    best_sink = trial_sink;
                memcpy(best_levels, levels, sizeof(levels));
                memcpy(best_rec, rec, sizeof(rec));
            }
        }
        if (best_mode < 0) {
            cd->valid = 0;
            return;
        }

        /* COMMIT BLOCK */
        cur_mode[by * 4 + bx] = best_mode;
        cur_tc[by * 4 + bx] = best_tc;
        mb->i4_mode[blk] = best_mode;
        mb->i4_code[blk] = best_mode == predicted ? 8 : (best_mode < predicted ? best_mode : best_mode - 1);
        mb->total_coeff[blk] = best_tc;
        memcpy(mb->levels[blk], best_levels, sizeof(best_levels));
        if (best_tc)
            cbp |= 1 << (blk >> 2);
        for (int i = 0; i < 16; i++)
            cd->y[(y0 + (i >> 2)) * 16 + x0 + (i & 3)] = (uint8_t)best_rec[i];

        if (c->cabac) {
            cd->sink = best_sink;
            gvm_cabac_pending_update(&pending, blk, best_tc);
        }
    }

    mb->kind = GVM_KIND_I4;
    mb->mb_type = c->is_p ? 5 : 0;
    mb->cbp = cbp;
    copy_chroma(chroma, cd);
    finish_cand(c, cd);
}

/* I_PCM */
static void eval_pcm(const mbctx *c, cand *cd)
{
    gvm_mb *mb = &cd->mb;
    gvm_bitwriter bw;

    memset(cd, 0, sizeof(*cd));
    mb->kind = GVM_KIND_PCM;
    mb->mb_type = c->is_p ? 30 : 25;
    for (int i = 0; i < 256; i++)
        mb->pcm[i] = c->sy[i];
    for (int i = 0; i < 64; i++) {
        mb->pcm[256 + i] = c->scb[i];
        mb->pcm[320 + i] = c->scr[i];
    }
    for (int b = 0; b < GVM_NUM_BLK; b++)
        mb->total_coeff[b] = 16;
    for (int i = 0; i < 384; i++)
        mb->levels[i >> 4][i & 15] = mb->pcm[i];
    memcpy(cd->y, c->sy, 256);
    memcpy(cd->cb, c->scb, 64);
    memcpy(cd->cr, c->scr, 64);
    mb->qp = c->qp_pred;
    gvm_bw_init(&bw, 1);
    bw.bits = c->slice_bits + (c->is_p ? gvm_ue_len((unsigned)c->skip_run) : 0);
    mb->layer_bits = gvm_write_mb_layer(&bw, mb);
    cd->rate = mb->layer_bits + (c->is_p ? gvm_ue_len((unsigned)c->skip_run) : 0);
    mb->est_bits = cd->rate;
    cd->valid = 1;
    cd->ssd = 0;
    cd->cost = (int64_t)c->lambda_mode * cd->rate;
    if (c->cabac) {
        cabac_rate(c, cd, 0);
        cd->cost = cabac_cost(c, 0, mb->est_q8);
    }
    mb->cost = cd->cost;
}

/* MODE DECISION */
static void decide_mb(mbctx *c, gvm_mb *out, uint8_t *rec_y, uint8_t *rec_cb, uint8_t *rec_cr)
{
    gvm_stream *s = c->s;
    static cand best, trial, chroma, every_chroma[4], p8x8;
    int have_best = 0, honour_skip = 0;
    int rejects = s->bound_rejects;

    s->refused_cost = INT64_MAX;

    c->lambda_motion = gvm_lambda_motion_q2[c->qp];

#define CONSIDER(candidate)                                                  \
    do {                                                                     \
        if ((candidate).valid && (!have_best || (candidate).cost < best.cost)) { \
            best = (candidate);                                              \
            have_best = 1;                                                   \
        }                                                                    \
    } while (0)

    if (c->is_p) {
        const gvm_fme_result *fr = &s->fme[c->n];
        int order[4] = { 0, 1, 2, 3 };

        eval_skip(c, &trial);
        CONSIDER(trial);
        if (!s->config.exhaustive && s->ime[c->n].early_skip &&
            trial.mb.mv[0][0] == s->ime[c->n].skip_mv[0] && trial.mb.mv[0][1] == s->ime[c->n].skip_mv[1])
            honour_skip = 1;

        /* SHORTLIST OF INTER CANDIDATES */
        for (int i = 0; i < 4; i++)
            for (int j = i + 1; j < 4; j++)
                if (fr->cost[order[j]] < fr->cost[order[i]] ||
                    (fr->cost[order[j]] == fr->cost[order[i]] && order[j] < order[i])) {
                    int t = order[i];
                    order[i] = order[j];
                    order[j] = t;
                }
        for (int which = 0; which < 4; which++) {
            int listed = 0;
            for (int i = 0; i < c->k_inter; i++)
                listed |= order[i] == which;
            if (!listed)
                continue;
            if (which == 3 && s->config.exhaustive) {
                eval_p8x8_all(c, &p8x8, &trial);
                CONSIDER(p8x8);
                continue;
            }
            eval_inter(c, which, &trial);
            CONSIDER(trial);
        }
    }

    if (!honour_skip) {
        int top[16], left[16], corner, satd[4], order[4], count = 0;
        int have_top = c->nb[1] >= 0, have_left = c->nb[0] >= 0, have_corner = c->nb[3] >= 0;

        for (int mode = 0; mode < 4; mode++)
            every_chroma[mode].valid = 0;
        decide_chroma(c, &chroma, every_chroma);

        /* INTRA 16x16 SHORTLIST */
        for (int i = 0; i < 16; i++) {
            top[i] = have_top ? rec_luma(c, i, -1) : 0;
            left[i] = have_left ? rec_luma(c, -1, i) : 0;
        }
        corner = have_corner ? rec_luma(c, -1, -1) : 0;
        for (int mode = 0; mode < 4; mode++) {
            int pred[256];
            uint8_t pred8[256];
            if (!gvm_intra16x16_mode_ok(mode, have_top, have_left, have_corner))
                continue;
            gvm_pred_intra16x16(mode, top, left, corner, have_top, have_left, have_corner, pred);
            for (int i = 0; i < 256; i++)
                pred8[i] = (uint8_t)pred[i];
            satd[mode] = gvm_satd(c->sy, 16, pred8, 16, 16, 16);
            order[count++] = mode;
        }
        for (int i = 0; i < count; i++)
            for (int j = i + 1; j < count; j++)
                if (satd[order[j]] < satd[order[i]] || (satd[order[j]] == satd[order[i]] && order[j] < order[i])) {
                    int t = order[i];
                    order[i] = order[j];
                    order[j] = t;
                }
        if (count > c->k_i16)
            count = c->k_i16;

        if (chroma.valid) {
            for (int mode = 0; mode < 4; mode++) {
                int listed = 0;
                for (int i = 0; i < count; i++)
                    listed |= order[i] == mode;
                if (!listed)
                    continue;
                if (s->config.exhaustive) {
                    /* every chroma mode with every luma mode */
                    for (int cm = 0; cm < 4; cm++)
                        if (every_chroma[cm].valid) {
                            eval_i16(c, mode, &every_chroma[cm], &trial);
                            CONSIDER(trial);
                        }
                    continue;
                }
                eval_i16(c, mode, &chroma, &trial);
                CONSIDER(trial);
            }
            if (s->config.exhaustive) {
                for (int cm = 0; cm < 4; cm++)
                    if (every_chroma[cm].valid) {
                        eval_i4(c, &every_chroma[cm], &trial);
                        CONSIDER(trial);
                    }
            } else {
                eval_i4(c, &chroma, &trial);
                CONSIDER(trial);
            }
        }
    }

    /* I_PCM goes last so that ties go to the other candidates */
    eval_pcm(c, &trial);
    CONSIDER(trial);
#undef CONSIDER

    *out = best.mb;
    out->early_skip = honour_skip;
    out->bound_rejects = s->bound_rejects - rejects;
    out->bound_pcm = best.mb.kind == GVM_KIND_PCM && s->refused_cost < best.cost;
    if (c->cabac)
        c->chosen = best.sink.ctx;
    memcpy(rec_y, best.y, 256);
    memcpy(rec_cb, best.cb, 64);
    memcpy(rec_cr, best.cr, 64);
}

static void commit_recon(gvm_stream *s, int n, const uint8_t *y, const uint8_t *cb, const uint8_t *cr)
{
    int mbx = n % s->wmb, mby = n / s->wmb;
    int wy = 16 * s->wmb, wc = 8 * s->wmb;
    for (int r = 0; r < 16; r++)
        memcpy(s->rec[0] + (16 * mby + r) * wy + 16 * mbx, y + 16 * r, 16);
    for (int r = 0; r < 8; r++) {
        memcpy(s->rec[1] + (8 * mby + r) * wc + 8 * mbx, cb + 8 * r, 8);
        memcpy(s->rec[2] + (8 * mby + r) * wc + 8 * mbx, cr + 8 * r, 8);
    }
}

/* DEBLOCKING */
static int mb_dbf_qp(const gvm_mb *mb)
{
    return mb->kind == GVM_KIND_PCM ? 0 : mb->qp;
}

static void deblock_frame(gvm_stream *s)
{
    const gvm_config *cfg = &s->config;
    int wy = 16 * s->wmb, wc = 8 * s->wmb;

    for (int p = 0; p < 3; p++)
        memcpy(s->out[p], s->rec[p], (size_t)(p ? 64 : 256) * s->nmb);
    if (cfg->dbf_idc == 1)
        return;

    for (int n = 0; n < s->nmb; n++) {
        int mbx = n % s->wmb, mby = n / s->wmb;
        const gvm_mb *q = &s->mbs[n];

        for (int dir = 0; dir < 2; dir++) {
            for (int edge = 0; edge < 4; edge++) {
                const gvm_mb *p = q;
                int bs[16], qp_av, chroma_qp_av;
                int mb_edge = edge == 0;

                if (mb_edge) {
                    int m;
                    if (dir == 0 ? mbx == 0 : mby == 0)
                        continue;
                    m = dir == 0 ? n - 1 : n - s->wmb;
                    p = &s->mbs[m];
                    if (cfg->dbf_idc == 2 && p->slice_index != q->slice_index)
                        continue;
                }

                /* BOUNDARY STRENGTH PER LUMA SAMPLE PAIR ALONG THE EDGE */
                for (int k = 0; k < 16; k++) {
                    int qb, pb;
                    if (dir == 0) {
                        qb = (k >> 2) * 4 + edge;
                        pb = mb_edge ? (k >> 2) * 4 + 3 : qb - 1;
                    } else {
                        qb = edge * 4 + (k >> 2);
                        pb = mb_edge ? 12 + (k >> 2) : qb - 4;
                    }
                    bs[k] = gvm_dbf_bs(mb_edge, is_intra_kind(p->kind), is_intra_kind(q->kind),
                                       p->total_coeff[raster_to_blk[pb]] != 0 && !is_intra_kind(p->kind),
                                       q->total_coeff[raster_to_blk[qb]] != 0 && !is_intra_kind(q->kind),
                                       p->mv[pb], q->mv[qb]);
                }
                qp_av = (mb_dbf_qp(p) + mb_dbf_qp(q) + 1) >> 1;
                chroma_qp_av = (gvm_chroma_qp(mb_dbf_qp(p), cfg->chroma_qp_offset) +
                                gvm_chroma_qp(mb_dbf_qp(q), cfg->chroma_qp_offset) + 1) >> 1;

                /* LUMA */
                for (int k = 0; k < 16; k++) {
                    int pv[4], qv[4];
                    uint8_t *base;
                    int step;
                    if (dir == 0) {
                        base = s->out[0] + (16 * mby + k) * wy + 16 * mbx + 4 * edge;
                        step = 1;
                    } else {
                        base = s->out[0] + (16 * mby + 4 * edge) * wy + 16 * mbx + k;
                        step = wy;
                    }
                    for (int i = 0; i < 4; i++) {
                        pv[i] = base[-(i + 1) * step];
                        qv[i] = base[i * step];
                    }
                    gvm_dbf_line(pv, qv, bs[k], qp_av, cfg->dbf_alpha, cfg->dbf_beta, 0);
                    for (int i = 0; i < 3; i++) {
                        base[-(i + 1) * step] = (uint8_t)pv[i];
                        base[i * step] = (uint8_t)qv[i];
                    }
                }

                /* CHROMA ON EDGES 0 AND 2 */
                if (edge & 1)
                    continue;
                for (int plane = 1; plane < 3; plane++)
                    for (int k = 0; k < 8; k++) {
                        int pv[4], qv[4];
                        uint8_t *base;
                        int step;
                        if (dir == 0) {
                            base = s->out[plane] + (8 * mby + k) * wc + 8 * mbx + 2 * edge;
                            step = 1;
                        } else {
                            base = s->out[plane] + (8 * mby + 2 * edge) * wc + 8 * mbx + k;
                            step = wc;
                        }
                        for (int i = 0; i < 4; i++) {
                            pv[i] = i < 2 ? base[-(i + 1) * step] : 0;
                            qv[i] = i < 2 ? base[i * step] : 0;
                        }
                        gvm_dbf_line(pv, qv, bs[2 * k], chroma_qp_av, cfg->dbf_alpha, cfg->dbf_beta, 1);
                        base[-step] = (uint8_t)pv[0];
                        base[0] = (uint8_t)qv[0];
                    }
            }
        }
    }
}

/* FRAME ENCODING */
static void load_source(gvm_stream *s, const uint8_t *y, int y_stride, const uint8_t *cb, const uint8_t *cr, int c_stride)
{
    int w = s->config.width, h = s->config.height;
    int wy = 16 * s->wmb, hy = 16 * s->hmb;
    for (int row = 0; row < hy; row++)
        for (int col = 0; col < wy; col++)
            s->src[0][row * wy + col] = y[(row < h ? row : h - 1) * y_stride + (col < w ? col : w - 1)];
    for (int row = 0; row < hy / 2; row++)
        for (int col = 0; col < wy / 2; col++) {
            int sr = row < h / 2 ? row : h / 2 - 1, sc = col < w / 2 ? col : w / 2 - 1;
            s->src[1][row * wy / 2 + col] = cb[sr * c_stride + sc];
            s->src[2][row * wy / 2 + col] = cr[sr * c_stride + sc];
        }
}

static int slice_header_bits(const gvm_stream *s, int first_mb, int slice_qp)
{
    gvm_bitwriter bw;
    gvm_bw_init(&bw, 1);
    gvm_write_slice_header(&bw, &s->config, first_mb, s->is_p, s->is_idr, s->frame_num, s->idr_pic_id, slice_qp);
    return bw.bits;
}

/* Bytes of the slice NAL unit if it closed now, header byte included */
static int closing_bytes(int bits, int pending_run, int is_p)
{
    int total = bits + (is_p && pending_run > 0 ? gvm_ue_len((unsigned)pending_run) : 0) + 1;
    return 1 + (total + 7) / 8;
}

/* CABAC: bytes of the slice NAL unit if it closed now, with the arithmetic coder margin and the
   cabac_zero_words that the bin rule asks for. bins and mbs count the slice's macroblocks
   including the current one. */
static int cabac_closing_bytes(int header_bits, int est_q8, int bins, int mbs)
{
    int data_bits = (est_q8 + GVM_CABAC_FLUSH + 255) / 256;
    int bytes = 1 + (header_bits + 7) / 8 + (data_bits + 7) / 8 + GVM_CABAC_MARGIN + (data_bits >> 12);
    int need = 3 * bins - 288 * mbs;

    if (32 * bytes < need)
        bytes += 3 * ((need - 32 * bytes + 95) / 96);
    return bytes;
}

static void write_frame(gvm_stream *s);
static void write_frame_cabac(gvm_stream *s);

int gvm_encode_frame(gvm_stream *s, const uint8_t *y, int y_stride,
                     const uint8_t *cb, const uint8_t *cr, int c_stride, int frame_type)
{
    int slice_first = 0, slice_index = 0, slice_qp, qp_pred, skip_run = 0, slice_bits;
    int limit = s->config.slice_max_bytes > 0 ? s->config.slice_max_bytes - s->config.ep_reserve : 0;
    int search_qp;
    static uint8_t ry[256], rcb[64], rcr[64];
    int cabac = s->config.entropy == GVM_ENTROPY_CABAC;
    int slice_q8 = 0, slice_bins = 0, slice_mbs = 0;
    gvm_cabac_ctx committed;

    if (!s->configured)
        return -1;

    /* FRAME TYPE */
    if (frame_type == GVM_FRAME_AUTO) {
        int period = s->config.idr_period;
        if (s->idr_pending || !s->have_ref || (period > 0 && s->frames_since_idr >= period))
            frame_type = GVM_FRAME_IDR;
        else
            frame_type = s->config.inter_enable ? GVM_FRAME_P : GVM_FRAME_I;
    }
    if (frame_type != GVM_FRAME_IDR && !s->have_ref)
        frame_type = GVM_FRAME_IDR;
    s->is_idr = frame_type == GVM_FRAME_IDR;
    s->is_p = frame_type == GVM_FRAME_P;

    /* SAVED STATE FOR A DROPPED FRAME */
    s->saved.frame_num = s->frame_num;
    s->saved.idr_pic_id = s->idr_pic_id;
    s->saved.idr_pending = s->idr_pending;
    s->saved.frames_since_idr = s->frames_since_idr;
    s->saved.have_ref = s->have_ref;
    s->saved.rc = s->rc;
    for (int p = 0; p < 3; p++)
        memcpy(s->saved.ref[p], s->ref[p], (size_t)(p ? 64 : 256) * s->nmb);
    if (s->is_idr)
        s->frame_num = 0;
    s->coded_frame_num = s->frame_num;

    load_source(s, y, y_stride, cb, cr, c_stride);
    if (s->is_p)
        build_phases(s);
    memset(s->mbs, 0, sizeof(gvm_mb) * (size_t)s->nmb);
    memset(s->have_search, 0, sizeof(int) * (size_t)s->nmb);

    s->frame_qp = rc_frame_qp(s);
    search_qp = s->frame_qp;
    rc_frame_start(s);
    slice_qp = s->frame_qp;
    qp_pred = slice_qp;
    slice_bits = slice_header_bits(s, 0, slice_qp);
    if (cabac)
        gvm_cabac_init_ctx(&committed, slice_qp, s->is_p, s->config.cabac_init_idc);

    /* MACROBLOCK LOOP */
    for (int n = 0; n < s->nmb; n++) {
        mbctx c;
        gvm_mb result;
        int attempt;

        for (attempt = 0; attempt < 2; attempt++) {
            int after, fits;
            setup_ctx(&c, s, n, slice_first, s->is_p);
            c.committed = &committed;
            set_qp(&c, rc_mb_qp(s, n, qp_pred));
            c.qp_pred = qp_pred;
            c.skip_run = skip_run;
            c.slice_bits = slice_bits;
            if (s->is_p && !s->have_search[n]) {
                ime_mb(s, &c, search_qp);
                fme_mb(s, &c, search_qp);
                s->have_search[n] = 1;
            }
            decide_mb(&c, &result, ry, rcb, rcr);

            if (limit <= 0)
                break;
            if (cabac) {
                after = cabac_closing_bytes(slice_bits, slice_q8 + result.est_q8, slice_bins + result.est_bins,
                                            slice_mbs + 1);
                fits = after <= limit;
            } else {
                after = result.kind == GVM_KIND_SKIP ? closing_bytes(slice_bits, skip_run + 1, s->is_p)
                                                     : closing_bytes(slice_bits + result.est_bits, 0, s->is_p);
                fits = after <= limit;
            }
            if (fits)
                break;
            if (n == slice_first) {
                result.oversize = 1;
                break;
            }

            /* Close the slice before this MB and decide it again in a new slice */
            s->mbs[n - 1].slice_end = 1;
            s->mbs[n - 1].end_run = s->is_p ? skip_run : 0;
            s->mbs[n - 1].end_bits = s->is_p && skip_run > 0 ? gvm_ue_len((unsigned)skip_run) : 0;
            slice_first = n;
            slice_index++;
            slice_qp = s->frame_qp;
            qp_pred = slice_qp;
            skip_run = 0;
            slice_bits = slice_header_bits(s, n, slice_qp);
            if (cabac) {
                gvm_cabac_init_ctx(&committed, slice_qp, s->is_p, s->config.cabac_init_idc);
                slice_q8 = 0;
                slice_bins = 0;
                slice_mbs = 0;
            }
        }

        /* COMMIT */
        result.slice_index = slice_index;
        result.slice_start = n == slice_first;
        if (cabac) {
            result.skip_run = 0;
            slice_q8 += result.est_q8;
            slice_bins += result.est_bins;
            slice_mbs++;
            committed = c.chosen;
        } else if (result.kind == GVM_KIND_SKIP) {
            result.skip_run = 0;
            result.est_bits = 0;
            skip_run++;
        } else {
            result.skip_run = skip_run;
            skip_run = 0;
            slice_bits += result.est_bits;
        }
        qp_pred = result.qp;

        /* mb_bits: the MB, the closing run of the previous slice, and its own at the end of the frame */
        result.rc_request = rc_mb_request(s, n);
        result.rc_bits = result.est_bits;
        if (result.slice_start && n > 0)
            result.rc_bits += s->mbs[n - 1].end_bits;
        if (n == s->nmb - 1 && s->is_p && skip_run > 0)
            result.rc_bits += gvm_ue_len((unsigned)skip_run);
        s->mbs[n] = result;
        commit_recon(s, n, ry, rcb, rcr);
        rc_mb_done(s, n, result.rc_bits, result.qp);
    }
    s->mbs[s->nmb - 1].slice_end = 1;
    s->mbs[s->nmb - 1].end_run = s->is_p ? skip_run : 0;
    s->mbs[s->nmb - 1].end_bits = s->is_p && skip_run > 0 ? gvm_ue_len((unsigned)skip_run) : 0;
    s->slices = slice_index + 1;

    deblock_frame(s);
    gvm_write_frame(s);

    /* STREAM STATE */
    for (int p = 0; p < 3; p++)
        memcpy(s->ref[p], s->out[p], (size_t)(p ? 64 : 256) * s->nmb);
    s->have_ref = 1;
    rc_frame_done(s, s->nbytes * 8);
    if (s->is_idr) {
        s->idr_pic_id = (s->idr_pic_id + 1) & 0xFFFF;
        s->frames_since_idr = 0;
        s->idr_pending = 0;
    }
    s->frames_since_idr++;
    s->frame_num = (s->frame_num + 1) & 0xFFFF;
    s->frame_count++;
    return 0;
}

void gvm_write_frame(gvm_stream *s)
{
    if (s->config.entropy == GVM_ENTROPY_CABAC)
        write_frame_cabac(s);
    else
        write_frame(s);
}

/* BITSTREAM OF THE FRAME */
static void write_frame(gvm_stream *s)
{
    int slice_qp = s->frame_qp;
    int n = 0;

    s->nbytes = 0;
    s->oversize_nals = 0;
    s->bit_mismatch = 0;
    if (s->is_idr) {
        gvm_bitwriter bw;
        gvm_bw_init(&bw, 0);
        gvm_write_sps(&bw, &s->config);
        gvm_nal_append(&s->bytes, &s->nbytes, &s->capacity, 7, bw.data, bw.bits / 8);
        gvm_bw_free(&bw);
        gvm_bw_init(&bw, 0);
        gvm_write_pps(&bw, &s->config);
        gvm_nal_append(&s->bytes, &s->nbytes, &s->capacity, 8, bw.data, bw.bits / 8);
        gvm_bw_free(&bw);
    }

    while (n < s->nmb) {
        gvm_bitwriter bw;
        int first = n;
        gvm_bw_init(&bw, 0);
        gvm_write_slice_header(&bw, &s->config, first, s->is_p, s->is_idr, s->frame_num, s->idr_pic_id, slice_qp);
        for (;; n++) {
            gvm_mb *mb = &s->mbs[n];
            if (mb->kind != GVM_KIND_SKIP) {
                int start = bw.bits;
                if (s->is_p)
                    gvm_bw_ue(&bw, (unsigned)mb->skip_run);
                gvm_write_mb_layer(&bw, mb);
                s->bit_mismatch += (bw.bits - start) - mb->est_bits;
            }
            if (mb->slice_end) {
                int start = bw.bits;
                if (s->is_p && mb->end_run > 0)
                    gvm_bw_ue(&bw, (unsigned)mb->end_run);
                s->bit_mismatch += (bw.bits - start) - mb->end_bits;
                n++;
                break;
            }
        }
        gvm_bw_trailing(&bw);
        if (gvm_nal_append(&s->bytes, &s->nbytes, &s->capacity, s->is_idr ? 5 : 1, bw.data, bw.bits / 8) - 4 >
                s->config.slice_max_bytes &&
            s->config.slice_max_bytes > 0)
            s->oversize_nals++;
        gvm_bw_free(&bw);
    }
}

/* CABAC BITSTREAM OF THE FRAME: the writer codes every macroblock with its own contexts and
   compares its bins with the estimator's, class by class */
static void write_frame_cabac(gvm_stream *s)
{
    int slice_qp = s->frame_qp;
    int n = 0, index = 0;

    s->nbytes = 0;
    s->oversize_nals = 0;
    s->bit_mismatch = 0;
    if (s->is_idr) {
        gvm_bitwriter bw;
        gvm_bw_init(&bw, 0);
        gvm_write_sps(&bw, &s->config);
        gvm_nal_append(&s->bytes, &s->nbytes, &s->capacity, 7, bw.data, bw.bits / 8);
        gvm_bw_free(&bw);
        gvm_bw_init(&bw, 0);
        gvm_write_pps(&bw, &s->config);
        gvm_nal_append(&s->bytes, &s->nbytes, &s->capacity, 8, bw.data, bw.bits / 8);
        gvm_bw_free(&bw);
    }

    while (n < s->nmb) {
        gvm_slice_info *info = &s->slice_info[index++];
        gvm_bitwriter bw;
        gvm_cabac_engine engine;
        gvm_cabac_ctx ctx;
        gvm_cabac_sink sink;
        int first = n, data_start, nal_bytes;
        int64_t est_q8 = 0;

        memset(info, 0, sizeof(*info));
        info->first_mb = first;
        gvm_bw_init(&bw, 0);
        gvm_write_slice_header(&bw, &s->config, first, s->is_p, s->is_idr, s->frame_num, s->idr_pic_id, slice_qp);
        while (bw.bits & 7)
            gvm_bw_put(&bw, 1, 1);
        data_start = bw.bits;
        gvm_cabac_init_ctx(&ctx, slice_qp, s->is_p, s->config.cabac_init_idc);
        gvm_cabac_engine_init(&engine, &bw);
        gvm_cabac_sink_init(&sink, &ctx, &engine, s->config.bin_rule);

        for (;; n++) {
            gvm_mb *mb = &s->mbs[n];
            gvm_cabac_nbrs nbrs;
            int mbx = n % s->wmb;

            nbrs.a = mbx > 0 && n - 1 >= first ? &s->mbs[n - 1] : NULL;
            nbrs.b = n - s->wmb >= first ? &s->mbs[n - s->wmb] : NULL;
            nbrs.prev = n > first ? &s->mbs[n - 1] : NULL;
            nbrs.is_p = s->is_p;
            gvm_cabac_sink_clear(&sink);
            gvm_cabac_mb(&sink, mb, &nbrs, 0, mb->slice_end);
            if (memcmp(sink.sig, mb->cabac_sig, sizeof(sink.sig)) ||
                memcmp(sink.count, mb->cabac_count, sizeof(sink.count)) || sink.cycles != mb->est_cycles)
                s->bit_mismatch++;
            info->bins += sink.bins;
            info->mbs++;
            est_q8 += mb->est_q8;
            if (mb->slice_end) {
                n++;
                break;
            }
        }

        /* The flush wrote the rbsp_stop_one_bit */
        info->real_bits = bw.bits - data_start;
        info->est_bits = (int)((est_q8 + GVM_CABAC_FLUSH + 255) / 256);
        while (bw.bits & 7)
            gvm_bw_put(&bw, 0, 1);
        nal_bytes = gvm_nal_append(&s->bytes, &s->nbytes, &s->capacity, s->is_idr ? 5 : 1, bw.data, bw.bits / 8) - 4;

        /* CABAC_ZERO_WORDS: each is 0x0000 in the RBSP and 00 00 03 in the NAL unit */
        while (32 * nal_bytes + 288 * info->mbs < 3 * info->bins) {
            if (s->nbytes + 3 > s->capacity) {
                s->capacity = 2 * s->capacity + 3;
                s->bytes = (uint8_t *)realloc(s->bytes, (size_t)s->capacity);
            }
            s->bytes[s->nbytes++] = 0;
            s->bytes[s->nbytes++] = 0;
            s->bytes[s->nbytes++] = 3;
            nal_bytes += 3;
            info->zero_words++;
        }
        info->nal_bytes = nal_bytes;
        if (s->config.slice_max_bytes > 0 && nal_bytes > s->config.slice_max_bytes)
            s->oversize_nals++;
        gvm_bw_free(&bw);
    }
}

int gvm_frame_slice(const gvm_stream *s, int slice, int *mbs, int *bins, int *nal_bytes, int *zero_words)
{
    if (s->config.entropy != GVM_ENTROPY_CABAC || slice < 0 || slice >= s->slices)
        return 0;
    *mbs = s->slice_info[slice].mbs;
    *bins = s->slice_info[slice].bins;
    *nal_bytes = s->slice_info[slice].nal_bytes;
    *zero_words = s->slice_info[slice].zero_words;
    return 1;
}

void gvm_frame_cabac_error(const gvm_stream *s, int *slices, long long *sum, int *worst)
{
    *slices = 0;
    *sum = 0;
    *worst = 0;
    if (s->config.entropy != GVM_ENTROPY_CABAC)
        return;
    *slices = s->slices;
    for (int i = 0; i < s->slices; i++) {
        int error = s->slice_info[i].real_bits - s->slice_info[i].est_bits;
        *sum += error;
        if (i == 0 || gvm_abs(error) > gvm_abs(*worst))
            *worst = error;
    }
}

/* ACCESSORS */
int gvm_frame_was_idr(const gvm_stream *s) { return s->is_idr; }
int gvm_frame_is_p(const gvm_stream *s) { return s->is_p; }
int gvm_frame_qp(const gvm_stream *s) { return s->frame_qp; }
int gvm_frame_bits(const gvm_stream *s) { return 8 * s->nbytes; }
int gvm_frame_slices(const gvm_stream *s) { return s->slices; }
int gvm_frame_num(const gvm_stream *s) { return s->coded_frame_num; }
int gvm_frame_oversize_nals(const gvm_stream *s) { return s->oversize_nals; }

int gvm_frame_avg_qp(const gvm_stream *s)
{
    int sum = 0;
    for (int n = 0; n < s->nmb; n++)
        sum += s->mbs[n].qp;
    return s->nmb ? sum / s->nmb : 0;
}
int gvm_num_mbs(const gvm_stream *s) { return s->nmb; }
int gvm_width_mbs(const gvm_stream *s) { return s->wmb; }
int gvm_height_mbs(const gvm_stream *s) { return s->hmb; }
int gvm_bit_mismatch(const gvm_stream *s) { return s->bit_mismatch; }

const gvm_mb *gvm_mb_result(const gvm_stream *s, int mb)
{
    return mb >= 0 && mb < s->nmb ? &s->mbs[mb] : NULL;
}

const gvm_ime_result *gvm_ime(const gvm_stream *s, int mb)
{
    return mb >= 0 && mb < s->nmb ? &s->ime[mb] : NULL;
}

const gvm_fme_result *gvm_fme(const gvm_stream *s, int mb)
{
    return mb >= 0 && mb < s->nmb ? &s->fme[mb] : NULL;
}

const uint8_t *gvm_bytes(const gvm_stream *s, int *count)
{
    *count = s->nbytes;
    return s->bytes;
}

const uint8_t *gvm_recon(const gvm_stream *s, int plane, int *stride)
{
    *stride = plane ? 8 * s->wmb : 16 * s->wmb;
    return s->out[plane];
}
