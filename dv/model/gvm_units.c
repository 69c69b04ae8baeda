#include <stdlib.h>
#include <string.h>

#include "gvm_internal.h"

/* TRANSFORMS */
void gvm_fwd4x4(const int in[16], int out[16])
{
    int temp[16];

    for (int row = 0; row < 4; row++) {
        const int *x = in + 4 * row;
        int s03 = x[0] + x[3], d03 = x[0] - x[3];
        int s12 = x[1] + x[2], d12 = x[1] - x[2];
        temp[4 * row + 0] = s03 + s12;
        temp[4 * row + 1] = 2 * d03 + d12;
        temp[4 * row + 2] = s03 - s12;
        temp[4 * row + 3] = d03 - 2 * d12;
    }

    for (int col = 0; col < 4; col++) {
        int s03 = temp[col] + temp[12 + col], d03 = temp[col] - temp[12 + col];
        int s12 = temp[4 + col] + temp[8 + col], d12 = temp[4 + col] - temp[8 + col];
        out[col] = s03 + s12;
        out[4 + col] = 2 * d03 + d12;
        out[8 + col] = s03 - s12;
        out[12 + col] = d03 - 2 * d12;
    }
}

static int out_of_range(int value)
{
    return value < -32768 || value > 32767;
}

int gvm_inv4x4(const int in[16], int out[16])
{
    int temp[16], bad = 0;

    for (int i = 0; i < 16; i++)
        bad |= out_of_range(in[i]);
    for (int row = 0; row < 4; row++) {
        const int *d = in + 4 * row;
        int e = d[0] + d[2], f = d[0] - d[2];
        int g = (d[1] >> 1) - d[3], h = d[1] + (d[3] >> 1);
        bad |= out_of_range(e) | out_of_range(f) | out_of_range(g) | out_of_range(h);
        temp[4 * row + 0] = e + h;
        temp[4 * row + 1] = f + g;
        temp[4 * row + 2] = f - g;
        temp[4 * row + 3] = e - h;
    }
    for (int i = 0; i < 16; i++)
        bad |= out_of_range(temp[i]);

    for (int col = 0; col < 4; col++) {
        int f0 = temp[col], f1 = temp[4 + col], f2 = temp[8 + col], f3 = temp[12 + col];
        int e = f0 + f2, f = f0 - f2;
        int g = (f1 >> 1) - f3, h = f1 + (f3 >> 1);
        bad |= out_of_range(e) | out_of_range(f) | out_of_range(g) | out_of_range(h);
        bad |= out_of_range(e + h) | out_of_range(f + g) | out_of_range(f - g) | out_of_range(e - h);
        out[col] = (e + h + 32) >> 6;
        out[4 + col] = (f + g + 32) >> 6;
        out[8 + col] = (f - g + 32) >> 6;
        out[12 + col] = (e - h + 32) >> 6;
    }
    return bad;
}

void gvm_hadamard4x4(const int in[16], int out[16])
{
    int temp[16];

    for (int row = 0; row < 4; row++) {
        const int *x = in + 4 * row;
        int s01 = x[0] + x[1], d01 = x[0] - x[1];
        int s23 = x[2] + x[3], d23 = x[2] - x[3];
        temp[4 * row + 0] = s01 + s23;
        temp[4 * row + 1] = s01 - s23;
        temp[4 * row + 2] = d01 - d23;
        temp[4 * row + 3] = d01 + d23;
    }

    for (int col = 0; col < 4; col++) {
        int s01 = temp[col] + temp[4 + col], d01 = temp[col] - temp[4 + col];
        int s23 = temp[8 + col] + temp[12 + col], d23 = temp[8 + col] - temp[12 + col];
        out[col] = s01 + s23;
        out[4 + col] = s01 - s23;
        out[8 + col] = d01 - d23;
        out[12 + col] = d01 + d23;
    }
}

void gvm_hadamard2x2(const int in[4], int out[4])
{
    out[0] = in[0] + in[1] + in[2] + in[3];
    out[1] = in[0] - in[1] + in[2] - in[3];
    out[2] = in[0] + in[1] - in[2] - in[3];
    out[3] = in[0] - in[1] - in[2] + in[3];
}

/* QUANTIZATION */
int gvm_pos_class(int raster)
{
    int row = raster >> 2, col = raster & 3;
    if ((row & 1) == 0 && (col & 1) == 0)
        return 0;
    if ((row & 1) == 1 && (col & 1) == 1)
        return 1;
    return 2;
}

