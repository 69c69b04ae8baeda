#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gv_model.h"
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

static unsigned rng_state = 12345;

static int clip_pel(int value)
{
    return value < 0 ? 0 : (value > 255 ? 255 : value);
}

static int rnd(int low, int high)
{
    rng_state = rng_state * 1103515245u + 12345u;
    return low + (int)((rng_state >> 8) % (unsigned)(high - low + 1));
}

/* WORKED EXAMPLES OF "CAVLC bit-length estimation", section 2.1.2 */
static void test_worked_examples(void)
{
    const int block[16] = { -2, -2, 1, 10, 0, 3, -1, 8, -4, 1, 5, -1, 4, 1, 0, 0 };
    int total_coeff, trailing_ones;
    int nc = gvm_nc(1, 8, 1, 6);
    int bits = gvm_cavlc_bits(block, 16, nc, &total_coeff, &trailing_ones);

    CHECK_EQ("example nC", nc, 7);
    CHECK_EQ("example TC", total_coeff, 13);
    CHECK_EQ("example T1", trailing_ones, 1);
    CHECK_EQ("example coeff_token bits", gvm_coeff_token_len(13, 1, 7), 9);
    CHECK_EQ("example total bits", bits, 73);
    CHECK_EQ("coeff_token T1=2 TC=10 nC=1", gvm_coeff_token_len(10, 2, 1), 14);
}

/* RESIDUAL CORNER CASES */
static void test_cavlc_corners(void)
{
    int block[16] = { 0 };
    int all[16];
    int total_coeff;

    CHECK_EQ("empty block nC 0", gvm_cavlc_bits(block, 16, 0, &total_coeff, NULL), 1);
    CHECK_EQ("empty block nC 9", gvm_cavlc_bits(block, 16, 9, NULL, NULL), 6);
    CHECK_EQ("empty chroma DC", gvm_cavlc_bits(block, 4, -1, NULL, NULL), 2);

    /* level 16 alone: token 6, prefix 14 with 4-bit suffix 19, total_zeros 1 */
    block[0] = 16;
    CHECK_EQ("level 16", gvm_cavlc_bits(block, 16, 0, NULL, NULL), 26);
    block[0] = 17;
    CHECK_EQ("level 17 escape", gvm_cavlc_bits(block, 16, 0, NULL, NULL), 35);
    block[0] = -2064;
    CHECK_EQ("largest escape", gvm_cavlc_bits(block, 16, 0, NULL, NULL), 35);
    block[0] = 2065;
    CHECK_EQ("level beyond level_prefix 15", gvm_cavlc_bits(block, 16, 0, NULL, NULL), GVM_CAVLC_INVALID);

    /* All 16 nonzero with escapes: write and count must agree */
    for (int i = 0; i < 16; i++)
        all[i] = (i & 1 ? -1 : 1) * (16 + 37 * i);
    {
        gvm_bitwriter bw;
        int counted = gvm_cavlc_bits(all, 16, 3, &total_coeff, NULL);
        gvm_bw_init(&bw, 0);
        CHECK_EQ("all nonzero written", gvm_bw_residual(&bw, all, 16, 3), counted);
        CHECK_EQ("all nonzero bit position", bw.bits, counted);
        CHECK_EQ("all nonzero TC", total_coeff, 16);
        gvm_bw_free(&bw);
        if (counted <= 0) {
            failures++;
            printf("FAIL all nonzero block not codable\n");
        }
    }

    /* Exp-Golomb lengths */
    CHECK_EQ("ue_len 0", gvm_ue_len(0), 1);
    CHECK_EQ("ue_len 1", gvm_ue_len(1), 3);
    CHECK_EQ("ue_len 6", gvm_ue_len(6), 5);
    CHECK_EQ("ue_len 7", gvm_ue_len(7), 7);
    CHECK_EQ("se_len 0", gvm_se_len(0), 1);
    CHECK_EQ("se_len 1", gvm_se_len(1), 3);
    CHECK_EQ("se_len -1", gvm_se_len(-1), 3);
    CHECK_EQ("se_len -4", gvm_se_len(-4), 7);
    CHECK_EQ("nC left only", gvm_nc(1, 5, 0, 0), 5);
    CHECK_EQ("nC top only", gvm_nc(0, 0, 1, 3), 3);
    CHECK_EQ("nC none", gvm_nc(0, 9, 0, 9), 0);
}

/* CONSTANT TABLES AGAINST THEIR DEFINITIONS */
static int round_away(double value)
{
    return (int)floor(value + 0.5);
}

static void test_tables(void)
{
    for (int qp = 0; qp < 52; qp++) {
        double base = 0.85 * pow(2.0, (qp - 12) / 3.0);
        int mode = round_away(16.0 * base), motion = round_away(4.0 * sqrt(base));
        char name[64];
        snprintf(name, sizeof(name), "LAMBDA_MODE_Q4[%d]", qp);
        CHECK_EQ(name, gvm_lambda_mode_q4[qp], mode < 1 ? 1 : mode);
        snprintf(name, sizeof(name), "LAMBDA_MOTION_Q2[%d]", qp);
        CHECK_EQ(name, gvm_lambda_motion_q2[qp], motion < 1 ? 1 : motion);
        snprintf(name, sizeof(name), "QSTEP_Q4[%d]", qp);
        CHECK_EQ(name, gvm_qstep_q4[qp], round_away(10.0 * pow(2.0, qp / 6.0)));
    }
}

/* TRANSFORMS AGAINST MATRIX PRODUCTS */
static void matmul(const int a[16], const int b[16], int out[16])
{
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++) {
            int sum = 0;
            for (int k = 0; k < 4; k++)
                sum += a[4 * i + k] * b[4 * k + j];
            out[4 * i + j] = sum;
        }
}

static void transpose(const int a[16], int out[16])
{
    for (int i = 0; i < 16; i++)
        out[i] = a[4 * (i & 3) + (i >> 2)];
}

