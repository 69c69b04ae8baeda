/* Forward transform and quantization as fixed in the encoder algorithms note, and the
 * decoder's scaling, inverse transform and reconstruction of ITU-T H.264 clause 8.5. */
#include <stdint.h>
#include <stdlib.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Table 8-15 */
static const int chroma_qp_table[52] = {
    0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25,
    26, 27, 28, 29, 29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36, 36, 37, 37, 37, 38, 38, 38, 39, 39,
    39, 39};

/* Quantizer multiplication factors, [QP % 6][position class] */
static const int quant_mf[6][3] = {
    {13107, 5243, 8066}, {11916, 4660, 7490}, {10082, 4194, 6554},
    {9362, 3647, 5825}, {8192, 3355, 5243}, {7282, 2893, 4559}};

/* normAdjust4x4 of clause 8.5.9, [QP % 6][v0, v1, v2] */
static const int norm_adjust[6][3] = {
    {10, 16, 13}, {11, 18, 14}, {13, 20, 16}, {14, 23, 18}, {16, 25, 20}, {18, 29, 23}};

/* Table 8-13 frame zig-zag scan: scan index to (row, column) */
static const int scan_row[16] = {0, 0, 1, 2, 1, 0, 0, 1, 2, 3, 3, 2, 1, 2, 3, 3};
static const int scan_col[16] = {0, 1, 0, 0, 1, 2, 3, 2, 1, 0, 1, 2, 3, 3, 2, 3};

static int range_fault;

static int get_field(const svBitVecVal *v, int index, int width, int is_signed)
{
    int bit = index * width;
    uint64_t pair = v[bit / 32];
    if ((bit % 32) + width > 32)
        pair |= (uint64_t)v[bit / 32 + 1] << 32;
    uint32_t raw = (uint32_t)((pair >> (bit % 32)) & ((1u << width) - 1u));
    if (is_signed && (raw >> (width - 1)))
        return (int)raw - (1 << width);
    return (int)raw;
}

static void put_field(svBitVecVal *v, int index, int width, int value)
{
    for (int b = 0; b < width; b++) {
        int bit = index * width + b;
        uint32_t mask = 1u << (bit % 32);
        if ((value >> b) & 1)
            v[bit / 32] |= mask;
        else
            v[bit / 32] &= ~mask;
    }
}

static void clear_vector(svBitVecVal *v, int bits)
{
    for (int w = 0; w < (bits + 31) / 32; w++)
        v[w] = 0;
}

static int chroma_qp(int qp, int offset)
{
    int index = qp + offset;
    if (index < 0)
        index = 0;
    if (index > 51)
        index = 51;
    return chroma_qp_table[index];
}

static int position_class(int row, int col)
{
    if (row % 2 == 0 && col % 2 == 0)
        return 0;
    if (row % 2 == 1 && col % 2 == 1)
        return 1;
    return 2;
}

static int quantize(int coef, int mf, int qbits, int offset)
{
    int magnitude = abs(coef);
    int level = (int)(((int64_t)magnitude * mf + offset) >> qbits);
    return coef < 0 ? -level : level;
}

static void check_range(int64_t value)
{
    if (value < -32768 || value > 32767)
        range_fault = 1;
}

/* Clause 8.5.12.2 */
static void inverse_transform(const int64_t d[4][4], int64_t r[4][4])
{
    int64_t f[4][4];
    int64_t h[4][4];
    for (int i = 0; i < 4; i++) {
        int64_t e0 = d[i][0] + d[i][2];
        int64_t e1 = d[i][0] - d[i][2];
        int64_t e2 = (d[i][1] >> 1) - d[i][3];
        int64_t e3 = d[i][1] + (d[i][3] >> 1);
        check_range(e0);
        check_range(e1);
        check_range(e2);
        check_range(e3);
        f[i][0] = e0 + e3;
        f[i][1] = e1 + e2;
        f[i][2] = e1 - e2;
        f[i][3] = e0 - e3;
    }
    for (int j = 0; j < 4; j++) {
        for (int i = 0; i < 4; i++)
            check_range(f[i][j]);
        int64_t g0 = f[0][j] + f[2][j];
        int64_t g1 = f[0][j] - f[2][j];
        int64_t g2 = (f[1][j] >> 1) - f[3][j];
        int64_t g3 = f[1][j] + (f[3][j] >> 1);
        check_range(g0);
        check_range(g1);
        check_range(g2);
        check_range(g3);
        h[0][j] = g0 + g3;
        h[1][j] = g1 + g2;
        h[2][j] = g1 - g2;
        h[3][j] = g0 - g3;
    }
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++) {
            check_range(h[i][j]);
            r[i][j] = (h[i][j] + 32) >> 6;
        }
}

