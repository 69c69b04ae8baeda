/* Intra prediction of ITU-T H.264 clauses 8.3.1.2, 8.3.3 and 8.3.4 (4:2:0), with the SATD,
 * mode cost and ranking rules of the encoder algorithms note. */
#include <stdint.h>
#include <stdlib.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

static int get_byte(const svBitVecVal *v, int index)
{
    return (v[index / 4] >> (8 * (index % 4))) & 0xff;
}

static void put_byte(svBitVecVal *v, int index, int value)
{
    uint32_t mask = 0xffu << (8 * (index % 4));
    v[index / 4] = (v[index / 4] & ~mask) | ((uint32_t)(value & 0xff) << (8 * (index % 4)));
}

static int clip1(int value)
{
    return value < 0 ? 0 : value > 255 ? 255 : value;
}

/* (sum |H * D * H|) >> 1 of one 4x4 difference block */
static int satd4x4(const int d[4][4])
{
    static const int h[4][4] = {{1, 1, 1, 1}, {1, 1, -1, -1}, {1, -1, -1, 1}, {1, -1, 1, -1}};
    int sum = 0;
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++) {
            int t = 0;
            for (int a = 0; a < 4; a++)
                for (int b = 0; b < 4; b++)
                    t += h[i][a] * d[a][b] * h[b][j];
            sum += abs(t);
        }
    return sum >> 1;
}

/* Ranking: rising cost, ties to the lower mode, available modes only */
static int rank_modes(int count, const int *cost, int avail_mask, int *order)
{
    int used = 0;
    int n = 0;
    for (;;) {
        int best = -1;
        for (int m = 0; m < count; m++) {
            if (!((avail_mask >> m) & 1) || ((used >> m) & 1))
                continue;
            if (best < 0 || cost[m] < cost[best])
                best = m;
        }
        if (best < 0)
            break;
        used |= 1 << best;
        order[n++] = best;
    }
    return n;
}

/* INTRA 4X4 */
static int i4_pred[9][4][4];
static int i4_satd[9];
static int i4_cost[9];
static int i4_order[9];
static int i4_avail;
static int i4_count;

/* p[x, y] for x = -1..7 at y = -1, and x = -1 at y = 0..3 */
static int top_row[9];
static int left_col[4];

static int p(int x, int y)
{
    if (y == -1)
        return top_row[x + 1];
    return left_col[y];
}