static void test_transforms(void)
{
    const int cf[16] = { 1, 1, 1, 1, 2, 1, -1, -2, 1, -1, -1, 1, 1, -2, 2, -1 };
    const int hd[16] = { 1, 1, 1, 1, 1, 1, -1, -1, 1, -1, -1, 1, 1, -1, 1, -1 };
    int cft[16], hdt[16];

    transpose(cf, cft);
    transpose(hd, hdt);
    for (int trial = 0; trial < 200; trial++) {
        int x[16], t1[16], want[16], got[16];
        for (int i = 0; i < 16; i++)
            x[i] = rnd(-255, 255);

        matmul(cf, x, t1);
        matmul(t1, cft, want);
        gvm_fwd4x4(x, got);
        for (int i = 0; i < 16; i++)
            CHECK_EQ("forward core transform", got[i], want[i]);

        matmul(hd, x, t1);
        matmul(t1, hdt, want);
        gvm_hadamard4x4(x, got);
        for (int i = 0; i < 16; i++)
            CHECK_EQ("4x4 Hadamard", got[i], want[i]);

        {
            int diff[16], sum = 0;
            for (int i = 0; i < 16; i++)
                diff[i] = x[i] / 2;
            matmul(hd, diff, t1);
            matmul(t1, hdt, want);
            for (int i = 0; i < 16; i++)
                sum += abs(want[i]);
            CHECK_EQ("SATD 4x4", gvm_satd4x4(diff), sum >> 1);
        }
    }

    /* Inverse transform: a lone DC of 64 gives 1 everywhere, clause 8.5.12 rounding */
    {
        int d[16] = { 0 }, r[16];
        d[0] = 64;
        gvm_inv4x4(d, r);
        for (int i = 0; i < 16; i++)
            CHECK_EQ("inverse DC", r[i], 1);
        d[0] = 0;
        d[1] = 64;
        gvm_inv4x4(d, r);
        CHECK_EQ("inverse first AC, column 0", r[0], 1);
        CHECK_EQ("inverse first AC, column 1", r[1], 1);
        CHECK_EQ("inverse first AC, column 2", r[2], 0);
        CHECK_EQ("inverse first AC, column 3", r[3], -1);
    }

    /* Block path against the separate steps */
    for (int trial = 0; trial < 50; trial++) {
        int src[16], pred[16], levels[16], recon[16], coef[16], deq[16], res[16];
        int qp = rnd(0, 51), intra = trial & 1, dc = (trial & 2) ? rnd(-500, 500) : -1;
        int total;
        for (int i = 0; i < 16; i++) {
            src[i] = rnd(0, 255);
            pred[i] = rnd(0, 255);
            coef[i] = src[i] - pred[i];
        }
        total = gvm_tq_block(src, pred, qp, intra, dc, levels, recon);
        gvm_fwd4x4(coef, deq);
        memcpy(coef, deq, sizeof(coef));
        deq[0] = dc >= 0 ? dc : gvm_dequant(gvm_quant(coef[0], qp, 0, intra), qp, 0);
        for (int k = 1; k < 16; k++) {
            int pos = gvm_zigzag[k];
            int level = gvm_quant(coef[pos], qp, pos, intra);
            CHECK_EQ("block path level", levels[dc >= 0 ? k - 1 : k], level);
            deq[pos] = gvm_dequant(level, qp, pos);
        }
        gvm_inv4x4(deq, res);
        if (total >= 0)
            for (int i = 0; i < 16; i++)
                CHECK_EQ("block path reconstruction", recon[i], clip_pel(pred[i] + res[i]));
    }

    /* Range of the inverse paths */
    {
        int d[16] = { 0 }, r[16], levels[16] = { 0 }, dc[16];
        d[0] = 32767;
        CHECK_EQ("inverse at the range limit", gvm_inv4x4(d, r), 0);
        d[2] = 1;
        CHECK_EQ("row sum past the range", gvm_inv4x4(d, r), 1);
        d[0] = 16384;
        d[2] = 0;
        d[4] = 16384;
        CHECK_EQ("column sum at 32768", gvm_inv4x4(d, r), 1);
        levels[0] = 100;
        CHECK_EQ("luma DC in range at QP 20", gvm_dequant_dc_luma(levels, 20, dc), 0);
        levels[0] = 2000;
        CHECK_EQ("luma DC out of range at QP 40", gvm_dequant_dc_luma(levels, 40, dc), 1);
    }

    /* Quantization offsets and round trip */
    CHECK_EQ("quant intra qp 28", gvm_quant(100, 28, 0, 1), (100 * 8192 + (1 << 19) / 3) >> 19);
    CHECK_EQ("quant inter qp 28", gvm_quant(-700, 28, 5, 0), -((700 * 3355 + (1 << 19) / 6) >> 19));
    CHECK_EQ("quant DC luma qp 10", gvm_quant_dc_luma(-300, 10, 1), -((300 * 8192 + 2 * ((1 << 16) / 3)) >> 17));
    CHECK_EQ("dequant qp 30 class b", gvm_dequant(3, 30, 5), (3 * 16 * 16) << 1);
    CHECK_EQ("dequant qp 5 class a", gvm_dequant(-2, 5, 0), (-2 * 16 * 18 + 8) >> 4);
    CHECK_EQ("chroma qp 39", gvm_chroma_qp(39, 0), 35);
    CHECK_EQ("chroma qp 51 plus 12", gvm_chroma_qp(51, 12), 39);
    CHECK_EQ("chroma qp 3 minus 12", gvm_chroma_qp(3, -12), 0);
    for (int qp = 0; qp < 52; qp += 3) {
        int x[16], coef[16], deq[16], res[16];
        int worst = 0;
        for (int i = 0; i < 16; i++)
            x[i] = rnd(-60, 60);
        gvm_fwd4x4(x, coef);
        for (int i = 0; i < 16; i++)
            deq[i] = gvm_dequant(gvm_quant(coef[i], qp, i, 1), qp, i);
        gvm_inv4x4(deq, res);
        for (int i = 0; i < 16; i++)
            if (abs(res[i] - x[i]) > worst)
                worst = abs(res[i] - x[i]);
        if (qp == 0)
            CHECK_EQ("round trip at QP 0 within one", worst <= 1, 1);
        if (worst > 4 * gvm_qstep_q4[qp] / 16 + 2) {
            failures++;
            printf("FAIL round trip error %d at QP %d\n", worst, qp);
        }
        checks++;
    }
}

/* INTERPOLATION */
static void test_interpolation(void)
{
    uint8_t ramp[32 * 32], out[16];
    for (int y = 0; y < 32; y++)
        for (int x = 0; x < 32; x++)
            ramp[y * 32 + x] = (uint8_t)(4 * x + 2 * y);

    /* A linear ramp is reproduced exactly by the 6-tap filter away from the edges */
    for (int yf = 0; yf < 4; yf++)
        for (int xf = 0; xf < 4; xf++) {
            int v = gvm_luma_sample(ramp, 32, 32, 32, 10, 12, xf, yf);
            CHECK_EQ("luma ramp", v, 4 * 10 + 2 * 12 + xf + (yf + 1) / 2);
        }

    /* Picture edge: samples left of column 0 repeat column 0 */
    CHECK_EQ("luma clamp", gvm_luma_sample(ramp, 32, 32, 32, -5, 0, 0, 0), 0);
    CHECK_EQ("luma clamp half", gvm_luma_sample(ramp, 32, 32, 32, -9, 0, 2, 0), 0);

    /* Chroma bilinear at one eighth */
    gvm_chroma_mc(ramp, 32, 32, 32, 4, 4, 1, 0, 1, 1, out, 1);
    CHECK_EQ("chroma eighth", out[0], (7 * ramp[4 * 32 + 4] + ramp[4 * 32 + 5] + 4) / 8);
    gvm_chroma_mc(ramp, 32, 32, 32, 4, 4, 4, 4, 1, 1, out, 1);
    CHECK_EQ("chroma half", out[0], (ramp[4 * 32 + 4] + ramp[4 * 32 + 5] + ramp[5 * 32 + 4] + ramp[5 * 32 + 5] + 2) / 4);
}

