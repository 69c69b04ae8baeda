#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gv_model.h"
#include "gvm_cabac.h"
#include "gvm_internal.h"
#include "gvm_stream.h"

static int failures;
static int checks;

#define CHECK_EQ(what, got, want)                                                      \
    do {                                                                               \
        long long got_ = (long long)(got), want_ = (long long)(want);                  \
        checks++;                                                                      \
        if (got_ != want_) {                                                           \
            failures++;                                                                \
            printf("FAIL %s: got %lld, expected %lld\n", what, got_, want_);           \
        }                                                                              \
    } while (0)

static unsigned rng_state = 777;

static int rnd(int low, int high)
{
    rng_state = rng_state * 1103515245u + 12345u;
    return low + (int)((rng_state >> 8) % (unsigned)(high - low + 1));
}

/* Slice figures over every CABAC encode of this test */
static long long error_sum, error_slices;
static int error_worst;

/* COST TABLE: round(-log2(p) * 256) with the state probabilities of the standard's model */
static void test_cost_table(void)
{
    double alpha = pow(0.01875 / 0.5, 1.0 / 63.0);
    int bad = 0;

    for (int state = 0; state < 64; state++) {
        double lps = 0.5 * pow(alpha, state);
        int mps_cost = (int)floor(-log2(1.0 - lps) * 256.0 + 0.5);
        int lps_cost = (int)floor(-log2(lps) * 256.0 + 0.5);
        bad += gvm_cabac_cost[2 * state] != mps_cost || gvm_cabac_cost[2 * state + 1] != lps_cost;
    }
    CHECK_EQ("cost table entries off the formula", bad, 0);
    CHECK_EQ("cost of state 0", gvm_cabac_cost[0], 256);
}

/* CONTEXT INITIALIZATION against clause 9.3.1.1 worked here */
static void test_init(void)
{
    static const int qps[] = { 0, 1, 7, 12, 26, 33, 38, 51 };
    int present[4] = { 0 }, bad = 0, m, n;

    for (int ctx = 0; ctx < GVM_CABAC_CTX; ctx++)
        for (int column = 0; column < 4; column++)
            present[column] += gvm_cabac_mn(ctx, column, &m, &n);

    /* I: 0..10, 60..275; P: 11..23, 40..53, 60..275 */
    CHECK_EQ("I-slice contexts with (m, n)", present[0], 11 + 216);
    for (int column = 1; column < 4; column++)
        CHECK_EQ("P-slice contexts with (m, n)", present[column], 13 + 14 + 216);
    CHECK_EQ("no B-slice entries", gvm_cabac_mn(30, 1, &m, &n), 0);
    CHECK_EQ("no ref_idx entries", gvm_cabac_mn(55, 2, &m, &n), 0);

    /* A few entries of Tables 9-12 to 9-21 typed again from the standard */
    gvm_cabac_mn(3, 0, &m, &n);
    CHECK_EQ("ctxIdx 3 I", 100 * m + n, 100 * 20 - 15);
    gvm_cabac_mn(14, 3, &m, &n);
    CHECK_EQ("ctxIdx 14 idc 2", 100 * m + n, 100 * -10 + 51);
    gvm_cabac_mn(68, 2, &m, &n);
    CHECK_EQ("ctxIdx 68", 100 * m + n, 100 * 13 + 41);
    gvm_cabac_mn(116, 2, &m, &n);
    CHECK_EQ("ctxIdx 116 idc 1", 100 * m + n, 100 * -78 + 127);
    gvm_cabac_mn(178, 2, &m, &n);
    CHECK_EQ("ctxIdx 178 idc 1", 100 * m + n, 100 * 102 - 94);
    gvm_cabac_mn(275, 0, &m, &n);
    CHECK_EQ("ctxIdx 275 I", 100 * m + n, 100 * -14 + 97);

    for (size_t q = 0; q < sizeof(qps) / sizeof(qps[0]); q++)
        for (int column = 0; column < 4; column++) {
            gvm_cabac_ctx ctx;
            gvm_cabac_init_ctx(&ctx, qps[q], column > 0, column > 0 ? column - 1 : 0);
            for (int i = 0; i < GVM_CABAC_CTX; i++) {
                int pre, state, mps;
                if (!gvm_cabac_mn(i, column, &m, &n))
                    continue;
                pre = (int)floor(m * (double)qps[q] / 16.0) + n;
                pre = pre < 1 ? 1 : (pre > 126 ? 126 : pre);
                state = pre <= 63 ? 63 - pre : pre - 64;
                mps = pre > 63;
                if (ctx.state[i] != state || ctx.mps[i] != mps) {
                    if (!bad)
                        printf("FAIL init ctxIdx %d column %d QP %d: state %d MPS %d, expected %d %d\n", i, column,
                               qps[q], ctx.state[i], ctx.mps[i], state, mps);
                    bad++;
                }
            }
        }
    CHECK_EQ("initialized states off clause 9.3.1.1", bad, 0);
}

/* ARITHMETIC DECODER of clause 9.3.3.2, to read back what the encoder wrote */
typedef struct decoder {
    const uint8_t *data;
    int bits, pos;
    uint32_t range, offset;
} decoder;

static int read_bit(decoder *d)
{
    int bit = d->pos < d->bits ? (d->data[d->pos >> 3] >> (7 - (d->pos & 7))) & 1 : 0;
    d->pos++;
    return bit;
}

