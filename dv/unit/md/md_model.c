#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* PICTURES AND STATE */
#define MAXW 128
#define MAXH 96

static int wmb, hmb, width, height, pframe, frame_qp, cqp_offset;
static int dqp_max;
static int is_idr, idr_id, frame_num, dbf_idc, dbf_alpha, dbf_beta;
static uint8_t src[3][MAXH][MAXW];
static uint8_t ref[3][MAXH][MAXW];
static uint8_t rec[3][MAXH][MAXW];
static uint32_t rng_state = 1;
static int static_scene;

/* Per 4x4 luma block over the frame */
static int tc_y[MAXH / 4][MAXW / 4];
static int mv_x[MAXH / 4][MAXW / 4], mv_y[MAXH / 4][MAXW / 4];
static int i4m[MAXH / 4][MAXW / 4];
/* Per 4x4 chroma block, plane 0 Cb 1 Cr */
static int tc_c[2][MAXH / 8][MAXW / 8];
/* Per MB */
static int mb_inter[MAXH / 16][MAXW / 16];
static int mb_slice[MAXH / 16][MAXW / 16];
static int mb_done[MAXH / 16][MAXW / 16];

static int qp_pred, skip_run, slice_bits, slice_index, slice_first;
static int slice_max, ep_res, slices, oversize_slices;
static int checked_mbs;
static int pcm_mbs;

/* FME candidates of the MB being fed */
static int fc_mv[4][16][2];
static int fc_cost[4];
static int fc_sub;
static uint8_t fc_pred[4][3][16][16];
static int fr_eskip, fr_skipmv[2];

static const int zigzag[16] = {0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15};
static const int vtab[6][3] = {{10, 16, 13}, {11, 18, 14}, {13, 20, 16}, {14, 23, 18}, {16, 25, 20}, {18, 29, 23}};
static const int qpc_tab[52] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25,
                                26, 27, 28, 29, 29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36, 36, 37, 37, 37, 38, 38, 38,
                                39, 39, 39, 39};

static uint32_t rnd(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
}

static int clip3(int lo, int hi, int v) { return v < lo ? lo : v > hi ? hi : v; }
static int clip1(int v) { return clip3(0, 255, v); }
static int median3(int a, int b, int c)
{
    int mx = a > b ? a : b;
    int mn = a < b ? a : b;
    mx = mx > c ? mx : c;
    mn = mn < c ? mn : c;
    return a + b + c - mx - mn;
}

static int getbit(const svBitVecVal *v, int i) { return (v[i >> 5] >> (i & 31)) & 1; }
static int getu(const svBitVecVal *v, int lsb, int w)
{
    int r = 0;
    for (int i = 0; i < w; i++)
        r |= getbit(v, lsb + i) << i;
    return r;
}
static int gets(const svBitVecVal *v, int lsb, int w)
{
    int r = getu(v, lsb, w);
    if (r & (1 << (w - 1)))
        r -= 1 << w;
    return r;
}

/* EXP-GOLOMB AND CAVLC LENGTHS */
static int ue_len(unsigned v)
{
    int k = 0;
    while ((v + 1) >> (k + 1))
        k++;
    return 2 * k + 1;
}
static int se_len(int v) { return v > 0 ? ue_len(2 * v - 1) : ue_len(-2 * v); }

static const int cbp_intra_code[48] = {3,  29, 30, 17, 31, 18, 37, 8,  32, 38, 19, 9,  20, 10, 11, 2,
                                       16, 33, 34, 21, 35, 22, 39, 4,  36, 40, 23, 5,  24, 6,  7,  1,
                                       41, 42, 43, 25, 44, 26, 46, 12, 45, 47, 27, 13, 28, 14, 15, 0};
static const int cbp_inter_code[48] = {0,  2,  3,  7,  4,  8,  17, 13, 5,  18, 9,  14, 10, 15, 16, 11,
                                       1,  32, 33, 36, 34, 37, 44, 40, 35, 45, 38, 41, 39, 42, 43, 19,
                                       6,  24, 25, 20, 26, 21, 46, 28, 27, 47, 22, 29, 23, 30, 31, 12};

/* ITU-T H.264 Table 9-5 lengths, [table][trailing ones][total coeff] */
static const int coeff_token_len[3][4][17] = {
    {{1, 6, 8, 9, 10, 11, 13, 13, 13, 14, 14, 15, 15, 16, 16, 16, 16},
     {0, 2, 6, 8, 9, 10, 11, 13, 13, 14, 14, 15, 15, 15, 16, 16, 16},
     {0, 0, 3, 7, 8, 9, 10, 11, 13, 13, 14, 14, 15, 15, 16, 16, 16},
     {0, 0, 0, 5, 6, 7, 8, 9, 10, 11, 13, 14, 14, 15, 15, 16, 16}},
    {{2, 6, 6, 7, 8, 8, 9, 11, 11, 12, 12, 12, 13, 13, 13, 14, 14},
     {0, 2, 5, 6, 6, 7, 8, 9, 11, 11, 12, 12, 13, 13, 14, 14, 14},
     {0, 0, 3, 6, 6, 7, 8, 9, 11, 11, 12, 12, 13, 13, 13, 14, 14},
     {0, 0, 0, 4, 4, 5, 6, 6, 7, 9, 11, 11, 12, 13, 13, 13, 14}},
    {{4, 6, 6, 6, 7, 7, 7, 7, 8, 8, 9, 9, 9, 10, 10, 10, 10},
     {0, 4, 5, 5, 5, 5, 6, 6, 7, 8, 8, 9, 9, 9, 10, 10, 10},
     {0, 0, 4, 5, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 10, 10, 10},
     {0, 0, 0, 4, 4, 4, 4, 4, 5, 6, 7, 8, 8, 9, 10, 10, 10}}};
static const int coeff_token_dc[4][5] = {{2, 6, 6, 6, 6}, {0, 1, 6, 7, 8}, {0, 0, 3, 7, 8}, {0, 0, 0, 6, 7}};
static const int total_zeros_len[15][16] = {
    {1, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 9}, {3, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 6, 6, 6, 6},
    {4, 3, 3, 3, 4, 4, 3, 3, 4, 5, 5, 6, 5, 6},       {5, 3, 4, 4, 3, 3, 3, 4, 3, 4, 5, 5, 5},
    {4, 4, 4, 3, 3, 3, 3, 3, 4, 5, 4, 5},             {6, 5, 3, 3, 3, 3, 3, 3, 4, 3, 6},
    {6, 5, 3, 3, 3, 2, 3, 4, 3, 6},                   {6, 4, 5, 3, 2, 2, 3, 3, 6},
    {6, 6, 4, 2, 2, 3, 2, 5},                         {5, 5, 3, 2, 2, 2, 4},
    {4, 4, 3, 3, 1, 3},                               {4, 4, 2, 1, 3},
    {3, 3, 1, 2},                                     {2, 2, 1},
    {1, 1}};
static const int total_zeros_dc[3][4] = {{1, 2, 3, 3}, {1, 2, 2}, {1, 1}};
static const int run_before_len[7][15] = {{1, 1},          {1, 2, 2},       {2, 2, 2, 2},
                                          {2, 2, 2, 3, 3}, {2, 2, 3, 3, 3, 3}, {2, 3, 3, 3, 3, 3, 3},
                                          {3, 3, 3, 3, 3, 3, 3, 4, 5, 6, 7, 8, 9, 10, 11}};

/* Bits of one residual block (levels in scan order), -1 when a level cannot be coded */
static int cavlc_bits(const int *lv, int max, int nc, int *tc_out)
{
    int tc = 0, t1 = 0, last = -1;
    for (int i = 0; i < max; i++)
        if (lv[i]) {
            tc++;
            last = i;
        }
    for (int i = last; i >= 0 && t1 < 3; i--) {
        if (!lv[i])
            continue;
        if (lv[i] == 1 || lv[i] == -1)
            t1++;
        else
            break;
    }
    *tc_out = tc;
    int bits;
    if (nc == -1)
        bits = coeff_token_dc[t1][tc];
    else if (nc >= 8)
        bits = 6;
    else
        bits = coeff_token_len[nc < 2 ? 0 : nc < 4 ? 1 : 2][t1][tc];
    if (tc == 0)
        return bits;
    bits += t1;
    int suffix = (tc > 10 && t1 < 3) ? 1 : 0;
    int seen = 0, first = 1;
    for (int i = last; i >= 0; i--) {
        if (!lv[i])
            continue;
        seen++;
        if (seen <= t1)
            continue;
        int a = abs(lv[i]);
        int code = lv[i] > 0 ? 2 * a - 2 : 2 * a - 1;
        if (first && t1 < 3)
            code -= 2;
        first = 0;
        if (suffix == 0) {
            if (code < 14)
                bits += code + 1;
            else if (code < 30)
                bits += 19;
            else {
                if (code - 30 >= 4096)
                    return -1;
                bits += 28;
            }
        } else {
            if (code < (15 << suffix))
                bits += (code >> suffix) + 1 + suffix;
            else {
                if (code - (15 << suffix) >= 4096)
                    return -1;
                bits += 28;
            }
        }
        if (suffix == 0)
            suffix = 1;
        if (a > (3 << (suffix - 1)) && suffix < 6)
            suffix++;
    }
    int tz = last + 1 - tc;
    if (tc < max)
        bits += (nc == -1) ? total_zeros_dc[tc - 1][tz] : total_zeros_len[tc - 1][tz];
    int zl = tz;
    int seen2 = 0;
    for (int i = last; i >= 0 && zl > 0; i--) {
        if (!lv[i])
            continue;
        seen2++;
        if (seen2 == tc)
            break;
        int run = 0;
        for (int j = i - 1; j >= 0 && !lv[j]; j--)
            run++;
        bits += run_before_len[zl > 6 ? 6 : zl - 1][run];
        zl -= run;
    }
    return bits;
}