static int quant_core(int coef, int mf, int offset, int qbits)
{
    int64_t magnitude = ((int64_t)gvm_abs(coef) * mf + offset) >> qbits;
    return coef < 0 ? -(int)magnitude : (int)magnitude;
}

int gvm_quant(int coef, int qp, int pos, int intra)
{
    int qbits = 15 + qp / 6;
    int offset = intra ? (1 << qbits) / 3 : (1 << qbits) / 6;
    return quant_core(coef, gvm_quant_mf[qp % 6][gvm_pos_class(pos)], offset, qbits);
}

int gvm_quant_dc_luma(int coef, int qp, int intra)
{
    int qbits = 15 + qp / 6;
    int offset = intra ? (1 << qbits) / 3 : (1 << qbits) / 6;
    return quant_core(coef, gvm_quant_mf[qp % 6][0], 2 * offset, qbits + 1);
}

int gvm_quant_dc_chroma(int coef, int qpc, int intra)
{
    return gvm_quant_dc_luma(coef, qpc, intra);
}

int gvm_dequant(int level, int qp, int pos)
{
    int scale = 16 * gvm_dequant_v[qp % 6][gvm_pos_class(pos)];
    if (qp >= 24)
        return (level * scale) << (qp / 6 - 4);
    return (level * scale + (1 << (3 - qp / 6))) >> (4 - qp / 6);
}

int gvm_dequant_dc_luma(const int levels[16], int qp, int out[16])
{
    int f[16], bad = 0;
    int scale = 16 * gvm_dequant_v[qp % 6][0];

    gvm_hadamard4x4(levels, f);
    for (int i = 0; i < 16; i++) {
        if (qp >= 36)
            out[i] = (f[i] * scale) << (qp / 6 - 6);
        else
            out[i] = (f[i] * scale + (1 << (5 - qp / 6))) >> (6 - qp / 6);
        bad |= out_of_range(out[i]);
    }
    return bad;
}

int gvm_dequant_dc_chroma(const int levels[4], int qpc, int out[4])
{
    int f[4], bad = 0;
    int scale = 16 * gvm_dequant_v[qpc % 6][0];

    gvm_hadamard2x2(levels, f);
    for (int i = 0; i < 4; i++) {
        out[i] = ((f[i] * scale) << (qpc / 6)) >> 5;
        bad |= out_of_range(out[i]);
    }
    return bad;
}

int gvm_chroma_qp(int qp, int offset)
{
    return gvm_chroma_qp_table[gvm_clip(qp + offset, 0, 51)];
}

int gvm_tq_block(const int src[16], const int pred[16], int qp, int intra, int dc,
                 int levels[16], int recon[16])
{
    int diff[16], coef[16], deq[16], res[16], total = 0, first = dc >= 0 ? 1 : 0;

    for (int i = 0; i < 16; i++)
        diff[i] = src[i] - pred[i];
    gvm_fwd4x4(diff, coef);
    for (int k = 0; k < 16; k++)
        levels[k] = 0;
    deq[0] = dc >= 0 ? dc : 0;
    for (int k = first; k < 16; k++) {
        int pos = gvm_zigzag[k];
        int level = gvm_quant(coef[pos], qp, pos, intra);
        levels[k - first] = level;
        deq[pos] = gvm_dequant(level, qp, pos);
        total += level != 0;
    }
    if (gvm_inv4x4(deq, res))
        return -1;
    for (int i = 0; i < 16; i++)
        recon[i] = gvm_clip(pred[i] + res[i], 0, 255);
    return total;
}

/* EXP-GOLOMB AND CAVLC */
int gvm_ue_len(unsigned value)
{
    int length = 1;
    unsigned v = value + 1;
    while (v > 1) {
        v >>= 1;
        length += 2;
    }
    return length;
}

int gvm_se_len(int value)
{
    return gvm_ue_len(value > 0 ? 2u * (unsigned)value - 1u : 2u * (unsigned)(-value));
}

int gvm_nc(int avail_left, int n_left, int avail_top, int n_top)
{
    if (avail_left && avail_top)
        return (n_left + n_top + 1) >> 1;
    if (avail_left)
        return n_left;
    if (avail_top)
        return n_top;
    return 0;
}

int gvm_coeff_token_len(int total_coeff, int trailing_ones, int nc)
{
    int index = total_coeff * 4 + trailing_ones;
    if (nc < 0)
        return gvm_cdc_token_len[index];
    if (nc < 2)
        return gvm_token_len_table[0][index];
    if (nc < 4)
        return gvm_token_len_table[1][index];
    if (nc < 8)
        return gvm_token_len_table[2][index];
    return gvm_token_len_table[3][index];
}

