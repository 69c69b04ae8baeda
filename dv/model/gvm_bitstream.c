#include <stdlib.h>
#include <string.h>

#include "gvm_cabac.h"
#include "gvm_internal.h"

/* BIT WRITER */
void gvm_bw_init(gvm_bitwriter *bw, int count_only)
{
    bw->bits = 0;
    bw->capacity = count_only ? 0 : 4096;
    bw->data = count_only ? NULL : (uint8_t *)calloc((size_t)bw->capacity, 1);
}

void gvm_bw_free(gvm_bitwriter *bw)
{
    free(bw->data);
    bw->data = NULL;
    bw->capacity = 0;
    bw->bits = 0;
}

void gvm_bw_put(gvm_bitwriter *bw, uint32_t value, int length)
{
    if (bw->data) {
        int need = (bw->bits + length + 7) / 8 + 1;
        if (need > bw->capacity) {
            int grown = bw->capacity * 2 > need ? bw->capacity * 2 : need * 2;
            bw->data = (uint8_t *)realloc(bw->data, (size_t)grown);
            memset(bw->data + bw->capacity, 0, (size_t)(grown - bw->capacity));
            bw->capacity = grown;
        }
        for (int i = length - 1; i >= 0; i--) {
            if ((value >> i) & 1)
                bw->data[bw->bits >> 3] |= (uint8_t)(0x80 >> (bw->bits & 7));
            bw->bits++;
        }
    } else {
        bw->bits += length;
    }
}

void gvm_bw_ue(gvm_bitwriter *bw, unsigned value)
{
    int length = gvm_ue_len(value);
    int prefix = length / 2;
    gvm_bw_put(bw, 0, prefix);
    gvm_bw_put(bw, value + 1, prefix + 1);
}

void gvm_bw_se(gvm_bitwriter *bw, int value)
{
    gvm_bw_ue(bw, value > 0 ? 2u * (unsigned)value - 1u : 2u * (unsigned)(-value));
}

void gvm_bw_trailing(gvm_bitwriter *bw)
{
    gvm_bw_put(bw, 1, 1);
    while (bw->bits & 7)
        gvm_bw_put(bw, 0, 1);
}

/* PARAMETER SETS */
void gvm_write_sps(gvm_bitwriter *bw, const gvm_config *config)
{
    int wmb = (config->width + 15) / 16, hmb = (config->height + 15) / 16;
    int crop_right = (16 * wmb - config->width) / 2;
    int crop_bottom = (16 * hmb - config->height) / 2;

    /* Main sets constraint_set1_flag only, Constrained Baseline sets flags 0 and 1 */
    gvm_bw_put(bw, config->entropy == GVM_ENTROPY_CABAC ? 77 : 66, 8);
    gvm_bw_put(bw, config->entropy == GVM_ENTROPY_CABAC ? 0x40 : 0xC0, 8);
    gvm_bw_put(bw, (uint32_t)config->level_idc, 8);
    gvm_bw_ue(bw, 0);
    gvm_bw_ue(bw, 12);
    gvm_bw_ue(bw, 2);
    gvm_bw_ue(bw, 1);
    gvm_bw_put(bw, 0, 1);
    gvm_bw_ue(bw, (unsigned)(wmb - 1));
    gvm_bw_ue(bw, (unsigned)(hmb - 1));
    gvm_bw_put(bw, 1, 1);
    gvm_bw_put(bw, 1, 1);
    if (crop_right || crop_bottom) {
        gvm_bw_put(bw, 1, 1);
        gvm_bw_ue(bw, 0);
        gvm_bw_ue(bw, (unsigned)crop_right);
        gvm_bw_ue(bw, 0);
        gvm_bw_ue(bw, (unsigned)crop_bottom);
    } else {
        gvm_bw_put(bw, 0, 1);
    }
    gvm_bw_put(bw, 0, 1);
    gvm_bw_trailing(bw);
}

void gvm_write_pps(gvm_bitwriter *bw, const gvm_config *config)
{
    gvm_bw_ue(bw, 0);
    gvm_bw_ue(bw, 0);
    gvm_bw_put(bw, config->entropy == GVM_ENTROPY_CABAC, 1);
    gvm_bw_put(bw, 0, 1);
    gvm_bw_ue(bw, 0);
    gvm_bw_ue(bw, 0);
    gvm_bw_ue(bw, 0);
    gvm_bw_put(bw, 0, 1);
    gvm_bw_put(bw, 0, 2);
    gvm_bw_se(bw, 0);
    gvm_bw_se(bw, 0);
    gvm_bw_se(bw, config->chroma_qp_offset);
    gvm_bw_put(bw, 1, 1);
    gvm_bw_put(bw, 0, 1);
    gvm_bw_put(bw, 0, 1);
    gvm_bw_trailing(bw);
}