/* kind 0 luma 4x4, 1 Intra 16x16 AC, 2 chroma AC */
void model_tq_block(int kind, int qp_luma, int intra, int offset, const svBitVecVal *residual,
                    const svBitVecVal *pred, int dc_in, svBitVecVal *levels, int *total_coeff,
                    int *dc_coef, svBitVecVal *rec, int *ssd, int *range_err)
{
    int x[4][4];
    int p[4][4];
    int t[4][4];
    int c[4][4];
    int level[4][4];
    int qp = kind == 2 ? chroma_qp(qp_luma, offset) : qp_luma;
    int qbits = 15 + qp / 6;
    int round = (1 << qbits) / (intra ? 3 : 6);

    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++) {
            x[i][j] = get_field(residual, 4 * i + j, 9, 1);
            p[i][j] = get_field(pred, 4 * i + j, 8, 0);
        }

    /* Forward core transform Cf * X * Cf^T */
    static const int cf[4][4] = {{1, 1, 1, 1}, {2, 1, -1, -2}, {1, -1, -1, 1}, {1, -2, 2, -1}};
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++) {
            int sum = 0;
            for (int k = 0; k < 4; k++)
                sum += x[i][k] * cf[j][k];
            t[i][j] = sum;
        }
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++) {
            int sum = 0;
            for (int k = 0; k < 4; k++)
                sum += cf[i][k] * t[k][j];
            c[i][j] = sum;
        }
    *dc_coef = c[0][0];

    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++)
            level[i][j] = quantize(c[i][j], quant_mf[qp % 6][position_class(i, j)], qbits, round);
    if (kind != 0)
        level[0][0] = 0;

    clear_vector(levels, 256);
    *total_coeff = 0;
    for (int n = 0; n < 16; n++) {
        int v = level[scan_row[n]][scan_col[n]];
        put_field(levels, n, 16, v);
        if (v != 0)
            (*total_coeff)++;
    }

    /* Decoder side: clause 8.5.12.1 with flat weights, LevelScale4x4 = 16 * normAdjust4x4 */
    range_fault = 0;
    int64_t d[4][4];
    int64_t r[4][4];
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++) {
            int64_t scale = 16 * norm_adjust[qp % 6][position_class(i, j)];
            if (i == 0 && j == 0 && kind != 0) {
                d[i][j] = dc_in;
            } else if (qp >= 24) {
                d[i][j] = ((int64_t)level[i][j] * scale) << (qp / 6 - 4);
            } else {
                d[i][j] = ((int64_t)level[i][j] * scale + (1 << (3 - qp / 6))) >> (4 - qp / 6);
            }
            check_range(d[i][j]);
        }
    inverse_transform(d, r);

    clear_vector(rec, 128);
    *ssd = 0;
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++) {
            int64_t u = p[i][j] + r[i][j];
            int value = u < 0 ? 0 : u > 255 ? 255 : (int)u;
            int source = p[i][j] + x[i][j];
            put_field(rec, 4 * i + j, 8, value);
            *ssd += (source - value) * (source - value);
        }
    *range_err = range_fault;
}