static void put(gvm_bitwriter *bw, uint32_t value, int length, int *bits)
{
    *bits += length;
    if (bw)
        gvm_bw_put(bw, value, length);
}

/* Counts, and writes when bw is set, one residual block */
static int cavlc_block(gvm_bitwriter *bw, const int *coef, int max_coeff, int nc,
                       int *total_coeff_out, int *trailing_ones_out)
{
    int levels[16], runs[16];
    int total_coeff = 0, trailing_ones = 0, total_zeros = 0;
    int bits = 0;
    int last = -1;

    /* LEVELS AND RUNS FROM THE HIGHEST FREQUENCY */
    for (int i = max_coeff - 1; i >= 0; i--) {
        if (coef[i] != 0) {
            if (last < 0)
                last = i;
            levels[total_coeff] = coef[i];
            runs[total_coeff] = 0;
            total_coeff++;
        } else if (total_coeff > 0) {
            runs[total_coeff - 1]++;
        }
    }
    if (total_coeff > 0)
        total_zeros = last + 1 - total_coeff;
    for (int i = 0; i < total_coeff && i < 3 && gvm_abs(levels[i]) == 1; i++)
        trailing_ones++;
    if (total_coeff_out)
        *total_coeff_out = total_coeff;
    if (trailing_ones_out)
        *trailing_ones_out = trailing_ones;

    /* COEFF_TOKEN */
    {
        int index = total_coeff * 4 + trailing_ones;
        if (nc < 0)
            put(bw, gvm_cdc_token_code[index], gvm_cdc_token_len[index], &bits);
        else {
            int table = nc < 2 ? 0 : (nc < 4 ? 1 : (nc < 8 ? 2 : 3));
            put(bw, gvm_token_code_table[table][index], gvm_token_len_table[table][index], &bits);
        }
    }
    if (total_coeff == 0)
        return bits;

    /* TRAILING ONES */
    for (int i = 0; i < trailing_ones; i++)
        put(bw, levels[i] < 0 ? 1 : 0, 1, &bits);

    /* LEVELS */
    {
        int suffix_length = (total_coeff > 10 && trailing_ones < 3) ? 1 : 0;
        for (int i = trailing_ones; i < total_coeff; i++) {
            int level = levels[i];
            int code = level > 0 ? 2 * level - 2 : -2 * level - 1;
            if (i == trailing_ones && trailing_ones < 3)
                code -= 2;

            if (suffix_length == 0) {
                if (code < 14) {
                    put(bw, 1, code + 1, &bits);
                } else if (code < 30) {
                    put(bw, 1, 15, &bits);
                    put(bw, (uint32_t)(code - 14), 4, &bits);
                } else {
                    if (code - 30 >= 4096)
                        return GVM_CAVLC_INVALID;
                    put(bw, 1, 16, &bits);
                    put(bw, (uint32_t)(code - 30), 12, &bits);
                }
            } else {
                if (code < (15 << suffix_length)) {
                    put(bw, 1, (code >> suffix_length) + 1, &bits);
                    put(bw, (uint32_t)(code & ((1 << suffix_length) - 1)), suffix_length, &bits);
                } else {
                    int escape = code - (15 << suffix_length);
                    if (escape >= 4096)
                        return GVM_CAVLC_INVALID;
                    put(bw, 1, 16, &bits);
                    put(bw, (uint32_t)escape, 12, &bits);
                }
            }

            if (suffix_length == 0)
                suffix_length = 1;
            if (gvm_abs(level) > (3 << (suffix_length - 1)) && suffix_length < 6)
                suffix_length++;
        }
    }

    /* TOTAL_ZEROS */
    if (total_coeff < max_coeff) {
        if (max_coeff == 4)
            put(bw, gvm_cdc_total_zeros_code[total_coeff - 1][total_zeros],
                gvm_cdc_total_zeros_len[total_coeff - 1][total_zeros], &bits);
        else
            put(bw, gvm_total_zeros_code[total_coeff - 1][total_zeros],
                gvm_total_zeros_len[total_coeff - 1][total_zeros], &bits);
    }

    /* RUN_BEFORE */
    {
        int zeros_left = total_zeros;
        for (int i = 0; i < total_coeff - 1 && zeros_left > 0; i++) {
            int table = (zeros_left > 7 ? 7 : zeros_left) - 1;
            put(bw, gvm_run_code[table][runs[i]], gvm_run_len[table][runs[i]], &bits);
            zeros_left -= runs[i];
        }
    }
    return bits;
}