/* INVERSE TRANSFORMS (ITU-T H.264 clause 8.5) */
static int range_faults;
static int rng16(int v)
{
    if (v < -32768 || v > 32767)
        range_faults++;
    return v;
}

static void idct4(int c[16], int r[16])
{
    int t[16];
    for (int i = 0; i < 16; i++)
        rng16(c[i]);
    for (int i = 0; i < 4; i++) {
        int e = rng16(c[4 * i] + c[4 * i + 2]), f = rng16(c[4 * i] - c[4 * i + 2]);
        int g = rng16((c[4 * i + 1] >> 1) - c[4 * i + 3]), h = rng16(c[4 * i + 1] + (c[4 * i + 3] >> 1));
        t[4 * i] = rng16(e + h);
        t[4 * i + 1] = rng16(f + g);
        t[4 * i + 2] = rng16(f - g);
        t[4 * i + 3] = rng16(e - h);
    }
    for (int j = 0; j < 4; j++) {
        int e = rng16(t[j] + t[8 + j]), f = rng16(t[j] - t[8 + j]);
        int g = rng16((t[4 + j] >> 1) - t[12 + j]), h = rng16(t[4 + j] + (t[12 + j] >> 1));
        rng16(e + h);
        rng16(f + g);
        rng16(f - g);
        rng16(e - h);
        r[j] = (e + h + 32) >> 6;
        r[4 + j] = (f + g + 32) >> 6;
        r[8 + j] = (f - g + 32) >> 6;
        r[12 + j] = (e - h + 32) >> 6;
    }
}

static int pos_class(int i)
{
    int x = i & 3, y = i >> 2;
    if (!(x & 1) && !(y & 1))
        return 0;
    if ((x & 1) && (y & 1))
        return 1;
    return 2;
}

/* Residual of one 4x4 block: levels in scan order, dc < 0x7fffffff replaces the DC term */
/* FORWARD PATH */
static const int mf_tab[6][3] = {{13107, 5243, 8066}, {11916, 4660, 7490}, {10082, 4194, 6554},
                                 {9362, 3647, 5825},  {8192, 3355, 5243}, {7282, 2893, 4559}};

static int quant1(int c, int mf, int qbits, int f)
{
    int a = c < 0 ? -c : c;
    int v = (int)(((long long)a * mf + f) >> qbits);
    return c < 0 ? -v : v;
}

/* Core transform of one residual block; the raw DC goes out, the levels in zig-zag scan */
static void forward4(const int x[16], int qp, int intra, int ac_only, int zz[16], int *dc)
{
    int t[16], c[16];
    for (int i = 0; i < 4; i++) {
        const int *r = x + 4 * i;
        t[4 * i] = r[0] + r[1] + r[2] + r[3];
        t[4 * i + 1] = 2 * r[0] + r[1] - r[2] - 2 * r[3];
        t[4 * i + 2] = r[0] - r[1] - r[2] + r[3];
        t[4 * i + 3] = r[0] - 2 * r[1] + 2 * r[2] - r[3];
    }
    for (int j = 0; j < 4; j++) {
        c[j] = t[j] + t[4 + j] + t[8 + j] + t[12 + j];
        c[4 + j] = 2 * t[j] + t[4 + j] - t[8 + j] - 2 * t[12 + j];
        c[8 + j] = t[j] - t[4 + j] - t[8 + j] + t[12 + j];
        c[12 + j] = t[j] - 2 * t[4 + j] + 2 * t[8 + j] - t[12 + j];
    }
    /* AC-only blocks hold scan positions 1 to 15 in elements 0 to 14 */
    int qbits = 15 + qp / 6, f = (1 << qbits) / (intra ? 3 : 6);
    zz[15] = 0;
    for (int k = ac_only ? 1 : 0; k < 16; k++) {
        int pos = zigzag[k], i = pos >> 2, j = pos & 3;
        int cls = (!(i & 1) && !(j & 1)) ? 0 : ((i & 1) && (j & 1)) ? 1 : 2;
        zz[ac_only ? k - 1 : k] = quant1(c[pos], mf_tab[qp % 6][cls], qbits, f);
    }
    *dc = c[0];
}

static void residual4(const int *lv, int ac, int qp, int has_dc, int dc, int out[16])
{
    int c[16] = {0};
    for (int k = 0; k < 16; k++) {
        int v;
        if (ac)
            v = (k == 0) ? 0 : lv[k - 1];
        else
            v = lv[k];
        c[zigzag[k]] = v;
    }
    int d[16];
    for (int i = 0; i < 16; i++)
        d[i] = (c[i] * vtab[qp % 6][pos_class(i)]) << (qp / 6);
    if (has_dc)
        d[0] = dc;
    idct4(d, out);
}

/* NEIGHBOURS */
static int mb_avail(int mbx, int mby, int cx, int cy)
{
    if (mbx < 0 || mby < 0 || mbx >= wmb || mby >= hmb)
        return 0;
    if (!mb_done[mby][mbx])
        return 0;
    return mb_slice[mby][mbx] == mb_slice[cy][cx];
}

/* Availability of a 4x4 luma block position in frame 4x4 units, for the current MB being decoded */
static int cur_decoded[16];
static int cur_mbx, cur_mby;
static int blk_index(int x, int y) { return (y >> 1) * 8 + (x >> 1) * 4 + (y & 1) * 2 + (x & 1); }

static int blk4_avail(int bx, int by)
{
    int mx = bx >> 2, my = by >> 2;
    if (bx < 0 || by < 0 || bx >= 4 * wmb || by >= 4 * hmb)
        return 0;
    if (mx == cur_mbx && my == cur_mby)
        return cur_decoded[blk_index(bx & 3, by & 3)];
    return mb_avail(mx, my, cur_mbx, cur_mby);
}

static int nc_luma(int bx, int by)
{
    int aa = blk4_avail(bx - 1, by), ab = blk4_avail(bx, by - 1);
    int na = aa ? tc_y[by][bx - 1] : 0, nb = ab ? tc_y[by - 1][bx] : 0;
    if (aa && ab)
        return (na + nb + 1) >> 1;
    if (aa)
        return na;
    if (ab)
        return nb;
    return 0;
}

static int nc_chroma(int p, int cx, int cy)
{
    int mx = cx >> 1, my = cy >> 1;
    int aa = ((cx & 1) ? 1 : mb_avail(mx - 1, my, cur_mbx, cur_mby));
    int ab = ((cy & 1) ? 1 : mb_avail(mx, my - 1, cur_mbx, cur_mby));
    int na = aa ? tc_c[p][cy][cx - 1] : 0, nb = ab ? tc_c[p][cy - 1][cx] : 0;
    if (aa && ab)
        return (na + nb + 1) >> 1;
    if (aa)
        return na;
    if (ab)
        return nb;
    return 0;
}

/* MOTION VECTOR PREDICTION (ITU-T H.264 clause 8.4.1.3) */
typedef struct {
    int avail, ref, x, y;
} nbmv_t;

static nbmv_t nb_at(int bx, int by)
{
    nbmv_t n = {0, -1, 0, 0};
    if (!blk4_avail(bx, by))
        return n;
    n.avail = 1;
    int mx = bx >> 2, my = by >> 2;
    int inter = (mx == cur_mbx && my == cur_mby) ? 1 : mb_inter[my][mx];
    if (inter) {
        n.ref = 0;
        n.x = mv_x[by][bx];
        n.y = mv_y[by][bx];
    }
    return n;
}

static void mvp(int bx, int by, int w, int shape, int *px, int *py)
{
    nbmv_t a = nb_at(bx - 1, by), b = nb_at(bx, by - 1), c = nb_at(bx + w, by - 1);
    if (!c.avail)
        c = nb_at(bx - 1, by - 1);
    if (shape == 1 && b.ref == 0) {
        *px = b.x;
        *py = b.y;
        return;
    }
    if (shape == 2 && a.ref == 0) {
        *px = a.x;
        *py = a.y;
        return;
    }
    if (shape == 3 && a.ref == 0) {
        *px = a.x;
        *py = a.y;
        return;
    }
    if (shape == 4 && c.ref == 0) {
        *px = c.x;
        *py = c.y;
        return;
    }
    if (!b.avail && !c.avail && a.avail) {
        b = a;
        c = a;
    }
    int na = a.ref == 0, nb = b.ref == 0, ncc = c.ref == 0;
    if (na + nb + ncc == 1) {
        nbmv_t s = na ? a : nb ? b : c;
        *px = s.x;
        *py = s.y;
        return;
    }
    *px = median3(a.x, b.x, c.x);
    *py = median3(a.y, b.y, c.y);
}