static void decoder_init(decoder *d)
{
    d->range = 510;
    d->offset = 0;
    for (int i = 0; i < 9; i++)
        d->offset = (d->offset << 1) | (uint32_t)read_bit(d);
}

static void renorm_d(decoder *d)
{
    while (d->range < 256) {
        d->range <<= 1;
        d->offset = (d->offset << 1) | (uint32_t)read_bit(d);
    }
}

static int decode_decision(decoder *d, uint8_t *state, uint8_t *mps)
{
    uint32_t lps = gvm_cabac_range_lps[*state][(d->range >> 6) & 3];
    int bin;

    d->range -= lps;
    if (d->offset >= d->range) {
        bin = !*mps;
        d->offset -= d->range;
        d->range = lps;
        if (*state == 0)
            *mps = (uint8_t)(1 - *mps);
        *state = gvm_cabac_next_lps[*state];
    } else {
        bin = *mps;
        if (*state < 62)
            (*state)++;
    }
    renorm_d(d);
    return bin;
}

static int decode_bypass(decoder *d)
{
    d->offset = (d->offset << 1) | (uint32_t)read_bit(d);
    if (d->offset >= d->range) {
        d->offset -= d->range;
        return 1;
    }
    return 0;
}

static int decode_terminate(decoder *d)
{
    d->range -= 2;
    if (d->offset >= d->range)
        return 1;
    renorm_d(d);
    return 0;
}

/* Random bins through the encoder with a raw-byte restart in the middle, read back by the decoder */
static void test_engine(void)
{
    enum { COUNT = 30000 };
    static int kind[COUNT], ctx_of[COUNT], bins[COUNT];
    gvm_bitwriter bw;
    gvm_cabac_engine engine;
    gvm_cabac_ctx ctx;
    gvm_cabac_sink sink;
    decoder d;
    uint8_t dstate[GVM_CABAC_CTX], dmps[GVM_CABAC_CTX];
    int bad = 0, restart = COUNT / 2;

    gvm_cabac_init_ctx(&ctx, 30, 1, 1);
    gvm_bw_init(&bw, 0);
    gvm_bw_put(&bw, 0x5, 3);
    while (bw.bits & 7)
        gvm_bw_put(&bw, 1, 1);
    gvm_cabac_engine_init(&engine, &bw);
    gvm_cabac_sink_init(&sink, &ctx, &engine, GVM_BIN_RULE_BASE);
    for (int i = 0; i < COUNT; i++) {
        int skew = rnd(0, 99);
        kind[i] = i == restart || i == COUNT - 1 ? 2 : (skew < 70 ? 0 : (skew < 95 ? 1 : 2));
        ctx_of[i] = rnd(105, 112);
        bins[i] = kind[i] == 2 ? (i == restart || i == COUNT - 1) : (rnd(0, 9) < (ctx_of[i] & 1 ? 8 : 3));
        if (kind[i] == 0)
            gvm_cabac_bin(&sink, GVM_CLS_RESIDUAL, ctx_of[i], bins[i]);
        else if (kind[i] == 1)
            gvm_cabac_bypass(&sink, GVM_CLS_RESIDUAL, bins[i]);
        else
            gvm_cabac_terminate(&sink, GVM_CLS_MB_TYPE, bins[i]);
        if (i == restart) {
            while (bw.bits & 7)
                gvm_bw_put(&bw, 0, 1);
            for (int k = 0; k < 5; k++)
                gvm_bw_put(&bw, (uint32_t)(0x30 + k), 8);
            gvm_cabac_engine_init(&engine, &bw);
        }
    }
    while (bw.bits & 7)
        gvm_bw_put(&bw, 0, 1);

    d.data = bw.data;
    d.bits = bw.bits;
    d.pos = 8;
    decoder_init(&d);
    gvm_cabac_init_ctx(&ctx, 30, 1, 1);
    memcpy(dstate, ctx.state, sizeof(dstate));
    memcpy(dmps, ctx.mps, sizeof(dmps));
    for (int i = 0; i < COUNT && !bad; i++) {
        int got = kind[i] == 0 ? decode_decision(&d, &dstate[ctx_of[i]], &dmps[ctx_of[i]])
                               : (kind[i] == 1 ? decode_bypass(&d) : decode_terminate(&d));
        if (got != bins[i]) {
            printf("FAIL engine: bin %d (kind %d) decoded %d, coded %d\n", i, kind[i], got, bins[i]);
            bad = 1;
        }
        if (i == restart) {
            int raw = 0;
            while (d.pos & 7)
                bad |= read_bit(&d);
            for (int k = 0; k < 5; k++) {
                raw = 0;
                for (int b = 0; b < 8; b++)
                    raw = (raw << 1) | read_bit(&d);
                bad |= raw != 0x30 + k;
            }
            decoder_init(&d);
        }
    }
    CHECK_EQ("engine round trip", bad, 0);
    CHECK_EQ("decoder stops at the last coded bit", d.pos, bw.bits - ((8 - (d.pos & 7)) & 7));
    CHECK_EQ("terminate and flush count", sink.count[GVM_CLS_MB_TYPE][2] > 2, 1);
    gvm_bw_free(&bw);
}