int gvm_cavlc_bits(const int *coef, int max_coeff, int nc, int *total_coeff, int *trailing_ones)
{
    return cavlc_block(NULL, coef, max_coeff, nc, total_coeff, trailing_ones);
}

int gvm_bw_residual(gvm_bitwriter *bw, const int *coef, int max_coeff, int nc)
{
    return cavlc_block(bw, coef, max_coeff, nc, NULL, NULL);
}

/* DISTORTION */
int gvm_sad(const uint8_t *a, int a_stride, const uint8_t *b, int b_stride, int width, int height)
{
    int sum = 0;
    for (int y = 0; y < height; y++)
        for (int x = 0; x < width; x++)
            sum += gvm_abs(a[y * a_stride + x] - b[y * b_stride + x]);
    return sum;
}

int gvm_satd4x4(const int diff[16])
{
    int t[16], sum = 0;
    gvm_hadamard4x4(diff, t);
    for (int i = 0; i < 16; i++)
        sum += gvm_abs(t[i]);
    return sum >> 1;
}

int gvm_satd(const uint8_t *a, int a_stride, const uint8_t *b, int b_stride, int width, int height)
{
    int sum = 0;
    for (int by = 0; by < height; by += 4)
        for (int bx = 0; bx < width; bx += 4) {
            int diff[16];
            for (int i = 0; i < 16; i++)
                diff[i] = a[(by + i / 4) * a_stride + bx + i % 4] - b[(by + i / 4) * b_stride + bx + i % 4];
            sum += gvm_satd4x4(diff);
        }
    return sum;
}

int gvm_ssd(const uint8_t *a, int a_stride, const uint8_t *b, int b_stride, int width, int height)
{
    int sum = 0;
    for (int y = 0; y < height; y++)
        for (int x = 0; x < width; x++) {
            int d = a[y * a_stride + x] - b[y * b_stride + x];
            sum += d * d;
        }
    return sum;
}

/* INTER PREDICTION */
static inline int ref_at(const uint8_t *ref, int stride, int plane_w, int plane_h, int x, int y)
{
    return ref[gvm_clip(y, 0, plane_h - 1) * stride + gvm_clip(x, 0, plane_w - 1)];
}

static inline int tap6(int e, int f, int g, int h, int i, int j)
{
    return e - 5 * f + 20 * g + 20 * h - 5 * i + j;
}

static int half_h1(const uint8_t *ref, int stride, int w, int h, int x, int y)
{
    return tap6(ref_at(ref, stride, w, h, x - 2, y), ref_at(ref, stride, w, h, x - 1, y),
                ref_at(ref, stride, w, h, x, y), ref_at(ref, stride, w, h, x + 1, y),
                ref_at(ref, stride, w, h, x + 2, y), ref_at(ref, stride, w, h, x + 3, y));
}

static int half_v1(const uint8_t *ref, int stride, int w, int h, int x, int y)
{
    return tap6(ref_at(ref, stride, w, h, x, y - 2), ref_at(ref, stride, w, h, x, y - 1),
                ref_at(ref, stride, w, h, x, y), ref_at(ref, stride, w, h, x, y + 1),
                ref_at(ref, stride, w, h, x, y + 2), ref_at(ref, stride, w, h, x, y + 3));
}

static int clip_pel(int value)
{
    return gvm_clip(value, 0, 255);
}