/* INTRA PREDICTION */
static void test_intra(void)
{
    int top[8] = { 10, 20, 30, 40, 50, 60, 70, 80 }, left[4] = { 5, 15, 25, 35 }, out[16];
    int top16[16], left16[16], out256[256], top8[8], left8[8], out64[64];

    gvm_pred_intra4x4(2, top, left, 0, 0, 0, 0, 0, out);
    CHECK_EQ("I4 DC no neighbours", out[5], 128);
    gvm_pred_intra4x4(2, top, left, 0, 1, 1, 1, 1, out);
    CHECK_EQ("I4 DC both", out[0], (100 + 80 + 4) >> 3);
    gvm_pred_intra4x4(0, top, left, 0, 1, 1, 1, 1, out);
    CHECK_EQ("I4 vertical", out[13], 20);
    gvm_pred_intra4x4(1, top, left, 0, 1, 1, 1, 1, out);
    CHECK_EQ("I4 horizontal", out[13], 35);
    gvm_pred_intra4x4(3, top, left, 0, 1, 0, 1, 1, out);
    CHECK_EQ("I4 diagonal down left, top right substituted", out[15], 40);
    gvm_pred_intra4x4(3, top, left, 0, 1, 1, 1, 1, out);
    CHECK_EQ("I4 diagonal down left", out[15], (70 + 3 * 80 + 2) >> 2);
    gvm_pred_intra4x4(8, top, left, 0, 1, 1, 1, 1, out);
    CHECK_EQ("I4 horizontal up corner", out[15], 35);
    gvm_pred_intra4x4(4, top, left, 7, 1, 1, 1, 1, out);
    CHECK_EQ("I4 diagonal down right diagonal", out[0], (10 + 2 * 7 + 5 + 2) >> 2);

    for (int i = 0; i < 16; i++) {
        top16[i] = 100;
        left16[i] = 50;
    }
    gvm_pred_intra16x16(3, top16, left16, 75, 1, 1, 1, out256);
    CHECK_EQ("I16 plane top-left sample", out256[0], 75);
    gvm_pred_intra16x16(2, top16, left16, 0, 0, 1, 0, out256);
    CHECK_EQ("I16 DC left only", out256[77], 50);

    for (int i = 0; i < 8; i++) {
        top8[i] = 40;
        left8[i] = 80;
    }
    gvm_pred_chroma(0, top8, left8, 0, 1, 1, 1, out64);
    CHECK_EQ("chroma DC top left block", out64[0], 60);
    CHECK_EQ("chroma DC top right block", out64[7], 40);
    CHECK_EQ("chroma DC bottom left block", out64[56], 80);
    CHECK_EQ("chroma DC bottom right block", out64[63], 60);
}

/* MOTION VECTOR PREDICTION */
static void test_mvpred(void)
{
    int a[2] = { 4, 8 }, b[2] = { -12, 0 }, c[2] = { 20, -4 }, d[2] = { 1, 1 }, out[2];

    gvm_mvpred(1, 0, a, 1, 0, b, 1, 0, c, 1, 0, d, 0, 0, out);
    CHECK_EQ("median x", out[0], 4);
    CHECK_EQ("median y", out[1], 0);
    gvm_mvpred(1, 0, a, 1, -1, b, 1, -1, c, 1, 0, d, 0, 0, out);
    CHECK_EQ("single matching reference", out[0], 4);
    gvm_mvpred(1, 0, a, 0, -1, b, 0, -1, c, 0, -1, d, 0, 0, out);
    CHECK_EQ("only A available", out[1], 8);
    gvm_mvpred(1, 0, a, 1, 0, b, 0, 0, c, 1, 0, d, 0, 0, out);
    CHECK_EQ("C replaced by D", out[0], 1);
    gvm_mvpred(1, 0, a, 1, 0, b, 1, 0, c, 1, 0, d, 1, 0, out);
    CHECK_EQ("16x8 upper takes B", out[0], -12);
    gvm_mvpred(1, 0, a, 1, 0, b, 1, 0, c, 1, 0, d, 1, 1, out);
    CHECK_EQ("16x8 lower takes A", out[0], 4);
    gvm_mvpred(1, 0, a, 1, 0, b, 1, 0, c, 1, 0, d, 2, 1, out);
    CHECK_EQ("8x16 right takes C", out[0], 20);
    gvm_pskip_mv(0, 0, a, 1, 0, b, 1, 0, c, 1, 0, d, out);
    CHECK_EQ("P_Skip without A", out[0] | out[1], 0);
    {
        int zero[2] = { 0, 0 };
        gvm_pskip_mv(1, 0, zero, 1, 0, b, 1, 0, c, 1, 0, d, out);
        CHECK_EQ("P_Skip with zero A", out[0] | out[1], 0);
        gvm_pskip_mv(1, -1, zero, 1, 0, b, 1, 0, c, 1, 0, d, out);
        CHECK_EQ("P_Skip with intra A", out[0], 0);
        CHECK_EQ("P_Skip with intra A, y", out[1], 0);
    }
}

/* DEBLOCKING */
static void test_deblocking(void)
{
    int mv0[2] = { 0, 0 }, mv4[2] = { 4, 0 }, mv3[2] = { 3, 3 };
    int p[4] = { 60, 60, 60, 60 }, q[4] = { 70, 70, 70, 70 };

    CHECK_EQ("bS intra MB edge", gvm_dbf_bs(1, 1, 0, 0, 0, mv0, mv0), 4);
    CHECK_EQ("bS intra inside", gvm_dbf_bs(0, 0, 1, 0, 0, mv0, mv0), 3);
    CHECK_EQ("bS coefficients", gvm_dbf_bs(0, 0, 0, 1, 0, mv0, mv0), 2);
    CHECK_EQ("bS vector one pel", gvm_dbf_bs(0, 0, 0, 0, 0, mv0, mv4), 1);
    CHECK_EQ("bS vector under one pel", gvm_dbf_bs(1, 0, 0, 0, 0, mv0, mv3), 0);

    gvm_dbf_line(p, q, 0, 40, 0, 0, 0);
    CHECK_EQ("bS 0 leaves p0", p[0], 60);
    gvm_dbf_line(p, q, 4, 40, 0, 0, 0);
    CHECK_EQ("strong filter p0", p[0], (60 + 120 + 120 + 140 + 70 + 4) >> 3);
    CHECK_EQ("strong filter q0", q[0], (60 + 120 + 140 + 140 + 70 + 4) >> 3);
    {
        int p2[4] = { 60, 60, 60, 60 }, q2[4] = { 70, 70, 70, 70 };
        gvm_dbf_line(p2, q2, 2, 40, 0, 0, 0);
        /* tc0 at index 40 and bS 2 is 5, so tc is 7 and delta (40 - 10 + 4) >> 3 */
        CHECK_EQ("normal filter p0", p2[0], 64);
        CHECK_EQ("normal filter q0", q2[0], 66);
        CHECK_EQ("normal filter p1", p2[1], 62);
        CHECK_EQ("normal filter p2 kept", p2[2], 60);
    }
    {
        int p3[4] = { 60, 60, 60, 60 }, q3[4] = { 70, 70, 70, 70 };
        gvm_dbf_line(p3, q3, 2, 15, 0, 0, 0);
        CHECK_EQ("alpha zero below index 16", p3[0], 60);
    }
}

