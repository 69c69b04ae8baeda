#include <stdint.h>
#include <stdlib.h>

/* Some simulators build this file as C++, so the DPI functions keep C linkage */
#ifdef __cplusplus
extern "C" {
#endif

#define MAX_MBS 4
#define LUMA (16 * MAX_MBS)
#define NUM_PART 41

static const int lambda_motion_q2[52] = {
    1, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 4, 4, 5, 5, 6, 7, 7, 8, 9, 10, 12, 13, 15, 17,
    19, 21, 23, 26, 30, 33, 37, 42, 47, 53, 59, 66, 74, 83, 94, 105, 118, 132, 149, 167,
    187, 210, 236, 265, 297, 334};

static uint8_t ref_y[LUMA][LUMA];
static uint8_t ref_c[LUMA / 2][LUMA];   /* interleaved Cb, Cr */
static uint8_t src_y[LUMA][LUMA];
static int wmb, hmb;
static uint32_t lcg;

/* IME input of the current MB */
static int ime_mv[NUM_PART][2];
static int ime_sub;
static int pred[2];

/* results */
static int fin_mv[NUM_PART][2];
static int cand_cost[4];
static int cand_mv[4][16][2];
static uint8_t pred_luma[4][16][16];
static uint8_t pred_chroma[4][8][16];

static uint32_t rnd(void)
{
    lcg = lcg * 1664525u + 1013904223u;
    return lcg >> 8;
}

static int clampi(int v, int lo, int hi) { return v < lo ? lo : (v > hi ? hi : v); }
static int clip255(int v) { return clampi(v, 0, 255); }

int fme_ref_y(int x, int y) { return ref_y[clampi(y, 0, 16 * hmb - 1)][clampi(x, 0, 16 * wmb - 1)]; }

/* byte x of the interleaved chroma plane, clamped per pair */
int fme_ref_c(int x, int y)
{
    int pair = x >= 0 ? x / 2 : -((1 - x) / 2);
    int comp = x & 1;
    pair = clampi(pair, 0, 8 * wmb - 1);
    return ref_c[clampi(y, 0, 8 * hmb - 1)][2 * pair + comp];
}

int fme_src_y(int x, int y) { return src_y[y][x]; }

void fme_frame(int width_mbs, int height_mbs, int seed, int smooth)
{
    wmb = width_mbs;
    hmb = height_mbs;
    lcg = (uint32_t)seed * 2654435761u + 3u;
    for (int y = 0; y < 16 * hmb; y++)
        for (int x = 0; x < 16 * wmb; x++) {
            int v = rnd() & 0xff;
            if (smooth)
                v = clip255(128 + 60 * ((x * 7 + y * 3) % 17 - 8) / 8 + (int)(rnd() % 7) - 3);
            ref_y[y][x] = (uint8_t)v;
        }
    for (int y = 0; y < 8 * hmb; y++)
        for (int x = 0; x < 16 * wmb; x++)
            ref_c[y][x] = (uint8_t)(smooth ? clip255(100 + 3 * y + x + (int)(rnd() % 5)) : (rnd() & 0xff));
    for (int y = 0; y < 16 * hmb; y++)
        for (int x = 0; x < 16 * wmb; x++) {
            int v = rnd() & 0xff;
            if (smooth)
                v = clip255(fme_ref_y(x + 3, y - 2) + (int)(rnd() % 9) - 4);
            src_y[y][x] = (uint8_t)v;
        }
}

void fme_set_ime(int part, int mvx, int mvy) { ime_mv[part][0] = mvx; ime_mv[part][1] = mvy; }
void fme_set_sub(int sub) { ime_sub = sub; }
void fme_set_pred(int x, int y) { pred[0] = x; pred[1] = y; }

static int tap(int e, int f, int g, int h, int i, int j) { return e - 5 * f + 20 * g + 20 * h - 5 * i + j; }

static int b1_at(int x, int y)
{
    return tap(fme_ref_y(x - 2, y), fme_ref_y(x - 1, y), fme_ref_y(x, y), fme_ref_y(x + 1, y),
               fme_ref_y(x + 2, y), fme_ref_y(x + 3, y));
}

static int h1_at(int x, int y)
{
    return tap(fme_ref_y(x, y - 2), fme_ref_y(x, y - 1), fme_ref_y(x, y), fme_ref_y(x, y + 1),
               fme_ref_y(x, y + 2), fme_ref_y(x, y + 3));
}

static int avg(int a, int b) { return (a + b + 1) >> 1; }

/* ITU-T H.264 8.4.2.2.1, Table 8-12: luma at integer (x, y) plus (fx, fy) quarters */
static int luma_at(int x, int y, int fx, int fy)
{
    int G = fme_ref_y(x, y), H = fme_ref_y(x + 1, y), M = fme_ref_y(x, y + 1);
    int b = clip255((b1_at(x, y) + 16) >> 5);
    int h = clip255((h1_at(x, y) + 16) >> 5);
    int m = clip255((h1_at(x + 1, y) + 16) >> 5);
    int s = clip255((b1_at(x, y + 1) + 16) >> 5);
    int j1 = tap(b1_at(x, y - 2), b1_at(x, y - 1), b1_at(x, y), b1_at(x, y + 1), b1_at(x, y + 2), b1_at(x, y + 3));
    int j = clip255((j1 + 512) >> 10);
    switch (fy * 4 + fx) {
    case 0: return G;
    case 1: return avg(G, b);
    case 2: return b;
    case 3: return avg(H, b);
    case 4: return avg(G, h);
    case 5: return avg(b, h);
    case 6: return avg(b, j);
    case 7: return avg(b, m);
    case 8: return h;
    case 9: return avg(h, j);
    case 10: return j;
    case 11: return avg(j, m);
    case 12: return avg(M, h);
    case 13: return avg(h, s);
    case 14: return avg(j, s);
    default: return avg(m, s);
    }
}

/* prediction sample at MB-relative luma (x, y) for vector mv in quarter pel */
static int luma_pred(int mbx, int mby, int x, int y, int mvx, int mvy)
{
    int ax = 16 * mbx + x + (mvx >> 2), ay = 16 * mby + y + (mvy >> 2);
    return luma_at(ax, ay, mvx & 3, mvy & 3);
}

static void geometry(int p, int g[4])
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
    int kx = kind == 2 ? k : (kind == 3 ? k % 2 : 0);
    int ky = kind == 1 ? k : (kind == 3 ? k / 2 : 0);
    g[0] = 2 * (b % 2) + kx;
    g[1] = 2 * (b / 2) + ky;
    g[2] = sub_w[kind];
    g[3] = sub_h[kind];
}