static void skip_mv(int *px, int *py)
{
    int bx = 4 * cur_mbx, by = 4 * cur_mby;
    nbmv_t a = nb_at(bx - 1, by), b = nb_at(bx, by - 1);
    if (!a.avail || !b.avail || (a.ref == 0 && a.x == 0 && a.y == 0) || (b.ref == 0 && b.x == 0 && b.y == 0)) {
        *px = 0;
        *py = 0;
        return;
    }
    mvp(bx, by, 4, 0, px, py);
}

/* INTER PREDICTION (ITU-T H.264 clause 8.4.2.2) */
static int refy(int x, int y) { return ref[0][clip3(0, height - 1, y)][clip3(0, width - 1, x)]; }
static int tap6(int a, int b, int c, int d, int e, int f) { return a - 5 * b + 20 * c + 20 * d - 5 * e + f; }
static int half_h1(int x, int y) { return tap6(refy(x - 2, y), refy(x - 1, y), refy(x, y), refy(x + 1, y), refy(x + 2, y), refy(x + 3, y)); }
static int half_v1(int x, int y) { return tap6(refy(x, y - 2), refy(x, y - 1), refy(x, y), refy(x, y + 1), refy(x, y + 2), refy(x, y + 3)); }
static int half_b(int x, int y) { return clip1((half_h1(x, y) + 16) >> 5); }
static int half_h(int x, int y) { return clip1((half_v1(x, y) + 16) >> 5); }
static int half_j(int x, int y)
{
    int j1 = tap6(half_h1(x, y - 2), half_h1(x, y - 1), half_h1(x, y), half_h1(x, y + 1), half_h1(x, y + 2), half_h1(x, y + 3));
    return clip1((j1 + 512) >> 10);
}

static int luma_sample(int x, int y, int fx, int fy)
{
    int G = refy(x, y);
    switch (fy * 4 + fx) {
    case 0: return G;
    case 1: return (G + half_b(x, y) + 1) >> 1;
    case 2: return half_b(x, y);
    case 3: return (refy(x + 1, y) + half_b(x, y) + 1) >> 1;
    case 4: return (G + half_h(x, y) + 1) >> 1;
    case 5: return (half_b(x, y) + half_h(x, y) + 1) >> 1;
    case 6: return (half_b(x, y) + half_j(x, y) + 1) >> 1;
    case 7: return (half_b(x, y) + half_h(x + 1, y) + 1) >> 1;
    case 8: return half_h(x, y);
    case 9: return (half_h(x, y) + half_j(x, y) + 1) >> 1;
    case 10: return half_j(x, y);
    case 11: return (half_j(x, y) + half_h(x + 1, y) + 1) >> 1;
    case 12: return (refy(x, y + 1) + half_h(x, y) + 1) >> 1;
    case 13: return (half_h(x, y) + half_b(x, y + 1) + 1) >> 1;
    case 14: return (half_j(x, y) + half_b(x, y + 1) + 1) >> 1;
    default: return (half_h(x + 1, y) + half_b(x, y + 1) + 1) >> 1;
    }
}

static int chroma_sample(int p, int xc, int yc, int mvx, int mvy)
{
    int px = 8 * xc + mvx, py = 8 * yc + mvy;
    int xi = px >> 3, yi = py >> 3, fx = px & 7, fy = py & 7;
    int cw = width / 2 - 1, ch = height / 2 - 1;
    int A = ref[1 + p][clip3(0, ch, yi)][clip3(0, cw, xi)];
    int B = ref[1 + p][clip3(0, ch, yi)][clip3(0, cw, xi + 1)];
    int C = ref[1 + p][clip3(0, ch, yi + 1)][clip3(0, cw, xi)];
    int D = ref[1 + p][clip3(0, ch, yi + 1)][clip3(0, cw, xi + 1)];
    return ((8 - fx) * (8 - fy) * A + fx * (8 - fy) * B + (8 - fx) * fy * C + fx * fy * D + 32) >> 6;
}

/* Prediction of the whole MB from per-4x4 vectors in frame arrays */
static void inter_pred(int mbx, int mby, uint8_t py[16][16], uint8_t pc[2][8][8])
{
    for (int y = 0; y < 16; y++)
        for (int x = 0; x < 16; x++) {
            int bx = 4 * mbx + x / 4, by = 4 * mby + y / 4;
            int vx = mv_x[by][bx], vy = mv_y[by][bx];
            int ax = 16 * mbx + x, ay = 16 * mby + y;
            py[y][x] = luma_sample(ax + (vx >> 2), ay + (vy >> 2), vx & 3, vy & 3);
        }
    for (int p = 0; p < 2; p++)
        for (int y = 0; y < 8; y++)
            for (int x = 0; x < 8; x++) {
                int bx = 4 * mbx + x / 2, by = 4 * mby + y / 2;
                pc[p][y][x] = chroma_sample(p, 8 * mbx + x, 8 * mby + y, mv_x[by][bx], mv_y[by][bx]);
            }
}

/* INTRA PREDICTION (ITU-T H.264 clause 8.3) */
static void intra16(int mode, int mbx, int mby, uint8_t out[16][16], int *ok)
{
    int la = mb_avail(mbx - 1, mby, mbx, mby), ta = mb_avail(mbx, mby - 1, mbx, mby);
    int ca = mb_avail(mbx - 1, mby - 1, mbx, mby);
    int X = 16 * mbx, Y = 16 * mby;
    int T[16], L[16], M = 0;
    for (int i = 0; i < 16; i++) {
        T[i] = ta ? rec[0][Y - 1][X + i] : 0;
        L[i] = la ? rec[0][Y + i][X - 1] : 0;
    }
    if (ca)
        M = rec[0][Y - 1][X - 1];
    *ok = 1;
    if (mode == 0 && !ta)
        *ok = 0;
    if (mode == 1 && !la)
        *ok = 0;
    if (mode == 3 && !(ta && la && ca))
        *ok = 0;
    if (!*ok)
        return;
    int st = 0, sl = 0;
    for (int i = 0; i < 16; i++) {
        st += T[i];
        sl += L[i];
    }
    int H = 0, V = 0;
    for (int i = 0; i < 8; i++) {
        H += (i + 1) * (T[8 + i] - (6 - i >= 0 ? T[6 - i] : M));
        V += (i + 1) * (L[8 + i] - (6 - i >= 0 ? L[6 - i] : M));
    }
    int a = 16 * (L[15] + T[15]), b = (5 * H + 32) >> 6, c = (5 * V + 32) >> 6;
    for (int y = 0; y < 16; y++)
        for (int x = 0; x < 16; x++) {
            int v;
            if (mode == 0)
                v = T[x];
            else if (mode == 1)
                v = L[y];
            else if (mode == 2)
                v = (ta && la) ? (st + sl + 16) >> 5 : la ? (sl + 8) >> 4 : ta ? (st + 8) >> 4 : 128;
            else
                v = clip1((a + b * (x - 7) + c * (y - 7) + 16) >> 5);
            out[y][x] = v;
        }
}

static void intra_chroma(int mode, int mbx, int mby, uint8_t out[2][8][8], int *ok)
{
    int la = mb_avail(mbx - 1, mby, mbx, mby), ta = mb_avail(mbx, mby - 1, mbx, mby);
    int ca = mb_avail(mbx - 1, mby - 1, mbx, mby);
    int X = 8 * mbx, Y = 8 * mby;
    *ok = 1;
    if (mode == 1 && !la)
        *ok = 0;
    if (mode == 2 && !ta)
        *ok = 0;
    if (mode == 3 && !(ta && la && ca))
        *ok = 0;
    if (!*ok)
        return;
    for (int p = 0; p < 2; p++) {
        int T[8], L[8], M = ca ? rec[1 + p][Y - 1][X - 1] : 0;
        for (int i = 0; i < 8; i++) {
            T[i] = ta ? rec[1 + p][Y - 1][X + i] : 0;
            L[i] = la ? rec[1 + p][Y + i][X - 1] : 0;
        }
        int H = 0, V = 0;
        for (int i = 0; i < 4; i++) {
            H += (i + 1) * (T[4 + i] - (2 - i >= 0 ? T[2 - i] : M));
            V += (i + 1) * (L[4 + i] - (2 - i >= 0 ? L[2 - i] : M));
        }
        int a = 16 * (L[7] + T[7]), b = (34 * H + 32) >> 6, c = (34 * V + 32) >> 6;
        for (int y = 0; y < 8; y++)
            for (int x = 0; x < 8; x++) {
                int v;
                if (mode == 0) {
                    int bx = x / 4, by = y / 4, s1 = 0, s2 = 0;
                    for (int i = 0; i < 4; i++) {
                        s1 += T[4 * bx + i];
                        s2 += L[4 * by + i];
                    }
                    if (bx == by) {
                        v = (ta && la) ? (s1 + s2 + 4) >> 3 : la ? (s2 + 2) >> 2 : ta ? (s1 + 2) >> 2 : 128;
                    } else if (bx == 1) {
                        v = ta ? (s1 + 2) >> 2 : la ? (s2 + 2) >> 2 : 128;
                    } else {
                        v = la ? (s2 + 2) >> 2 : ta ? (s1 + 2) >> 2 : 128;
                    }
                } else if (mode == 1)
                    v = L[y];
                else if (mode == 2)
                    v = T[x];
                else
                    v = clip1((a + b * (x - 3) + c * (y - 3) + 16) >> 5);
                out[p][y][x] = v;
            }
    }
}