/* Independent bin counts of one residual block: context-coded and bypass */
static void block_bins(const int *levels, int max_coeff, int *regular, int *bypass)
{
    int last = -1;
    *regular = 1;
    *bypass = 0;
    for (int i = 0; i < max_coeff; i++)
        if (levels[i])
            last = i;
    if (last < 0)
        return;
    for (int i = 0; i <= last && i < max_coeff - 1; i++)
        *regular += levels[i] ? 2 : 1;
    for (int i = 0; i <= last; i++) {
        int value;
        if (!levels[i])
            continue;
        value = abs(levels[i]) - 1;
        *regular += value < 14 ? value + 1 : 14;
        *bypass += 1;
        if (value >= 14) {
            unsigned rest = (unsigned)(value - 14);
            int k = 0;
            while (rest >= (1u << k)) {
                rest -= 1u << k;
                k++;
                (*bypass)++;
            }
            *bypass += 1 + k;
        }
    }
}

static void fold_error(gvm_stream *s)
{
    for (int i = 0; i < s->slices; i++) {
        int error = s->slice_info[i].real_bits - s->slice_info[i].est_bits;
        error_sum += error;
        error_slices++;
        if (abs(error) > abs(error_worst))
            error_worst = error;
    }
}

/* DR-26: Intra 4x4 flags held within each 8x8, against the syntax order */
static void test_pending(void)
{
    static const int pattern[16] = { 0, 1, 0, 0, 0, 0, 0, 0, 1, 0, 1, 0, 0, 0, 0, 1 };
    gvm_mb mb, left, partial;
    gvm_cabac_nbrs nb = { NULL, NULL, NULL, 0 };
    gvm_cabac_ctx ctx;
    gvm_cabac_sink decision, syntax, eager;
    gvm_cabac_pending pending;
    int expected_regular = 0;

    memset(&mb, 0, sizeof(mb));
    memset(&left, 0, sizeof(left));
    left.kind = GVM_KIND_I16;
    left.cbp = 15;
    for (int blk = 0; blk < 16; blk++)
        left.total_coeff[blk] = blk & 1;
    nb.a = &left;

    mb.kind = GVM_KIND_I4;
    mb.qp = 30;
    for (int blk = 0; blk < 16; blk++) {
        mb.i4_code[blk] = blk % 3 == 0 ? 8 : blk % 8;
        if (pattern[blk]) {
            mb.levels[blk][0] = 3 - blk % 5;
            mb.levels[blk][2] = -1;
            mb.levels[blk][5 + blk % 7] = 2 + blk;
            mb.total_coeff[blk] = 3;
            mb.cbp |= 1 << (blk >> 2);
        }
    }
    CHECK_EQ("DR-26 pattern cbp", mb.cbp, 0xD);

    for (int blk = 0; blk < 16; blk++)
        if ((mb.cbp >> (blk >> 2)) & 1) {
            int regular, bypass;
            block_bins(mb.levels[blk], 16, &regular, &bypass);
            expected_regular += regular;
        }

    gvm_cabac_init_ctx(&ctx, 30, 0, 0);
    gvm_cabac_sink_init(&decision, &ctx, NULL, GVM_BIN_RULE_BASE);
    gvm_cabac_sink_init(&eager, &ctx, NULL, GVM_BIN_RULE_BASE);
    memset(&pending, 0, sizeof(pending));
    partial = mb;
    memset(partial.total_coeff, 0, sizeof(partial.total_coeff));
    for (int blk = 0; blk < 16; blk++) {
        gvm_cabac_i4_block(&decision, &pending, &partial, &nb, blk, mb.i4_code[blk], mb.levels[blk],
                           mb.total_coeff[blk]);
        gvm_cabac_pending_update(&pending, blk, mb.total_coeff[blk]);

        /* the estimate DR-26 found wrong: every flag coded at once */
        gvm_cabac_i4_mode(&eager, mb.i4_code[blk]);
        gvm_cabac_block(&eager, 2, mb.levels[blk], 16, gvm_cabac_cbf_inc(&partial, &nb, 2, blk));
        partial.total_coeff[blk] = mb.total_coeff[blk];
    }
    gvm_cabac_mb(&decision, &mb, &nb, GVM_CABAC_I4_LUMA_DONE, 0);
    gvm_cabac_mb(&eager, &mb, &nb, GVM_CABAC_I4_LUMA_DONE, 0);
    gvm_cabac_sink_init(&syntax, &ctx, NULL, GVM_BIN_RULE_BASE);
    gvm_cabac_mb(&syntax, &mb, &nb, 0, 0);

    CHECK_EQ("DR-26 luma bins against an independent count", syntax.count[GVM_CLS_RESIDUAL + 2][0], expected_regular);
    CHECK_EQ("DR-26 estimate equals the coded bins", decision.cost, syntax.cost);
    CHECK_EQ("DR-26 signatures", memcmp(decision.sig, syntax.sig, sizeof(syntax.sig)), 0);
    CHECK_EQ("DR-26 counts", memcmp(decision.count, syntax.count, sizeof(syntax.count)), 0);
    CHECK_EQ("DR-26 states after the macroblock", memcmp(&decision.ctx, &syntax.ctx, sizeof(syntax.ctx)), 0);
    CHECK_EQ("flags coded at once give four more bins", eager.count[GVM_CLS_RESIDUAL + 2][0],
             expected_regular + 4);
    CHECK_EQ("flags coded at once break the luma signature",
             eager.sig[GVM_CLS_RESIDUAL + 2] != syntax.sig[GVM_CLS_RESIDUAL + 2], 1);
}

