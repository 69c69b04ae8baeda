#include <stdint.h>

/* Some simulators build this file as C++, so the DPI functions keep C linkage */
#ifdef __cplusplus
extern "C" {
#endif

#define PLANE 64

static uint8_t plane[PLANE][PLANE];
static uint32_t lcg_state;

static int clip_plane(int v)
{
    return v < 0 ? 0 : (v >= PLANE ? PLANE - 1 : v);
}

static int clip_pixel(int v)
{
    return v < 0 ? 0 : (v > 255 ? 255 : v);
}

static int sample(int x, int y)
{
    return plane[clip_plane(y)][clip_plane(x)];
}

static int tap(int e, int f, int g, int h, int i, int j)
{
    return e - 5 * f + 20 * g + 20 * h - 5 * i + j;
}

/* b1 and h1 are the unrounded half-sample values of ITU-T H.264 8.4.2.2.1 */
static int b1_at(int x, int y)
{
    return tap(sample(x - 2, y), sample(x - 1, y), sample(x, y), sample(x + 1, y),
               sample(x + 2, y), sample(x + 3, y));
}

static int h1_at(int x, int y)
{
    return tap(sample(x, y - 2), sample(x, y - 1), sample(x, y), sample(x, y + 1),
               sample(x, y + 2), sample(x, y + 3));
}

static int b_at(int x, int y) { return clip_pixel((b1_at(x, y) + 16) >> 5); }
static int h_at(int x, int y) { return clip_pixel((h1_at(x, y) + 16) >> 5); }

static int j_at(int x, int y)
{
    int j1 = tap(b1_at(x, y - 2), b1_at(x, y - 1), b1_at(x, y), b1_at(x, y + 1),
                 b1_at(x, y + 2), b1_at(x, y + 3));
    return clip_pixel((j1 + 512) >> 10);
}

static int avg(int a, int b) { return (a + b + 1) >> 1; }

void interp_fill(int seed, int mode)
{
    lcg_state = (uint32_t)seed * 2654435761u + 1u;
    for (int y = 0; y < PLANE; y++) {
        for (int x = 0; x < PLANE; x++) {
            lcg_state = lcg_state * 1664525u + 1013904223u;
            int v = (int)(lcg_state >> 24);
            if (mode == 1) {
                v = (v & 1) ? 255 : 0;
            } else if (mode == 2) {
                v = ((x * 7 + y * 13) & 0xff);
            }
            plane[y][x] = (uint8_t)v;
        }
    }
}

int interp_sample(int x, int y)
{
    return sample(x, y);
}

/* Table 8-12 of ITU-T H.264, sample at integer (x, y) plus (fx, fy) quarters */
int interp_luma(int x, int y, int fx, int fy)
{
    int G = sample(x, y);
    int H = sample(x + 1, y);
    int M = sample(x, y + 1);
    int b = b_at(x, y);
    int h = h_at(x, y);
    int m = h_at(x + 1, y);
    int s = b_at(x, y + 1);
    int j = j_at(x, y);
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

/* ITU-T H.264 8.4.2.2.2 on an interleaved plane, x counts bytes, pairs are two apart */
int interp_chroma(int x, int y, int fx, int fy)
{
    int A = sample(x, y);
    int B = sample(x + 2, y);
    int C = sample(x, y + 1);
    int D = sample(x + 2, y + 1);
    return ((8 - fx) * (8 - fy) * A + fx * (8 - fy) * B + (8 - fx) * fy * C + fx * fy * D + 32) >> 6;
}

#ifdef __cplusplus
}
#endif