/* EMULATION PREVENTION */
static void test_nal(void)
{
    const uint8_t rbsp[9] = { 0, 0, 1, 0, 0, 0, 0, 0, 3 };
    const uint8_t want[17] = { 0, 0, 0, 1, 0x65, 0, 0, 3, 1, 0, 0, 3, 0, 0, 3, 0, 3 };
    uint8_t *out = NULL;
    int len = 0, cap = 0;

    gvm_nal_append(&out, &len, &cap, 5, rbsp, 9);
    CHECK_EQ("NAL length", len, 17);
    for (int i = 0; i < 17 && i < len; i++)
        CHECK_EQ("NAL byte", out[i], want[i]);
    free(out);
}

/* ENCODER INVARIANTS ON A SMALL SYNTHETIC CLIP */
static void test_encoder(void)
{
    gvm_config config;
    gvm_stream *stream = gvm_stream_new();
    static uint8_t y[48 * 32], u[24 * 16], v[24 * 16];

    gvm_config_default(&config);
    config.width = 48;
    config.height = 32;
    config.qp = 20;
    CHECK_EQ("configure", gvm_stream_configure(stream, &config), 0);
    for (int f = 0; f < 3; f++) {
        int count;
        for (int i = 0; i < 48 * 32; i++)
            y[i] = (uint8_t)((i % 48) * 5 + (i / 48) * 3 + 7 * f + rnd(0, 3));
        for (int i = 0; i < 24 * 16; i++) {
            u[i] = (uint8_t)(100 + (i % 24) + f);
            v[i] = (uint8_t)(140 - (i / 24));
        }
        CHECK_EQ("encode", gvm_encode_frame(stream, y, 48, u, v, 24, GVM_FRAME_AUTO), 0);
        CHECK_EQ("bit invariant", gvm_bit_mismatch(stream), 0);
        CHECK_EQ("frame type", gvm_frame_is_p(stream), f > 0);
        gvm_bytes(stream, &count);
        if (count <= 0) {
            failures++;
            printf("FAIL empty frame\n");
        }
        for (int n = 0; n < gvm_num_mbs(stream); n++) {
            const gvm_mb *mb = gvm_mb_result(stream, n);
            if (mb->kind != GVM_KIND_SKIP && mb->kind != GVM_KIND_PCM && mb->layer_bits > GVM_MB_LAYER_MAX) {
                failures++;
                printf("FAIL MB %d over the layer limit\n", n);
            }
        }
    }
    gvm_stream_free(stream);
}

/* MOTION SEARCH ON A KNOWN SHIFT: noise coded losslessly, then moved by (5, -3) pixels */
static void test_known_shift(void)
{
    enum { W = 96, H = 64 };
    gvm_config config;
    gvm_stream *stream = gvm_stream_new();
    static uint8_t base[H + 16][W + 16], y[W * H], u[W * H / 4], v[W * H / 4];
    int wmb = W / 16, checked = 0;

    for (int r = 0; r < H + 16; r++)
        for (int c = 0; c < W + 16; c++)
            base[r][c] = (uint8_t)rnd(0, 255);
    for (int i = 0; i < W * H / 4; i++) {
        u[i] = 128;
        v[i] = 128;
    }
    gvm_config_default(&config);
    config.width = W;
    config.height = H;
    config.qp = 0;
    gvm_stream_configure(stream, &config);

    for (int r = 0; r < H; r++)
        for (int c = 0; c < W; c++)
            y[r * W + c] = base[r + 8][c + 8];
    gvm_encode_frame(stream, y, W, u, v, W / 2, GVM_FRAME_AUTO);
    for (int r = 0; r < H; r++)
        for (int c = 0; c < W; c++)
            y[r * W + c] = base[r + 8 - 3][c + 8 + 5];
    gvm_encode_frame(stream, y, W, u, v, W / 2, GVM_FRAME_AUTO);
    CHECK_EQ("known shift P frame", gvm_frame_is_p(stream), 1);

    /* Interior MBs whose displaced block stays inside the picture */
    for (int mby = 1; mby < H / 16; mby++)
        for (int mbx = 0; mbx < wmb - 1; mbx++) {
            const gvm_ime_result *ime = gvm_ime(stream, mby * wmb + mbx);
            const gvm_fme_result *fme = gvm_fme(stream, mby * wmb + mbx);
            for (int p = 0; p < 41; p++) {
                CHECK_EQ("IME shift x", ime->mv[p][0], 20);
                CHECK_EQ("IME shift y", ime->mv[p][1], -12);
            }
            for (int cand = 0; cand < 4; cand++)
                for (int b = 0; b < 16; b++) {
                    CHECK_EQ("FME shift x", fme->mv[cand][b][0], 20);
                    CHECK_EQ("FME shift y", fme->mv[cand][b][1], -12);
                }
            CHECK_EQ("known shift sub-type", ime->sub_type[0], 0);
            checked++;
        }
    CHECK_EQ("known shift MBs checked", checked, 15);
    gvm_stream_free(stream);
}