/* DR-29: sixteen levels of 15 or more in a block, and the bin bound of a macroblock of them */
static void test_heavy_levels(void)
{
    gvm_cabac_ctx ctx;
    gvm_cabac_sink sink;
    gvm_mb mb;
    gvm_cabac_nbrs nb = { NULL, NULL, NULL, 1 };
    int levels[16], regular, bypass;
    int base_cycles = 1 + 30, cycles = 1 + (30 + 3) / 4;

    /* cbf and 30 map bins, then per level its first prefix bin, 13 more and a bypass tail */
    for (int i = 0; i < 16; i++)
        levels[i] = (i & 1 ? -1 : 1) * (15 + (i == 3) * 5 + (i == 9) * 200);
    block_bins(levels, 16, &regular, &bypass);
    for (int i = 0; i < 16; i++) {
        int value = abs(levels[i]) - 1, suffix = 0;
        unsigned rest = (unsigned)(value - 14);
        int k = 0;
        while (rest >= (1u << k)) {
            rest -= 1u << k;
            k++;
            suffix++;
        }
        suffix += 1 + k;
        base_cycles += 1 + (13 + GVM_CABAC_CTX_RUN - 1) / GVM_CABAC_CTX_RUN +
                       (suffix + 1 + GVM_CABAC_BYPASS_RUN - 1) / GVM_CABAC_BYPASS_RUN;

        /* R4: a level entry of four prefix bins, ten more in runs of four, the tail in entries of 16 */
        cycles += 1 + (10 + GVM_CABAC_CTX_RUN - 1) / GVM_CABAC_CTX_RUN +
                  (suffix + 1 + GVM_CABAC_BYPASS_ENTRY - 1) / GVM_CABAC_BYPASS_ENTRY;
    }
    gvm_cabac_init_ctx(&ctx, 20, 1, 0);
    gvm_cabac_sink_init(&sink, &ctx, NULL, GVM_BIN_RULE_BASE);
    gvm_cabac_block(&sink, 2, levels, 16, 0);
    CHECK_EQ("16 levels of 15 or more: context-coded bins", sink.count[GVM_CLS_RESIDUAL + 2][0], regular);
    CHECK_EQ("16 levels of 15 or more: 255 context-coded bins", regular, 255);
    CHECK_EQ("16 levels of 15 or more: bypass bins", sink.count[GVM_CLS_RESIDUAL + 2][1], bypass);
    CHECK_EQ("16 levels of 15 or more: writer cycles, rule base", sink.cycles, base_cycles);
    gvm_cabac_sink_init(&sink, &ctx, NULL, GVM_BIN_RULE_R4);
    gvm_cabac_block(&sink, 2, levels, 16, 0);
    CHECK_EQ("16 levels of 15 or more: writer cycles", sink.cycles, cycles);

    /* A P_L0_16x16 of sixteen blocks of levels of 15 needs 4,080 luma bins and more than the budget */
    memset(&mb, 0, sizeof(mb));
    mb.kind = GVM_KIND_P16X16;
    mb.cbp = 15;
    mb.n_mvd = 1;
    for (int blk = 0; blk < 16; blk++)
        for (int i = 0; i < 16; i++)
            mb.levels[blk][i] = 15;
    gvm_cabac_sink_init(&sink, &ctx, NULL, GVM_BIN_RULE_BASE);
    gvm_cabac_mb(&sink, &mb, &nb, 0, 0);
    CHECK_EQ("DR-29 macroblock over the writer budget, rule base", sink.cycles > GVM_CABAC_BUDGET, 1);
    printf("info DR-29 macroblock under rule base: %d writer cycles\n", sink.cycles);

    /* R4 by hand: gap, mb_skip_flag, mb_type, two mvd components, cbp (5 bins), mb_qp_delta,
       sixteen blocks of 1 + 8 + 16 * 5 entries, end_of_slice_flag */
    gvm_cabac_sink_init(&sink, &ctx, NULL, GVM_BIN_RULE_R4);
    gvm_cabac_mb(&sink, &mb, &nb, 0, 0);
    CHECK_EQ("DR-29 luma bins of the macroblock", sink.count[GVM_CLS_RESIDUAL + 2][0], 16 * 255);
    CHECK_EQ("DR-29 macroblock: writer cycles", sink.cycles, 4 + 1 + 1 + 2 + 2 + 1 + 16 * (1 + 8 + 16 * 5) + 1);
    CHECK_EQ("DR-29 macroblock over the writer budget", sink.cycles > GVM_CABAC_BUDGET, 1);
    printf("info DR-29 macroblock: %d bins, %d writer cycles, %d estimated bits\n", sink.bins, sink.cycles,
           (sink.cost + 128) >> 8);
}