void gvm_write_slice_header(gvm_bitwriter *bw, const gvm_config *config, int first_mb,
                            int is_p, int is_idr, int frame_num, int idr_pic_id, int slice_qp)
{
    gvm_bw_ue(bw, (unsigned)first_mb);
    gvm_bw_ue(bw, is_p ? 5 : 7);
    gvm_bw_ue(bw, 0);
    gvm_bw_put(bw, (uint32_t)(frame_num & 0xFFFF), 16);
    if (is_idr)
        gvm_bw_ue(bw, (unsigned)(idr_pic_id & 0xFFFF));
    if (is_p) {
        gvm_bw_put(bw, 0, 1);
        gvm_bw_put(bw, 0, 1);
    }
    if (is_idr) {
        gvm_bw_put(bw, 0, 1);
        gvm_bw_put(bw, 0, 1);
    } else {
        gvm_bw_put(bw, 0, 1);
    }
    if (is_p && config->entropy == GVM_ENTROPY_CABAC)
        gvm_bw_ue(bw, (unsigned)config->cabac_init_idc);
    gvm_bw_se(bw, slice_qp - 26);
    gvm_bw_ue(bw, (unsigned)config->dbf_idc);
    if (config->dbf_idc != 1) {
        gvm_bw_se(bw, config->dbf_alpha);
        gvm_bw_se(bw, config->dbf_beta);
    }
}

/* MACROBLOCK LAYER */
static int residual_block(gvm_bitwriter *bw, const int *coef, int max_coeff, int nc)
{
    return gvm_bw_residual(bw, coef, max_coeff, nc);
}

int gvm_write_mb_layer(gvm_bitwriter *bw, const gvm_mb *mb)
{
    int start = bw->bits;
    int kind = mb->kind;
    int intra = kind == GVM_KIND_I4 || kind == GVM_KIND_I16 || kind == GVM_KIND_PCM;

    gvm_bw_ue(bw, (unsigned)mb->mb_type);

    /* I_PCM */
    if (kind == GVM_KIND_PCM) {
        while (bw->bits & 7)
            gvm_bw_put(bw, 0, 1);
        for (int i = 0; i < 384; i++)
            gvm_bw_put(bw, (uint32_t)mb->pcm[i], 8);
        return bw->bits - start;
    }

    /* PREDICTION */
    if (kind == GVM_KIND_P8X8)
        for (int i = 0; i < 4; i++)
            gvm_bw_ue(bw, (unsigned)mb->sub_type[i]);
    if (kind == GVM_KIND_I4) {
        for (int i = 0; i < 16; i++) {
            if (mb->i4_code[i] == 8) {
                gvm_bw_put(bw, 1, 1);
            } else {
                gvm_bw_put(bw, 0, 1);
                gvm_bw_put(bw, (uint32_t)mb->i4_code[i], 3);
            }
        }
    }
    if (intra)
        gvm_bw_ue(bw, (unsigned)mb->chroma_mode);
    else
        for (int i = 0; i < mb->n_mvd; i++) {
            gvm_bw_se(bw, mb->mvd[i][0]);
            gvm_bw_se(bw, mb->mvd[i][1]);
        }

    if (kind != GVM_KIND_I16)
        gvm_bw_ue(bw, (unsigned)gvm_cbp_code(mb->cbp, intra));
    if (mb->cbp == 0 && kind != GVM_KIND_I16)
        return bw->bits - start;
    gvm_bw_se(bw, mb->qp_delta);

    /* RESIDUAL */
    if (kind == GVM_KIND_I16) {
        if (residual_block(bw, mb->levels[GVM_BLK_I16DC], 16, mb->nc[GVM_BLK_I16DC]) < 0)
            return GVM_CAVLC_INVALID;
        if (mb->cbp & 15)
            for (int blk = 0; blk < 16; blk++)
                if (residual_block(bw, mb->levels[blk], 15, mb->nc[blk]) < 0)
                    return GVM_CAVLC_INVALID;
    } else {
        for (int blk = 0; blk < 16; blk++)
            if ((mb->cbp >> (blk >> 2)) & 1)
                if (residual_block(bw, mb->levels[blk], 16, mb->nc[blk]) < 0)
                    return GVM_CAVLC_INVALID;
    }
    if (mb->cbp & 0x30)
        for (int c = 0; c < 2; c++)
            if (residual_block(bw, mb->levels[GVM_BLK_CBDC + c], 4, -1) < 0)
                return GVM_CAVLC_INVALID;
    if (mb->cbp & 0x20)
        for (int blk = GVM_BLK_CBAC0; blk < GVM_NUM_BLK; blk++)
            if (residual_block(bw, mb->levels[blk], 15, mb->nc[blk]) < 0)
                return GVM_CAVLC_INVALID;
    return bw->bits - start;
}

/* NAL UNITS */
int gvm_nal_append(uint8_t **out, int *out_len, int *out_cap, int nal_type,
                   const uint8_t *rbsp, int rbsp_bytes)
{
    int zeros = 0, start = *out_len;
    int need = *out_len + 5 + rbsp_bytes + rbsp_bytes / 2 + 16;

    if (need > *out_cap) {
        *out_cap = need * 2;
        *out = (uint8_t *)realloc(*out, (size_t)*out_cap);
    }
    (*out)[(*out_len)++] = 0;
    (*out)[(*out_len)++] = 0;
    (*out)[(*out_len)++] = 0;
    (*out)[(*out_len)++] = 1;
    (*out)[(*out_len)++] = (uint8_t)(0x60 | nal_type);

    /* Insert emulation prevention after two zero bytes before any byte of 0..3 */
    for (int i = 0; i < rbsp_bytes; i++) {
        if (zeros >= 2 && rbsp[i] <= 3) {
            (*out)[(*out_len)++] = 3;
            zeros = 0;
        }
        (*out)[(*out_len)++] = rbsp[i];
        zeros = rbsp[i] == 0 ? zeros + 1 : 0;
    }
    return *out_len - start;
}

