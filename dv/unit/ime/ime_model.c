#include <stdint.h>
#include <stdlib.h>
#include <string.h>

/* Some simulators build this file as C++, so the DPI functions keep C linkage */
#ifdef __cplusplus
extern "C" {
#endif

#define MAX_MBS 8
#define MAX_PIX (16 * MAX_MBS)
#define NUM_PART 41

static const int lambda_motion_q2[52] = {
    1, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 4, 4, 5, 5, 6, 7, 7, 8, 9, 10, 12, 13, 15, 17,
    19, 21, 23, 26, 30, 33, 37, 42, 47, 53, 59, 66, 74, 83, 94, 105, 118, 132, 149, 167,
    187, 210, 236, 265, 297, 334};

static const int qstep_q4[52] = {
    10, 11, 13, 14, 16, 18, 20, 22, 25, 28, 32, 36, 40, 45, 50, 57, 63, 71, 80, 90, 101,
    113, 127, 143, 160, 180, 202, 226, 254, 285, 320, 359, 403, 453, 508, 570, 640, 718,
    806, 905, 1016, 1140, 1280, 1437, 1613, 1810, 2032, 2281, 2560, 2874, 3225, 3620};

static uint8_t ref_plane[MAX_PIX][MAX_PIX];
static uint8_t src_plane[MAX_PIX][MAX_PIX];
static int wmb, hmb;
static uint32_t lcg;

/* final vectors written by mode decision, per MB */
static int md_inter[MAX_MBS][MAX_MBS];
static int md_mv12[MAX_MBS][MAX_MBS][2];
static int md_mv15[MAX_MBS][MAX_MBS][2];
/* own best 16x16 vector per MB, neighbour A */
static int own_mv[MAX_MBS][MAX_MBS][2];

static int res_mv[NUM_PART][2];
static int res_cost[NUM_PART];
static int res_sub;
static int res_pred[2];
static int res_skip[2];
static int res_eskip;
static int res_sub_alone;

static uint32_t next_random(void)
{
    lcg = lcg * 1664525u + 1013904223u;
    return lcg >> 8;
}

static int clampi(int v, int lo, int hi) { return v < lo ? lo : (v > hi ? hi : v); }

static int ref_at(int x, int y)
{
    return ref_plane[clampi(y, 0, 16 * hmb - 1)][clampi(x, 0, 16 * wmb - 1)];
}

/* content: 0 random, 1 source is the reference displaced by (sx, sy), 2 smooth gradient with noise,
   3 every 4x4 block displaced on its own */
void ime_frame(int width_mbs, int height_mbs, int seed, int content, int sx, int sy)
{
    wmb = width_mbs;
    hmb = height_mbs;
    lcg = (uint32_t)seed * 2654435761u + 7u;
    for (int y = 0; y < 16 * hmb; y++)
        for (int x = 0; x < 16 * wmb; x++) {
            int v = next_random() & 0xff;
            if (content == 2)
                v = clampi((x * 3 + y * 2) + (int)(next_random() % 9) - 4, 0, 255);
            ref_plane[y][x] = (uint8_t)v;
        }
    /* content 3: every 4x4 block of the source comes from its own displacement */
    static int block_dx[4 * MAX_MBS][4 * MAX_MBS], block_dy[4 * MAX_MBS][4 * MAX_MBS];
    for (int y = 0; y < 4 * hmb; y++)
        for (int x = 0; x < 4 * wmb; x++) {
            block_dx[y][x] = (int)(next_random() % 17) - 8;
            block_dy[y][x] = (int)(next_random() % 17) - 8;
        }
    for (int y = 0; y < 16 * hmb; y++)
        for (int x = 0; x < 16 * wmb; x++) {
            int v = next_random() & 0xff;
            if (content == 1)
                v = ref_at(x + sx, y + sy);
            else if (content == 3)
                v = ref_at(x + block_dx[y / 4][x / 4], y + block_dy[y / 4][x / 4]);
            else if (content == 2)
                v = clampi(ref_at(x + sx, y + sy) + (int)(next_random() % 5) - 2, 0, 255);
            src_plane[y][x] = (uint8_t)v;
        }
    memset(md_inter, 0, sizeof md_inter);
    memset(md_mv12, 0, sizeof md_mv12);
    memset(md_mv15, 0, sizeof md_mv15);
    memset(own_mv, 0, sizeof own_mv);
}

int ime_ref(int x, int y) { return ref_at(x, y); }
int ime_src(int x, int y) { return src_plane[y][x]; }

void ime_md_done(int mbx, int mby, int inter, int x12, int y12, int x15, int y15)
{
    md_inter[mby][mbx] = inter;
    md_mv12[mby][mbx][0] = x12;
    md_mv12[mby][mbx][1] = y12;
    md_mv15[mby][mbx][0] = x15;
    md_mv15[mby][mbx][1] = y15;
}

static int ue_len(int k)
{
    int n = 0;
    while ((k + 1) >> (n + 1))
        n++;
    return 2 * n + 1;
}

static int se_len(int v) { return v > 0 ? ue_len(2 * v - 1) : ue_len(-2 * v); }

static int median3(int a, int b, int c)
{
    int lo = a < b ? a : b, hi = a < b ? b : a;
    return c < lo ? lo : (c > hi ? hi : c);
}

struct nbr {
    int avail;
    int ref;  /* 0 or -1 */
    int mv[2];
};

/* ITU-T H.264 clause 8.4.1.3 for 16x16, and 8.4.1.1 for P_Skip */
static void predict(int mbx, int mby)
{
    struct nbr a = {0, -1, {0, 0}}, b = {0, -1, {0, 0}}, c = {0, -1, {0, 0}}, d = {0, -1, {0, 0}};
    if (mbx > 0) {
        a.avail = 1;
        a.ref = 0;
        a.mv[0] = own_mv[mby][mbx - 1][0];
        a.mv[1] = own_mv[mby][mbx - 1][1];
    }
    if (mby > 0) {
        b.avail = 1;
        if (md_inter[mby - 1][mbx]) {
            b.ref = 0;
            b.mv[0] = md_mv12[mby - 1][mbx][0];
            b.mv[1] = md_mv12[mby - 1][mbx][1];
        }
        if (mbx + 1 < wmb) {
            c.avail = 1;
            if (md_inter[mby - 1][mbx + 1]) {
                c.ref = 0;
                c.mv[0] = md_mv12[mby - 1][mbx + 1][0];
                c.mv[1] = md_mv12[mby - 1][mbx + 1][1];
            }
        }
        if (mbx > 0) {
            d.avail = 1;
            if (md_inter[mby - 1][mbx - 1]) {
                d.ref = 0;
                d.mv[0] = md_mv15[mby - 1][mbx - 1][0];
                d.mv[1] = md_mv15[mby - 1][mbx - 1][1];
            }
        }
    }
    /* P_Skip */
    if (!a.avail || !b.avail || (a.ref == 0 && a.mv[0] == 0 && a.mv[1] == 0) ||
        (b.ref == 0 && b.mv[0] == 0 && b.mv[1] == 0))
        res_skip[0] = res_skip[1] = 0;
    else
        res_skip[0] = 1 << 20; /* filled from the median below */

    if (!c.avail)
        c = d;
    if (!b.avail && !c.avail && a.avail) {
        b = a;
        c = a;
    }
    int n0 = (a.ref == 0) + (b.ref == 0) + (c.ref == 0);
    if (n0 == 1) {
        struct nbr *one = a.ref == 0 ? &a : (b.ref == 0 ? &b : &c);
        res_pred[0] = one->mv[0];
        res_pred[1] = one->mv[1];
    } else {
        res_pred[0] = median3(a.mv[0], b.mv[0], c.mv[0]);
        res_pred[1] = median3(a.mv[1], b.mv[1], c.mv[1]);
    }
    if (res_skip[0] == 1 << 20) {
        res_skip[0] = res_pred[0];
        res_skip[1] = res_pred[1];
    }
}

/* partition geometry in 4x4 units: x, y, width, height */
static void part_geometry(int p, int g[4])
{
    static const int sub_w[4] = {2, 2, 1, 1}, sub_h[4] = {2, 1, 2, 1};
    if (p == 0) { g[0] = 0; g[1] = 0; g[2] = 4; g[3] = 4; return; }
    if (p <= 2) { g[0] = 0; g[1] = 2 * (p - 1); g[2] = 4; g[3] = 2; return; }
    if (p <= 4) { g[0] = 2 * (p - 3); g[1] = 0; g[2] = 2; g[3] = 4; return; }
    int kind, b, k;
    if (p <= 8) { kind = 0; b = p - 5; k = 0; }
    else if (p <= 16) { kind = 1; b = (p - 9) / 2; k = (p - 9) % 2; }
    else if (p <= 24) { kind = 2; b = (p - 17) / 2; k = (p - 17) % 2; }
    else { kind = 3; b = (p - 25) / 4; k = (p - 25) % 4; }
    int bx = 2 * (b % 2), by = 2 * (b / 2);
    int kx = 0, ky = 0;
    if (kind == 1) ky = k;
    if (kind == 2) kx = k;
    if (kind == 3) { kx = k % 2; ky = k / 2; }
    g[0] = bx + kx;
    g[1] = by + ky;
    g[2] = sub_w[kind];
    g[3] = sub_h[kind];
}

void ime_mb(int mbx, int mby, int qp, int level, int thr)
{
    int lambda = lambda_motion_q2[qp];
    int geo[NUM_PART][4];
    int skip_sad = -1;
    predict(mbx, mby);
    for (int p = 0; p < NUM_PART; p++) {
        part_geometry(p, geo[p]);
        res_cost[p] = 1 << 30;
    }
    for (int dy = -16; dy <= 16; dy++) {
        for (int dx = -32; dx <= 32; dx++) {
            int blk[4][4];
            for (int by = 0; by < 4; by++)
                for (int bx = 0; bx < 4; bx++) {
                    int sad = 0;
                    for (int j = 0; j < 4; j++)
                        for (int i = 0; i < 4; i++) {
                            int x = 16 * mbx + 4 * bx + i, y = 16 * mby + 4 * by + j;
                            sad += abs(src_plane[y][x] - ref_at(x + dx, y + dy));
                        }
                    blk[by][bx] = sad;
                }
            int mcost = (lambda * (se_len(4 * dx - res_pred[0]) + se_len(4 * dy - res_pred[1]))) >> 2;
            for (int p = 0; p < NUM_PART; p++) {
                int sad = 0;
                for (int y = geo[p][1]; y < geo[p][1] + geo[p][3]; y++)
                    for (int x = geo[p][0]; x < geo[p][0] + geo[p][2]; x++)
                        sad += blk[y][x];
                if (p == 0 && 4 * dx == res_skip[0] && 4 * dy == res_skip[1])
                    skip_sad = sad;
                if (sad + mcost < res_cost[p]) {
                    res_cost[p] = sad + mcost;
                    res_mv[p][0] = 4 * dx;
                    res_mv[p][1] = 4 * dy;
                }
            }
        }
    }
    own_mv[mby][mbx][0] = res_mv[0][0];
    own_mv[mby][mbx][1] = res_mv[0][1];

    /* sub-types: cost of each choice per 8x8 */
    int tc[4][4];
    static const int nvec[4] = {1, 2, 2, 4};
    for (int b = 0; b < 4; b++) {
        tc[b][0] = res_cost[5 + b];
        tc[b][1] = res_cost[9 + 2 * b] + res_cost[10 + 2 * b];
        tc[b][2] = res_cost[17 + 2 * b] + res_cost[18 + 2 * b];
        tc[b][3] = res_cost[25 + 4 * b] + res_cost[26 + 4 * b] + res_cost[27 + 4 * b] + res_cost[28 + 4 * b];
    }
    res_sub_alone = 0;
    for (int b = 0; b < 4; b++) {
        int t = 0;
        for (int k = 1; k < 4; k++)
            if (tc[b][k] < tc[b][t])
                t = k;
        res_sub_alone |= t << (2 * b);
    }
    if (level >= 31) {
        int best = -1, best_cost = 0;
        for (int code = 0; code < 256; code++) {
            int t[4] = {(code >> 6) & 3, (code >> 4) & 3, (code >> 2) & 3, code & 3};
            int vec = 0, cost = 0;
            for (int b = 0; b < 4; b++) {
                vec += nvec[t[b]];
                cost += tc[b][t[b]];
            }
            if (vec <= 8 && (best < 0 || cost < best_cost)) {
                best = code;
                best_cost = cost;
            }
        }
        res_sub = 0;
        for (int b = 0; b < 4; b++)
            res_sub |= ((best >> (6 - 2 * b)) & 3) << (2 * b);
    } else {
        res_sub = 0;
        for (int b = 0; b < 4; b++) {
            int t = 0;
            for (int k = 1; k < 4; k++)
                if (tc[b][k] < tc[b][t])
                    t = k;
            res_sub |= t << (2 * b);
        }
    }

    res_eskip = 0;
    if (thr != 0 && (res_skip[0] % 4) == 0 && (res_skip[1] % 4) == 0 && res_skip[0] >= -128 &&
        res_skip[0] <= 128 && res_skip[1] >= -64 && res_skip[1] <= 64)
        res_eskip = (long)skip_sad * 16 < (long)thr * qstep_q4[qp];
}

int ime_mv_x(int p) { return res_mv[p][0]; }
int ime_mv_y(int p) { return res_mv[p][1]; }
int ime_cost(int p) { return res_cost[p] > 65535 ? 65535 : res_cost[p]; }
int ime_sub(void) { return res_sub; }
int ime_pred_x(void) { return res_pred[0]; }
int ime_pred_y(void) { return res_pred[1]; }
int ime_skip_x(void) { return res_skip[0]; }
int ime_skip_y(void) { return res_skip[1]; }
int ime_eskip(void) { return res_eskip; }
int ime_sub_alone(void) { return res_sub_alone; }

#ifdef __cplusplus
}
#endif