static int intra4(int mode, int bx, int by, uint8_t out[16])
{
    int X = 4 * bx, Y = 4 * by;
    int ta = blk4_avail(bx, by - 1), la = blk4_avail(bx - 1, by), ca = blk4_avail(bx - 1, by - 1);
    int ra = blk4_avail(bx + 1, by - 1);
    int T[8], L[4], M;
    for (int i = 0; i < 4; i++) {
        T[i] = ta ? rec[0][Y - 1][X + i] : 0;
        L[i] = la ? rec[0][Y + i][X - 1] : 0;
    }
    for (int i = 4; i < 8; i++)
        T[i] = ra ? rec[0][Y - 1][X + i] : T[3];
    M = ca ? rec[0][Y - 1][X - 1] : 0;
    int ok = 1;
    if ((mode == 0 || mode == 3 || mode == 7) && !ta)
        ok = 0;
    if ((mode == 1 || mode == 8) && !la)
        ok = 0;
    if ((mode == 4 || mode == 5 || mode == 6) && !(ta && la && ca))
        ok = 0;
    if (!ok)
        return 0;
#define PT(i) ((i) < 0 ? M : T[i])
#define PL(i) ((i) < 0 ? M : L[i])
    for (int y = 0; y < 4; y++)
        for (int x = 0; x < 4; x++) {
            int v = 0;
            switch (mode) {
            case 0: v = T[x]; break;
            case 1: v = L[y]; break;
            case 2: {
                int s1 = T[0] + T[1] + T[2] + T[3], s2 = L[0] + L[1] + L[2] + L[3];
                v = (ta && la) ? (s1 + s2 + 4) >> 3 : la ? (s2 + 2) >> 2 : ta ? (s1 + 2) >> 2 : 128;
                break;
            }
            case 3:
                v = (x == 3 && y == 3) ? (T[6] + 3 * T[7] + 2) >> 2 : (T[x + y] + 2 * T[x + y + 1] + T[x + y + 2] + 2) >> 2;
                break;
            case 4:
                if (x > y)
                    v = (PT(x - y - 2) + 2 * PT(x - y - 1) + T[x - y] + 2) >> 2;
                else if (x < y)
                    v = (PL(y - x - 2) + 2 * PL(y - x - 1) + L[y - x] + 2) >> 2;
                else
                    v = (T[0] + 2 * M + L[0] + 2) >> 2;
                break;
            case 5: {
                int z = 2 * x - y;
                if (z >= 0 && !(z & 1))
                    v = (PT(x - (y >> 1) - 1) + T[x - (y >> 1)] + 1) >> 1;
                else if (z > 0)
                    v = (PT(x - (y >> 1) - 2) + 2 * PT(x - (y >> 1) - 1) + T[x - (y >> 1)] + 2) >> 2;
                else if (z == -1)
                    v = (L[0] + 2 * M + T[0] + 2) >> 2;
                else
                    v = (PL(y - 1) + 2 * PL(y - 2) + PL(y - 3) + 2) >> 2;
                break;
            }
            case 6: {
                int z = 2 * y - x;
                if (z >= 0 && !(z & 1))
                    v = (PL(y - (x >> 1) - 1) + L[y - (x >> 1)] + 1) >> 1;
                else if (z > 0)
                    v = (PL(y - (x >> 1) - 2) + 2 * PL(y - (x >> 1) - 1) + L[y - (x >> 1)] + 2) >> 2;
                else if (z == -1)
                    v = (L[0] + 2 * M + T[0] + 2) >> 2;
                else
                    v = (PT(x - 1) + 2 * PT(x - 2) + PT(x - 3) + 2) >> 2;
                break;
            }
            case 7:
                if (!(y & 1))
                    v = (T[x + (y >> 1)] + T[x + (y >> 1) + 1] + 1) >> 1;
                else
                    v = (T[x + (y >> 1)] + 2 * T[x + (y >> 1) + 1] + T[x + (y >> 1) + 2] + 2) >> 2;
                break;
            default: {
                int z = x + 2 * y;
                if (z > 5)
                    v = L[3];
                else if (z == 5)
                    v = (L[2] + 3 * L[3] + 2) >> 2;
                else if (!(z & 1))
                    v = (L[y + (x >> 1)] + L[y + (x >> 1) + 1] + 1) >> 1;
                else
                    v = (L[y + (x >> 1)] + 2 * L[y + (x >> 1) + 1] + L[y + (x >> 1) + 2] + 2) >> 2;
                break;
            }
            }
            out[4 * y + x] = v;
        }
#undef PT
#undef PL
    return 1;
}

/* FRAME SET-UP */
void md_c_frame(int seed, int w, int h, int pf, int qp, int cqp, int idr, int idrid, int fnum, int idc, int alpha,
                int beta, int noise, int smax, int epres)
{
    slice_max = smax;
    ep_res = epres;
    slices = 0;
    oversize_slices = 0;
    pcm_mbs = 0;
    wmb = w;
    hmb = h;
    width = 16 * w;
    height = 16 * h;
    pframe = pf;
    frame_qp = qp;
    cqp_offset = cqp;
    is_idr = idr;
    idr_id = idrid;
    frame_num = fnum;
    dbf_idc = idc;
    dbf_alpha = alpha;
    dbf_beta = beta;
    rng_state = (uint32_t)seed * 2654435761u + 1;
    static_scene = (noise == 0 || noise == 253);
    /* Smooth gradients with texture and noise, the reference is the source moved by (3, -2) */
    int gx = rnd() % 7, gy = rnd() % 7;
    for (int p = 0; p < 3; p++) {
        int pw = p ? width / 2 : width, ph = p ? height / 2 : height;
        for (int y = 0; y < ph + 8; y++)
            for (int x = 0; x < pw + 8; x++) {
                int v = 40 + ((x * gx + y * gy) & 127) + (((x >> 2) ^ (y >> 3)) & 3) * 8 + (int)(rnd() % (noise + 1));
                if (((x >> 3) + (y >> 3)) % 5 == 0)
                    v = 255 - v;
                v = clip1(v);
                /* A pixel checkerboard in alternate 4x4 blocks drives the inverse transform to its range limit */
                if (noise >= 253 && (((x >> 2) + (y >> 2)) & 1))
                    v = ((x + y) & 1) ? 255 : 0;
                int moving = noise != 0 && noise != 253;
                int sx = moving ? x - (p ? 1 : 3) : x, sy = moving ? y + (p ? 1 : 2) : y;
                if (y < ph && x < pw)
                    src[p][y][x] = v;
                if (sy >= 0 && sx >= 0 && sy < ph && sx < pw)
                    ref[p][sy][sx] = noise ? clip1(v + (int)(rnd() % 5) - 2) : v;
                /* The reference in the inverse pattern makes inter residuals reach +-255 */
                if (noise == 253 && y < ph && x < pw)
                    ref[p][y][x] = 255 - v;
            }
        for (int y = 0; y < ph; y++)
            for (int x = 0; x < pw; x++)
                if (noise && noise != 253 && ((y < 2 && !p) || (x >= pw - 3 && !p) || (p && (y < 1 || x >= pw - 1))))
                    ref[p][y][x] = clip1(src[p][y][x] + 3);
    }
    /* Independent white noise in the source and the reference */
    if (noise == 252)
        for (int p = 0; p < 3; p++)
            for (int y = 0; y < (p ? height / 2 : height); y++)
                for (int x = 0; x < (p ? width / 2 : width); x++) {
                    src[p][y][x] = rnd() & 255;
                    ref[p][y][x] = rnd() & 255;
                }
    memset(mb_done, 0, sizeof mb_done);
    memset(mb_slice, 0, sizeof mb_slice);
    qp_pred = qp;
    skip_run = 0;
    slice_index = 0;
    slice_first = 0;
    slice_bits = -1;
}

int md_c_src(int p, int x, int y) { return src[p][y][x]; }

/* Window sample: luma, or interleaved Cb Cr bytes, clamped to the picture */
int md_c_win(int chroma, int mbx, int mby, int dy, int dx, int j)
{
    if (!chroma)
        return refy(16 * mbx + dx + j, 16 * mby + dy);
    int b = 16 * mbx + dx + j;
    int c = b >> 1, p = b & 1;
    return ref[1 + p][clip3(0, height / 2 - 1, 8 * mby + dy)][clip3(0, width / 2 - 1, c)];
}