/* I_PCM AGAINST THE OTHER CANDIDATES: J of I_PCM rebuilt from its bit position */
static int pcm_frame_check(const char *what, gvm_stream *stream, const gvm_config *config)
{
    gvm_bitwriter header;
    int is_p = gvm_frame_is_p(stream), position, pending = 0, pcm_count = 0;

    gvm_bw_init(&header, 1);
    gvm_write_slice_header(&header, config, 0, is_p, gvm_frame_was_idr(stream), gvm_frame_num(stream), 0,
                           gvm_frame_qp(stream));
    position = header.bits;
    gvm_bw_free(&header);
    CHECK_EQ("one slice", gvm_frame_slices(stream), 1);

    for (int n = 0; n < gvm_num_mbs(stream); n++) {
        const gvm_mb *mb = gvm_mb_result(stream, n);
        int run_bits = is_p ? gvm_ue_len((unsigned)pending) : 0;
        int type_bits = gvm_ue_len(is_p ? 30 : 25);
        int start = position + run_bits + type_bits;
        int rate = run_bits + type_bits + (8 - (start & 7)) % 8 + 3072;
        int64_t pcm_cost = (int64_t)gvm_lambda_mode_q4[mb->qp] * rate;

        if (mb->kind == GVM_KIND_PCM) {
            CHECK_EQ("I_PCM rate", mb->est_bits, rate);
            CHECK_EQ("I_PCM cost", mb->cost, pcm_cost);
            pcm_count++;
        } else if (mb->cost > pcm_cost) {
            failures++;
            printf("FAIL %s MB %d kind %d: J %lld above I_PCM %lld\n", what, n, mb->kind, (long long)mb->cost,
                   (long long)pcm_cost);
        }
        checks++;

        if (mb->kind == GVM_KIND_SKIP) {
            pending++;
        } else {
            CHECK_EQ("skip run before a coded MB", mb->skip_run, pending);
            position += mb->est_bits;
            pending = 0;
        }
    }
    return pcm_count;
}

static void test_pcm_rule(void)
{
    enum { W = 64, H = 48 };
    static const int qps[3] = { 0, 0, 26 }, exhaustive[3] = { 0, 1, 0 };
    static uint8_t base[H + 16][W + 16], y[W * H], u[W * H / 4], v[W * H / 4];

    /* Noise grows from left to right, so that some MBs code validly at QP 0 and some do not */
    for (int r = 0; r < H + 16; r++)
        for (int c = 0; c < W + 16; c++) {
            int amplitude = 10 + 10 * (c / 20);
            base[r][c] = (uint8_t)clip_pel(60 + 2 * c + r + rnd(-amplitude, amplitude));
        }

    for (int q = 0; q < 3; q++) {
        gvm_config config;
        gvm_stream *stream = gvm_stream_new();
        char what[48];

        gvm_config_default(&config);
        config.width = W;
        config.height = H;
        config.qp = qps[q];
        config.exhaustive = exhaustive[q];
        CHECK_EQ("PCM rule configure", gvm_stream_configure(stream, &config), 0);
        for (int f = 0; f < 2; f++) {
            int pcm_count;
            for (int r = 0; r < H; r++)
                for (int c = 0; c < W; c++)
                    y[r * W + c] = (uint8_t)clip_pel(base[r + 8 - f][c + 8 + 2 * f] + (f ? rnd(-6, 6) : 0));
            for (int i = 0; i < W * H / 4; i++) {
                u[i] = (uint8_t)rnd(100, 140);
                v[i] = (uint8_t)rnd(110, 150);
            }
            CHECK_EQ("PCM rule encode", gvm_encode_frame(stream, y, W, u, v, W / 2, GVM_FRAME_AUTO), 0);
            CHECK_EQ("PCM rule frame type", gvm_frame_is_p(stream), f);
            CHECK_EQ("PCM rule bit invariant", gvm_bit_mismatch(stream), 0);
            snprintf(what, sizeof(what), "QP %d%s %s frame", qps[q], exhaustive[q] ? " exhaustive" : "",
                     f ? "P" : "I");
            pcm_count = pcm_frame_check(what, stream, &config);
            printf("info %s: %d of %d MBs I_PCM\n", what, pcm_count, gvm_num_mbs(stream));
            if (qps[q] == 0 && pcm_count == 0) {
                failures++;
                printf("FAIL %s: I_PCM never chosen\n", what);
            }
            if (qps[q] != 0)
                CHECK_EQ("no I_PCM at QP 26", pcm_count, 0);
        }
        gvm_stream_free(stream);
    }
}

/* DPI ENTRY POINTS AGAINST THE C API, AND A DROPPED FRAME */
static void test_dpi(void)
{
    void *handle = gvm_dpi_new();
    gvm_config config;
    gvm_stream *stream = gvm_stream_new();
    static uint8_t y[32 * 32], u[16 * 16], v[16 * 16];
    int first_bytes = 0;

    gvm_config_default(&config);
    config.width = 32;
    config.height = 32;
    config.qp = 30;
    gvm_stream_configure(stream, &config);
    gvm_dpi_set(handle, "width", 32);
    gvm_dpi_set(handle, "height", 32);
    gvm_dpi_set(handle, "qp", 30);

    for (int f = 0; f < 3; f++) {
        int count;
        const uint8_t *bytes;
        for (int i = 0; i < 32 * 32; i++) {
            y[i] = (uint8_t)(((i % 32) + f) * 7 + (i / 32) * 2);
            gvm_dpi_put_sample(handle, 0, i % 32, i / 32, y[i]);
        }
        for (int i = 0; i < 16 * 16; i++) {
            u[i] = (uint8_t)(90 + i % 16);
            v[i] = (uint8_t)(160 - i / 16);
            gvm_dpi_put_sample(handle, 1, i % 16, i / 16, u[i]);
            gvm_dpi_put_sample(handle, 2, i % 16, i / 16, v[i]);
        }
        CHECK_EQ("DPI encode", gvm_dpi_encode(handle, GVM_FRAME_AUTO), 0);
        gvm_encode_frame(stream, y, 32, u, v, 16, GVM_FRAME_AUTO);
        bytes = gvm_bytes(stream, &count);
        CHECK_EQ("DPI byte count", gvm_dpi_num_bytes(handle), count);
        for (int i = 0; i < count; i++)
            if (gvm_dpi_byte(handle, i) != bytes[i]) {
                CHECK_EQ("DPI byte", gvm_dpi_byte(handle, i), bytes[i]);
                break;
            }
        CHECK_EQ("DPI recon", gvm_dpi_recon_sample(handle, 0, 17, 9), gvm_recon(stream, 0, &count)[9 * 32 + 17]);
        CHECK_EQ("DPI MB kind", gvm_dpi_mb_field(handle, 3, "kind", 0), gvm_mb_result(stream, 3)->kind);
        CHECK_EQ("DPI frame_num", gvm_dpi_frame_field(handle, "frame_num"), f);
        if (f == 1)
            first_bytes = count;
    }

    /* A dropped frame is coded again in the same way */
    gvm_dpi_set(handle, "drop_frame", 0);
    CHECK_EQ("re-encode after drop", gvm_dpi_encode(handle, GVM_FRAME_AUTO), 0);
    CHECK_EQ("frame_num after drop", gvm_dpi_frame_field(handle, "frame_num"), 2);
    {
        int count;
        const uint8_t *bytes = gvm_bytes(stream, &count);
        CHECK_EQ("bytes after drop", gvm_dpi_num_bytes(handle), count);
        for (int i = 0; i < count; i++)
            if (gvm_dpi_byte(handle, i) != bytes[i]) {
                CHECK_EQ("byte after drop", gvm_dpi_byte(handle, i), bytes[i]);
                break;
            }
    }
    if (first_bytes <= 0) {
        failures++;
        printf("FAIL no bytes in frame 1\n");
    }

    /* Force IDR and abort both give an IDR with frame_num 0 and the next idr_pic_id */
    gvm_dpi_set(handle, "force_idr", 0);
    gvm_dpi_encode(handle, GVM_FRAME_AUTO);
    CHECK_EQ("forced IDR", gvm_dpi_frame_field(handle, "idr"), 1);
    CHECK_EQ("forced IDR idr_pic_id", gvm_dpi_frame_field(handle, "idr_pic_id"), 1);
    gvm_dpi_encode(handle, GVM_FRAME_AUTO);
    CHECK_EQ("P after forced IDR", gvm_dpi_frame_field(handle, "p"), 1);
    gvm_dpi_set(handle, "abort", 0);
    gvm_dpi_encode(handle, GVM_FRAME_AUTO);
    CHECK_EQ("IDR after abort", gvm_dpi_frame_field(handle, "idr"), 1);
    CHECK_EQ("IDR after abort frame_num", gvm_dpi_frame_field(handle, "frame_num"), 0);

    gvm_dpi_free(handle);
    gvm_stream_free(stream);
}