/* DC paths: 16 luma DC terms or 4 chroma DC terms, raster by block position */
void model_tq_dc(int chroma, int qp_luma, int intra, int offset, const svBitVecVal *coef,
                 svBitVecVal *levels, int *total_coeff, svBitVecVal *deq, int *range_err)
{
    int qp = chroma ? chroma_qp(qp_luma, offset) : qp_luma;
    int qbits = 15 + qp / 6;
    int round = (1 << qbits) / (intra ? 3 : 6);
    int mf = quant_mf[qp % 6][0];
    int64_t scale = 16 * norm_adjust[qp % 6][0];
    static const int hadamard[4][4] = {{1, 1, 1, 1}, {1, 1, -1, -1}, {1, -1, -1, 1}, {1, -1, 1, -1}};

    clear_vector(levels, 256);
    clear_vector(deq, 256);
    *total_coeff = 0;
    range_fault = 0;

    if (!chroma) {
        int dc[4][4];
        int t[4][4];
        int level[4][4];
        int64_t f[4][4];
        int64_t m[4][4];
        for (int i = 0; i < 4; i++)
            for (int j = 0; j < 4; j++)
                dc[i][j] = get_field(coef, 4 * i + j, 16, 1);
        for (int i = 0; i < 4; i++)
            for (int j = 0; j < 4; j++) {
                int sum = 0;
                for (int a = 0; a < 4; a++)
                    for (int b = 0; b < 4; b++)
                        sum += hadamard[i][a] * dc[a][b] * hadamard[b][j];
                t[i][j] = sum >> 1;
            }
        for (int i = 0; i < 4; i++)
            for (int j = 0; j < 4; j++)
                level[i][j] = quantize(t[i][j], mf, qbits + 1, 2 * round);
        for (int n = 0; n < 16; n++) {
            int v = level[scan_row[n]][scan_col[n]];
            put_field(levels, n, 16, v);
            if (v != 0)
                (*total_coeff)++;
        }

        /* Clause 8.5.10 */
        for (int i = 0; i < 4; i++)
            for (int j = 0; j < 4; j++) {
                int64_t sum = 0;
                for (int a = 0; a < 4; a++)
                    for (int b = 0; b < 4; b++)
                        sum += hadamard[i][a] * (int64_t)level[a][b] * hadamard[b][j];
                f[i][j] = sum;
            }
        for (int i = 0; i < 4; i++)
            for (int j = 0; j < 4; j++) {
                if (qp >= 36)
                    m[i][j] = (f[i][j] * scale) << (qp / 6 - 6);
                else
                    m[i][j] = (f[i][j] * scale + (1 << (5 - qp / 6))) >> (6 - qp / 6);
                check_range(m[i][j]);
                put_field(deq, 4 * i + j, 16, (int)m[i][j]);
            }
    } else {
        int dc[2][2];
        int t[2][2];
        int level[2][2];
        for (int i = 0; i < 2; i++)
            for (int j = 0; j < 2; j++)
                dc[i][j] = get_field(coef, 2 * i + j, 16, 1);
        for (int i = 0; i < 2; i++)
            for (int j = 0; j < 2; j++) {
                int si = i ? -1 : 1;
                int sj = j ? -1 : 1;
                t[i][j] = dc[0][0] + sj * dc[0][1] + si * dc[1][0] + si * sj * dc[1][1];
                level[i][j] = quantize(t[i][j], mf, qbits + 1, 2 * round);
            }
        for (int n = 0; n < 4; n++) {
            int v = level[n / 2][n % 2];
            put_field(levels, n, 16, v);
            if (v != 0)
                (*total_coeff)++;
        }

        /* Clause 8.5.11 for 4:2:0 */
        for (int i = 0; i < 2; i++)
            for (int j = 0; j < 2; j++) {
                int si = i ? -1 : 1;
                int sj = j ? -1 : 1;
                int64_t f = (int64_t)level[0][0] + sj * level[0][1] + si * level[1][0] + si * sj * level[1][1];
                int64_t value = ((f * scale) << (qp / 6)) >> 5;
                check_range(value);
                put_field(deq, 2 * i + j, 16, (int)value);
            }
    }
    *range_err = range_fault;
}

#ifdef __cplusplus
}
#endif