void model_i4(const svBitVecVal *nbr, int left_ok, int top_ok, int topleft_ok, int topright_ok,
              const svBitVecVal *src, int pred_mode, int lambda)
{
    for (int y = 0; y < 4; y++)
        left_col[y] = get_byte(nbr, y);
    top_row[0] = get_byte(nbr, 4);
    for (int x = 0; x < 8; x++)
        top_row[x + 1] = get_byte(nbr, 5 + x);
    if (!topright_ok && top_ok)
        for (int x = 4; x < 8; x++)
            top_row[x + 1] = top_row[4];

    i4_avail = 0;
    if (top_ok)
        i4_avail |= (1 << 0) | (1 << 3) | (1 << 7);
    if (left_ok)
        i4_avail |= (1 << 1) | (1 << 8);
    i4_avail |= 1 << 2;
    if (top_ok && left_ok && topleft_ok)
        i4_avail |= (1 << 4) | (1 << 5) | (1 << 6);

    for (int y = 0; y < 4; y++) {
        for (int x = 0; x < 4; x++) {
            /* 8.3.1.2.1 and 8.3.1.2.2 */
            i4_pred[0][y][x] = p(x, -1);
            i4_pred[1][y][x] = p(-1, y);

            /* 8.3.1.2.3 */
            int st = 0, sl = 0;
            for (int k = 0; k < 4; k++) {
                st += p(k, -1);
                sl += p(-1, k);
            }
            if (top_ok && left_ok)
                i4_pred[2][y][x] = (st + sl + 4) >> 3;
            else if (left_ok)
                i4_pred[2][y][x] = (sl + 2) >> 2;
            else if (top_ok)
                i4_pred[2][y][x] = (st + 2) >> 2;
            else
                i4_pred[2][y][x] = 128;

            /* 8.3.1.2.4 */
            if (x == 3 && y == 3)
                i4_pred[3][y][x] = (p(6, -1) + 3 * p(7, -1) + 2) >> 2;
            else
                i4_pred[3][y][x] = (p(x + y, -1) + 2 * p(x + y + 1, -1) + p(x + y + 2, -1) + 2) >> 2;

            /* 8.3.1.2.5 */
            if (x > y)
                i4_pred[4][y][x] = (p(x - y - 2, -1) + 2 * p(x - y - 1, -1) + p(x - y, -1) + 2) >> 2;
            else if (x < y)
                i4_pred[4][y][x] = (p(-1, y - x - 2) + 2 * p(-1, y - x - 1) + p(-1, y - x) + 2) >> 2;
            else
                i4_pred[4][y][x] = (p(0, -1) + 2 * p(-1, -1) + p(-1, 0) + 2) >> 2;

            /* 8.3.1.2.6 */
            int z = 2 * x - y;
            if (z >= 0 && (z & 1) == 0)
                i4_pred[5][y][x] = (p(x - (y >> 1) - 1, -1) + p(x - (y >> 1), -1) + 1) >> 1;
            else if (z >= 0)
                i4_pred[5][y][x] = (p(x - (y >> 1) - 2, -1) + 2 * p(x - (y >> 1) - 1, -1) + p(x - (y >> 1), -1) + 2) >> 2;
            else if (z == -1)
                i4_pred[5][y][x] = (p(-1, 0) + 2 * p(-1, -1) + p(0, -1) + 2) >> 2;
            else
                i4_pred[5][y][x] = (p(-1, y - 1) + 2 * p(-1, y - 2) + p(-1, y - 3) + 2) >> 2;

            /* 8.3.1.2.7 */
            z = 2 * y - x;
            if (z >= 0 && (z & 1) == 0)
                i4_pred[6][y][x] = (p(-1, y - (x >> 1) - 1) + p(-1, y - (x >> 1)) + 1) >> 1;
            else if (z >= 0)
                i4_pred[6][y][x] = (p(-1, y - (x >> 1) - 2) + 2 * p(-1, y - (x >> 1) - 1) + p(-1, y - (x >> 1)) + 2) >> 2;
            else if (z == -1)
                i4_pred[6][y][x] = (p(-1, 0) + 2 * p(-1, -1) + p(0, -1) + 2) >> 2;
            else
                i4_pred[6][y][x] = (p(x - 1, -1) + 2 * p(x - 2, -1) + p(x - 3, -1) + 2) >> 2;

            /* 8.3.1.2.8 */
            if (y == 0 || y == 2)
                i4_pred[7][y][x] = (p(x + (y >> 1), -1) + p(x + (y >> 1) + 1, -1) + 1) >> 1;
            else
                i4_pred[7][y][x] = (p(x + (y >> 1), -1) + 2 * p(x + (y >> 1) + 1, -1) + p(x + (y >> 1) + 2, -1) + 2) >> 2;

            /* 8.3.1.2.9 */
            z = x + 2 * y;
            if (z < 5 && (z & 1) == 0)
                i4_pred[8][y][x] = (p(-1, y + (x >> 1)) + p(-1, y + (x >> 1) + 1) + 1) >> 1;
            else if (z < 5)
                i4_pred[8][y][x] = (p(-1, y + (x >> 1)) + 2 * p(-1, y + (x >> 1) + 1) + p(-1, y + (x >> 1) + 2) + 2) >> 2;
            else if (z == 5)
                i4_pred[8][y][x] = (p(-1, 2) + 3 * p(-1, 3) + 2) >> 2;
            else
                i4_pred[8][y][x] = p(-1, 3);
        }
    }

    for (int m = 0; m < 9; m++) {
        int d[4][4];
        for (int y = 0; y < 4; y++)
            for (int x = 0; x < 4; x++)
                d[y][x] = get_byte(src, 4 * y + x) - i4_pred[m][y][x];
        i4_satd[m] = satd4x4(d);
        i4_cost[m] = i4_satd[m] + ((lambda * (m == pred_mode ? 1 : 4)) >> 2);
    }
    i4_count = rank_modes(9, i4_cost, i4_avail, i4_order);
}