/* CONFIGURATION CHECKS */
static void test_config_check(void)
{
    gvm_config c;

    gvm_config_default(&c);
    CHECK_EQ("default accepted", gvm_config_check(&c), 0);
    c.width = 1921;
    CHECK_EQ("width above 1920", gvm_config_check(&c), 1);
    c.width = 1920;
    c.height = 1088;
    CHECK_EQ("8160 MBs accepted", gvm_config_check(&c), 0);
    c.height = 1090;
    CHECK_EQ("8280 MBs accepted", gvm_config_check(&c), 0);
    c.width = 1918;
    c.height = 1166;
    CHECK_EQ("8760 MBs refused", gvm_config_check(&c), 1);
    gvm_config_default(&c);
    c.level_idc = 33;
    c.qp = 60;
    CHECK_EQ("level before QP", gvm_config_check(&c), 2);
    c.level_idc = 31;
    CHECK_EQ("QP above 51", gvm_config_check(&c), 3);
    c.qp = 30;
    c.rc_enable = 1;
    c.target_bits = 1000;
    c.bucket_bits = 100;
    c.fullness_bits = 101;
    CHECK_EQ("fullness above bucket", gvm_config_check(&c), 4);
    c.fullness_bits = 100;
    c.dbf_beta = 7;
    CHECK_EQ("beta offset 7", gvm_config_check(&c), 5);
    c.dbf_beta = -6;
    c.chroma_qp_offset = -13;
    CHECK_EQ("chroma offset -13", gvm_config_check(&c), 6);
    c.chroma_qp_offset = 12;
    c.slice_max_bytes = 83;
    c.ep_reserve = 20;
    CHECK_EQ("slice limit below reserve plus 64", gvm_config_check(&c), 7);
    c.slice_max_bytes = 84;
    CHECK_EQ("slice limit at reserve plus 64", gvm_config_check(&c), 0);
}

/* RATE CONTROL */
static void fill_moving(uint8_t *y, uint8_t *u, uint8_t *v, int w, int h, int f)
{
    for (int i = 0; i < w * h; i++) {
        int x = i % w, r = i / w;
        y[i] = (uint8_t)(((x + 3 * f) * 5 + r * 3 + ((x * r + f) % 7) * 9) & 255);
    }
    for (int i = 0; i < w * h / 4; i++) {
        u[i] = (uint8_t)(100 + (i + f) % 23);
        v[i] = (uint8_t)(150 - (i / 7 + f) % 19);
    }
}

/* Every MB against a second run of the law on the reported bits and QPs, and the DQP_MAX bound */
static int check_mb_law(const char *what, gvm_stream *s, const gvm_config *c, gvm_rc_state *before)
{
    gvm_rc_frame frame;
    gvm_rc_state state = *before;
    int qp_pred = gvm_frame_qp(s), bad = 0, moved = 0;
    int law = c->mb_rc && c->rc_enable;

    gvm_rc_frame_start(&frame, &state, gvm_frame_qp(s), s->rc_plan, s->wmb, s->hmb, law, c->qp_min, c->qp_max);
    for (int n = 0; n < gvm_num_mbs(s); n++) {
        const gvm_mb *m = gvm_mb_result(s, n);
        int request = gvm_rc_mb_request(&frame);
        int want;
        if (m->slice_start)
            qp_pred = gvm_frame_qp(s);
        want = gvm_clip(request, gvm_clip(qp_pred - c->dqp_max, 0, 51), gvm_clip(qp_pred + c->dqp_max, 0, 51));
        if (!law)
            request = want = gvm_frame_qp(s);
        if (m->rc_request != request || (m->has_qp_delta ? m->qp != want : m->qp != qp_pred) ||
            m->qp - m->qp_delta != qp_pred) {
            if (!bad)
                printf("FAIL %s: MB %d request %d (law %d) QP %d delta %d QP_pred %d\n", what, n, m->rc_request,
                       request, m->qp, m->qp_delta, qp_pred);
            bad++;
        }
        moved += m->qp != gvm_frame_qp(s);
        qp_pred = m->qp;
        gvm_rc_mb_report(&frame, &state, m->rc_bits, m->qp);
    }
    CHECK_EQ(what, bad, 0);
    return moved;
}

/* one frame of a slot driven by hand; returns the request before each report */
static void drive_frame(gvm_rc_frame *f, gvm_rc_state *rc, const int *bits, int qp, int count, int *requests)
{
    for (int n = 0; n < count; n++) {
        requests[n] = gvm_rc_mb_request(f);
        gvm_rc_mb_report(f, rc, bits[n], qp < 0 ? requests[n] : qp);
    }
}