/* mvd components with the Exp-Golomb suffix */
static void test_mvd(void)
{
    static const int values[9][2] = { { 0, 1 }, { 8, -8 }, { 9, -9 }, { 10, -17 }, { 100, -250 },
                                      { -1000, 2047 }, { 33, -33 }, { 4, 0 }, { -3, 12 } };
    gvm_cabac_ctx ctx;
    gvm_cabac_sink sink;
    gvm_mb mb;
    gvm_cabac_nbrs nb = { NULL, NULL, NULL, 1 };
    int regular = 0, bypass = 0;

    memset(&mb, 0, sizeof(mb));
    mb.kind = GVM_KIND_P8X8;
    mb.sub_type[0] = 3;
    mb.sub_type[1] = 1;
    mb.sub_type[2] = 0;
    mb.sub_type[3] = 2;
    mb.n_mvd = 4 + 2 + 1 + 2;
    for (int i = 0; i < 9; i++)
        for (int comp = 0; comp < 2; comp++) {
            int v = values[i][comp], magnitude = abs(v);
            mb.mvd[i][comp] = v;
            regular += (magnitude < 9 ? magnitude + 1 : 9);
            if (magnitude >= 9) {
                unsigned rest = (unsigned)(magnitude - 9);
                int k = 3;
                while (rest >= (1u << k)) {
                    rest -= 1u << k;
                    k++;
                    bypass++;
                }
                bypass += 1 + k;
            }
            bypass += v != 0;
        }
    gvm_cabac_init_ctx(&ctx, 26, 1, 2);
    gvm_cabac_sink_init(&sink, &ctx, NULL, GVM_BIN_RULE_BASE);
    gvm_cabac_mb(&sink, &mb, &nb, 0, 0);
    CHECK_EQ("mvd context-coded bins", sink.count[GVM_CLS_MVD][0], regular);
    CHECK_EQ("mvd bypass bins with Exp-Golomb suffixes", sink.count[GVM_CLS_MVD][1], bypass);
    CHECK_EQ("sub_mb_type bins", sink.count[GVM_CLS_SUB_TYPE][0], 3 + 2 + 1 + 3);
}

/* One 4x4 tile of +-8 repeated: many cheap level bins a byte, so the bin rule binds */
static void fill_tiles(uint8_t *y, uint8_t *u, uint8_t *v, int w, int h)
{
    static const int tile[16] = { 1, -1, 1, 1, -1, -1, 1, -1, 1, 1, -1, 1, -1, 1, 1, -1 };
    for (int i = 0; i < w * h; i++)
        y[i] = (uint8_t)(128 + 8 * tile[(i / w % 4) * 4 + i % 4]);
    memset(u, 128, (size_t)(w * h / 4));
    memset(v, 128, (size_t)(w * h / 4));
}

static void fill_pattern(uint8_t *y, uint8_t *u, uint8_t *v, int w, int h, int f, int noise)
{
    for (int i = 0; i < w * h; i++) {
        int x = i % w, r = i / w;
        y[i] = (uint8_t)(noise ? rnd(0, 255)
                               : (((x + 5 * f) / 6 + r / 5) & 1 ? 40 : 200) + ((x * 7 + r * 3 + 11 * f) % 13));
    }
    for (int i = 0; i < w * h / 4; i++) {
        u[i] = (uint8_t)(noise ? rnd(0, 255) : 100 + (i + 3 * f) % 29);
        v[i] = (uint8_t)(noise ? rnd(0, 255) : 160 - (i / 5 + f) % 23);
    }
}

/* Encodes and checks the writer against the estimator, the bin rule and the slice limit */
static void check_frame(const char *what, gvm_stream *s, const gvm_config *c)
{
    int words = 0, over = 0, rule = 0, excess = 0, budget = 0;

    CHECK_EQ(what, gvm_bit_mismatch(s), 0);
    for (int i = 0; i < s->slices; i++) {
        const gvm_slice_info *info = &s->slice_info[i];
        words += info->zero_words;
        rule += 32 * info->nal_bytes + 288 * info->mbs < 3 * info->bins;
        excess += info->zero_words > 0 && 32 * (info->nal_bytes - 3) + 288 * info->mbs >= 3 * info->bins;
        over += c->slice_max_bytes > 0 && info->nal_bytes > c->slice_max_bytes && info->mbs > 1;
    }
    for (int n = 0; n < s->nmb; n++)
        budget += s->mbs[n].est_cycles > GVM_CABAC_BUDGET || s->mbs[n].est_q8 > GVM_CABAC_MB_BITS_Q8;
    CHECK_EQ("slices short of the bin rule", rule, 0);
    CHECK_EQ("slices with a cabac_zero_word too many", excess, 0);
    CHECK_EQ("slices of several macroblocks over the limit", over, 0);
    CHECK_EQ("macroblocks over the bin bound or the bit limit", budget, 0);
    fold_error(s);
}