int model_i4_pred(int mode, int index) { return i4_pred[mode][index / 4][index % 4]; }
int model_i4_satd(int mode) { return i4_satd[mode]; }
int model_i4_cost(int mode) { return i4_cost[mode]; }
int model_i4_order(int rank) { return i4_order[rank]; }
int model_i4_avail(void) { return i4_avail; }
int model_i4_count(void) { return i4_count; }

/* INTRA 16X16 AND CHROMA */
static int l_pred[4][16][16];
static int c_pred[4][2][8][8];
static int l_satd[4];
static int c_satd[4];
static int l_order[4];
static int c_order[4];
static int l_avail;
static int c_avail;
static int l_count;
static int c_count;

void model_i16(int left_ok, int top_ok, int topleft_ok, const svBitVecVal *top, const svBitVecVal *left,
               int topleft, const svBitVecVal *ctop, const svBitVecVal *cleft, int ctopleft,
               const svBitVecVal *src)
{
    int t[17];
    int l[17];

    /* 8.3.3: index 0 is p[-1, -1] */
    t[0] = topleft;
    l[0] = topleft;
    for (int k = 0; k < 16; k++) {
        t[k + 1] = get_byte(top, k);
        l[k + 1] = get_byte(left, k);
    }
    int st = 0, sl = 0;
    for (int k = 1; k <= 16; k++) {
        st += t[k];
        sl += l[k];
    }
    int dc = (top_ok && left_ok) ? (st + sl + 16) >> 5 : left_ok ? (sl + 8) >> 4 : top_ok ? (st + 8) >> 4 : 128;
    int hh = 0, vv = 0;
    for (int k = 0; k < 8; k++) {
        hh += (k + 1) * (t[8 + k + 1] - t[6 - k + 1]);
        vv += (k + 1) * (l[8 + k + 1] - l[6 - k + 1]);
    }
    int a = 16 * (l[16] + t[16]);
    int b = (5 * hh + 32) >> 6;
    int c = (5 * vv + 32) >> 6;
    for (int y = 0; y < 16; y++)
        for (int x = 0; x < 16; x++) {
            l_pred[0][y][x] = t[x + 1];
            l_pred[1][y][x] = l[y + 1];
            l_pred[2][y][x] = dc;
            l_pred[3][y][x] = clip1((a + b * (x - 7) + c * (y - 7) + 16) >> 5);
        }
    l_avail = (top_ok ? 1 : 0) | (left_ok ? 2 : 0) | 4 | ((top_ok && left_ok && topleft_ok) ? 8 : 0);

    /* 8.3.4 for each chroma plane */
    for (int plane = 0; plane < 2; plane++) {
        int ct[9];
        int cl[9];
        ct[0] = (ctopleft >> (8 * plane)) & 0xff;
        cl[0] = ct[0];
        for (int k = 0; k < 8; k++) {
            ct[k + 1] = get_byte(ctop, 8 * plane + k);
            cl[k + 1] = get_byte(cleft, 8 * plane + k);
        }
        for (int yo = 0; yo < 8; yo += 4)
            for (int xo = 0; xo < 8; xo += 4) {
                int sum_t = 0, sum_l = 0, value;
                for (int k = 0; k < 4; k++) {
                    sum_t += ct[xo + k + 1];
                    sum_l += cl[yo + k + 1];
                }
                if ((xo == 0 && yo == 0) || (xo > 0 && yo > 0)) {
                    if (top_ok && left_ok)
                        value = (sum_t + sum_l + 4) >> 3;
                    else if (left_ok)
                        value = (sum_l + 2) >> 2;
                    else if (top_ok)
                        value = (sum_t + 2) >> 2;
                    else
                        value = 128;
                } else if (xo > 0 && yo == 0) {
                    if (top_ok)
                        value = (sum_t + 2) >> 2;
                    else if (left_ok)
                        value = (sum_l + 2) >> 2;
                    else
                        value = 128;
                } else {
                    if (left_ok)
                        value = (sum_l + 2) >> 2;
                    else if (top_ok)
                        value = (sum_t + 2) >> 2;
                    else
                        value = 128;
                }
                for (int y = 0; y < 4; y++)
                    for (int x = 0; x < 4; x++)
                        c_pred[0][plane][yo + y][xo + x] = value;
            }
        int ch = 0, cv = 0;
        for (int k = 0; k < 4; k++) {
            ch += (k + 1) * (ct[4 + k + 1] - ct[2 - k + 1]);
            cv += (k + 1) * (cl[4 + k + 1] - cl[2 - k + 1]);
        }
        int ca = 16 * (cl[8] + ct[8]);
        int cb = (34 * ch + 32) >> 6;
        int cc = (34 * cv + 32) >> 6;
        for (int y = 0; y < 8; y++)
            for (int x = 0; x < 8; x++) {
                c_pred[1][plane][y][x] = cl[y + 1];
                c_pred[2][plane][y][x] = ct[x + 1];
                c_pred[3][plane][y][x] = clip1((ca + cb * (x - 3) + cc * (y - 3) + 16) >> 5);
            }
    }
    c_avail = 1 | (left_ok ? 2 : 0) | (top_ok ? 4 : 0) | ((top_ok && left_ok && topleft_ok) ? 8 : 0);

    /* SATD over the 4x4 blocks */
    for (int m = 0; m < 4; m++) {
        l_satd[m] = 0;
        c_satd[m] = 0;
        for (int by = 0; by < 4; by++)
            for (int bx = 0; bx < 4; bx++) {
                int d[4][4];
                for (int y = 0; y < 4; y++)
                    for (int x = 0; x < 4; x++)
                        d[y][x] = get_byte(src, 16 * (4 * by + y) + 4 * bx + x) - l_pred[m][4 * by + y][4 * bx + x];
                l_satd[m] += satd4x4(d);
            }
        for (int plane = 0; plane < 2; plane++)
            for (int by = 0; by < 2; by++)
                for (int bx = 0; bx < 2; bx++) {
                    int d[4][4];
                    for (int y = 0; y < 4; y++)
                        for (int x = 0; x < 4; x++)
                            d[y][x] = get_byte(src, 256 + 16 * (4 * by + y) + 8 * plane + 4 * bx + x) -
                                      c_pred[m][plane][4 * by + y][4 * bx + x];
                    c_satd[m] += satd4x4(d);
                }
    }
    l_count = rank_modes(4, l_satd, l_avail, l_order);
    c_count = rank_modes(4, c_satd, c_avail, c_order);
}

/* Row of a prediction: luma 16 samples, chroma Cb x 0..7 then Cr x 0..7 */
void model_i16_row(int chroma, int mode, int row, svBitVecVal *data)
{
    for (int x = 0; x < 16; x++) {
        int value = chroma ? c_pred[mode][x / 8][row][x % 8] : l_pred[mode][row][x];
        put_byte(data, x, value);
    }
}

int model_i16_satd(int chroma, int mode) { return chroma ? c_satd[mode] : l_satd[mode]; }
int model_i16_order(int chroma, int rank) { return chroma ? c_order[rank] : l_order[rank]; }
int model_i16_avail(int chroma) { return chroma ? c_avail : l_avail; }
int model_i16_count(int chroma) { return chroma ? c_count : l_count; }

#ifdef __cplusplus
}
#endif