/* CABAC: context index offsets by ctxBlockCat, Table 9-40 */
static const int cbf_offset[5] = { 85, 89, 93, 97, 101 };
static const int sig_offset[5] = { 105, 120, 134, 149, 152 };
static const int last_offset[5] = { 166, 181, 195, 210, 213 };
static const int abs_offset[5] = { 227, 237, 247, 257, 266 };

/* Bins the binarizer codes next, and the coder entry that holds them */
enum { RUN_NONE, RUN_CONTEXT, RUN_BYPASS, RUN_LEVEL };
enum { ENTRY_NONE, ENTRY_SINGLE, ENTRY_RUN, ENTRY_BYPASS, ENTRY_LEVEL };

/* CONTEXT INITIALIZATION */
void gvm_cabac_init_ctx(gvm_cabac_ctx *ctx, int slice_qp, int is_p, int cabac_init_idc)
{
    int column = is_p ? 1 + cabac_init_idc : 0;
    int qp = gvm_clip(slice_qp, 0, 51);

    memset(ctx, 0, sizeof(*ctx));
    for (int i = 0; i < GVM_CABAC_CTX; i++) {
        int m, n, pre;
        if (!gvm_cabac_mn(i, column, &m, &n))
            continue;
        pre = gvm_clip(((m * qp) >> 4) + n, 1, 126);
        if (pre <= 63) {
            ctx->state[i] = (uint8_t)(63 - pre);
            ctx->mps[i] = 0;
        } else {
            ctx->state[i] = (uint8_t)(pre - 64);
            ctx->mps[i] = 1;
        }
    }
}

/* ARITHMETIC ENCODER, clause 9.3.4 */
void gvm_cabac_engine_init(gvm_cabac_engine *e, gvm_bitwriter *bw)
{
    e->bw = bw;
    e->low = 0;
    e->range = 510;
    e->outstanding = 0;
    e->first = 1;
}

static void put_bit(gvm_cabac_engine *e, int bit)
{
    if (e->first)
        e->first = 0;
    else
        gvm_bw_put(e->bw, (uint32_t)bit, 1);
    for (; e->outstanding > 0; e->outstanding--)
        gvm_bw_put(e->bw, (uint32_t)(1 - bit), 1);
}

static void renorm(gvm_cabac_engine *e)
{
    while (e->range < 256) {
        if (e->low < 256) {
            put_bit(e, 0);
        } else if (e->low >= 512) {
            e->low -= 512;
            put_bit(e, 1);
        } else {
            e->low -= 256;
            e->outstanding++;
        }
        e->range <<= 1;
        e->low <<= 1;
    }
}

static void encode_decision(gvm_cabac_engine *e, uint8_t *state, uint8_t *mps, int bin)
{
    uint32_t lps = gvm_cabac_range_lps[*state][(e->range >> 6) & 3];

    e->range -= lps;
    if (bin != *mps) {
        e->low += e->range;
        e->range = lps;
        if (*state == 0)
            *mps = (uint8_t)(1 - *mps);
        *state = gvm_cabac_next_lps[*state];
    } else if (*state < 62) {
        (*state)++;
    }
    renorm(e);
}

static void encode_bypass(gvm_cabac_engine *e, int bin)
{
    e->low <<= 1;
    if (bin)
        e->low += e->range;
    if (e->low >= 1024) {
        put_bit(e, 1);
        e->low -= 1024;
    } else if (e->low < 512) {
        put_bit(e, 0);
    } else {
        e->low -= 512;
        e->outstanding++;
    }
}

static void encode_terminate(gvm_cabac_engine *e, int bin)
{
    e->range -= 2;
    if (!bin) {
        renorm(e);
        return;
    }
    e->low += e->range;
    e->range = 2;
    renorm(e);
    put_bit(e, (e->low >> 9) & 1);
    gvm_bw_put(e->bw, ((e->low >> 7) & 3) | 1, 2);
}

/* BIN SINK */
void gvm_cabac_sink_clear(gvm_cabac_sink *sink)
{
    sink->cost = 0;
    sink->bins = 0;
    sink->cycles = 0;
    sink->run = RUN_NONE;
    sink->entry = ENTRY_NONE;
    memset(sink->sig, 0xFF, sizeof(sink->sig));
    memset(sink->count, 0, sizeof(sink->count));
}

void gvm_cabac_sink_init(gvm_cabac_sink *sink, const gvm_cabac_ctx *ctx, gvm_cabac_engine *engine, int rule)
{
    sink->ctx = *ctx;
    sink->engine = engine;
    sink->rule = rule;
    gvm_cabac_sink_clear(sink);
}

/* CRC-32 (0x04C11DB7, MSB first) over the 17-bit word ctxIdx, pStateIdx, valMPS, binVal */
static uint32_t fold(uint32_t crc, uint32_t word)
{
    for (int i = 16; i >= 0; i--) {
        uint32_t top = (crc >> 31) ^ ((word >> i) & 1);
        crc <<= 1;
        if (top)
            crc ^= 0x04C11DB7u;
    }
    return crc;
}