static void test_streams(void)
{
    enum { W = 176, H = 144 };
    static uint8_t y[W * H], u[W * H / 4], v[W * H / 4];
    gvm_config c;
    gvm_stream *s;
    int words = 0, rejects = 0, big_mvd = 0, pcm = 0, slices = 0;

    /* EVERY TABLE, I AND P FRAMES */
    for (int idc = 0; idc < 3; idc++)
        for (int qp = 14; qp <= 44; qp += 15) {
            gvm_config_default(&c);
            c.entropy = GVM_ENTROPY_CABAC;
            c.cabac_init_idc = idc;
            c.qp = qp;
            s = gvm_stream_new();
            CHECK_EQ("CABAC configuration accepted", gvm_stream_configure(s, &c), 0);
            for (int f = 0; f < 3; f++) {
                fill_pattern(y, u, v, W, H, f, 0);
                gvm_encode_frame(s, y, W, u, v, W / 2, GVM_FRAME_AUTO);
                check_frame("writer bins equal the estimator's", s, &c);
                for (int n = 0; n < s->nmb; n++) {
                    rejects += s->mbs[n].bound_rejects;
                    for (int k = 0; k < s->mbs[n].n_mvd; k++)
                        big_mvd += abs(s->mbs[n].mvd[k][0]) >= 9 || abs(s->mbs[n].mvd[k][1]) >= 9;
                }
            }
            gvm_stream_free(s);
        }
    CHECK_EQ("some vector difference takes the Exp-Golomb suffix", big_mvd > 0, 1);

    /* The writer's check fails on a record that the estimator did not cost */
    gvm_config_default(&c);
    c.entropy = GVM_ENTROPY_CABAC;
    c.qp = 30;
    s = gvm_stream_new();
    gvm_stream_configure(s, &c);
    fill_pattern(y, u, v, W, H, 0, 0);
    gvm_encode_frame(s, y, W, u, v, W / 2, GVM_FRAME_AUTO);
    gvm_write_frame(s);
    CHECK_EQ("writer again on the same records", gvm_bit_mismatch(s), 0);
    for (int n = 40; n < s->nmb; n++)
        if (s->mbs[n].kind == GVM_KIND_I4 && (s->mbs[n].cbp & 1)) {
            s->mbs[n].i4_code[5] = s->mbs[n].i4_code[5] == 8 ? 0 : 8;
            break;
        }
    gvm_write_frame(s);
    CHECK_EQ("a changed Intra 4x4 mode fails the check", gvm_bit_mismatch(s) > 0, 1);
    gvm_encode_frame(s, y, W, u, v, W / 2, GVM_FRAME_IDR);
    for (int n = 30; n < s->nmb; n++)
        if (s->mbs[n].kind == GVM_KIND_I4 && (s->mbs[n].cbp & 1)) {
            s->mbs[n].levels[0][0] += 1;
            break;
        }
    gvm_write_frame(s);
    CHECK_EQ("a changed level fails the check", gvm_bit_mismatch(s) > 0, 1);
    gvm_stream_free(s);
    CHECK_EQ("the bin bound refused some candidate", rejects > 0, 1);

    /* DR-28: NOISE AT LOW QP UNDER A SLICE LIMIT, AND A CLIP THAT NEEDS CABAC_ZERO_WORDS */
    for (int clip = 0; clip < 2; clip++) {
        gvm_config_default(&c);
        c.entropy = GVM_ENTROPY_CABAC;
        c.qp = clip ? 22 : 4;
        c.slice_max_bytes = 1400;
        c.ep_reserve = 20;
        s = gvm_stream_new();
        gvm_stream_configure(s, &c);
        for (int f = 0; f < 2; f++) {
            if (clip)
                fill_tiles(y, u, v, W, H);
            else
                fill_pattern(y, u, v, W, H, f, 1);
            gvm_encode_frame(s, y, W, u, v, W / 2, GVM_FRAME_AUTO);
            check_frame(clip ? "zero words clip" : "noise under a slice limit", s, &c);
            slices += s->slices;
            for (int i = 0; i < s->slices; i++)
                words += s->slice_info[i].zero_words;
            for (int n = 0; n < s->nmb; n++)
                pcm += s->mbs[n].kind == GVM_KIND_PCM;
        }
        gvm_stream_free(s);
    }
    CHECK_EQ("noise at QP 4 codes I_PCM", pcm > 0, 1);
    CHECK_EQ("some slice needed cabac_zero_words", words > 0, 1);
    printf("info slice limit runs: %d slices, %d cabac_zero_words\n", slices, words);

    /* CAVLC streams ignore cabac_init_idc and keep Constrained Baseline */
    gvm_config_default(&c);
    c.cabac_init_idc = 2;
    s = gvm_stream_new();
    gvm_stream_configure(s, &c);
    fill_pattern(y, u, v, W, H, 0, 0);
    gvm_encode_frame(s, y, W, u, v, W / 2, GVM_FRAME_AUTO);
    {
        int count;
        const uint8_t *bytes = gvm_bytes(s, &count);
        CHECK_EQ("CAVLC profile_idc", bytes[5], 66);
    }
    CHECK_EQ("CAVLC writer bits equal the estimate", gvm_bit_mismatch(s), 0);
    gvm_stream_free(s);

    gvm_config_default(&c);
    c.entropy = 2;
    CHECK_EQ("entropy 2 refused", gvm_config_check(&c), 10);
    c.entropy = GVM_ENTROPY_CABAC;
    c.cabac_init_idc = 3;
    CHECK_EQ("cabac_init_idc 3 refused", gvm_config_check(&c), 10);
}