/* One luma sample at integer position (x, y) plus a quarter-pel fraction */
int gvm_luma_sample(const uint8_t *ref, int stride, int w, int h, int x, int y, int xf, int yf)
{
    int G = ref_at(ref, stride, w, h, x, y);
    int b, hh, j, m, s;

    if (xf == 0 && yf == 0)
        return G;

    b = clip_pel((half_h1(ref, stride, w, h, x, y) + 16) >> 5);
    hh = clip_pel((half_v1(ref, stride, w, h, x, y) + 16) >> 5);
    m = clip_pel((half_v1(ref, stride, w, h, x + 1, y) + 16) >> 5);
    s = clip_pel((half_h1(ref, stride, w, h, x, y + 1) + 16) >> 5);
    {
        int j1 = tap6(half_h1(ref, stride, w, h, x, y - 2), half_h1(ref, stride, w, h, x, y - 1),
                      half_h1(ref, stride, w, h, x, y), half_h1(ref, stride, w, h, x, y + 1),
                      half_h1(ref, stride, w, h, x, y + 2), half_h1(ref, stride, w, h, x, y + 3));
        j = clip_pel((j1 + 512) >> 10);
    }

    switch (yf * 4 + xf) {
    case 1: return (G + b + 1) >> 1;
    case 2: return b;
    case 3: return (ref_at(ref, stride, w, h, x + 1, y) + b + 1) >> 1;
    case 4: return (G + hh + 1) >> 1;
    case 5: return (b + hh + 1) >> 1;
    case 6: return (b + j + 1) >> 1;
    case 7: return (b + m + 1) >> 1;
    case 8: return hh;
    case 9: return (hh + j + 1) >> 1;
    case 10: return j;
    case 11: return (j + m + 1) >> 1;
    case 12: return (ref_at(ref, stride, w, h, x, y + 1) + hh + 1) >> 1;
    case 13: return (hh + s + 1) >> 1;
    case 14: return (j + s + 1) >> 1;
    default: return (m + s + 1) >> 1;
    }
}

void gvm_luma_mc(const uint8_t *ref, int stride, int plane_w, int plane_h,
                 int x, int y, int mvx, int mvy, int width, int height, uint8_t *out, int out_stride)
{
    for (int row = 0; row < height; row++)
        for (int col = 0; col < width; col++)
            out[row * out_stride + col] = (uint8_t)gvm_luma_sample(ref, stride, plane_w, plane_h,
                                                                  x + col + (mvx >> 2), y + row + (mvy >> 2),
                                                                  mvx & 3, mvy & 3);
}

void gvm_chroma_mc(const uint8_t *ref, int stride, int plane_w, int plane_h,
                   int x, int y, int mvx, int mvy, int width, int height, uint8_t *out, int out_stride)
{
    int xf = mvx & 7, yf = mvy & 7;
    for (int row = 0; row < height; row++)
        for (int col = 0; col < width; col++) {
            int xi = x + col + (mvx >> 3), yi = y + row + (mvy >> 3);
            int A = ref_at(ref, stride, plane_w, plane_h, xi, yi);
            int B = ref_at(ref, stride, plane_w, plane_h, xi + 1, yi);
            int C = ref_at(ref, stride, plane_w, plane_h, xi, yi + 1);
            int D = ref_at(ref, stride, plane_w, plane_h, xi + 1, yi + 1);
            out[row * out_stride + col] = (uint8_t)(((8 - xf) * (8 - yf) * A + xf * (8 - yf) * B +
                                                     (8 - xf) * yf * C + xf * yf * D + 32) >> 6);
        }
}

/* INTRA PREDICTION */
int gvm_intra4x4_mode_ok(int mode, int have_top, int have_left, int have_corner)
{
    switch (mode) {
    case 0: case 3: case 7: return have_top;
    case 1: case 8: return have_left;
    case 2: return 1;
    default: return have_top && have_left && have_corner;
    }
}

int gvm_intra16x16_mode_ok(int mode, int have_top, int have_left, int have_corner)
{
    switch (mode) {
    case 0: return have_top;
    case 1: return have_left;
    case 2: return 1;
    default: return have_top && have_left && have_corner;
    }
}

int gvm_chroma_mode_ok(int mode, int have_top, int have_left, int have_corner)
{
    switch (mode) {
    case 0: return 1;
    case 1: return have_left;
    case 2: return have_top;
    default: return have_top && have_left && have_corner;
    }
}