/* WRITER CYCLES of the bin bound */
static void open_entry(gvm_cabac_sink *sink, int entry, int ctx_idx)
{
    sink->cycles++;
    sink->entry = entry;
    sink->entry_bins = 1;
    sink->entry_ctx = ctx_idx;
    sink->entry_tail = 0;
}

static void count_cycle(gvm_cabac_sink *sink, int kind, int ctx_idx)
{
    int rule = sink->rule;
    int singles = rule <= GVM_BIN_RULE_R1 ? 1 : (rule <= GVM_BIN_RULE_R3 ? 2 : 4);
    int bypass = rule == GVM_BIN_RULE_BASE ? GVM_CABAC_BYPASS_RUN : GVM_CABAC_BYPASS_ENTRY;
    int level = rule >= GVM_BIN_RULE_R3;

    /* Level entry. Its tail joins only when the prefix ended inside it. */
    if (kind == RUN_LEVEL && level) {
        open_entry(sink, ENTRY_LEVEL, ctx_idx);
        return;
    }
    if (sink->entry == ENTRY_LEVEL) {
        if (kind == RUN_CONTEXT && sink->entry_tail == 0 && sink->entry_bins < GVM_CABAC_LEVEL_PREFIX) {
            sink->entry_bins++;
            return;
        }
        if (kind == RUN_BYPASS && sink->entry_tail < GVM_CABAC_BYPASS_ENTRY) {
            sink->entry_tail++;
            return;
        }
    }

    switch (kind) {
    case RUN_CONTEXT:
        if (sink->entry == ENTRY_RUN && sink->entry_ctx == ctx_idx && sink->entry_bins < GVM_CABAC_CTX_RUN)
            sink->entry_bins++;
        else
            open_entry(sink, ENTRY_RUN, ctx_idx);
        break;
    case RUN_BYPASS:
        if (sink->entry == ENTRY_BYPASS && sink->entry_bins < bypass)
            sink->entry_bins++;
        else
            open_entry(sink, ENTRY_BYPASS, -1);
        break;
    default:
        if (sink->entry == ENTRY_SINGLE && sink->entry_bins < singles)
            sink->entry_bins++;
        else
            open_entry(sink, ENTRY_SINGLE, ctx_idx);
        break;
    }
}

/* Entries never span two syntax elements */
static void element_start(gvm_cabac_sink *sink)
{
    sink->run = RUN_NONE;
    sink->entry = ENTRY_NONE;
}

static void run_start(gvm_cabac_sink *sink, int kind)
{
    sink->run = kind;
}

static void run_end(gvm_cabac_sink *sink)
{
    sink->run = RUN_NONE;
}

void gvm_cabac_bin(gvm_cabac_sink *sink, int cls, int ctx_idx, int bin)
{
    uint8_t *state = &sink->ctx.state[ctx_idx], *mps = &sink->ctx.mps[ctx_idx];

    sink->sig[cls] = fold(sink->sig[cls], ((uint32_t)ctx_idx << 8) | ((uint32_t)*state << 2) |
                                              ((uint32_t)*mps << 1) | (uint32_t)bin);
    sink->count[cls][0]++;
    sink->bins++;
    count_cycle(sink, sink->run == RUN_BYPASS ? RUN_NONE : sink->run, ctx_idx);
    sink->cost += gvm_cabac_cost[2 * *state + (bin != *mps)];
    if (sink->engine) {
        encode_decision(sink->engine, state, mps, bin);
        return;
    }
    if (bin != *mps) {
        if (*state == 0)
            *mps = (uint8_t)(1 - *mps);
        *state = gvm_cabac_next_lps[*state];
    } else if (*state < 62) {
        (*state)++;
    }
}

void gvm_cabac_bypass(gvm_cabac_sink *sink, int cls, int bin)
{
    sink->count[cls][1]++;
    sink->bins++;
    count_cycle(sink, RUN_BYPASS, -1);
    sink->cost += 256;
    if (sink->engine)
        encode_bypass(sink->engine, bin);
}

void gvm_cabac_terminate(gvm_cabac_sink *sink, int cls, int bin)
{
    sink->count[cls][2]++;
    sink->bins++;
    sink->cycles++;
    sink->entry = ENTRY_NONE;
    sink->cost += bin ? GVM_CABAC_FLUSH : GVM_CABAC_TERM0;
    if (sink->engine)
        encode_terminate(sink->engine, bin);
}

/* BINARIZATIONS, clause 9.3.2 */

/* Exp-Golomb suffix of order k, bypass */
static void exp_golomb(gvm_cabac_sink *sink, int cls, unsigned value, int k)
{
    for (;;) {
        if (value >= (1u << k)) {
            gvm_cabac_bypass(sink, cls, 1);
            value -= 1u << k;
            k++;
        } else {
            gvm_cabac_bypass(sink, cls, 0);
            while (k--)
                gvm_cabac_bypass(sink, cls, (value >> k) & 1);
            return;
        }
    }
}

static const gvm_mb *nb_of(const gvm_cabac_nbrs *nb, int left)
{
    return left ? nb->a : nb->b;
}

static int is_intra(const gvm_mb *mb)
{
    return mb->kind == GVM_KIND_I4 || mb->kind == GVM_KIND_I16 || mb->kind == GVM_KIND_PCM;
}