/* The DPI-C entry points set the entropy fields and give the C API's bytes */
static void test_dpi(void)
{
    enum { W = 48, H = 32 };
    static uint8_t y[W * H], u[W * H / 4], v[W * H / 4];
    void *handle = gvm_dpi_new();
    gvm_config c;
    gvm_stream *s = gvm_stream_new();
    int same = 1;

    gvm_config_default(&c);
    c.width = W;
    c.height = H;
    c.entropy = GVM_ENTROPY_CABAC;
    c.cabac_init_idc = 1;
    gvm_stream_configure(s, &c);
    gvm_dpi_set(handle, "width", W);
    gvm_dpi_set(handle, "height", H);
    gvm_dpi_set(handle, "entropy", 1);
    gvm_dpi_set(handle, "cabac_init_idc", 1);
    for (int f = 0; f < 2; f++) {
        int count;
        const uint8_t *bytes;
        fill_pattern(y, u, v, W, H, f, 0);
        for (int i = 0; i < W * H; i++)
            gvm_dpi_put_sample(handle, 0, i % W, i / W, y[i]);
        for (int i = 0; i < W * H / 4; i++) {
            gvm_dpi_put_sample(handle, 1, i % (W / 2), i / (W / 2), u[i]);
            gvm_dpi_put_sample(handle, 2, i % (W / 2), i / (W / 2), v[i]);
        }
        CHECK_EQ("DPI CABAC encode", gvm_dpi_encode(handle, GVM_FRAME_AUTO), 0);
        gvm_encode_frame(s, y, W, u, v, W / 2, GVM_FRAME_AUTO);
        bytes = gvm_bytes(s, &count);
        CHECK_EQ("DPI CABAC byte count", gvm_dpi_num_bytes(handle), count);
        for (int i = 0; i < count && same; i++)
            same = gvm_dpi_byte(handle, i) == bytes[i];
        CHECK_EQ("DPI CABAC estimate", gvm_dpi_mb_field(handle, 2, "est_q8", 0), s->mbs[2].est_q8);
        if (f == 0)
            CHECK_EQ("DPI CABAC profile_idc", gvm_dpi_byte(handle, 5), 77);
    }
    CHECK_EQ("DPI CABAC bytes", same, 1);
    gvm_dpi_free(handle);
    gvm_stream_free(s);
}

/* BIN BOUND RULES: writer cycles of hand-counted blocks and macroblocks under every rule */
static int block_cycles(int rule, const int *levels)
{
    gvm_cabac_ctx ctx;
    gvm_cabac_sink sink;

    gvm_cabac_init_ctx(&ctx, 26, 0, 0);
    gvm_cabac_sink_init(&sink, &ctx, NULL, rule);
    gvm_cabac_block(&sink, 2, levels, 16, 0);
    return sink.cycles;
}

static void test_bin_rules(void)
{
    /* base, r1, r2, r3, r4, none */
    static const int short_levels[GVM_BIN_RULES] = { 15, 15, 12, 8, 6, 6 };
    static const int long_prefix[GVM_BIN_RULES] = { 9, 9, 8, 7, 7, 7 };
    static const int long_suffix[GVM_BIN_RULES] = { 11, 10, 9, 8, 8, 8 };
    static const int mvd_mb[GVM_BIN_RULES] = { 21, 21, 16, 16, 13, 13 };
    static const int full_block[GVM_BIN_RULES] = { 63, 63, 48, 32, 25, 25 };
    static const int full_mb[GVM_BIN_RULES] = { 1025, 1025, 782, 526, 412, 412 };
    int levels[16] = { 0 };
    gvm_cabac_ctx ctx;
    gvm_cabac_sink sink;
    gvm_mb mb;
    gvm_cabac_nbrs nb = { NULL, NULL, NULL, 1 };
    char what[96];

    for (int rule = 0; rule < GVM_BIN_RULES; rule++) {
        /* cbf, 7 map bins, levels 1, -1 and 3 with one sign each */
        memset(levels, 0, sizeof(levels));
        levels[0] = 3;
        levels[1] = -1;
        levels[3] = 1;
        snprintf(what, sizeof(what), "rule %d: block of levels 3, -1, 0, 1", rule);
        CHECK_EQ(what, block_cycles(rule, levels), short_levels[rule]);

        /* 14 prefix bins, 5 suffix bins and the sign */
        memset(levels, 0, sizeof(levels));
        levels[0] = 21;
        snprintf(what, sizeof(what), "rule %d: block of one level 21", rule);
        CHECK_EQ(what, block_cycles(rule, levels), long_prefix[rule]);

        /* 14 prefix bins, 17 suffix bins and the sign */
        levels[0] = 315;
        snprintf(what, sizeof(what), "rule %d: block of one level 315", rule);
        CHECK_EQ(what, block_cycles(rule, levels), long_suffix[rule]);

        /* P_L0_16x16 with mvd (5, 0) and no residual */
        memset(&mb, 0, sizeof(mb));
        mb.kind = GVM_KIND_P16X16;
        mb.n_mvd = 1;
        mb.mvd[0][0] = 5;
        gvm_cabac_init_ctx(&ctx, 26, 1, 0);
        gvm_cabac_sink_init(&sink, &ctx, NULL, rule);
        gvm_cabac_mb(&sink, &mb, &nb, 0, 0);
        snprintf(what, sizeof(what), "rule %d: P_L0_16x16 with mvd (5, 0)", rule);
        CHECK_EQ(what, sink.cycles, mvd_mb[rule]);

        /* 30 map bins and sixteen levels of 1, one sign each */
        for (int i = 0; i < 16; i++)
            levels[i] = i & 1 ? -1 : 1;
        snprintf(what, sizeof(what), "rule %d: block of sixteen levels of 1", rule);
        CHECK_EQ(what, block_cycles(rule, levels), full_block[rule]);

        /* P_L0_16x16 with a zero mvd and sixteen such luma blocks */
        mb.mvd[0][0] = 0;
        mb.cbp = 15;
        for (int blk = 0; blk < 16; blk++)
            memcpy(mb.levels[blk], levels, sizeof(levels));
        gvm_cabac_sink_init(&sink, &ctx, NULL, rule);
        gvm_cabac_mb(&sink, &mb, &nb, 0, 0);
        snprintf(what, sizeof(what), "rule %d: P_L0_16x16 of sixteen full blocks of 1", rule);
        CHECK_EQ(what, sink.cycles, full_mb[rule]);
        if (rule == GVM_BIN_RULE_BASE) {
            int regular = 0, bypass = 0;
            for (int k = 0; k < GVM_CABAC_CLASSES; k++) {
                regular += sink.count[k][0];
                bypass += sink.count[k][1];
            }
            CHECK_EQ("full blocks of 1: context-coded bins", regular, 12 + 16 * 47);
            printf("info a macroblock of sixteen full luma blocks of 1: %d context-coded and %d bypass bins\n",
                   regular, bypass);
        }
        printf("info bin rule %d: a macroblock of sixteen full luma blocks of 1 takes %d writer cycles\n", rule,
               sink.cycles);
    }
}