/* FME candidates for the MB about to be fed, with the exact P_Skip vector for early skip */
void md_c_gen_fme(int mbx, int mby, int eskip_mode)
{
    cur_mbx = mbx;
    cur_mby = mby;
    memset(cur_decoded, 0, sizeof cur_decoded);
    for (int c = 0; c < 4; c++) {
        int base_x = (rnd() & 1) ? -12 : (int)(rnd() % 65) - 32;
        int base_y = (rnd() & 1) ? 8 : (int)(rnd() % 41) - 20;
        if (static_scene) {
            base_x = (c == 0) ? 0 : (int)(rnd() % 9) - 4;
            base_y = (c == 0) ? 0 : (int)(rnd() % 9) - 4;
        }
        for (int b = 0; b < 16; b++) {
            int bx = b & 3, by = b >> 2, part;
            if (c == 0)
                part = 0;
            else if (c == 1)
                part = by >> 1;
            else if (c == 2)
                part = bx >> 1;
            else
                part = (by >> 1) * 2 + (bx >> 1) + 4 * ((by & 1) * 2 + (bx & 1));
            uint32_t hsh = (uint32_t)(part * 2654435761u) ^ (uint32_t)(mbx * 97 + mby * 31 + c * 7);
            fc_mv[c][b][0] = base_x + (int)(hsh % 5) - 2;
            fc_mv[c][b][1] = base_y + (int)((hsh >> 8) % 5) - 2;
        }
        fc_cost[c] = rnd() % 3000;
    }
    /* 8x8 candidate vectors follow its sub-types */
    fc_sub = rnd() & 0xff;
    for (int k = 0; k < 4; k++) {
        int st = (fc_sub >> (2 * k)) & 3;
        int x0 = (k & 1) * 2, y0 = (k >> 1) * 2;
        for (int dy = 0; dy < 2; dy++)
            for (int dx = 0; dx < 2; dx++) {
                int b = 4 * (y0 + dy) + x0 + dx;
                int sb = 4 * y0 + x0;
                if (st == 1)
                    sb = 4 * (y0 + dy) + x0;
                if (st == 2)
                    sb = 4 * y0 + x0 + dx;
                if (st == 3)
                    sb = b;
                if (sb != b) {
                    fc_mv[3][b][0] = fc_mv[3][sb][0];
                    fc_mv[3][b][1] = fc_mv[3][sb][1];
                }
            }
    }
    /* Predictions */
    for (int c = 0; c < 4; c++) {
        int keep_x[16], keep_y[16];
        for (int b = 0; b < 16; b++) {
            int bx = 4 * mbx + (b & 3), by = 4 * mby + (b >> 2);
            keep_x[b] = mv_x[by][bx];
            keep_y[b] = mv_y[by][bx];
            mv_x[by][bx] = fc_mv[c][b][0];
            mv_y[by][bx] = fc_mv[c][b][1];
        }
        uint8_t py[16][16], pc[2][8][8];
        inter_pred(mbx, mby, py, pc);
        memcpy(fc_pred[c][0], py, 256);
        for (int y = 0; y < 8; y++)
            for (int x = 0; x < 8; x++) {
                fc_pred[c][1][y][2 * x] = pc[0][y][x];
                fc_pred[c][1][y][2 * x + 1] = pc[1][y][x];
            }
        for (int b = 0; b < 16; b++) {
            int bx = 4 * mbx + (b & 3), by = 4 * mby + (b >> 2);
            mv_x[by][bx] = keep_x[b];
            mv_y[by][bx] = keep_y[b];
        }
    }
    int sx, sy;
    skip_mv(&sx, &sy);
    fr_eskip = 0;
    fr_skipmv[0] = sx;
    fr_skipmv[1] = sy;
    if (eskip_mode == 1)
        fr_eskip = 1;
    if (eskip_mode == 2) {
        fr_eskip = 1;
        fr_skipmv[0] = sx + 4;
    }
}

int md_c_fc_mv(int c, int b, int comp) { return fc_mv[c][b][comp] & 0x3ff; }
int md_c_fc_cost(int c) { return fc_cost[c]; }
int md_c_fc_sub(void) { return fc_sub; }
int md_c_fc_pred(int c, int chroma, int row, int j) { return fc_pred[c][chroma][row][j]; }
int md_c_eskip(void) { return fr_eskip; }
int md_c_skipmv(int comp) { return fr_skipmv[comp] & 0x3ff; }

static int slice_header_bits(int first_mb, int qp)
{
    int b = ue_len(first_mb) + ue_len(pframe ? 5 : 7) + 1 + 16;
    if (is_idr)
        b += ue_len(idr_id) + 2;
    else
        b += 1;
    if (pframe)
        b += 2;
    b += se_len(qp - 26) + ue_len(dbf_idc);
    if (dbf_idc != 1)
        b += se_len(dbf_alpha) + se_len(dbf_beta);
    return b;
}

/* Closed size of the slice that ends before MB next */
static int last_oversize;
static int mbx, mby;
static int errors;
static void close_slice(int next, int run)
{
    int bits = slice_bits + (run ? ue_len(run) : 0) + 1;
    int bytes = 1 + (bits + 7) / 8;
    slices++;
    if (slice_max == 0)
        return;
    if (next - slice_first == 1 && last_oversize) {
        oversize_slices++;
        if (bytes <= slice_max - ep_res) {
            printf("md model: slice %d flagged oversize at %d bytes\n", slice_index, bytes);
            errors++;
        }
    } else if (bytes > slice_max - ep_res) {
        printf("md model: slice %d of %d bytes over the limit %d\n", slice_index, bytes, slice_max - ep_res);
        errors++;
    }
}

int md_c_slices(void) { return slices; }
int md_c_pcm_mbs(void) { return pcm_mbs; }
int md_c_oversize_slices(void) { return oversize_slices; }

/* CHECK ONE MACROBLOCK OUTPUT */
#define CHECK(cond, ...)                                                                                               \
    do {                                                                                                               \
        if (!(cond)) {                                                                                                 \
            if (errors < 40) {                                                                                         \
                printf("md model: MB (%d,%d): ", mbx, mby);                                                            \
                printf(__VA_ARGS__);                                                                                   \
                printf("\n");                                                                                          \
            }                                                                                                          \
            errors++;                                                                                                  \
        }                                                                                                              \
    } while (0)

#define R_SKIP 0
#define R_INTRA 1
#define R_I16 2
#define R_PCM 3

/* LAMBDA_MODE_Q4 from its definition, without the math library */
static long long lambda_mode_q4(int qp)
{
    static const double third[3] = {1.0, 1.2599210498948732, 1.5874010519681994};
    int e = qp - 12;
    int k = e >= 0 ? e / 3 : -((-e + 2) / 3);
    double v = 16.0 * 0.85 * third[e - 3 * k];
    for (; k > 0; k--)
        v *= 2.0;
    for (; k < 0; k++)
        v /= 2.0;
    long long r = (long long)(v + 0.5);
    return r < 1 ? 1 : r;
}

static long long mb_ssd(uint8_t y16[16][16], uint8_t c8[2][8][8])
{
    long long d = 0;
    for (int y = 0; y < 16; y++)
        for (int x = 0; x < 16; x++) {
            int e = y16[y][x] - src[0][16 * mby + y][16 * mbx + x];
            d += e * e;
        }
    for (int p = 0; p < 2; p++)
        for (int y = 0; y < 8; y++)
            for (int x = 0; x < 8; x++) {
                int e = c8[p][y][x] - src[1 + p][8 * mby + y][8 * mbx + x];
                d += e * e;
            }
    return d;
}

void md_c_dqp_max(int dqp)
{
    dqp_max = dqp;
}