/* mb_skip_flag, clause 9.3.3.1.1.1 */
static void skip_flag(gvm_cabac_sink *sink, int skipped, const gvm_cabac_nbrs *nb)
{
    int inc = 0;
    for (int left = 0; left < 2; left++) {
        const gvm_mb *n = nb_of(nb, left);
        inc += n && n->kind != GVM_KIND_SKIP;
    }
    element_start(sink);
    gvm_cabac_bin(sink, GVM_CLS_MB_TYPE, 11 + inc, skipped);
}

/* mb_type of an intra macroblock: Table 9-36 with the ctxIdx of Table 9-39 */
static void intra_mb_type(gvm_cabac_sink *sink, const gvm_mb *mb, const gvm_cabac_nbrs *nb)
{
    int is_p = nb->is_p;
    int first = is_p ? 17 : 3;
    int cbp_chroma = mb->cbp >> 4;

    if (!is_p) {
        for (int left = 0; left < 2; left++) {
            const gvm_mb *n = nb_of(nb, left);
            first += n && n->kind != GVM_KIND_I4;
        }
    }
    if (mb->kind == GVM_KIND_I4) {
        gvm_cabac_bin(sink, GVM_CLS_MB_TYPE, first, 0);
        return;
    }
    gvm_cabac_bin(sink, GVM_CLS_MB_TYPE, first, 1);
    if (mb->kind == GVM_KIND_PCM) {
        gvm_cabac_terminate(sink, GVM_CLS_MB_TYPE, 1);
        return;
    }
    gvm_cabac_terminate(sink, GVM_CLS_MB_TYPE, 0);
    gvm_cabac_bin(sink, GVM_CLS_MB_TYPE, is_p ? 18 : 6, (mb->cbp & 15) != 0);
    gvm_cabac_bin(sink, GVM_CLS_MB_TYPE, is_p ? 19 : 7, cbp_chroma != 0);
    if (cbp_chroma) {
        gvm_cabac_bin(sink, GVM_CLS_MB_TYPE, is_p ? 19 : 8, cbp_chroma == 2);
        gvm_cabac_bin(sink, GVM_CLS_MB_TYPE, is_p ? 20 : 9, mb->i16_mode >> 1);
        gvm_cabac_bin(sink, GVM_CLS_MB_TYPE, is_p ? 20 : 10, mb->i16_mode & 1);
    } else {
        gvm_cabac_bin(sink, GVM_CLS_MB_TYPE, is_p ? 20 : 9, mb->i16_mode >> 1);
        gvm_cabac_bin(sink, GVM_CLS_MB_TYPE, is_p ? 20 : 10, mb->i16_mode & 1);
    }
}

/* mb_type of a P slice: prefix of Table 9-37, then the intra suffix */
static void mb_type(gvm_cabac_sink *sink, const gvm_mb *mb, const gvm_cabac_nbrs *nb)
{
    static const int bins[4][3] = { { 0, 0, 0 }, { 0, 1, 1 }, { 0, 1, 0 }, { 0, 0, 1 } };

    element_start(sink);
    if (!nb->is_p) {
        intra_mb_type(sink, mb, nb);
        return;
    }
    if (is_intra(mb)) {
        gvm_cabac_bin(sink, GVM_CLS_MB_TYPE, 14, 1);
        intra_mb_type(sink, mb, nb);
        return;
    }
    {
        const int *b = bins[mb->kind - GVM_KIND_P16X16];
        gvm_cabac_bin(sink, GVM_CLS_MB_TYPE, 14, b[0]);
        gvm_cabac_bin(sink, GVM_CLS_MB_TYPE, 15, b[1]);
        gvm_cabac_bin(sink, GVM_CLS_MB_TYPE, b[1] ? 17 : 16, b[2]);
    }
}

/* sub_mb_type of a P macroblock, Table 9-38 */
static void sub_type(gvm_cabac_sink *sink, int type)
{
    element_start(sink);
    if (type == 0) {
        gvm_cabac_bin(sink, GVM_CLS_SUB_TYPE, 21, 1);
        return;
    }
    gvm_cabac_bin(sink, GVM_CLS_SUB_TYPE, 21, 0);
    gvm_cabac_bin(sink, GVM_CLS_SUB_TYPE, 22, type != 1);
    if (type != 1)
        gvm_cabac_bin(sink, GVM_CLS_SUB_TYPE, 23, type == 2);
}

/* mvd_l0 component: UEG3, uCoff 9, signed, clause 9.3.2.3 */
static void mvd(gvm_cabac_sink *sink, int comp, int value, int inc)
{
    int base = comp ? 47 : 40;
    int magnitude = gvm_abs(value);
    int prefix = magnitude < 9 ? magnitude : 9;

    element_start(sink);
    for (int i = 0; i < prefix || (i == prefix && prefix < 9); i++) {
        int ctx = base + (i == 0 ? inc : (i < 4 ? i + 2 : 6));
        if (i == 4)
            run_start(sink, RUN_CONTEXT);
        gvm_cabac_bin(sink, GVM_CLS_MVD, ctx, i < prefix);
    }
    run_end(sink);
    if (magnitude == 0)
        return;
    run_start(sink, RUN_BYPASS);
    if (magnitude >= 9)
        exp_golomb(sink, GVM_CLS_MVD, (unsigned)(magnitude - 9), 3);
    gvm_cabac_bypass(sink, GVM_CLS_MVD, value < 0);
    run_end(sink);
}