void gvm_pred_intra4x4(int mode, const int top_in[8], const int left[4], int corner,
                       int have_top, int have_top_right, int have_left, int have_corner, int out[16])
{
    int top[8];
    (void)have_corner;

    for (int i = 0; i < 8; i++)
        top[i] = top_in[i];
    if (have_top && !have_top_right)
        for (int i = 4; i < 8; i++)
            top[i] = top[3];

#define P(px, py) ((py) < 0 ? ((px) < 0 ? corner : top[(px)]) : left[(py)])
    for (int y = 0; y < 4; y++)
        for (int x = 0; x < 4; x++) {
            int v;
            switch (mode) {
            case 0:
                v = top[x];
                break;
            case 1:
                v = left[y];
                break;
            case 2:
                if (have_top && have_left)
                    v = (top[0] + top[1] + top[2] + top[3] + left[0] + left[1] + left[2] + left[3] + 4) >> 3;
                else if (have_left)
                    v = (left[0] + left[1] + left[2] + left[3] + 2) >> 2;
                else if (have_top)
                    v = (top[0] + top[1] + top[2] + top[3] + 2) >> 2;
                else
                    v = 128;
                break;
            case 3:
                if (x == 3 && y == 3)
                    v = (top[6] + 3 * top[7] + 2) >> 2;
                else
                    v = (top[x + y] + 2 * top[x + y + 1] + top[x + y + 2] + 2) >> 2;
                break;
            case 4:
                if (x > y)
                    v = (P(x - y - 2, -1) + 2 * P(x - y - 1, -1) + P(x - y, -1) + 2) >> 2;
                else if (x < y)
                    v = (P(-1, y - x - 2) + 2 * P(-1, y - x - 1) + P(-1, y - x) + 2) >> 2;
                else
                    v = (P(0, -1) + 2 * corner + P(-1, 0) + 2) >> 2;
                break;
            case 5: {
                int z = 2 * x - y;
                if (z >= 0 && (z & 1) == 0)
                    v = (P(x - (y >> 1) - 1, -1) + P(x - (y >> 1), -1) + 1) >> 1;
                else if (z >= 0)
                    v = (P(x - (y >> 1) - 2, -1) + 2 * P(x - (y >> 1) - 1, -1) + P(x - (y >> 1), -1) + 2) >> 2;
                else if (z == -1)
                    v = (P(-1, 0) + 2 * corner + P(0, -1) + 2) >> 2;
                else
                    v = (P(-1, y - 1) + 2 * P(-1, y - 2) + P(-1, y - 3) + 2) >> 2;
                break;
            }
            case 6: {
                int z = 2 * y - x;
                if (z >= 0 && (z & 1) == 0)
                    v = (P(-1, y - (x >> 1) - 1) + P(-1, y - (x >> 1)) + 1) >> 1;
                else if (z >= 0)
                    v = (P(-1, y - (x >> 1) - 2) + 2 * P(-1, y - (x >> 1) - 1) + P(-1, y - (x >> 1)) + 2) >> 2;
                else if (z == -1)
                    v = (P(-1, 0) + 2 * corner + P(0, -1) + 2) >> 2;
                else
                    v = (P(x - 1, -1) + 2 * P(x - 2, -1) + P(x - 3, -1) + 2) >> 2;
                break;
            }
            case 7:
                if ((y & 1) == 0)
                    v = (top[x + (y >> 1)] + top[x + (y >> 1) + 1] + 1) >> 1;
                else
                    v = (top[x + (y >> 1)] + 2 * top[x + (y >> 1) + 1] + top[x + (y >> 1) + 2] + 2) >> 2;
                break;
            default: {
                int z = x + 2 * y;
                if (z > 5)
                    v = left[3];
                else if (z == 5)
                    v = (left[2] + 3 * left[3] + 2) >> 2;
                else if ((z & 1) == 0)
                    v = (left[y + (x >> 1)] + left[y + (x >> 1) + 1] + 1) >> 1;
                else
                    v = (left[y + (x >> 1)] + 2 * left[y + (x >> 1) + 1] + left[y + (x >> 1) + 2] + 2) >> 2;
                break;
            }
            }
            out[4 * y + x] = v;
        }
#undef P
}

void gvm_pred_intra16x16(int mode, const int top[16], const int left[16], int corner,
                         int have_top, int have_left, int have_corner, int out[256])
{
    (void)have_corner;
    if (mode == 0 || mode == 1) {
        for (int i = 0; i < 256; i++)
            out[i] = mode == 0 ? top[i & 15] : left[i >> 4];
    } else if (mode == 2) {
        int sum = 0, v;
        for (int i = 0; i < 16; i++)
            sum += (have_top ? top[i] : 0) + (have_left ? left[i] : 0);
        if (have_top && have_left)
            v = (sum + 16) >> 5;
        else if (have_top || have_left)
            v = (sum + 8) >> 4;
        else
            v = 128;
        for (int i = 0; i < 256; i++)
            out[i] = v;
    } else {
        int hsum = 0, vsum = 0;
        for (int i = 0; i < 8; i++) {
            hsum += (i + 1) * (top[8 + i] - (6 - i < 0 ? corner : top[6 - i]));
            vsum += (i + 1) * (left[8 + i] - (6 - i < 0 ? corner : left[6 - i]));
        }
        {
            int a = 16 * (left[15] + top[15]);
            int b = (5 * hsum + 32) >> 6;
            int c = (5 * vsum + 32) >> 6;
            for (int y = 0; y < 16; y++)
                for (int x = 0; x < 16; x++)
                    out[16 * y + x] = clip_pel((a + b * (x - 7) + c * (y - 7) + 16) >> 5);
        }
    }
}