static int ue_len(int k)
{
    int n = 0;
    while ((k + 1) >> (n + 1))
        n++;
    return 2 * n + 1;
}

static int se_len(int v) { return v > 0 ? ue_len(2 * v - 1) : ue_len(-2 * v); }

static int satd_cost(int mbx, int mby, int p, int mvx, int mvy, int lambda)
{
    int g[4], total = 0;
    geometry(p, g);
    for (int by = g[1]; by < g[1] + g[3]; by++)
        for (int bx = g[0]; bx < g[0] + g[2]; bx++) {
            int d[4][4], t[4][4], u[4][4];
            static const int H[4][4] = {{1, 1, 1, 1}, {1, 1, -1, -1}, {1, -1, -1, 1}, {1, -1, 1, -1}};
            for (int j = 0; j < 4; j++)
                for (int i = 0; i < 4; i++) {
                    int x = 4 * bx + i, y = 4 * by + j;
                    d[j][i] = src_y[16 * mby + y][16 * mbx + x] - luma_pred(mbx, mby, x, y, mvx, mvy);
                }
            for (int r = 0; r < 4; r++)
                for (int c = 0; c < 4; c++) {
                    t[r][c] = 0;
                    for (int k = 0; k < 4; k++)
                        t[r][c] += H[r][k] * d[k][c];
                }
            int sum = 0;
            for (int r = 0; r < 4; r++)
                for (int c = 0; c < 4; c++) {
                    u[r][c] = 0;
                    for (int k = 0; k < 4; k++)
                        u[r][c] += t[r][k] * H[k][c];
                    sum += abs(u[r][c]);
                }
            total += sum >> 1;
        }
    return total + ((lambda * (se_len(mvx - pred[0]) + se_len(mvy - pred[1]))) >> 2);
}