static int mvd_nb(const gvm_cabac_nbrs *nb, const gvm_mb *mb, int bx, int by, int comp)
{
    const gvm_mb *n = mb;
    if (bx < 0 || by < 0)
        n = bx < 0 ? nb->a : nb->b;
    if (!n || n->kind == GVM_KIND_SKIP || is_intra(n))
        return 0;
    return n->amvd[(by & 3) * 4 + (bx & 3)][comp];
}

/* intra_chroma_pred_mode, TU with cMax 3 */
void gvm_cabac_chroma_mode(gvm_cabac_sink *sink, int mode, const gvm_cabac_nbrs *nb)
{
    int inc = 0;
    for (int left = 0; left < 2; left++) {
        const gvm_mb *n = nb_of(nb, left);
        inc += n && (n->kind == GVM_KIND_I4 || n->kind == GVM_KIND_I16) && n->chroma_mode != 0;
    }
    element_start(sink);
    gvm_cabac_bin(sink, GVM_CLS_CHROMA_MODE, 64 + inc, mode > 0);
    for (int i = 1; i < 3 && i <= mode; i++)
        gvm_cabac_bin(sink, GVM_CLS_CHROMA_MODE, 67, mode > i);
}

/* prev_intra4x4_pred_mode_flag and rem_intra4x4_pred_mode (FL, least significant bit first) */
void gvm_cabac_i4_mode(gvm_cabac_sink *sink, int code)
{
    element_start(sink);
    gvm_cabac_bin(sink, GVM_CLS_LUMA_MODE, 68, code == 8);
    if (code == 8)
        return;
    element_start(sink);
    for (int i = 0; i < 3; i++)
        gvm_cabac_bin(sink, GVM_CLS_LUMA_MODE, 69, (code >> i) & 1);
}

/* coded_block_pattern: FL prefix of four bins, TU suffix with cMax 2 */
static void cbp(gvm_cabac_sink *sink, const gvm_mb *mb, const gvm_cabac_nbrs *nb)
{
    int luma = mb->cbp & 15, chroma = mb->cbp >> 4;

    element_start(sink);
    for (int b8 = 0; b8 < 4; b8++) {
        int cond[2];
        for (int left = 0; left < 2; left++) {
            int inside = left ? (b8 & 1) : (b8 & 2);
            int b8n = left ? b8 ^ 1 : b8 ^ 2;
            const gvm_mb *n = inside ? mb : nb_of(nb, left);
            if (!n || n->kind == GVM_KIND_PCM)
                cond[left] = 0;
            else if (n->kind == GVM_KIND_SKIP)
                cond[left] = 1;
            else
                cond[left] = ((n->cbp >> b8n) & 1) == 0;
        }
        gvm_cabac_bin(sink, GVM_CLS_CBP, 73 + cond[1] + 2 * cond[0], (luma >> b8) & 1);
    }
    for (int bin = 0; bin < 2 && (bin == 0 || chroma); bin++) {
        int inc = 0;
        for (int left = 0; left < 2; left++) {
            const gvm_mb *n = nb_of(nb, left);
            int cond;
            if (!n || n->kind == GVM_KIND_SKIP)
                cond = 0;
            else if (n->kind == GVM_KIND_PCM)
                cond = 1;
            else
                cond = bin ? (n->cbp >> 4) == 2 : (n->cbp >> 4) != 0;
            inc += left ? cond : 2 * cond;
        }
        gvm_cabac_bin(sink, GVM_CLS_CBP, 77 + 4 * bin + inc, bin ? chroma == 2 : chroma != 0);
    }
}

/* mb_qp_delta: mapped as Table 9-3, unary */
static void qp_delta(gvm_cabac_sink *sink, int delta, const gvm_cabac_nbrs *nb)
{
    const gvm_mb *p = nb->prev;
    int inc = p && p->kind != GVM_KIND_SKIP && p->kind != GVM_KIND_PCM &&
              (p->kind == GVM_KIND_I16 || p->cbp != 0) && p->qp_delta != 0;
    int mapped = delta > 0 ? 2 * delta - 1 : -2 * delta;

    element_start(sink);
    for (int i = 0; i <= mapped; i++) {
        if (i == 2)
            run_start(sink, RUN_CONTEXT);
        gvm_cabac_bin(sink, GVM_CLS_QP_DELTA, 60 + (i == 0 ? inc : (i == 1 ? 2 : 3)), i < mapped);
    }
    run_end(sink);
}