int md_c_check(int cmbx, int cmby, int last, int reqqp, const svBitVecVal *hdr, const svBitVecVal *par,
               const svBitVecVal *lvl, const svBitVecVal *rrow, int *est_out)
{
    int e0 = errors;
    range_faults = 0;
    mbx = cmbx;
    mby = cmby;
    int n = mby * wmb + mbx;
    cur_mbx = mbx;
    cur_mby = mby;
    memset(cur_decoded, 0, sizeof cur_decoded);
    int skip = getbit(hdr, R_SKIP), intra = getbit(hdr, R_INTRA), i16 = getbit(hdr, R_I16), pcm = getbit(hdr, R_PCM);
    int s_start0 = getbit(hdr, 102), oversize = getbit(hdr, 807);
    if (n == 0) {
        slice_bits = slice_header_bits(0, frame_qp);
        slice_first = 0;
    } else if (s_start0) {
        /* The previous slice closes with the skips pending before this MB */
        int er = getu(hdr, 118, 14);
        CHECK(slice_max != 0, "new slice without a slice limit");
        CHECK(er == (pframe ? skip_run : 0), "closing run of the previous slice %d, expected %d", er, skip_run);
        CHECK(getu(hdr, 145, 8) == (er ? ue_len(er) : 0), "closing run bits of the previous slice");
        close_slice(n, er);
        slice_index++;
        slice_first = n;
        skip_run = 0;
        qp_pred = frame_qp;
        slice_bits = slice_header_bits(n, frame_qp);
    }

    /* Requested QP bounded to DQP_MAX around QP_pred */
    int rcqp = clip3(qp_pred - dqp_max < 0 ? 0 : qp_pred - dqp_max, qp_pred + dqp_max > 51 ? 51 : qp_pred + dqp_max, reqqp);
    mb_slice[mby][mbx] = slice_index;
    int mbtype = getu(hdr, 4, 5), sub = getu(hdr, 9, 8), cmode = getu(hdr, 81, 2), cbp = getu(hdr, 83, 6);
    int dqp = gets(hdr, 89, 7), qp_rec = getu(hdr, 96, 6), s_start = getbit(hdr, 102), s_end = getbit(hdr, 103);
    int run_rec = getu(hdr, 104, 14), end_run = getu(hdr, 118, 14), est = getu(hdr, 132, 13);
    int end_bits = getu(hdr, 145, 8), nmvd = getu(hdr, 153, 5);
    *est_out = est;
    int lv[27][16];
    for (int b = 0; b < 27; b++)
        for (int i = 0; i < 16; i++)
            lv[b][i] = gets(lvl, 256 * b + 16 * i, 16);

    CHECK(s_start == (n == 0 || n == slice_first), "slice start %d", s_start);
    CHECK(s_end == last, "slice end %d", s_end);
    if (pframe == 0)
        CHECK(!skip, "skip in an I slice");
    if (!skip)
        CHECK(run_rec == (pframe ? skip_run : 0), "skip run %d, expected %d", run_rec, skip_run);

    uint8_t py[16][16], pc[2][8][8];
    int res_y[16][16] = {{0}}, res_c[2][8][8] = {{{0}}};
    int qp = qp_pred, has_dqp = 0;
    int bits = 0, layer = 0;
    int blk_tc[27] = {0};
    int mt = mbtype;
    if (pframe && !skip)
        bits += ue_len(skip_run);
    int intra_mb = intra || pcm;
    if (pframe && !skip && !intra_mb)
        CHECK(mt <= 3, "P mb_type %d", mt);
    if (intra_mb && pframe)
        mt -= 5;

    for (int b = 0; b < 16; b++) {
        int bx = 4 * mbx + (b & 3), by = 4 * mby + (b >> 2);
        mv_x[by][bx] = 0;
        mv_y[by][bx] = 0;
        i4m[by][bx] = 2;
    }

    if (skip) {
        int sx, sy;
        skip_mv(&sx, &sy);
        for (int b = 0; b < 16; b++) {
            int bx = 4 * mbx + (b & 3), by = 4 * mby + (b >> 2);
            mv_x[by][bx] = sx;
            mv_y[by][bx] = sy;
        }
        inter_pred(mbx, mby, py, pc);
        cbp = 0;
    } else if (pcm) {
        CHECK(mt == 25, "PCM mb_type %d", mbtype);
        layer += ue_len(mbtype);
        int pos = slice_bits + bits + ue_len(mbtype);
        layer += (8 - (pos & 7)) & 7;
        layer += 3072;
    } else if (!intra) {
        layer += ue_len(mt);
        int parts[16][5], np = 0; /* x, y, width, height, shape */
        if (mt == 0) {
            int p[5] = {0, 0, 4, 4, 0};
            memcpy(parts[np++], p, sizeof p);
        } else if (mt == 1) {
            int p0[5] = {0, 0, 4, 2, 1}, p1[5] = {0, 2, 4, 2, 2};
            memcpy(parts[np++], p0, sizeof p0);
            memcpy(parts[np++], p1, sizeof p1);
        } else if (mt == 2) {
            int p0[5] = {0, 0, 2, 4, 3}, p1[5] = {2, 0, 2, 4, 4};
            memcpy(parts[np++], p0, sizeof p0);
            memcpy(parts[np++], p1, sizeof p1);
        } else {
            for (int k = 0; k < 4; k++) {
                int st = (sub >> (2 * k)) & 3;
                layer += ue_len(st);
                int x0 = (k & 1) * 2, y0 = (k >> 1) * 2;
                int cnt = st == 0 ? 1 : st == 3 ? 4 : 2;
                for (int s = 0; s < cnt; s++) {
                    int p[5];
                    p[0] = x0 + ((st == 2) ? s : (st == 3) ? (s & 1) : 0);
                    p[1] = y0 + ((st == 1) ? s : (st == 3) ? (s >> 1) : 0);
                    p[2] = (st == 0 || st == 1) ? 2 : 1;
                    p[3] = (st == 0 || st == 2) ? 2 : 1;
                    p[4] = 0;
                    memcpy(parts[np++], p, sizeof p);
                }
            }
        }
        CHECK(nmvd == np, "nmvd %d, expected %d", nmvd, np);
        for (int i = 0; i < np && i < 16; i++) {
            int x0 = parts[i][0], y0 = parts[i][1], w = parts[i][2], h = parts[i][3], shape = parts[i][4];
            int px, pyv;
            mvp(4 * mbx + x0, 4 * mby + y0, w, shape, &px, &pyv);
            int dx = gets(hdr, 158 + 22 * i, 11), dy = gets(hdr, 158 + 22 * i + 11, 11);
            layer += se_len(dx) + se_len(dy);
            for (int yy = 0; yy < h; yy++)
                for (int xx = 0; xx < w; xx++) {
                    mv_x[4 * mby + y0 + yy][4 * mbx + x0 + xx] = px + dx;
                    mv_y[4 * mby + y0 + yy][4 * mbx + x0 + xx] = pyv + dy;
                    cur_decoded[blk_index(x0 + xx, y0 + yy)] = 1;
                }
        }
        memset(cur_decoded, 0, sizeof cur_decoded);
        inter_pred(mbx, mby, py, pc);
    } else if (i16) {
        layer += ue_len(mbtype);
        CHECK(mt >= 1 && mt <= 24, "I16 mb_type %d", mt);
        int mode = (mt - 1) % 4;
        int cbpc = ((mt - 1) / 4) % 3, cbpl = (mt >= 13) ? 15 : 0;
        CHECK(cbp == (cbpc << 4 | cbpl), "I16 cbp %d against mb_type %d", cbp, mt);
        int ok;
        intra16(mode, mbx, mby, py, &ok);
        CHECK(ok, "I16 mode %d not available", mode);
    } else {
        CHECK(mt == 0, "I4 mb_type %d", mt);
        layer += ue_len(mbtype);
    }

    /* QP */
    if (!skip && !pcm && (i16 || cbp != 0)) {
        has_dqp = 1;
        qp = qp_pred + dqp;
    } else {
        CHECK(dqp == 0, "mb_qp_delta %d without syntax", dqp);
    }
    CHECK(qp_rec == qp, "record QP %d, expected %d", qp_rec, qp);
    int qpc = qpc_tab[clip3(0, 51, qp + cqp_offset)];

    /* Syntax before the residual */
    if (intra && !pcm && !i16) {
        for (int b = 0; b < 16; b++)
            layer += (getu(hdr, 17 + 4 * b, 4) == 8) ? 1 : 4;
    }
    if (intra && !pcm)
        layer += ue_len(cmode);
    if (!skip && !pcm && !i16)
        layer += ue_len(intra ? cbp_intra_code[cbp] : cbp_inter_code[cbp]);
    if (has_dqp)
        layer += se_len(dqp);

    /* Luma residual and reconstruction */
    int dcy[16] = {0};
    int raw_dcy[16] = {0};
    if (i16) {
        int nc = nc_luma(4 * mbx, 4 * mby);
        int tcv, bb = cavlc_bits(lv[16], 16, nc, &tcv);
        CHECK(bb >= 0, "uncodable DC level");
        layer += bb;
        blk_tc[16] = tcv;
        int c[16] = {0};
        for (int k = 0; k < 16; k++)
            c[zigzag[k]] = lv[16][k];
        int t[16], f[16];
        for (int r = 0; r < 4; r++) {
            t[4 * r] = c[4 * r] + c[4 * r + 1] + c[4 * r + 2] + c[4 * r + 3];
            t[4 * r + 1] = c[4 * r] + c[4 * r + 1] - c[4 * r + 2] - c[4 * r + 3];
            t[4 * r + 2] = c[4 * r] - c[4 * r + 1] - c[4 * r + 2] + c[4 * r + 3];
            t[4 * r + 3] = c[4 * r] - c[4 * r + 1] + c[4 * r + 2] - c[4 * r + 3];
        }
        for (int r = 0; r < 4; r++) {
            f[r] = t[r] + t[4 + r] + t[8 + r] + t[12 + r];
            f[4 + r] = t[r] + t[4 + r] - t[8 + r] - t[12 + r];
            f[8 + r] = t[r] - t[4 + r] - t[8 + r] + t[12 + r];
            f[12 + r] = t[r] - t[4 + r] + t[8 + r] - t[12 + r];
        }
        int ls = 16 * vtab[qp % 6][0];
        for (int i = 0; i < 16; i++)
            dcy[i] = rng16((qp >= 36) ? (f[i] * ls) << (qp / 6 - 6) : (f[i] * ls + (1 << (5 - qp / 6))) >> (6 - qp / 6));
    }
    if (!skip && !pcm) {
        for (int b = 0; b < 16; b++) {
            int bx = (b & 1) | ((b >> 1) & 2), byy = ((b >> 1) & 1) | ((b >> 2) & 2);
            int fbx = 4 * mbx + bx, fby = 4 * mby + byy;
            uint8_t ip[16];
            if (intra && !i16) {
                int rem = getu(hdr, 17 + 4 * b, 4);
                int ma = blk4_avail(fbx - 1, fby), mbv = blk4_avail(fbx, fby - 1);
                int pm = (!ma || !mbv) ? 2 : (i4m[fby][fbx - 1] < i4m[fby - 1][fbx] ? i4m[fby][fbx - 1] : i4m[fby - 1][fbx]);
                int mode = rem == 8 ? pm : (rem < pm ? rem : rem + 1);
                CHECK(rem <= 8 && mode <= 8, "I4 mode field %d", rem);
                if (!intra4(mode, fbx, fby, ip))
                    CHECK(0, "I4 block %d mode %d not available", b, mode);
                i4m[fby][fbx] = mode;
                if (getenv("MD_DEBUG"))
                    printf("  i4 blk %d rem %d pm %d mode %d cbp %d\n", b, rem, pm, mode, cbp);
                for (int i = 0; i < 16; i++)
                    py[4 * byy + i / 4][4 * bx + i % 4] = ip[i];
            }
            int coded = i16 ? (cbp & 15) != 0 : ((cbp >> (b >> 2)) & 1);
            int r[16] = {0};
            int tcv = 0;
            {
                int x[16], zz[16], raw;
                for (int i = 0; i < 16; i++)
                    x[i] = src[0][16 * mby + 4 * byy + i / 4][16 * mbx + 4 * bx + i % 4] -
                           py[4 * byy + i / 4][4 * bx + i % 4];
                forward4(x, rcqp, intra, i16, zz, &raw);
                raw_dcy[4 * byy + bx] = raw;
                for (int i = 0; i < 16; i++)
                    CHECK(zz[i] == (coded ? lv[b][i] : 0), "level %d of block %d: %d, the model quantizes %d%s", i, b,
                          coded ? lv[b][i] : 0, zz[i], coded ? "" : " (uncoded block)");
            }
            if (coded) {
                int nc = nc_luma(fbx, fby);
                int bb = cavlc_bits(lv[b], i16 ? 15 : 16, nc, &tcv);
                CHECK(bb >= 0, "uncodable level in block %d", b);
                layer += bb;
                CHECK(getu(hdr, 645 + 6 * b, 6) == (nc & 63), "nC of block %d: %d, expected %d", b, getu(hdr, 645 + 6 * b, 6), nc);
                residual4(lv[b], i16, qp, i16, dcy[4 * byy + bx], r);
            } else if (i16) {
                int zero[16] = {0};
                residual4(zero, 1, qp, 1, dcy[4 * byy + bx], r);
            } else {
                for (int i = 0; i < 16; i++)
                    CHECK(lv[b][i] == 0 || !coded, "levels in an uncoded block");
            }
            tc_y[fby][fbx] = tcv;
            blk_tc[b] = tcv;
            for (int i = 0; i < 16; i++) {
                int yy = 4 * byy + i / 4, xx = 4 * bx + i % 4;
                res_y[yy][xx] = r[i];
                rec[0][16 * mby + yy][16 * mbx + xx] = clip1(py[yy][xx] + r[i]);
            }
            cur_decoded[b] = 1;
        }
    }
    memset(cur_decoded, 0, sizeof cur_decoded);

    /* Intra 16x16 luma DC levels */
    if (i16) {
        int h[16], t[16];
        for (int r = 0; r < 4; r++) {
            int *d = raw_dcy + 4 * r;
            h[4 * r] = d[0] + d[1] + d[2] + d[3];
            h[4 * r + 1] = d[0] + d[1] - d[2] - d[3];
            h[4 * r + 2] = d[0] - d[1] - d[2] + d[3];
            h[4 * r + 3] = d[0] - d[1] + d[2] - d[3];
        }
        for (int c = 0; c < 4; c++) {
            t[c] = (h[c] + h[4 + c] + h[8 + c] + h[12 + c]) >> 1;
            t[4 + c] = (h[c] + h[4 + c] - h[8 + c] - h[12 + c]) >> 1;
            t[8 + c] = (h[c] - h[4 + c] - h[8 + c] + h[12 + c]) >> 1;
            t[12 + c] = (h[c] - h[4 + c] + h[8 + c] - h[12 + c]) >> 1;
        }
        int qbits = 16 + rcqp / 6, f = 2 * ((1 << (qbits - 1)) / 3);
        for (int k = 0; k < 16; k++) {
            int want = quant1(t[zigzag[k]], mf_tab[rcqp % 6][0], qbits, f);
            CHECK(lv[16][k] == want, "luma DC level %d: %d, the model quantizes %d", k, lv[16][k], want);
        }
    }

    /* Chroma prediction and levels */
    if (intra && !pcm) {
        int ok;
        intra_chroma(cmode, mbx, mby, pc, &ok);
        CHECK(ok, "chroma mode %d not available", cmode);
    }
    if (!skip && !pcm) {
        int cbpc = cbp >> 4;
        int qpcf = qpc_tab[clip3(0, 51, rcqp + cqp_offset)];
        for (int p = 0; p < 2; p++) {
            int raw[4];
            for (int b = 0; b < 4; b++) {
                int x[16], zz[16];
                for (int i = 0; i < 16; i++) {
                    int yy = 4 * (b >> 1) + i / 4, xx = 4 * (b & 1) + i % 4;
                    x[i] = src[1 + p][8 * mby + yy][8 * mbx + xx] - pc[p][yy][xx];
                }
                forward4(x, qpcf, intra, 1, zz, &raw[b]);
                for (int i = 0; i < 16; i++)
                    CHECK(zz[i] == (cbpc == 2 ? lv[19 + 4 * p + b][i] : 0),
                          "chroma %d AC level %d of block %d: %d, the model quantizes %d", p, i, b,
                          cbpc == 2 ? lv[19 + 4 * p + b][i] : 0, zz[i]);
            }
            int t[4] = {raw[0] + raw[1] + raw[2] + raw[3], raw[0] - raw[1] + raw[2] - raw[3],
                        raw[0] + raw[1] - raw[2] - raw[3], raw[0] - raw[1] - raw[2] + raw[3]};
            int qbits = 16 + qpcf / 6, f = 2 * ((1 << (qbits - 1)) / (intra ? 3 : 6));
            for (int k = 0; k < 4; k++) {
                int want = quant1(t[k], mf_tab[qpcf % 6][0], qbits, f);
                CHECK(want == (cbpc >= 1 ? lv[17 + p][k] : 0), "chroma %d DC level %d: %d, the model quantizes %d",
                      p, k, cbpc >= 1 ? lv[17 + p][k] : 0, want);
            }
        }
    }

    /* Chroma */
    if (!skip && !pcm) {
        int cbpc = cbp >> 4;
        for (int p = 0; p < 2; p++) {
            int dcc[4] = {0};
            if (cbpc >= 1) {
                int tcv, bb = cavlc_bits(lv[17 + p], 4, -1, &tcv);
                CHECK(bb >= 0, "uncodable chroma DC");
                layer += bb;
                blk_tc[17 + p] = tcv;
                int *c = lv[17 + p];
                int f[4] = {c[0] + c[1] + c[2] + c[3], c[0] - c[1] + c[2] - c[3], c[0] + c[1] - c[2] - c[3],
                            c[0] - c[1] - c[2] + c[3]};
                for (int i = 0; i < 4; i++)
                    dcc[i] = rng16(((f[i] * 16 * vtab[qpc % 6][0]) << (qpc / 6)) >> 5);
            }
            for (int b = 0; b < 4; b++) {
                int cx = 2 * mbx + (b & 1), cy = 2 * mby + (b >> 1);
                int r[16], tcv = 0;
                if (cbpc == 2) {
                    int nc = nc_chroma(p, cx, cy);
                    int bb = cavlc_bits(lv[19 + 4 * p + b], 15, nc, &tcv);
                    CHECK(bb >= 0, "uncodable chroma AC");
                    layer += bb;
                    CHECK(getu(hdr, 645 + 6 * (19 + 4 * p + b), 6) == nc, "chroma nC");
                    residual4(lv[19 + 4 * p + b], 1, qpc, 1, dcc[b], r);
                } else {
                    int zero[16] = {0};
                    residual4(zero, 1, qpc, 1, dcc[b], r);
                }
                tc_c[p][cy][cx] = tcv;
                blk_tc[19 + 4 * p + b] = tcv;
                for (int i = 0; i < 16; i++)
                    res_c[p][4 * (b >> 1) + i / 4][4 * (b & 1) + i % 4] = r[i];
            }
        }
    }

    CHECK(range_faults == 0, "%d inverse transform values outside 16 bits", range_faults);

    /* Final samples */
    uint8_t out_y[16][16], out_c[2][8][8];
    for (int y = 0; y < 16; y++)
        for (int x = 0; x < 16; x++) {
            if (pcm)
                out_y[y][x] = lv[y][x] & 0xff;
            else if (intra && !i16)
                out_y[y][x] = rec[0][16 * mby + y][16 * mbx + x];
            else
                out_y[y][x] = clip1(py[y][x] + res_y[y][x]);
        }
    for (int p = 0; p < 2; p++)
        for (int y = 0; y < 8; y++)
            for (int x = 0; x < 8; x++)
                out_c[p][y][x] = pcm ? (lv[16 + 4 * p + y / 2][8 * (y & 1) + x] & 0xff) : clip1(pc[p][y][x] + res_c[p][y][x]);
    if (pcm) {
        for (int y = 0; y < 16; y++)
            for (int x = 0; x < 16; x++)
                CHECK(out_y[y][x] == src[0][16 * mby + y][16 * mbx + x], "PCM sample");
    }
    int rec_err = 0;
    for (int y = 0; y < 16; y++)
        for (int x = 0; x < 16; x++) {
            int v = getu(rrow, 128 * y + 8 * x, 8);
            if (v != out_y[y][x]) {
                if (rec_err < 4 && getenv("MD_DEBUG"))
                    printf("  luma (%d,%d) rtl %d model %d pred %d res %d\n", x, y, v, out_y[y][x], py[y][x], res_y[y][x]);
                rec_err++;
            }
            rec[0][16 * mby + y][16 * mbx + x] = out_y[y][x];
        }
    for (int y = 0; y < 8; y++)
        for (int x = 0; x < 16; x++) {
            int v = getu(rrow, 128 * (16 + y) + 8 * x, 8);
            if (v != out_c[x & 1][y][x >> 1]) {
                if (rec_err < 4 && getenv("MD_DEBUG"))
                    printf("  chroma %d (%d,%d) rtl %d model %d pred %d res %d\n", x & 1, x >> 1, y, v, out_c[x & 1][y][x >> 1],
                           pc[x & 1][y][x >> 1], res_c[x & 1][y][x >> 1]);
                rec_err++;
            }
            rec[1 + (x & 1)][8 * mby + y][8 * mbx + (x >> 1)] = out_c[x & 1][y][x >> 1];
        }
    CHECK(rec_err == 0, "%d reconstructed samples differ from the decoded record (skip %d intra %d i16 %d pcm %d mbtype %d cbp %d)",
          rec_err, skip, intra, i16, pcm, mbtype, cbp);

    /* Bits */
    if (!skip)
        bits += layer;
    if (!skip && !pcm)
        CHECK(layer <= 3200, "macroblock_layer of %d bits", layer);
    if (est != bits && getenv("MD_DEBUG"))
        printf("  layer parts: mbtype %d cbp %d dqp %d(%d) cmode %d slice_first %d\n", ue_len(mbtype), cbp, has_dqp, dqp, cmode, slice_first);
    CHECK(est == bits, "estimated bits %d, counted %d (skip %d intra %d i16 %d pcm %d mbtype %d cbp %d)", est, bits,
          skip, intra, i16, pcm, mbtype, cbp);

    /* I_PCM and P_Skip against the chosen candidate */
    {
        long long lambda = lambda_mode_q4(rcqp);
        int run_len = pframe ? ue_len(skip_run) : 0;
        int pcm_pos = slice_bits + run_len + ue_len(pframe ? 30 : 25);
        int pcm_bits = run_len + ue_len(pframe ? 30 : 25) + ((8 - (pcm_pos & 7)) & 7) + 3072;
        long long j_pcm = lambda * pcm_bits;
        long long j_rec = pcm ? j_pcm : 16 * mb_ssd(out_y, out_c) + lambda * (skip ? 0 : bits);
        if (!pcm)
            CHECK(j_rec <= j_pcm, "cost %lld of the chosen candidate above the I_PCM cost %lld", j_rec, j_pcm);
        if (pframe) {
            /* P_Skip is always valid and wins ties, so any other choice must cost strictly less */
            int sx, sy;
            uint8_t sy16[16][16], sc8[2][8][8];
            int keep_x[16], keep_y[16];
            skip_mv(&sx, &sy);
            for (int b = 0; b < 16; b++) {
                int bx = 4 * mbx + (b & 3), by = 4 * mby + (b >> 2);
                keep_x[b] = mv_x[by][bx];
                keep_y[b] = mv_y[by][bx];
                mv_x[by][bx] = sx;
                mv_y[by][bx] = sy;
            }
            inter_pred(mbx, mby, sy16, sc8);
            for (int b = 0; b < 16; b++) {
                int bx = 4 * mbx + (b & 3), by = 4 * mby + (b >> 2);
                mv_x[by][bx] = keep_x[b];
                mv_y[by][bx] = keep_y[b];
            }
            long long j_skip = 16 * mb_ssd(sy16, sc8);
            if (skip)
                CHECK(j_rec == j_skip, "P_Skip cost %lld, recomputed %lld", j_rec, j_skip);
            else
                CHECK(j_rec < j_skip, "%s chosen at cost %lld, P_Skip costs %lld",
                      pcm ? "I_PCM" : intra ? "intra" : "inter", j_rec, j_skip);
        }
        if (pcm)
            pcm_mbs++;
    }
    for (int b = 0; b < 27; b++) {
        int coded;
        if (b < 16)
            coded = !skip && !pcm && (i16 ? (cbp & 15) != 0 : ((cbp >> (b >> 2)) & 1));
        else if (b == 16)
            coded = i16;
        else if (b < 19)
            coded = !skip && !pcm && (cbp >> 4) >= 1;
        else
            coded = !skip && !pcm && (cbp >> 4) == 2;
        if (coded)
            CHECK(getu(hdr, 510 + 5 * b, 5) == blk_tc[b], "total_coeff of block %d: %d, expected %d", b,
                  getu(hdr, 510 + 5 * b, 5), blk_tc[b]);
    }

    /* Deblocking parameters */
    CHECK(getu(par, 0, 6) == qp, "deblocking QP");
    CHECK(getbit(par, 6) == intra_mb, "deblocking intra flag");
    CHECK(getbit(par, 357) == pcm, "deblocking PCM flag");
    CHECK(getu(par, 343, 14) == slice_index, "slice index");
    for (int b = 0; b < 16; b++) {
        int bx = 4 * mbx + (b & 3), by = 4 * mby + (b >> 2);
        int ex = intra_mb ? 0 : mv_x[by][bx], ey = intra_mb ? 0 : mv_y[by][bx];
        CHECK(gets(par, 23 + 20 * b, 10) == ex && gets(par, 33 + 20 * b, 10) == ey, "vector of 4x4 block %d", b);
    }

    /* Context update */
    for (int b = 0; b < 16; b++) {
        int bx = 4 * mbx + (b & 3), by = 4 * mby + (b >> 2);
        if (skip)
            tc_y[by][bx] = 0;
        if (pcm)
            tc_y[by][bx] = 16;
        if (intra_mb) {
            mv_x[by][bx] = 0;
            mv_y[by][bx] = 0;
        }
    }
    for (int p = 0; p < 2; p++)
        for (int b = 0; b < 4; b++) {
            int cx = 2 * mbx + (b & 1), cy = 2 * mby + (b >> 1);
            if (skip)
                tc_c[p][cy][cx] = 0;
            if (pcm)
                tc_c[p][cy][cx] = 16;
        }
    mb_inter[mby][mbx] = !intra_mb;
    mb_done[mby][mbx] = 1;
    qp_pred = qp;
    if (skip)
        skip_run++;
    else
        skip_run = 0;
    slice_bits += skip ? 0 : est;
    if (oversize)
        CHECK(slice_max != 0 && n == slice_first, "oversize flag on an MB that is not alone in its slice");
    last_oversize = oversize;
    if (last) {
        int er = pframe ? skip_run : 0;
        /* A last MB alone in its slice carries the previous slice's run, checked above */
        if (!s_start0 || n == 0) {
            CHECK(end_run == er, "closing skip run %d, expected %d", end_run, er);
            CHECK(end_bits == (er ? ue_len(er) : 0), "closing run bits %d", end_bits);
        }
        close_slice(n + 1, er);
    } else if (!s_start0 || n == 0) {
        CHECK(end_run == 0 && end_bits == 0, "closing run on an MB inside a slice");
    }
    checked_mbs++;
    return errors - e0;
}

/* Vectors of the bottom row for the done broadcast */
int md_c_bottom_mv(int mbx, int mby, int k, int comp)
{
    int bx = 4 * mbx + k, by = 4 * mby + 3;
    return (comp ? mv_y[by][bx] : mv_x[by][bx]) & 0x3ff;
}

int md_c_errors(void) { return errors; }

#ifdef __cplusplus
}
#endif