/* Each rule on clean and noise frames: the writer's cycles in syntax order equal MD's in
   decision order, and only rule none lets a macroblock past the budget */
static void test_bin_rule_streams(void)
{
    enum { W = 176, H = 144 };
    static uint8_t y[W * H], u[W * H / 4], v[W * H / 4];
    gvm_config c;
    gvm_stream *s;
    char what[96];

    for (int rule = 0; rule < GVM_BIN_RULES; rule++) {
        int over = 0, mismatch = 0, pcm = 0, forced = 0, stray = 0;
        gvm_config_default(&c);
        c.entropy = GVM_ENTROPY_CABAC;
        c.qp = 22;
        c.bin_rule = rule;
        s = gvm_stream_new();
        CHECK_EQ("configuration with a bin rule accepted", gvm_stream_configure(s, &c), 0);
        for (int f = 0; f < 3; f++) {
            fill_pattern(y, u, v, W, H, f, f == 2);
            gvm_encode_frame(s, y, W, u, v, W / 2, GVM_FRAME_AUTO);
            mismatch += gvm_bit_mismatch(s);
            for (int n = 0; n < s->nmb; n++) {
                over += s->mbs[n].est_cycles > GVM_CABAC_BUDGET;
                pcm += s->mbs[n].kind == GVM_KIND_PCM;
                forced += s->mbs[n].bound_pcm;
                stray += s->mbs[n].bound_pcm && (s->mbs[n].kind != GVM_KIND_PCM || s->mbs[n].bound_rejects == 0);
            }
        }
        snprintf(what, sizeof(what), "rule %d: writer cycles, bins and signatures equal MD's", rule);
        CHECK_EQ(what, mismatch, 0);
        snprintf(what, sizeof(what), "rule %d: macroblocks over the writer budget", rule);
        CHECK_EQ(what, over > 0, rule == GVM_BIN_RULE_NONE);
        snprintf(what, sizeof(what), "rule %d: I_PCM forced by the bound only where it refused", rule);
        CHECK_EQ(what, stray, 0);
        if (rule == GVM_BIN_RULE_BASE || rule == GVM_BIN_RULE_NONE) {
            snprintf(what, sizeof(what), "rule %d: the noise frame has I_PCM forced by the bound", rule);
            CHECK_EQ(what, forced > 0, rule == GVM_BIN_RULE_BASE);
        }
        printf("info bin rule %d: %d macroblocks over the budget, %d I_PCM, %d of them forced by the bound\n", rule,
               over, pcm, forced);

        /* A cycle count that MD did not make fails the writer's check */
        s->mbs[7].est_cycles++;
        gvm_write_frame(s);
        snprintf(what, sizeof(what), "rule %d: a changed cycle count fails the check", rule);
        CHECK_EQ(what, gvm_bit_mismatch(s) > 0, 1);
        gvm_stream_free(s);
    }
    gvm_config_default(&c);
    CHECK_EQ("the default bin rule is R4", c.bin_rule, GVM_BIN_RULE_R4);
    c.entropy = GVM_ENTROPY_CABAC;
    c.bin_rule = GVM_BIN_RULES;
    CHECK_EQ("an unknown bin rule is refused", gvm_config_check(&c), 10);
}

int main(void)
{
    test_cost_table();
    test_init();
    test_engine();
    test_pending();
    test_heavy_levels();
    test_mvd();
    test_streams();
    test_bin_rules();
    test_bin_rule_streams();
    test_dpi();
    if (error_slices)
        printf("info real minus estimated slice data bits over %lld slices: mean %.2f, worst %d\n", error_slices,
               (double)error_sum / (double)error_slices, error_worst);
    printf("%s gvm_cabac_selftest: %d checks, %d failures\n", failures ? "FAIL" : "PASS", checks, failures);
    return failures ? 1 : 0;
}