/* RESIDUAL, clause 7.3.5.3.3 */
void gvm_cabac_block(gvm_cabac_sink *sink, int cat, const int *levels, int max_coeff, int cbf_inc)
{
    int cls = GVM_CLS_RESIDUAL + cat;
    int last = -1, eq1 = 0, gt1 = 0;

    for (int i = 0; i < max_coeff; i++)
        if (levels[i])
            last = i;
    element_start(sink);
    gvm_cabac_bin(sink, cls, cbf_offset[cat] + cbf_inc, last >= 0);
    if (last < 0)
        return;

    /* SIGNIFICANCE MAP, one element */
    element_start(sink);
    for (int i = 0; i < max_coeff - 1; i++) {
        int inc = cat == 3 ? (i < 2 ? i : 2) : i;
        gvm_cabac_bin(sink, cls, sig_offset[cat] + inc, levels[i] != 0);
        if (!levels[i])
            continue;
        gvm_cabac_bin(sink, cls, last_offset[cat] + inc, i == last);
        if (i == last)
            break;
    }

    /* LEVELS IN REVERSE SCAN ORDER */
    for (int i = last; i >= 0; i--) {
        int value, prefix;
        if (!levels[i])
            continue;
        value = gvm_abs(levels[i]) - 1;
        prefix = value < 14 ? value : 14;
        element_start(sink);
        run_start(sink, RUN_LEVEL);
        gvm_cabac_bin(sink, cls, abs_offset[cat] + (gt1 ? 0 : (eq1 + 1 < 4 ? eq1 + 1 : 4)), value > 0);
        run_end(sink);
        if (value > 0) {
            int inc = 5 + (gt1 < 4 - (cat == 3) ? gt1 : 4 - (cat == 3));
            run_start(sink, RUN_CONTEXT);
            for (int k = 1; k < prefix || (k == prefix && prefix < 14); k++)
                gvm_cabac_bin(sink, cls, abs_offset[cat] + inc, k < prefix);
            run_end(sink);
        }
        run_start(sink, RUN_BYPASS);
        if (value >= 14)
            exp_golomb(sink, cls, (unsigned)(value - 14), 0);
        gvm_cabac_bypass(sink, cls, levels[i] < 0);
        run_end(sink);
        if (value == 0)
            eq1++;
        else
            gt1++;
    }
}

/* coded_block_flag of a neighbouring block: 1 or 0, or -1 when its macroblock is unavailable */
static int cbf_of(const gvm_mb *n, int cat, int blk)
{
    if (!n)
        return -1;
    if (n->kind == GVM_KIND_PCM)
        return 1;
    if (n->kind == GVM_KIND_SKIP)
        return 0;
    switch (cat) {
    case 0:
        return n->kind == GVM_KIND_I16 && n->total_coeff[GVM_BLK_I16DC] != 0;
    case 3:
        return (n->cbp >> 4) != 0 && n->total_coeff[GVM_BLK_CBDC + blk] != 0;
    case 4:
        return (n->cbp >> 4) == 2 && n->total_coeff[blk] != 0;
    default:
        return ((n->cbp >> (blk >> 2)) & 1) && n->total_coeff[blk] != 0;
    }
}

static const int blk_of_raster[16] = { 0, 1, 4, 5, 2, 3, 6, 7, 8, 9, 12, 13, 10, 11, 14, 15 };

/* ctxIdxInc of coded_block_flag, clause 9.3.3.1.1.9. blk is the luma block in decoding
   order, the plane for chroma DC, or the level block index for chroma AC. */
int gvm_cabac_cbf_inc(const gvm_mb *mb, const gvm_cabac_nbrs *nb, int cat, int blk)
{
    int flag[2];

    for (int left = 0; left < 2; left++) {
        const gvm_mb *n = mb;
        int nblk = blk;
        if (cat == 1 || cat == 2) {
            int x = gvm_blk_x[blk] - left, y = gvm_blk_y[blk] - !left;
            if (x < 0 || y < 0)
                n = nb_of(nb, left);
            nblk = blk_of_raster[(y & 3) * 4 + (x & 3)];
        } else if (cat == 4) {
            int b = blk - GVM_BLK_CBAC0, plane = b >> 2, x = (b & 1) - left, y = ((b >> 1) & 1) - !left;
            if (x < 0 || y < 0)
                n = nb_of(nb, left);
            nblk = GVM_BLK_CBAC0 + 4 * plane + (y & 1) * 2 + (x & 1);
        } else {
            n = nb_of(nb, left);
        }
        if (n == mb) {
            flag[left] = mb->total_coeff[nblk] != 0;
            continue;
        }
        flag[left] = cbf_of(n, cat, nblk);
        if (flag[left] < 0)
            flag[left] = is_intra(mb);
    }
    return flag[1] + 2 * flag[0];
}

/* Chroma DC and AC blocks of a macroblock with its chroma pattern */
void gvm_cabac_chroma(gvm_cabac_sink *sink, const gvm_mb *mb, const gvm_cabac_nbrs *nb)
{
    int chroma = mb->cbp >> 4;

    if (chroma)
        for (int plane = 0; plane < 2; plane++)
            gvm_cabac_block(sink, 3, mb->levels[GVM_BLK_CBDC + plane], 4, gvm_cabac_cbf_inc(mb, nb, 3, plane));
    if (chroma == 2)
        for (int b = GVM_BLK_CBAC0; b < GVM_NUM_BLK; b++)
            gvm_cabac_block(sink, 4, mb->levels[b], 15, gvm_cabac_cbf_inc(mb, nb, 4, b));
}