static void test_rate_control(void)
{
    enum { W = 96, H = 64 };
    static uint8_t y[W * H], u[W * H / 4], v[W * H / 4];
    gvm_config c;
    gvm_stream *s, *t;
    gvm_rc_state before, rc;
    gvm_rc_frame f;
    uint32_t plan;
    int moved = 0, bytes_a, requests[16], bits[16];

    /* PRIMITIVES */
    CHECK_EQ("L(0)", gvm_rc_log2(0), 0);
    CHECK_EQ("L(1)", gvm_rc_log2(1), 1);
    CHECK_EQ("L(3)", gvm_rc_log2(3), 26);
    CHECK_EQ("L(16)", gvm_rc_log2(16), 65);
    CHECK_EQ("L(31)", gvm_rc_log2(31), 80);
    CHECK_EQ("L(6000)", gvm_rc_log2(6000), 201);
    CHECK_EQ("L(2^45)", gvm_rc_log2((uint64_t)1 << 45), 721);
    CHECK_EQ("scale at the frame QP", gvm_rc_scale(1000, 30, 30), 1000);
    CHECK_EQ("scale six steps up", gvm_rc_scale(1000, 36, 30), 2000);
    CHECK_EQ("scale one step up", gvm_rc_scale(1000, 31, 30), 1121);
    CHECK_EQ("scale one step down", gvm_rc_scale(1000, 29, 30), 890);
    CHECK_EQ("scale seven steps down", gvm_rc_scale(1000, 23, 30), 445);
    CHECK_EQ("scale of the largest step", gvm_rc_scale(8191, 51, 0), 2965142);
    CHECK_EQ("scale of the smallest step", gvm_rc_scale(8191, 0, 51), 22);

    /* FRAME QP BY HAND: T 6000, B 60000, F 45000, N 99, C_P 1000 */
    memset(&rc, 0, sizeof(rc));
    gvm_config_default(&c);
    c.qp = 30;
    c.qp_min = 10;
    c.qp_max = 45;
    c.i_qp_offset = -3;
    c.rc_enable = 1;
    c.target_bits = 6000;
    c.bucket_bits = 60000;
    c.fullness_bits = 45000;
    CHECK_EQ("first I frame takes QP plus offset", gvm_rc_request(&rc, &c, 1, 99, &plan), 27);
    CHECK_EQ("share bounded at T >> 5", plan, 6000 - 187);
    CHECK_EQ("first P frame takes QP", gvm_rc_request(&rc, &c, 0, 99, &plan), 30);
    rc.complexity[0] = 1000;
    rc.complexity_valid[0] = 1;
    /* (1000 - 6 * (L(5813) - L(99)) + 8) >> 4 = (1000 - 6 * (200 - 106) + 8) >> 4 */
    CHECK_EQ("L(5813)", gvm_rc_log2(5813), 200);
    CHECK_EQ("L(99)", gvm_rc_log2(99), 106);
    CHECK_EQ("P frame from its complexity", gvm_rc_request(&rc, &c, 0, 99, &plan), 27);
    rc.fullness = 30000 + 800;
    CHECK_EQ("share of 800 bits over the mid level", (gvm_rc_request(&rc, &c, 0, 99, &plan), plan), 6000 - 100);
    rc.fullness = 30000 - 801;
    CHECK_EQ("share rounds toward minus infinity", (gvm_rc_request(&rc, &c, 0, 99, &plan), plan), 6000 + 101);
    rc.complexity[0] = 2400;
    CHECK_EQ("frame QP clipped at QP_MAX", gvm_rc_request(&rc, &c, 0, 99, &plan), 45);
    c.rc_enable = 0;
    CHECK_EQ("constant QP ignores the complexity", gvm_rc_request(&rc, &c, 1, 99, &plan), 27);
    CHECK_EQ("constant QP plans T", plan, 6000);

    /* MACROBLOCK LAW BY HAND: 4 MBs in one row, uniform plan, T' 4000, QPF 30 */
    memset(&rc, 0, sizeof(rc));
    gvm_rc_frame_start(&f, &rc, 30, 4000, 4, 1, 1, 0, 51);
    bits[0] = 1000;
    bits[1] = 1000;
    bits[2] = 1000;
    bits[3] = 1000;
    drive_frame(&f, &rc, bits, 30, 4, requests);
    CHECK_EQ("MB 0 takes QPF", requests[0], 30);
    CHECK_EQ("MB 1 takes QPF", requests[1], 30);
    /* k 1: w 16, g = L(1000) + L(4) - L(1) - L(4000) = 160 + 33 - 1 - 192 = 0, lm 0,
       lr = L(3) + L(4000) - L(4) - L(3000) = 26 + 192 - 33 - 185 = 0, q = 30 */
    CHECK_EQ("MB 2 on plan", requests[2], 30);
    CHECK_EQ("MB 3 on plan", requests[3], 30);
    CHECK_EQ("row written at the end of the row", rc.profile[0], 4000);
    gvm_rc_frame_start(&f, &rc, 30, 4000, 4, 1, 1, 0, 51);
    bits[0] = 4000;
    drive_frame(&f, &rc, bits, 30, 3, requests);
    CHECK_EQ("budget spent asks for QP_MAX", requests[2], 51);
    gvm_rc_frame_start(&f, &rc, 30, 4000, 4, 1, 0, 0, 51);
    drive_frame(&f, &rc, bits, 30, 3, requests);
    CHECK_EQ("law off keeps QPF", requests[2], 30);

    /* PROFILE: used at the same size only, invalid after a frame start */
    memset(&rc, 0, sizeof(rc));
    rc.profile_valid = 1;
    rc.profile_width = 2;
    rc.profile_height = 2;
    rc.profile[0] = 0;
    rc.profile[1] = 300;
    rc.profile_total = 300;
    gvm_rc_frame_start(&f, &rc, 30, 600, 2, 2, 1, 0, 51);
    CHECK_EQ("profile taken at its size", f.use_profile, 1);
    CHECK_EQ("whole plan is 2 N RT", f.plan_total, 2400);
    CHECK_EQ("profile invalid once the frame starts", rc.profile_valid, 0);
    bits[0] = 10;
    bits[1] = 10;
    bits[2] = 10;
    drive_frame(&f, &rc, bits, 30, 3, requests);
    CHECK_EQ("free row still planned at RT per MB", f.current.planned, 300 + 300 + 300 * 2 + 300);
    CHECK_EQ("profile's share of the whole frame is N RT", f.profile_plan, 1200);
    CHECK_EQ("free row adds nothing to the profile's share", f.current.profiled, 300 * 2);

    /* A free row spent nothing again: w = 0 on U_1 = 0, and lr = L(2100) + L(600) - L(2400) - L(600) = -2,
       so q = 30 + ((6 * -2 + 8) >> 4) = 29. Weighed on the whole plan, g would be -48 and q 15. */
    rc.profile_valid = 1;
    rc.profile[0] = 0;
    rc.profile[1] = 300;
    gvm_rc_frame_start(&f, &rc, 30, 600, 2, 2, 1, 0, 51);
    bits[0] = 0;
    bits[1] = 0;
    bits[2] = 0;
    drive_frame(&f, &rc, bits, 30, 3, requests);
    CHECK_EQ("L(2100)", gvm_rc_log2(2100), 177);
    CHECK_EQ("L(2400)", gvm_rc_log2(2400), 179);
    CHECK_EQ("free rows do not read as cheap content", requests[2], 29);
    rc.profile_valid = 1;
    gvm_rc_frame_start(&f, &rc, 30, 600, 4, 1, 1, 0, 51);
    CHECK_EQ("profile of another size unused", f.use_profile, 0);
    CHECK_EQ("uniform plan is N", f.plan_total, 4);

    /* ENCODES UNDER THE LAW, DQP_MAX 1, 2 AND 4, I AND P FRAMES */
    gvm_config_default(&c);
    c.width = W;
    c.height = H;
    c.qp = 30;
    c.rc_enable = 1;
    c.mb_rc = 1;
    c.target_bits = 3000;
    c.bucket_bits = 30000;
    c.fullness_bits = 15000;
    c.i_qp_offset = -3;
    c.qp_min = 14;
    c.qp_max = 44;
    for (int dqp = 1; dqp <= 4; dqp *= 2) {
        c.dqp_max = dqp;
        s = gvm_stream_new();
        gvm_stream_configure(s, &c);
        for (int frame = 0; frame < 4; frame++) {
            fill_moving(y, u, v, W, H, frame);
            before = s->rc;
            gvm_encode_frame(s, y, W, u, v, W / 2, GVM_FRAME_AUTO);
            if (frame == 0)
                CHECK_EQ("I frame QP with offset", gvm_frame_qp(s), 27);
            moved += check_mb_law(frame == 0 ? "MB law on an I frame" : "MB law on a P frame", s, &c, &before);
            CHECK_EQ("writer bits equal estimate under MB_RC", gvm_bit_mismatch(s), 0);
        }
        CHECK_EQ("complexities learnt", s->rc.complexity_valid[0] && s->rc.complexity_valid[1], 1);
        CHECK_EQ("profile valid after DONE", s->rc.profile_valid, 1);
        gvm_stream_free(s);
    }
    if (moved == 0) {
        failures++;
        printf("FAIL no macroblock QP moved away from the frame QP\n");
    }

    /* MB_RC without CBR and CBR without MB_RC keep the frame QP */
    c.dqp_max = 4;
    c.rc_enable = 0;
    s = gvm_stream_new();
    gvm_stream_configure(s, &c);
    fill_moving(y, u, v, W, H, 0);
    before = s->rc;
    gvm_encode_frame(s, y, W, u, v, W / 2, GVM_FRAME_AUTO);
    CHECK_EQ("MB_RC ignored in constant QP", check_mb_law("constant QP", s, &c, &before), 0);
    gvm_stream_free(s);
    c.rc_enable = 1;
    c.mb_rc = 0;
    s = gvm_stream_new();
    gvm_stream_configure(s, &c);
    before = s->rc;
    gvm_encode_frame(s, y, W, u, v, W / 2, GVM_FRAME_AUTO);
    CHECK_EQ("CBR without MB_RC", check_mb_law("CBR frame level", s, &c, &before), 0);
    gvm_stream_free(s);

    /* DROPPED FRAME: the state is as before it but for the profile, and the frame codes again the same */
    c.mb_rc = 1;
    s = gvm_stream_new();
    gvm_stream_configure(s, &c);
    for (int frame = 0; frame < 2; frame++) {
        fill_moving(y, u, v, W, H, frame);
        gvm_encode_frame(s, y, W, u, v, W / 2, GVM_FRAME_AUTO);
    }
    before = s->rc;
    fill_moving(y, u, v, W, H, 2);
    gvm_encode_frame(s, y, W, u, v, W / 2, GVM_FRAME_AUTO);
    bytes_a = gvm_frame_bits(s);
    gvm_stream_drop_frame(s);
    CHECK_EQ("fullness after drop", s->rc.fullness, before.fullness);
    CHECK_EQ("complexity after drop", s->rc.complexity[0], before.complexity[0]);
    CHECK_EQ("profile invalid after drop", s->rc.profile_valid, 0);
    gvm_encode_frame(s, y, W, u, v, W / 2, GVM_FRAME_AUTO);
    CHECK_EQ("frame QP again after drop", gvm_frame_qp(s) >= 0, 1);
    if (gvm_frame_bits(s) == bytes_a && s->rc_frame.use_profile) {
        failures++;
        printf("FAIL the frame after a drop used an invalid profile\n");
    }

    /* RETARGET: state carries over, the new target applies from the next frame */
    t = gvm_stream_new();
    gvm_stream_configure(t, &c);
    for (int frame = 0; frame < 3; frame++) {
        fill_moving(y, u, v, W, H, frame);
        gvm_encode_frame(t, y, W, u, v, W / 2, GVM_FRAME_AUTO);
    }
    before = t->rc;
    c.target_bits = 6000;
    c.bucket_bits = 20000;
    gvm_stream_configure(t, &c);
    CHECK_EQ("retarget keeps fullness", t->rc.fullness, before.fullness);
    CHECK_EQ("retarget keeps the complexity", t->rc.complexity[0], before.complexity[0]);
    fill_moving(y, u, v, W, H, 3);
    gvm_encode_frame(t, y, W, u, v, W / 2, GVM_FRAME_AUTO);
    {
        int64_t share = (before.fullness - 10000) >> 3;
        share = share < -187 ? -187 : (share > 187 ? 187 : share);
        CHECK_EQ("plan at the retarget", t->rc_plan, 6000 - share);
        CHECK_EQ("frame QP at the retarget", gvm_frame_qp(t),
                 gvm_clip((before.complexity[0] - 6 * (gvm_rc_log2(t->rc_plan) - gvm_rc_log2(24)) + 8) >> 4, 14,
                          44));
    }
    check_mb_law("MB law after a retarget", t, &c, &before);
    gvm_stream_free(s);
    gvm_stream_free(t);

    /* ONE AND TWO MACROBLOCK FRAMES: nothing to lag on */
    for (int w = 16; w <= 32; w += 16) {
        c.width = w;
        c.height = 16;
        c.target_bits = 50;
        s = gvm_stream_new();
        gvm_stream_configure(s, &c);
        for (int frame = 0; frame < 3; frame++) {
            fill_moving(y, u, v, w, 16, frame);
            before = s->rc;
            gvm_encode_frame(s, y, w, u, v, w / 2, GVM_FRAME_AUTO);
            CHECK_EQ("tiny frame keeps the frame QP", check_mb_law("tiny frame", s, &c, &before), 0);
        }
        gvm_stream_free(s);
    }
}

int main(void)
{
    test_worked_examples();
    test_cavlc_corners();
    test_tables();
    test_transforms();
    test_interpolation();
    test_intra();
    test_mvpred();
    test_deblocking();
    test_nal();
    test_encoder();
    test_known_shift();
    test_pcm_rule();
    test_config_check();
    test_dpi();
    test_rate_control();
    printf("%s gvm_selftest: %d checks, %d failures\n", failures ? "FAIL" : "PASS", checks, failures);
    return failures ? 1 : 0;
}