void gvm_pred_chroma(int mode, const int top[8], const int left[8], int corner,
                     int have_top, int have_left, int have_corner, int out[64])
{
    (void)have_corner;
    if (mode == 0) {
        for (int by = 0; by < 2; by++)
            for (int bx = 0; bx < 2; bx++) {
                int st = 0, sl = 0, v;
                for (int i = 0; i < 4; i++) {
                    st += have_top ? top[4 * bx + i] : 0;
                    sl += have_left ? left[4 * by + i] : 0;
                }
                if (bx == by) {
                    if (have_top && have_left)
                        v = (st + sl + 4) >> 3;
                    else if (have_left)
                        v = (sl + 2) >> 2;
                    else if (have_top)
                        v = (st + 2) >> 2;
                    else
                        v = 128;
                } else if (bx == 1) {
                    if (have_top)
                        v = (st + 2) >> 2;
                    else if (have_left)
                        v = (sl + 2) >> 2;
                    else
                        v = 128;
                } else {
                    if (have_left)
                        v = (sl + 2) >> 2;
                    else if (have_top)
                        v = (st + 2) >> 2;
                    else
                        v = 128;
                }
                for (int y = 0; y < 4; y++)
                    for (int x = 0; x < 4; x++)
                        out[8 * (4 * by + y) + 4 * bx + x] = v;
            }
    } else if (mode == 1 || mode == 2) {
        for (int i = 0; i < 64; i++)
            out[i] = mode == 1 ? left[i >> 3] : top[i & 7];
    } else {
        int hsum = 0, vsum = 0;
        for (int i = 0; i < 4; i++) {
            hsum += (i + 1) * (top[4 + i] - (2 - i < 0 ? corner : top[2 - i]));
            vsum += (i + 1) * (left[4 + i] - (2 - i < 0 ? corner : left[2 - i]));
        }
        {
            int a = 16 * (left[7] + top[7]);
            int b = (34 * hsum + 32) >> 6;
            int c = (34 * vsum + 32) >> 6;
            for (int y = 0; y < 8; y++)
                for (int x = 0; x < 8; x++)
                    out[8 * y + x] = clip_pel((a + b * (x - 3) + c * (y - 3) + 16) >> 5);
        }
    }
}

/* MOTION VECTOR PREDICTION */
static int median3(int a, int b, int c)
{
    int lo = a < b ? a : b, hi = a < b ? b : a;
    return c < lo ? lo : (c > hi ? hi : c);
}

void gvm_mv_median(const int a[2], const int b[2], const int c[2], int out[2])
{
    out[0] = median3(a[0], b[0], c[0]);
    out[1] = median3(a[1], b[1], c[1]);
}

void gvm_mvpred(int avail_a, int ref_a, const int mv_a[2],
                int avail_b, int ref_b, const int mv_b[2],
                int avail_c, int ref_c, const int mv_c[2],
                int avail_d, int ref_d, const int mv_d[2],
                int shape, int part, int out[2])
{
    int zero[2] = { 0, 0 };
    int ra, rb, rc, ma[2], mb[2], mc[2];
    int matches;

    if (!avail_c) {
        avail_c = avail_d;
        ref_c = ref_d;
        mv_c = mv_d;
    }
    ra = avail_a ? ref_a : -1;
    rb = avail_b ? ref_b : -1;
    rc = avail_c ? ref_c : -1;
    for (int k = 0; k < 2; k++) {
        ma[k] = (avail_a ? mv_a : zero)[k];
        mb[k] = (avail_b ? mv_b : zero)[k];
        mc[k] = (avail_c ? mv_c : zero)[k];
    }

    /* DIRECTIONAL PARTITIONS */
    if (shape == 1 && part == 0 && rb == 0) {
        out[0] = mb[0];
        out[1] = mb[1];
        return;
    }
    if (shape == 1 && part == 1 && ra == 0) {
        out[0] = ma[0];
        out[1] = ma[1];
        return;
    }
    if (shape == 2 && part == 0 && ra == 0) {
        out[0] = ma[0];
        out[1] = ma[1];
        return;
    }
    if (shape == 2 && part == 1 && rc == 0) {
        out[0] = mc[0];
        out[1] = mc[1];
        return;
    }

    /* MEDIAN */
    if (!avail_b && !avail_c && avail_a) {
        rb = rc = ra;
        mb[0] = mc[0] = ma[0];
        mb[1] = mc[1] = ma[1];
    }
    matches = (ra == 0) + (rb == 0) + (rc == 0);
    if (matches == 1) {
        const int *pick = ra == 0 ? ma : (rb == 0 ? mb : mc);
        out[0] = pick[0];
        out[1] = pick[1];
        return;
    }
    gvm_mv_median(ma, mb, mc, out);
}