/* INTRA 4x4 IN DECISION ORDER */
void gvm_cabac_i4_block(gvm_cabac_sink *sink, const gvm_cabac_pending *pending, const gvm_mb *mb,
                        const gvm_cabac_nbrs *nb, int blk, int code, const int levels[16], int total)
{
    static const int zero[16] = { 0 };

    gvm_cabac_i4_mode(sink, code);
    if (total) {
        for (int i = 0; i < pending->count; i++)
            gvm_cabac_block(sink, 2, zero, 16, gvm_cabac_cbf_inc(mb, nb, 2, pending->blocks[i]));
        gvm_cabac_block(sink, 2, levels, 16, gvm_cabac_cbf_inc(mb, nb, 2, blk));
    } else if (pending->coded) {
        gvm_cabac_block(sink, 2, levels, 16, gvm_cabac_cbf_inc(mb, nb, 2, blk));
    }
}

void gvm_cabac_pending_update(gvm_cabac_pending *pending, int blk, int total)
{
    if (total) {
        pending->coded = 1;
        pending->count = 0;
    } else if (!pending->coded) {
        pending->blocks[pending->count++] = blk;
    }

    /* An 8x8 that ends all zero drops its flags */
    if ((blk & 3) == 3) {
        pending->coded = 0;
        pending->count = 0;
    }
}

/* MACROBLOCK */
void gvm_cabac_mb(gvm_cabac_sink *sink, const gvm_mb *mb, const gvm_cabac_nbrs *nb, int parts, int end_of_slice)
{
    int kind = mb->kind;
    int luma_done = parts & GVM_CABAC_I4_LUMA_DONE;

    sink->cycles += GVM_CABAC_MB_CYCLES;
    if (nb->is_p)
        skip_flag(sink, kind == GVM_KIND_SKIP, nb);
    if (kind == GVM_KIND_SKIP)
        goto end;

    mb_type(sink, mb, nb);
    if (kind == GVM_KIND_PCM) {
        if (sink->engine) {
            gvm_bitwriter *bw = sink->engine->bw;
            while (bw->bits & 7)
                gvm_bw_put(bw, 0, 1);
            for (int i = 0; i < 384; i++)
                gvm_bw_put(bw, (uint32_t)mb->pcm[i], 8);
            gvm_cabac_engine_init(sink->engine, bw);
        }
        sink->cost += 256 * (GVM_CABAC_PCM_EXTRA + 3072);
        sink->cycles += 384;
        goto end;
    }

    /* PREDICTION */
    if (kind == GVM_KIND_P8X8)
        for (int i = 0; i < 4; i++)
            sub_type(sink, mb->sub_type[i]);
    if (kind == GVM_KIND_I4 && !luma_done)
        for (int blk = 0; blk < 16; blk++)
            gvm_cabac_i4_mode(sink, mb->i4_code[blk]);
    if (is_intra(mb)) {
        gvm_cabac_chroma_mode(sink, mb->chroma_mode, nb);
    } else {
        static const int part_x[4][4] = { { 0 }, { 0, 0 }, { 0, 2 }, { 0 } };
        static const int part_y[4][4] = { { 0 }, { 0, 2 }, { 0, 0 }, { 0 } };
        int which = kind - GVM_KIND_P16X16, count = 0;
        int px[16], py[16];
        if (which < 3) {
            for (int i = 0; i < mb->n_mvd; i++) {
                px[i] = part_x[which][i];
                py[i] = part_y[which][i];
            }
            count = mb->n_mvd;
        } else {
            for (int k = 0; k < 4; k++) {
                int x0 = 2 * (k & 1), y0 = 2 * (k >> 1);
                int t = mb->sub_type[k];
                int n = t == 0 ? 1 : (t == 3 ? 4 : 2);
                for (int i = 0; i < n; i++) {
                    px[count] = x0 + (t == 2 || t == 3 ? (i & 1) : 0);
                    py[count] = y0 + (t == 1 ? i : (t == 3 ? i >> 1 : 0));
                    count++;
                }
            }
        }
        for (int i = 0; i < count; i++)
            for (int comp = 0; comp < 2; comp++) {
                int sum = mvd_nb(nb, mb, px[i] - 1, py[i], comp) + mvd_nb(nb, mb, px[i], py[i] - 1, comp);
                mvd(sink, comp, mb->mvd[i][comp], sum < 3 ? 0 : (sum > 32 ? 2 : 1));
            }
    }
    if (kind != GVM_KIND_I16)
        cbp(sink, mb, nb);
    if (mb->cbp == 0 && kind != GVM_KIND_I16)
        goto end;
    qp_delta(sink, mb->qp_delta, nb);

    /* RESIDUAL */
    if (kind == GVM_KIND_I16) {
        gvm_cabac_block(sink, 0, mb->levels[GVM_BLK_I16DC], 16, gvm_cabac_cbf_inc(mb, nb, 0, 0));
        if (mb->cbp & 15)
            for (int blk = 0; blk < 16; blk++)
                gvm_cabac_block(sink, 1, mb->levels[blk], 15, gvm_cabac_cbf_inc(mb, nb, 1, blk));
    } else if (!luma_done) {
        for (int blk = 0; blk < 16; blk++)
            if ((mb->cbp >> (blk >> 2)) & 1)
                gvm_cabac_block(sink, 2, mb->levels[blk], 16, gvm_cabac_cbf_inc(mb, nb, 2, blk));
    }
    gvm_cabac_chroma(sink, mb, nb);

end:
    gvm_cabac_terminate(sink, GVM_CLS_MB_TYPE, end_of_slice);
}