static const int offsets[9][2] = {{0, 0}, {-1, -1}, {0, -1}, {1, -1}, {-1, 0}, {1, 0}, {-1, 1}, {0, 1}, {1, 1}};

static int refine(int mbx, int mby, int p, int lambda)
{
    int cx = ime_mv[p][0], cy = ime_mv[p][1], best = 0;
    for (int step = 2; step >= 1; step--) {
        int bx = cx, by = cy;
        for (int k = 0; k < 9; k++) {
            int x = cx + step * offsets[k][0], y = cy + step * offsets[k][1];
            int cost = satd_cost(mbx, mby, p, x, y, lambda);
            if (k == 0 || cost < best) {
                best = cost;
                bx = x;
                by = y;
            }
        }
        cx = bx;
        cy = by;
    }
    fin_mv[p][0] = cx;
    fin_mv[p][1] = cy;
    return best;
}

static int part_of(int cand, int bx, int by)
{
    int b = 2 * (by / 2) + bx / 2, t = (ime_sub >> (2 * b)) & 3;
    switch (cand) {
    case 0: return 0;
    case 1: return 1 + by / 2;
    case 2: return 3 + bx / 2;
    default:
        if (t == 0) return 5 + b;
        if (t == 1) return 9 + 2 * b + (by & 1);
        if (t == 2) return 17 + 2 * b + (bx & 1);
        return 25 + 4 * b + 2 * (by & 1) + (bx & 1);
    }
}

void fme_mb(int mbx, int mby, int qp)
{
    int lambda = lambda_motion_q2[qp];
    int done[NUM_PART] = {0};
    for (int c = 0; c < 4; c++) {
        cand_cost[c] = 0;
        for (int by = 0; by < 4; by++)
            for (int bx = 0; bx < 4; bx++) {
                int p = part_of(c, bx, by);
                if (!done[p]) {
                    cand_cost[c] += refine(mbx, mby, p, lambda);
                    done[p] = 1;
                }
            }
        if (cand_cost[c] > 262143)
            cand_cost[c] = 262143;
        for (int by = 0; by < 4; by++)
            for (int bx = 0; bx < 4; bx++) {
                int p = part_of(c, bx, by);
                cand_mv[c][4 * by + bx][0] = fin_mv[p][0];
                cand_mv[c][4 * by + bx][1] = fin_mv[p][1];
            }
        for (int y = 0; y < 16; y++)
            for (int x = 0; x < 16; x++) {
                int *mv = cand_mv[c][4 * (y / 4) + x / 4];
                pred_luma[c][y][x] = (uint8_t)luma_pred(mbx, mby, x, y, mv[0], mv[1]);
            }
        /* ITU-T H.264 8.4.2.2.2 per chroma sample, with the vector of its 4x4 luma block */
        for (int y = 0; y < 8; y++)
            for (int x = 0; x < 8; x++)
                for (int comp = 0; comp < 2; comp++) {
                    int *mv = cand_mv[c][4 * (y / 2) + x / 2];
                    int ix = 8 * mbx + x + (mv[0] >> 3), iy = 8 * mby + y + (mv[1] >> 3);
                    int fx = mv[0] & 7, fy = mv[1] & 7;
                    int A = fme_ref_c(2 * ix + comp, iy), B = fme_ref_c(2 * ix + 2 + comp, iy);
                    int C = fme_ref_c(2 * ix + comp, iy + 1), D = fme_ref_c(2 * ix + 2 + comp, iy + 1);
                    pred_chroma[c][y][2 * x + comp] =
                        (uint8_t)(((8 - fx) * (8 - fy) * A + fx * (8 - fy) * B + (8 - fx) * fy * C + fx * fy * D + 32) >> 6);
                }
    }
}

int fme_cost(int c) { return cand_cost[c]; }
int fme_mv_x(int c, int blk) { return cand_mv[c][blk][0]; }
int fme_mv_y(int c, int blk) { return cand_mv[c][blk][1]; }
int fme_pred_luma(int c, int y, int x) { return pred_luma[c][y][x]; }
int fme_pred_chroma(int c, int y, int x) { return pred_chroma[c][y][x]; }

#ifdef __cplusplus
}
#endif