void gvm_pskip_mv(int avail_a, int ref_a, const int mv_a[2],
                  int avail_b, int ref_b, const int mv_b[2],
                  int avail_c, int ref_c, const int mv_c[2],
                  int avail_d, int ref_d, const int mv_d[2], int out[2])
{
    if (!avail_a || !avail_b || (ref_a == 0 && mv_a[0] == 0 && mv_a[1] == 0) ||
        (ref_b == 0 && mv_b[0] == 0 && mv_b[1] == 0)) {
        out[0] = out[1] = 0;
        return;
    }
    gvm_mvpred(avail_a, ref_a, mv_a, avail_b, ref_b, mv_b, avail_c, ref_c, mv_c,
               avail_d, ref_d, mv_d, 0, 0, out);
}

/* DEBLOCKING */
int gvm_dbf_bs(int mb_edge, int intra_p, int intra_q, int nz_p, int nz_q,
               const int mv_p[2], const int mv_q[2])
{
    if (intra_p || intra_q)
        return mb_edge ? 4 : 3;
    if (nz_p || nz_q)
        return 2;
    if (gvm_abs(mv_p[0] - mv_q[0]) >= 4 || gvm_abs(mv_p[1] - mv_q[1]) >= 4)
        return 1;
    return 0;
}

void gvm_dbf_line(int p[4], int q[4], int bs, int qp_av, int alpha_div2, int beta_div2, int chroma)
{
    int index_a = gvm_clip(qp_av + 2 * alpha_div2, 0, 51);
    int index_b = gvm_clip(qp_av + 2 * beta_div2, 0, 51);
    int alpha = gvm_dbf_alpha[index_a], beta = gvm_dbf_beta[index_b];
    int p0 = p[0], p1 = p[1], p2 = p[2], p3 = p[3];
    int q0 = q[0], q1 = q[1], q2 = q[2], q3 = q[3];
    int ap, aq;

    if (bs == 0 || gvm_abs(p0 - q0) >= alpha || gvm_abs(p1 - p0) >= beta || gvm_abs(q1 - q0) >= beta)
        return;
    ap = gvm_abs(p2 - p0);
    aq = gvm_abs(q2 - q0);

    if (bs < 4) {
        int tc0 = gvm_dbf_tc0[index_a][bs - 1];
        int tc = chroma ? tc0 + 1 : tc0 + (ap < beta) + (aq < beta);
        int delta = gvm_clip((((q0 - p0) << 2) + (p1 - q1) + 4) >> 3, -tc, tc);
        p[0] = clip_pel(p0 + delta);
        q[0] = clip_pel(q0 - delta);
        if (!chroma) {
            if (ap < beta)
                p[1] = p1 + gvm_clip((p2 + ((p0 + q0 + 1) >> 1) - (p1 << 1)) >> 1, -tc0, tc0);
            if (aq < beta)
                q[1] = q1 + gvm_clip((q2 + ((p0 + q0 + 1) >> 1) - (q1 << 1)) >> 1, -tc0, tc0);
        }
        return;
    }

    if (!chroma && ap < beta && gvm_abs(p0 - q0) < ((alpha >> 2) + 2)) {
        p[0] = (p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >> 3;
        p[1] = (p2 + p1 + p0 + q0 + 2) >> 2;
        p[2] = (2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >> 3;
    } else {
        p[0] = (2 * p1 + p0 + q1 + 2) >> 2;
    }
    if (!chroma && aq < beta && gvm_abs(p0 - q0) < ((alpha >> 2) + 2)) {
        q[0] = (p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >> 3;
        q[1] = (p0 + q0 + q1 + q2 + 2) >> 2;
        q[2] = (2 * q3 + 3 * q2 + q1 + q0 + p0 + 4) >> 3;
    } else {
        q[0] = (2 * q1 + q0 + p1 + 2) >> 2;
    }
}
