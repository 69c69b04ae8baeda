#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/gvm_internal.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_MBS    128
#define REC_WORDS  26
#define MAX_BYTES  (1 << 18)
#define MAX_BITS   (1 << 21)

/* CODE TABLES (ITU-T H.264 Tables 9-4, 9-5, 9-7 to 9-10) */

static const char *tok_0[17][4] = {
    {"1"}, {"000101", "01"}, {"00000111", "000100", "001"},
    {"000000111", "00000110", "0000101", "00011"},
    {"0000000111", "000000110", "00000101", "000011"},
    {"00000000111", "0000000110", "000000101", "0000100"},
    {"0000000001111", "00000000110", "0000000101", "00000100"},
    {"0000000001011", "0000000001110", "00000000101", "000000100"},
    {"0000000001000", "0000000001010", "0000000001101", "0000000100"},
    {"00000000001111", "00000000001110", "0000000001001", "00000000100"},
    {"00000000001011", "00000000001010", "00000000001101", "0000000001100"},
    {"000000000001111", "000000000001110", "00000000001001", "00000000001100"},
    {"000000000001011", "000000000001010", "000000000001101", "00000000001000"},
    {"0000000000001111", "000000000000001", "000000000001001", "000000000001100"},
    {"0000000000001011", "0000000000001110", "0000000000001101", "000000000001000"},
    {"0000000000000111", "0000000000001010", "0000000000001001", "0000000000001100"},
    {"0000000000000100", "0000000000000110", "0000000000000101", "0000000000001000"}};
static const char *tok_2[17][4] = {
    {"11"}, {"001011", "10"}, {"000111", "00111", "011"},
    {"0000111", "001010", "001001", "0101"},
    {"00000111", "000110", "000101", "0100"},
    {"00000100", "0000110", "0000101", "00110"},
    {"000000111", "00000110", "00000101", "001000"},
    {"00000001111", "000000110", "000000101", "000100"},
    {"00000001011", "00000001110", "00000001101", "0000100"},
    {"000000001111", "00000001010", "00000001001", "000000100"},
    {"000000001011", "000000001110", "000000001101", "00000001100"},
    {"000000001000", "000000001010", "000000001001", "00000001000"},
    {"0000000001111", "0000000001110", "0000000001101", "000000001100"},
    {"0000000001011", "0000000001010", "0000000001001", "0000000001100"},
    {"0000000000111", "00000000001011", "0000000000110", "0000000001000"},
    {"00000000001001", "00000000001000", "00000000001010", "0000000000001"},
    {"00000000000111", "00000000000110", "00000000000101", "00000000000100"}};
static const char *tok_4[17][4] = {
    {"1111"}, {"001111", "1110"}, {"001011", "01111", "1101"},
    {"001000", "01100", "01110", "1100"},
    {"0001111", "01010", "01011", "1011"},
    {"0001011", "01000", "01001", "1010"},
    {"0001001", "001110", "001101", "1001"},
    {"0001000", "001010", "001001", "1000"},
    {"00001111", "0001110", "0001101", "01101"},
    {"00001011", "00001110", "0001010", "001100"},
    {"000001111", "00001010", "00001101", "0001100"},
    {"000001011", "000001110", "00001001", "00001100"},
    {"000001000", "000001010", "000001101", "00001000"},
    {"0000001101", "000000111", "000001001", "000001100"},
    {"0000001001", "0000001100", "0000001011", "0000001010"},
    {"0000000101", "0000001000", "0000000111", "0000000110"},
    {"0000000001", "0000000100", "0000000011", "0000000010"}};
static const char *tok_cdc[5][4] = {
    {"01"}, {"000111", "1"}, {"000100", "000110", "001"},
    {"000011", "0000011", "0000010", "000101"},
    {"000010", "00000011", "00000010", "0000000"}};
static const char *tz_4x4[15][16] = {
    {"1", "011", "010", "0011", "0010", "00011", "00010", "000011", "000010",
     "0000011", "0000010", "00000011", "00000010", "000000011", "000000010", "000000001"},
    {"111", "110", "101", "100", "011", "0101", "0100", "0011", "0010", "00011",
     "00010", "000011", "000010", "000001", "000000"},
    {"0101", "111", "110", "101", "0100", "0011", "100", "011", "0010", "00011",
     "00010", "000001", "00001", "000000"},
    {"00011", "111", "0101", "0100", "110", "101", "100", "0011", "011", "0010",
     "00010", "00001", "00000"},
    {"0101", "0100", "0011", "111", "110", "101", "100", "011", "0010", "00001", "0001", "00000"},
    {"000001", "00001", "111", "110", "101", "100", "011", "010", "0001", "001", "000000"},
    {"000001", "00001", "101", "100", "011", "11", "010", "0001", "001", "000000"},
    {"000001", "0001", "00001", "011", "11", "10", "010", "001", "000000"},
    {"000001", "000000", "0001", "11", "10", "001", "01", "00001"},
    {"00001", "00000", "001", "11", "10", "01", "0001"},
    {"0000", "0001", "001", "010", "1", "011"},
    {"0000", "0001", "01", "1", "001"},
    {"000", "001", "1", "01"},
    {"00", "01", "1"},
    {"0", "1"}};
static const char *tz_cdc[3][4] = {{"1", "01", "001", "000"}, {"1", "01", "00"}, {"1", "0"}};
static const char *run_tab[7][15] = {
    {"1", "0"}, {"1", "01", "00"}, {"11", "10", "01", "00"},
    {"11", "10", "01", "001", "000"}, {"11", "10", "011", "010", "001", "000"},
    {"11", "000", "001", "011", "010", "101", "100"},
    {"111", "110", "101", "100", "011", "010", "001", "0001", "00001", "000001",
     "0000001", "00000001", "000000001", "0000000001", "00000000001"}};
static const int cbp_intra_tab[48] = {
    47, 31, 15, 0, 23, 27, 29, 30, 7, 11, 13, 14, 39, 43, 45, 46, 16, 3, 5, 10, 12, 19, 21, 26,
    28, 35, 37, 42, 44, 1, 2, 4, 8, 17, 18, 20, 24, 6, 9, 22, 25, 32, 33, 34, 36, 40, 38, 41};
static const int cbp_inter_tab[48] = {
    0, 16, 1, 2, 4, 8, 32, 3, 5, 10, 12, 15, 47, 7, 11, 13, 14, 6, 9, 31, 35, 37, 42, 44,
    33, 34, 36, 40, 39, 43, 45, 46, 17, 18, 20, 24, 19, 21, 26, 28, 23, 27, 29, 30, 22, 25, 38, 41};

/* The generator makes legal, consistent records (nC from the neighbours,
 * available intra modes), so a real decoder can check the stream as well. */

/* RANDOM NUMBERS */

static uint64_t rng_state = 1;

static uint32_t rnd(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (uint32_t)(rng_state >> 11);
}

static int rnd_range(int low, int high)
{
    return low + (int)(rnd() % (uint32_t)(high - low + 1));
}

/* MACROBLOCK DESCRIPTION */

typedef struct {
    int skip, intra, i16, pcm, mb_type;
    int sub[4];
    int i4_mode[16];       /* chosen mode per block in decoding order */
    int i4_code[16];       /* 8 = predicted, else rem_intra4x4_pred_mode */
    int i16_mode, cmode, cbp, dqp, qp;
    int slice_start, slice_end, skip_run, end_run, est_bits, end_bits;
    int nmvd, mvd[16][2];
    int level[27][16];     /* level buffer layout */
    int total[27], nc[27];
    int slice;
    int tc_luma[16];       /* total_coeff for neighbour nC, by 4x4 raster position */
    int tc_chroma[2][4];
} mb_t;

typedef struct {
    int width, height, wmb, hmb, nmb;
    int idr, pframe, frame_num, idr_id, qp, level_idc, slice_max;
    int dbf_idc, alpha, beta, cqp;
} frame_t;

static frame_t frm;
static mb_t    mbs[MAX_MBS];
static uint32_t hdr_words[MAX_MBS][REC_WORDS];

/* stream state, advanced only when a frame is committed */
static int next_frame_num = 0;
static int next_idr_id    = 0;
static int need_idr       = 1;
static int decoded_frames = 0;

/* expected output of the current frame */
static uint8_t exp_bytes[MAX_BYTES];
static int     exp_count;
static int     exp_oversize;
static int     exp_ep;
static int     exp_qp_sum;

/* BIT WRITER */

static int     first_slice_bytes;       /* NAL unit size of the frame's first slice */
static uint8_t rbsp_bits[MAX_BITS];
static int     rbsp_len;
static int     nal_header;

static void put_bits(uint32_t value, int count)
{
    if (rbsp_len + count > MAX_BITS) {
        fprintf(stderr, "bsw_model: NAL unit too long\n");
        exit(2);
    }
    for (int k = count - 1; k >= 0; k--) {
        rbsp_bits[rbsp_len++] = (value >> k) & 1;
    }
}

static void put_string(const char *code)
{
    if (code == NULL || rbsp_len + (int)strlen(code) > MAX_BITS) {
        fprintf(stderr, "bsw_model: missing table entry or NAL unit too long\n");
        exit(2);
    }
    for (; *code; code++) {
        rbsp_bits[rbsp_len++] = (*code == '1');
    }
}

static void put_ue(uint32_t value)
{
    uint32_t plus = value + 1;
    int width = 0;
    while ((plus >> (width + 1)) != 0) {
        width++;
    }
    put_bits(0, width);
    put_bits(plus, width + 1);
}

static void put_se(int value)
{
    put_ue(value > 0 ? (uint32_t)(2 * value - 1) : (uint32_t)(-2 * value));
}

static int ue_len(uint32_t value)
{
    int width = 0;
    while (((value + 1) >> (width + 1)) != 0) {
        width++;
    }
    return 2 * width + 1;
}

static void nal_begin(int header)
{
    rbsp_len = 0;
    nal_header = header;
}

static void nal_end(void)
{
    int nal_bytes = 1;
    int zeros = 0;

    /* rbsp_trailing_bits */
    put_bits(1, 1);
    while (rbsp_len % 8) {
        put_bits(0, 1);
    }
    exp_bytes[exp_count++] = 0;
    exp_bytes[exp_count++] = 0;
    exp_bytes[exp_count++] = 0;
    exp_bytes[exp_count++] = 1;
    exp_bytes[exp_count++] = (uint8_t)nal_header;
    for (int i = 0; i < rbsp_len; i += 8) {
        int value = 0;
        for (int k = 0; k < 8; k++) {
            value = (value << 1) | rbsp_bits[i + k];
        }
        if (zeros >= 2 && value <= 3) {
            exp_bytes[exp_count++] = 3;
            exp_ep++;
            nal_bytes++;
            zeros = 0;
        }
        exp_bytes[exp_count++] = (uint8_t)value;
        nal_bytes++;
        zeros = (value == 0) ? zeros + 1 : 0;
    }
    if (frm.slice_max != 0 && nal_bytes > frm.slice_max) {
        exp_oversize++;
    }
    if ((nal_header & 0x1f) != 7 && (nal_header & 0x1f) != 8 && first_slice_bytes == 0) {
        first_slice_bytes = nal_bytes;
    }
}

/* RESIDUAL BLOCK (clause 7.3.5.3.2 and 9.2) */

static int escape_levels;               /* levels coded with level_prefix 15 */

static void put_block(const int *coeff, int max_coeff, int nc)
{
    int total = 0, ones = 0, last = -1;
    int levels[16], runs[16];

    for (int i = max_coeff - 1; i >= 0; i--) {
        if (coeff[i] != 0) {
            if (last < 0) {
                last = i;
            }
            levels[total++] = coeff[i];
        }
    }
    for (int i = 0; i < total && i < 3; i++) {
        if (abs(levels[i]) != 1) {
            break;
        }
        ones++;
    }

    /* coeff_token */
    if (nc == -1) {
        put_string(tok_cdc[total][ones]);
    } else if (nc < 2) {
        put_string(tok_0[total][ones]);
    } else if (nc < 4) {
        put_string(tok_2[total][ones]);
    } else if (nc < 8) {
        put_string(tok_4[total][ones]);
    } else if (total == 0) {
        put_bits(3, 6);
    } else {
        put_bits((uint32_t)(((total - 1) << 2) | ones), 6);
    }
    if (total == 0) {
        return;
    }

    /* levels */
    int suffix_length = (total > 10 && ones < 3) ? 1 : 0;
    for (int i = 0; i < total; i++) {
        if (i < ones) {
            put_bits(levels[i] < 0, 1);
            continue;
        }
        int code = levels[i] > 0 ? 2 * levels[i] - 2 : -2 * levels[i] - 1;
        if (i == ones && ones < 3) {
            code -= 2;
        }
        /* the decoder's prefix walk, run backwards */
        int prefix = 0;
        int rest = code;
        int suffix_size;
        for (;;) {
            suffix_size = suffix_length;
            if (prefix == 14 && suffix_length == 0) {
                suffix_size = 4;
            }
            if (prefix >= 15) {
                suffix_size = prefix - 3;
            }
            if (rest < (1 << suffix_size)) {
                break;
            }
            rest -= 1 << suffix_size;
            prefix++;
        }
        if (prefix > 15) {
            fprintf(stderr, "bsw_model: level %d needs level_prefix %d\n", levels[i], prefix);
            exit(2);
        }
        escape_levels += (prefix == 15);
        put_bits(0, prefix);
        put_bits(1, 1);
        put_bits((uint32_t)rest, suffix_size);
        if (suffix_length == 0) {
            suffix_length = 1;
        }
        if (abs(levels[i]) > (3 << (suffix_length - 1)) && suffix_length < 6) {
            suffix_length++;
        }
    }

    /* total_zeros and run_before */
    int total_zeros = last + 1 - total;
    if (total < max_coeff) {
        if (max_coeff == 4) {
            put_string(tz_cdc[total - 1][total_zeros]);
        } else {
            put_string(tz_4x4[total - 1][total_zeros]);
        }
    }
    {
        int n = 0;
        int prev = -1;
        for (int i = max_coeff - 1; i >= 0; i--) {
            if (coeff[i] != 0) {
                if (prev >= 0) {
                    runs[n++] = prev - i - 1;
                }
                prev = i;
            }
        }
    }
    int zeros_left = total_zeros;
    for (int i = 0; i < total - 1 && zeros_left > 0; i++) {
        put_string(run_tab[(zeros_left > 6 ? 7 : zeros_left) - 1][runs[i]]);
        zeros_left -= runs[i];
    }
}

/* MACROBLOCK LAYER (clause 7.3.5) */

static void put_mb(const mb_t *m)
{
    put_ue((uint32_t)(m->pcm ? (frm.pframe ? 30 : 25) : m->mb_type));
    if (m->pcm) {
        while (rbsp_len % 8) {
            put_bits(0, 1);
        }
        for (int i = 0; i < 384; i++) {
            put_bits((uint32_t)(m->level[i / 16][i % 16] & 0xff), 8);
        }
        return;
    }
    if (!m->intra && m->mb_type == 3) {
        for (int k = 0; k < 4; k++) {
            put_ue((uint32_t)m->sub[k]);
        }
    }
    if (m->intra && !m->i16) {
        for (int k = 0; k < 16; k++) {
            if (m->i4_code[k] == 8) {
                put_bits(1, 1);
            } else {
                put_bits(0, 1);
                put_bits((uint32_t)m->i4_code[k], 3);
            }
        }
    }
    if (m->intra) {
        put_ue((uint32_t)m->cmode);
    }
    for (int k = 0; k < m->nmvd; k++) {
        put_se(m->mvd[k][0]);
        put_se(m->mvd[k][1]);
    }
    if (!m->i16) {
        const int *table = (m->intra) ? cbp_intra_tab : cbp_inter_tab;
        int code = 0;
        while (table[code] != m->cbp) {
            code++;
        }
        put_ue((uint32_t)code);
    }
    if (m->cbp != 0 || m->i16) {
        put_se(m->dqp);
    }
    if (m->i16) {
        put_block(m->level[16], 16, m->nc[16]);
    }
    for (int b = 0; b < 16; b++) {
        if (m->cbp & (1 << (b >> 2))) {
            put_block(m->level[b], m->i16 ? 15 : 16, m->nc[b]);
        }
    }
    if ((m->cbp >> 4) != 0) {
        put_block(m->level[17], 4, -1);
        put_block(m->level[18], 4, -1);
    }
    if ((m->cbp >> 4) == 2) {
        for (int b = 19; b < 27; b++) {
            put_block(m->level[b], 15, m->nc[b]);
        }
    }
}

static void put_slice_header(int first_mb, int slice_qp)
{
    nal_begin(frm.idr ? 0x65 : 0x61);
    put_ue((uint32_t)first_mb);
    put_ue(frm.pframe ? 5 : 7);
    put_ue(0);
    put_bits((uint32_t)frm.frame_num, 16);
    if (frm.idr) {
        put_ue((uint32_t)frm.idr_id);
    }
    if (frm.pframe) {
        put_bits(0, 1);
        put_bits(0, 1);
    }
    if (frm.idr) {
        put_bits(0, 2);
    } else {
        put_bits(0, 1);
    }
    put_se(slice_qp - 26);
    put_ue((uint32_t)frm.dbf_idc);
    if (frm.dbf_idc != 1) {
        put_se(frm.alpha);
        put_se(frm.beta);
    }
}

static void put_parameter_sets(void)
{
    nal_begin(0x67);
    put_bits(66, 8);
    put_bits(0xc0, 8);
    put_bits((uint32_t)frm.level_idc, 8);
    put_ue(0);
    put_ue(12);
    put_ue(2);
    put_ue(1);
    put_bits(0, 1);
    put_ue((uint32_t)(frm.wmb - 1));
    put_ue((uint32_t)(frm.hmb - 1));
    put_bits(1, 1);
    put_bits(1, 1);
    if (frm.width % 16 || frm.height % 16) {
        put_bits(1, 1);
        put_ue(0);
        put_ue((uint32_t)((16 * frm.wmb - frm.width) / 2));
        put_ue(0);
        put_ue((uint32_t)((16 * frm.hmb - frm.height) / 2));
    } else {
        put_bits(0, 1);
    }
    put_bits(0, 1);
    nal_end();

    nal_begin(0x68);
    put_ue(0);
    put_ue(0);
    put_bits(0, 1);
    put_bits(0, 1);
    put_ue(0);
    put_ue(0);
    put_ue(0);
    put_bits(0, 1);
    put_bits(0, 2);
    put_se(0);
    put_se(0);
    put_se(frm.cqp);
    put_bits(1, 1);
    put_bits(0, 1);
    put_bits(0, 1);
    nal_end();
}

/* Writes the whole frame, filling est_bits and end_bits of every record */
static void write_frame(void)
{
    int pending = 0;
    int qp_pred = 0;

    exp_count = 0;
    first_slice_bytes = 0;
    exp_oversize = 0;
    exp_ep = 0;
    exp_qp_sum = 0;
    if (frm.idr) {
        put_parameter_sets();
    }
    for (int n = 0; n < frm.nmb; n++) {
        mb_t *m = &mbs[n];
        if (m->slice_start && n != 0) {
            mbs[n].end_bits = (frm.pframe && pending) ? ue_len((uint32_t)pending) : 0;
            if (frm.pframe && pending) {
                put_ue((uint32_t)pending);
            }
            nal_end();
        }
        if (m->slice_start || n == 0) {
            qp_pred = m->qp - m->dqp;
            put_slice_header(n, qp_pred);
            pending = 0;
        }
        exp_qp_sum += m->qp;
        if (m->skip) {
            pending++;
            m->est_bits = 0;
            continue;
        }
        int start = rbsp_len;
        if (frm.pframe) {
            put_ue((uint32_t)pending);
            pending = 0;
        }
        put_mb(m);
        m->est_bits = rbsp_len - start;
    }
    {
        mb_t *m = &mbs[frm.nmb - 1];
        int bits = (frm.pframe && pending) ? ue_len((uint32_t)pending) : 0;
        if (!(m->slice_start && frm.nmb > 1)) {
            m->end_bits = bits;
        }
        if (frm.pframe && pending) {
            put_ue((uint32_t)pending);
        }
        nal_end();
    }
}

/* NEIGHBOURS AND NC (clause 9.2.1) */

static int mb_available(int n, int neighbour)
{
    return neighbour >= 0 && neighbour < frm.nmb && mbs[neighbour].slice == mbs[n].slice;
}

static int mb_left(int n)
{
    return (n % frm.wmb) ? n - 1 : -1;
}

static int mb_top(int n)
{
    return n - frm.wmb;
}

static int mb_top_left(int n)
{
    return (n % frm.wmb) ? n - frm.wmb - 1 : -1;
}

static int luma_count(int n, int x, int y)
{
    return mbs[n].tc_luma[4 * y + x];
}

static int nc_luma(int n, int x, int y)
{
    int have_a, have_b, na = 0, nb = 0;
    if (x > 0) {
        have_a = 1;
        na = luma_count(n, x - 1, y);
    } else {
        have_a = mb_available(n, mb_left(n));
        if (have_a) {
            na = luma_count(mb_left(n), 3, y);
        }
    }
    if (y > 0) {
        have_b = 1;
        nb = luma_count(n, x, y - 1);
    } else {
        have_b = (mb_top(n) >= 0) && mb_available(n, mb_top(n));
        if (have_b) {
            nb = luma_count(mb_top(n), x, 3);
        }
    }
    if (have_a && have_b) {
        return (na + nb + 1) >> 1;
    }
    return have_a ? na : (have_b ? nb : 0);
}

static int nc_chroma(int n, int comp, int x, int y)
{
    int have_a, have_b, na = 0, nb = 0;
    if (x > 0) {
        have_a = 1;
        na = mbs[n].tc_chroma[comp][2 * y + x - 1];
    } else {
        have_a = mb_available(n, mb_left(n));
        if (have_a) {
            na = mbs[mb_left(n)].tc_chroma[comp][2 * y + 1];
        }
    }
    if (y > 0) {
        have_b = 1;
        nb = mbs[n].tc_chroma[comp][x];
    } else {
        have_b = (mb_top(n) >= 0) && mb_available(n, mb_top(n));
        if (have_b) {
            nb = mbs[mb_top(n)].tc_chroma[comp][2 + x];
        }
    }
    if (have_a && have_b) {
        return (na + nb + 1) >> 1;
    }
    return have_a ? na : (have_b ? nb : 0);
}

/* INTRA MODE AVAILABILITY */

static int block_x(int b)
{
    return ((b >> 2) & 1) * 2 + (b & 1);
}

static int block_y(int b)
{
    return ((b >> 3) & 1) * 2 + ((b >> 1) & 1);
}

static int random_level(int big)
{
    int magnitude;
    int pick = rnd_range(0, 99);
    if (big && pick < 8) {
        magnitude = rnd_range(16, 2063);
    } else if (pick < 60) {
        magnitude = 1;
    } else if (pick < 85) {
        magnitude = rnd_range(2, 4);
    } else {
        magnitude = rnd_range(5, 40);
    }
    return (rnd() & 1) ? -magnitude : magnitude;
}

static int fill_block(int *coeff, int positions, int density, int big)
{
    int count = 0;
    int full = (rnd_range(0, 29) == 0);
    for (int i = 0; i < 16; i++) {
        coeff[i] = 0;
    }
    for (int i = 0; i < positions; i++) {
        if (full || rnd_range(0, 99) < density) {
            coeff[i] = random_level(big);
            count++;
        }
    }
    return count;
}

static void gen_residual(mb_t *m, int n)
{
    int density = rnd_range(5, 70);
    int big = 1;

    memset(m->total, 0, sizeof(m->total));
    memset(m->tc_luma, 0, sizeof(m->tc_luma));
    memset(m->tc_chroma, 0, sizeof(m->tc_chroma));
    for (int b = 0; b < 27; b++) {
        for (int i = 0; i < 16; i++) {
            m->level[b][i] = 0;
        }
        m->nc[b] = 0;
    }

    /* luma in decoding order, so nC sees the blocks already coded */
    if (m->i16) {
        m->nc[16] = nc_luma(n, 0, 0);
        m->total[16] = fill_block(m->level[16], 16, density, big);
    }
    for (int b = 0; b < 16; b++) {
        int x = block_x(b), y = block_y(b);
        m->nc[b] = nc_luma(n, x, y);
        if (m->cbp & (1 << (b >> 2))) {
            m->total[b] = fill_block(m->level[b], m->i16 ? 15 : 16, density, big);
        }
        m->tc_luma[4 * y + x] = m->total[b];
    }
    m->nc[17] = -1;
    m->nc[18] = -1;
    if ((m->cbp >> 4) != 0) {
        m->total[17] = fill_block(m->level[17], 4, density + 20, big);
        m->total[18] = fill_block(m->level[18], 4, density + 20, big);
    }
    for (int b = 19; b < 27; b++) {
        int comp = (b >= 23);
        int k = (b - 19) & 3;
        m->nc[b] = nc_chroma(n, comp, k & 1, k >> 1);
        if ((m->cbp >> 4) == 2) {
            m->total[b] = fill_block(m->level[b], 15, density, big);
        }
        m->tc_chroma[comp][k] = m->total[b];
    }
}

/* Every coefficient of an I_NxN macroblock coded, all of one magnitude with alternating signs, so
 * the writer's time is set by the coefficient count as much as by the bytes */
static void gen_dense(mb_t *m, int n, int magnitude)
{
    memset(m->total, 0, sizeof(m->total));
    memset(m->tc_luma, 0, sizeof(m->tc_luma));
    memset(m->tc_chroma, 0, sizeof(m->tc_chroma));
    memset(m->level, 0, sizeof(m->level));
    for (int b = 0; b < 16; b++) {
        int x = block_x(b), y = block_y(b);
        m->nc[b] = nc_luma(n, x, y);
        m->total[b] = 16;
        m->tc_luma[4 * y + x] = 16;
    }
    for (int b = 16; b < 27; b++) {
        int positions = (b == 16) ? 0 : ((b < 19) ? 4 : 15);
        int k = (b - 19) & 3;
        m->nc[b] = (b < 19) ? -1 : nc_chroma(n, b >= 23, k & 1, k >> 1);
        m->total[b] = positions;
        if (b >= 19) {
            m->tc_chroma[b >= 23][k] = positions;
        }
    }
    m->nc[16] = 0;
    for (int b = 0; b < 27; b++) {
        int positions = (b < 16) ? 16 : m->total[b];
        for (int i = 0; i < positions; i++) {
            m->level[b][i] = (i & 1) ? -magnitude : magnitude;
        }
    }
}

static int i4_predicted(int n, int b)
{
    int x = block_x(b), y = block_y(b);
    int have_a, have_b, mode_a = 2, mode_b = 2;
    int left = mb_left(n), top = mb_top(n);

    if (x > 0) {
        have_a = 1;
    } else {
        have_a = mb_available(n, left);
    }
    if (y > 0) {
        have_b = 1;
    } else {
        have_b = (top >= 0) && mb_available(n, top);
    }
    if (!have_a || !have_b) {
        return 2;
    }
    for (int k = 0; k < 16; k++) {
        int kx = block_x(k), ky = block_y(k);
        if (x > 0 && kx == x - 1 && ky == y) {
            mode_a = mbs[n].i4_mode[k];
        }
        if (x == 0 && kx == 3 && ky == y && mbs[left].intra && !mbs[left].i16 && !mbs[left].pcm) {
            mode_a = mbs[left].i4_mode[k];
        }
        if (y > 0 && kx == x && ky == y - 1) {
            mode_b = mbs[n].i4_mode[k];
        }
        if (y == 0 && kx == x && ky == 3 && mbs[top].intra && !mbs[top].i16 && !mbs[top].pcm) {
            mode_b = mbs[top].i4_mode[k];
        }
    }
    return mode_a < mode_b ? mode_a : mode_b;
}

static void gen_i4_modes(mb_t *m, int n)
{
    int left_ok = mb_available(n, mb_left(n));
    int top_ok = (mb_top(n) >= 0) && mb_available(n, mb_top(n));
    int corner_ok = (mb_top_left(n) >= 0) && mb_available(n, mb_top_left(n));

    for (int b = 0; b < 16; b++) {
        int x = block_x(b), y = block_y(b);
        int has_left = (x > 0) || left_ok;
        int has_top = (y > 0) || top_ok;
        int has_corner = (x > 0 && y > 0) || (x == 0 && y > 0 && left_ok) ||
                         (x > 0 && y == 0 && top_ok) || (x == 0 && y == 0 && corner_ok);
        int modes[9], count = 0;
        for (int mode = 0; mode < 9; mode++) {
            int ok = 1;
            if ((mode == 0 || mode == 3 || mode == 7) && !has_top) {
                ok = 0;
            }
            if ((mode == 1 || mode == 8) && !has_left) {
                ok = 0;
            }
            if ((mode >= 4 && mode <= 6) && !(has_top && has_left && has_corner)) {
                ok = 0;
            }
            if (ok) {
                modes[count++] = mode;
            }
        }
        int pred = i4_predicted(n, b);
        int mode = (rnd_range(0, 2) == 0) ? pred : modes[rnd_range(0, count - 1)];
        int pred_ok = 0;
        for (int k = 0; k < count; k++) {
            pred_ok |= (modes[k] == pred);
        }
        if (!pred_ok && mode == pred) {
            mode = 2;
        }
        m->i4_mode[b] = mode;
        m->i4_code[b] = (mode == pred) ? 8 : (mode < pred ? mode : mode - 1);
    }
}

static int gen_i16_mode(int n)
{
    int left_ok = mb_available(n, mb_left(n));
    int top_ok = (mb_top(n) >= 0) && mb_available(n, mb_top(n));
    int corner_ok = (mb_top_left(n) >= 0) && mb_available(n, mb_top_left(n));
    int modes[4], count = 0;
    modes[count++] = 2;
    if (top_ok) {
        modes[count++] = 0;
    }
    if (left_ok) {
        modes[count++] = 1;
    }
    if (top_ok && left_ok && corner_ok) {
        modes[count++] = 3;
    }
    return modes[rnd_range(0, count - 1)];
}

static int gen_chroma_mode(int n)
{
    int left_ok = mb_available(n, mb_left(n));
    int top_ok = (mb_top(n) >= 0) && mb_available(n, mb_top(n));
    int corner_ok = (mb_top_left(n) >= 0) && mb_available(n, mb_top_left(n));
    int modes[4], count = 0;
    modes[count++] = 0;
    if (left_ok) {
        modes[count++] = 1;
    }
    if (top_ok) {
        modes[count++] = 2;
    }
    if (top_ok && left_ok && corner_ok) {
        modes[count++] = 3;
    }
    return modes[rnd_range(0, count - 1)];
}

static int random_mvd(void)
{
    if (rnd_range(0, 19) == 0) {
        return rnd_range(-1024, 1023);
    }
    return rnd_range(-24, 24);
}

/* RECORD PACKING */

static void set_field(uint32_t *words, int lsb, int width, int64_t value)
{
    for (int k = 0; k < width; k++) {
        int bit = lsb + k;
        uint32_t mask = 1u << (bit & 31);
        if ((value >> k) & 1) {
            words[bit >> 5] |= mask;
        } else {
            words[bit >> 5] &= ~mask;
        }
    }
}

static void pack_record(int n)
{
    const mb_t *m = &mbs[n];
    uint32_t *w = hdr_words[n];
    memset(w, 0, sizeof(hdr_words[n]));
    set_field(w, 0, 1, m->skip);
    set_field(w, 1, 1, m->intra);
    set_field(w, 2, 1, m->i16);
    set_field(w, 3, 1, m->pcm);
    set_field(w, 4, 5, m->mb_type);
    for (int k = 0; k < 4; k++) {
        set_field(w, 9 + 2 * k, 2, m->sub[k]);
    }
    for (int k = 0; k < 16; k++) {
        set_field(w, 17 + 4 * k, 4, m->i4_code[k]);
    }
    set_field(w, 81, 2, m->cmode);
    set_field(w, 83, 6, m->cbp);
    set_field(w, 89, 7, m->dqp);
    set_field(w, 96, 6, m->qp);
    set_field(w, 102, 1, m->slice_start);
    set_field(w, 103, 1, m->slice_end);
    set_field(w, 104, 14, m->skip_run);
    set_field(w, 118, 14, m->end_run);
    set_field(w, 132, 13, m->est_bits);
    set_field(w, 145, 8, m->end_bits);
    set_field(w, 153, 5, m->nmvd);
    for (int k = 0; k < 16; k++) {
        set_field(w, 158 + 22 * k, 11, m->mvd[k][0]);
        set_field(w, 158 + 22 * k + 11, 11, m->mvd[k][1]);
    }
    for (int b = 0; b < 27; b++) {
        set_field(w, 510 + 5 * b, 5, m->total[b]);
        set_field(w, 645 + 6 * b, 6, m->nc[b]);
    }
}

/* FRAME GENERATION */

static void worst_mb(mb_t *m, int n);
static void mix_mb(mb_t *m, int n);
static int  worst_len;
static int  dense_magnitude;

static void gen_mb(int n, int mode, int *qp_pred, int slice)
{
    mb_t *m = &mbs[n];
    int pick = rnd_range(0, 99);
    memset(m, 0, sizeof(*m));
    m->slice = slice;
    for (int k = 0; k < 16; k++) {
        m->i4_code[k] = 8;
        m->i4_mode[k] = 2;
    }

    if (mode == 1 && frm.pframe && n >= 2) {
        pick = 0;
    }
    if (mode == 2) {
        pick = (pick < 70) ? 99 : pick;
    }

    if (mode == 5) {
        worst_mb(m, n);
    } else if (mode == 7) {
        mix_mb(m, n);
    } else if (mode == 6) {
        m->intra = 1;
        gen_i4_modes(m, n);
        m->cmode = gen_chroma_mode(n);
        m->cbp = 47;
        gen_dense(m, n, dense_magnitude);
    } else if (mode == 4) {
        /* I_PCM of zero samples: one emulation prevention byte for every two payload bytes */
        m->intra = 1;
        m->pcm = 1;
        for (int b = 0; b < 24; b++) {
            for (int i = 0; i < 16; i++) {
                m->level[b][i] = rnd_range(0, 255) << 8;
            }
        }
    } else if (frm.pframe && pick < 30) {
        m->skip = 1;
    } else if (pick >= 94) {
        m->intra = 1;
        m->pcm = 1;
        for (int b = 0; b < 24; b++) {
            for (int i = 0; i < 16; i++) {
                int sample = (mode == 2 || rnd_range(0, 3) == 0) ? rnd_range(0, 3) : rnd_range(0, 255);
                m->level[b][i] = sample | (rnd_range(0, 255) << 8);
            }
        }
    } else if (pick >= 76) {
        m->intra = 1;
        m->i16 = 1;
        m->i16_mode = gen_i16_mode(n);
        m->cmode = gen_chroma_mode(n);
        m->cbp = (rnd_range(0, 1) ? 15 : 0) | (rnd_range(0, 2) << 4);
        m->mb_type = 1 + m->i16_mode + 4 * (m->cbp >> 4) + ((m->cbp & 15) ? 12 : 0) + (frm.pframe ? 5 : 0);
    } else if (pick >= 58 || !frm.pframe) {
        m->intra = 1;
        gen_i4_modes(m, n);
        m->cmode = gen_chroma_mode(n);
        m->cbp = rnd_range(0, 47);
        m->mb_type = frm.pframe ? 5 : 0;
    } else {
        int kind = rnd_range(0, 3);
        m->mb_type = kind;
        m->cbp = (rnd_range(0, 4) == 0) ? 0 : rnd_range(0, 47);
        if (kind == 0) {
            m->nmvd = 1;
        } else if (kind < 3) {
            m->nmvd = 2;
        } else {
            for (int k = 0; k < 4; k++) {
                m->sub[k] = rnd_range(0, 3);
                m->nmvd += (m->sub[k] == 0) ? 1 : (m->sub[k] == 3 ? 4 : 2);
            }
        }
        for (int k = 0; k < m->nmvd; k++) {
            m->mvd[k][0] = random_mvd();
            m->mvd[k][1] = random_mvd();
        }
    }

    /* QP: mb_qp_delta only where the syntax has it */
    if (!m->skip && !m->pcm && (m->cbp != 0 || m->i16) && mode < 5) {
        int low = -(*qp_pred < 26 ? *qp_pred : 26);
        int high = (51 - *qp_pred) < 25 ? 51 - *qp_pred : 25;
        m->dqp = (rnd_range(0, 2) == 0) ? 0 : rnd_range(low > -4 ? low : -4, high < 4 ? high : 4);
        if (rnd_range(0, 19) == 0) {
            m->dqp = rnd_range(low, high);
        }
    }
    m->qp = *qp_pred + m->dqp;
    *qp_pred = m->qp;

    if (!m->skip && !m->pcm && mode < 5) {
        gen_residual(m, n);
    }
    if (m->pcm) {
        for (int k = 0; k < 16; k++) {
            m->tc_luma[k] = 16;
        }
        for (int k = 0; k < 4; k++) {
            m->tc_chroma[0][k] = 16;
            m->tc_chroma[1][k] = 16;
        }
        for (int b = 0; b < 27; b++) {
            m->nc[b] = 0;
            m->total[b] = 0;
        }
    }
}

/* WORST CAVLC MACROBLOCKS
 * I_NxN macroblocks of luma levels only, as close to the 3,200-bit limit as the level count
 * allows. A dynamic program over the level codes, started from the slice's real bit position,
 * picks the codes whose bytes draw the most emulation prevention (00 00 0x patterns). The
 * state is the open byte's bit count and class, the zero bytes before it and suffixLength. */

#define WORST_BITS 3200
#define MAX_STEPS  300
#define FIXED_MAX  96
#define NUM_PHASE  72
#define NUM_STATE  (NUM_PHASE * 7)

typedef struct {
    int is_level, first, start_sl;
    int nfixed;
    uint8_t fixed[FIXED_MAX];
} step_t;

typedef struct {
    int reached, score, ep, len, parent, level;
} cell_t;

typedef struct {
    int valid, len, size, suffix;
    int level[2], next_sl[2];       /* without and with the first level's adjustment */
    int phase[NUM_PHASE], ep[NUM_PHASE];
} code_t;

static step_t steps[MAX_STEPS];
static cell_t cells[MAX_STEPS + 1][NUM_STATE];
static code_t codes[7][16][3];
static int    codes_ready;
static int    worst_count = 125;    /* level count of the last worst macroblock */

/* Byte classes: 0 all zero, 1 only the two low bits set, 2 above 3 */
static int push_bit(int phase, int bit, int *ep)
{
    int zeros = phase % 3;
    int cls = (phase / 3) % 3;
    int nbits = phase / 9;

    if (bit) {
        cls = (nbits >= 6 && cls != 2) ? 1 : 2;
    }
    nbits++;
    if (nbits == 8) {
        if (zeros >= 2 && cls != 2) {
            (*ep)++;
            zeros = 0;
        }
        zeros = (cls == 0) ? (zeros < 2 ? zeros + 1 : 2) : 0;
        nbits = 0;
        cls = 0;
    }
    return (nbits * 3 + cls) * 3 + zeros;
}

/* Level of a code word for suffixLength sl; adjust for the first level after fewer than 3 ones */
static int level_of(int sl, int prefix, int suffix, int adjust)
{
    int code;
    if (sl == 0) {
        code = (prefix < 14) ? prefix : (prefix == 14 ? 14 + suffix : 30 + suffix);
    } else {
        code = (prefix << sl) + suffix;
    }
    code += adjust ? 2 : 0;
    return (code & 1) ? -(code + 1) / 2 : code / 2 + 1;
}

static int next_sl(int sl, int level)
{
    if (sl == 0) {
        sl = 1;
    }
    if (abs(level) > (3 << (sl - 1)) && sl < 6) {
        sl++;
    }
    return sl;
}

/* Code words tried for every level: suffix of zeros, of a low one and of all ones */
static void make_codes(void)
{
    for (int sl = 0; sl < 7; sl++) {
        for (int prefix = 0; prefix < 16; prefix++) {
            int size = (prefix == 15) ? 12 : (sl == 0 ? (prefix == 14 ? 4 : 0) : sl);
            for (int variant = 0; variant < 3; variant++) {
                code_t *c = &codes[sl][prefix][variant];
                c->valid = (variant == 0) || (variant == 1 && size > 0) || (variant == 2 && size > 1);
                c->size = size;
                c->suffix = (variant == 0) ? 0 : (variant == 1 ? 1 : (1 << size) - 1);
                c->len = prefix + 1 + size;
                for (int adjust = 0; adjust < 2; adjust++) {
                    c->level[adjust] = level_of(sl, prefix, c->suffix, adjust);
                    c->next_sl[adjust] = next_sl(sl, c->level[adjust]);
                }
                for (int phase = 0; phase < NUM_PHASE; phase++) {
                    int ep = 0;
                    int next = phase;
                    for (int k = 0; k < prefix; k++) {
                        next = push_bit(next, 0, &ep);
                    }
                    next = push_bit(next, 1, &ep);
                    for (int k = size - 1; k >= 0; k--) {
                        next = push_bit(next, (c->suffix >> k) & 1, &ep);
                    }
                    c->phase[phase] = next;
                    c->ep[phase] = ep;
                }
            }
        }
    }
    codes_ready = 1;
}

static void cell_offer(cell_t *cell, const cell_t *from, int parent, int ep, int len, int level, int weight)
{
    int score = from->score + ep * weight - len;
    if (!cell->reached || score > cell->score || (score == cell->score && from->ep + ep > cell->ep)) {
        cell->reached = 1;
        cell->score = score;
        cell->ep = from->ep + ep;
        cell->len = from->len + len;
        cell->parent = parent;
        cell->level = level;
    }
}

/* Best path for score ep * weight - bits; returns the final state within the limit, or -1 */
static int worst_search(int nsteps, int start_phase, int weight)
{
    memset(cells, 0, sizeof(cells[0]) * (size_t)(nsteps + 1));
    cells[0][start_phase * 7].reached = 1;
    for (int t = 0; t < nsteps; t++) {
        const step_t *st = &steps[t];
        for (int state = 0; state < NUM_STATE; state++) {
            const cell_t *from = &cells[t][state];
            if (!from->reached) {
                continue;
            }
            int phase = state / 7;
            if (!st->is_level) {
                int ep = 0;
                for (int i = 0; i < st->nfixed; i++) {
                    phase = push_bit(phase, st->fixed[i], &ep);
                }
                cell_offer(&cells[t + 1][phase * 7 + state % 7], from, state, ep, st->nfixed, 0, weight);
                continue;
            }
            int sl = st->first ? st->start_sl : state % 7;
            for (int prefix = 0; prefix < 16; prefix++) {
                for (int variant = 0; variant < 3; variant++) {
                    const code_t *c = &codes[sl][prefix][variant];
                    if (!c->valid) {
                        continue;
                    }
                    int next = c->phase[phase] * 7 + c->next_sl[st->first];
                    cell_offer(&cells[t + 1][next], from, state, c->ep[phase], c->len, c->level[st->first],
                               weight);
                }
            }
        }
    }
    int best = -1;
    for (int state = 0; state < NUM_STATE; state++) {
        const cell_t *e = &cells[nsteps][state];
        if (e->reached && e->len <= WORST_BITS &&
            (best < 0 || e->len / 8 + e->ep > cells[nsteps][best].len / 8 + cells[nsteps][best].ep)) {
            best = state;
        }
    }
    return best;
}

static int add_fixed(int t, const uint8_t *bits, int count)
{
    steps[t].is_level = 0;
    steps[t].nfixed = count;
    memcpy(steps[t].fixed, bits, (size_t)count);
    return t + 1;
}

/* Bits of the macroblock head (0), a block's coeff_token (1) or total_zeros (2), written to a
 * scratch copy of the NAL buffer */
static int scratch_bits(const mb_t *m, int block, int which, uint8_t *out)
{
    int saved = rbsp_len;
    if (which == 0) {
        int code = 0;
        put_ue(0);
        for (int k = 0; k < 16; k++) {
            if (m->i4_code[k] == 8) {
                put_bits(1, 1);
            } else {
                put_bits(0, 1);
                put_bits((uint32_t)m->i4_code[k], 3);
            }
        }
        put_ue((uint32_t)m->cmode);
        while (cbp_intra_tab[code] != m->cbp) {
            code++;
        }
        put_ue((uint32_t)code);
        put_se(m->dqp);
    } else if (which == 1) {
        if (m->nc[block] < 2) {
            put_string(tok_0[m->total[block]][0]);
        } else if (m->nc[block] < 4) {
            put_string(tok_2[m->total[block]][0]);
        } else if (m->nc[block] < 8) {
            put_string(tok_4[m->total[block]][0]);
        } else if (m->total[block] == 0) {
            put_bits(3, 6);
        } else {
            put_bits((uint32_t)((m->total[block] - 1) << 2), 6);
        }
    } else if (m->total[block] < 16) {
        put_string(tz_4x4[m->total[block] - 1][0]);
    }
    int count = rbsp_len - saved;
    memcpy(out, &rbsp_bits[saved], (size_t)count);
    rbsp_len = saved;
    return count;
}

/* Steps of a macroblock whose ncoeff levels fill the luma blocks in decoding order, each block
 * from position 0 up, so total_zeros is always 0 and no run_before is coded */
static int worst_layout(mb_t *m, int n, int ncoeff)
{
    uint8_t bits[FIXED_MAX];
    int t = 0;
    int left = ncoeff;

    memset(m->total, 0, sizeof(m->total));
    memset(m->tc_luma, 0, sizeof(m->tc_luma));
    memset(m->tc_chroma, 0, sizeof(m->tc_chroma));
    memset(m->level, 0, sizeof(m->level));
    for (int b = 0; b < 16; b++) {
        int x = block_x(b), y = block_y(b);
        m->nc[b] = nc_luma(n, x, y);
        m->total[b] = left > 16 ? 16 : left;
        left -= m->total[b];
        m->tc_luma[4 * y + x] = m->total[b];
    }
    for (int b = 16; b < 27; b++) {
        m->nc[b] = 0;
    }
    m->nc[17] = -1;
    m->nc[18] = -1;
    for (int b = 19; b < 27; b++) {
        int k = (b - 19) & 3;
        m->nc[b] = nc_chroma(n, b >= 23, k & 1, k >> 1);
    }

    t = add_fixed(t, bits, scratch_bits(m, 0, 0, bits));
    for (int b = 0; b < 16; b++) {
        t = add_fixed(t, bits, scratch_bits(m, b, 1, bits));
        for (int i = 0; i < m->total[b]; i++) {
            steps[t].is_level = 1;
            steps[t].first = (i == 0);
            steps[t].start_sl = (m->total[b] > 10) ? 1 : 0;
            t++;
        }
        if (m->total[b] != 0) {
            t = add_fixed(t, bits, scratch_bits(m, b, 2, bits));
        }
    }
    return t;
}

static void worst_mb(mb_t *m, int n)
{
    int start_phase = 0;
    int best_out = -1, best_count = 0, best_weight = 0;

    if (!codes_ready) {
        make_codes();
    }
    m->intra = 1;
    m->mb_type = 0;
    gen_i4_modes(m, n);
    m->cmode = gen_chroma_mode(n);
    m->cbp = 15;
    m->dqp = 0;

    /* open byte and zero run of the slice so far */
    for (int i = 0; i < rbsp_len; i++) {
        int ep = 0;
        start_phase = push_bit(start_phase, rbsp_bits[i], &ep);
    }

    /* Level counts around the previous macroblock's. A higher weight gives longer codes, so the
     * highest weight that stays within the limit is found by bisection. */
    for (int count = worst_count - 1; count <= worst_count + 1; count++) {
        int nsteps = worst_layout(m, n, count);
        int low = 8, high = 96;
        while (low <= high) {
            int weight = (low + high) / 2;
            int best = worst_search(nsteps, start_phase, weight);
            if (best < 0) {
                high = weight - 1;
                continue;
            }
            int out = cells[nsteps][best].len / 8 + cells[nsteps][best].ep;
            if (out > best_out) {
                best_out = out;
                best_count = count;
                best_weight = weight;
            }
            low = weight + 1;
        }
    }
    if (best_out < 0) {
        fprintf(stderr, "bsw_model: no worst macroblock fits\n");
        exit(2);
    }

    int nsteps = worst_layout(m, n, best_count);
    int state = worst_search(nsteps, start_phase, best_weight);
    int b = 15;
    int i;
    worst_count = best_count;
    worst_len = cells[nsteps][state].len;
    while (b >= 0 && m->total[b] == 0) {
        b--;
    }
    i = m->total[b];
    for (int t = nsteps; t > 0; t--) {
        const cell_t *e = &cells[t][state];
        if (steps[t - 1].is_level) {
            while (i == 0) {
                b--;
                i = m->total[b];
            }
            /* levels go out from the highest position down */
            m->level[b][m->total[b] - i] = e->level;
            i--;
        }
        state = e->parent;
    }
}

/* MIXED WORST MACROBLOCKS
 * P_8x8 macroblocks at QP 0 with all 384 coefficients coded. Most blocks take the fewest bits that
 * code every coefficient, so the writer spends a cycle on each coefficient and leaves its byte path
 * idle. The bits left under the limit go to four mvd pairs and to the heaviest blocks, where the
 * writer waits a cycle for each byte. Every level comes from the reference model's transform and
 * quantizer on a residual of -255..255, which motion compensation from a reference of any content
 * can leave. The searches weigh distortion as mode decision does at QP 0, 16 bits for each unit of
 * SSD, so that the blocks reconstruct exactly, and a macroblock of no more bits than I_PCM has no
 * higher J. */

#define MIX_TRIES   16                  /* hill climbs a search, four times as many for light blocks */
#define MIX_SSD_BITS 16                 /* 16 * SSD / LAMBDA_MODE_Q4[0] */

static int mix_limit = 3200;
static int mix_heavy_first = 1;         /* heavy blocks from luma block 0 up, else from 15 down */
static int mix_ready;
static int mix_light[16];
static int mix_chroma_dc[4];
static int mix_chroma_ac[4][15];
static int mix_heavy[16];
static int mix_part[16];
static int mix_pool[1000][16];          /* blocks without distortion by bit count, for the partial one */
static int mix_pool_found[1000];
static int mix_light_ssd, mix_chroma_ssd, mix_heavy_ssd;
static int mix_heavy_count;             /* heavy blocks of the last macroblock, partial one included */
static int mix_escape_count;            /* its escape-coded levels */
static int mix_ssd;                     /* its SSD */

static int clamp_sample(int value)
{
    return value > 255 ? 255 : (value < -255 ? -255 : value);
}

/* A residual sample as source and prediction */
static void split_sample(int residual, int *src, int *pred)
{
    *src = residual > 0 ? residual : 0;
    *pred = residual < 0 ? -residual : 0;
}

/* Levels of a luma residual block in scan order and the SSD of its reconstruction, or -1 where the
 * reconstruction leaves its range */
static int mix_luma_levels(const int *residual, int *levels, int *ssd)
{
    int src[16], pred[16], recon[16];
    for (int i = 0; i < 16; i++) {
        split_sample(residual[i], &src[i], &pred[i]);
    }
    if (gvm_tq_block(src, pred, 0, 0, -1, levels, recon) < 0) {
        return -1;
    }
    *ssd = 0;
    for (int i = 0; i < 16; i++) {
        *ssd += (src[i] - recon[i]) * (src[i] - recon[i]);
    }
    return 0;
}

/* Score of a luma block: light, every level nonzero at the fewest bits; heavy, the most bits up to
 * cap. Distortion counts against both. */
static int mix_luma_score(const int *residual, int cap, int *levels, int *ssd)
{
    int total, ones;
    if (mix_luma_levels(residual, levels, ssd) < 0) {
        return -1000000;
    }
    int bits = gvm_cavlc_bits(levels, 16, 16, &total, &ones);
    if (bits < 0) {
        return -1000000;
    }
    if (cap < 0) {
        return -bits - 100 * (16 - total) - MIX_SSD_BITS * *ssd;
    }
    return (bits <= cap ? bits : cap - bits) - MIX_SSD_BITS * *ssd;
}

static int mix_light_residual[16];      /* the light block's residual, a start for chroma */

static void mix_search_luma(int cap, int *best_levels, int *best_ssd)
{
    int best = -2000000;
    for (int start = 0; start < ((cap < 0) ? 4 * MIX_TRIES : MIX_TRIES); start++) {
        int x[16], y[16], levels[16], ssd;
        /* heavy climbs start from the full range or, every other one, from a small residual, so
         * that they pass blocks of every size on their way */
        int amplitude = (start & 1) ? 8 << (start / 2 % 5) : 255;
        for (int i = 0; i < 16; i++) {
            x[i] = (cap < 0) ? rnd_range(-4, 4) : ((rnd() & 1) ? amplitude : -amplitude);
        }
        int score = mix_luma_score(x, cap, levels, &ssd);
        for (int iter = 0; iter < 20000; iter++) {
            memcpy(y, x, sizeof(y));
            int k = rnd_range(0, 15);
            y[k] = clamp_sample(y[k] + ((cap < 0) ? rnd_range(-2, 2) : rnd_range(-20, 20)));
            if (rnd_range(0, 3) == 0) {
                k = rnd_range(0, 15);
                y[k] = clamp_sample(y[k] + rnd_range(-1, 1));
            }
            int next = mix_luma_score(y, cap, levels, &ssd);
            if (cap >= 0 && ssd == 0 && next >= 0 && next < 1000 && !mix_pool_found[next]) {
                memcpy(mix_pool[next], levels, sizeof(levels));
                mix_pool_found[next] = 1;
            }
            if (next >= score) {
                score = next;
                memcpy(x, y, sizeof(x));
            }
        }
        if (score > best) {
            best = score;
            mix_luma_score(x, cap, best_levels, best_ssd);
            if (cap < 0) {
                memcpy(mix_light_residual, x, sizeof(x));
            }
        }
    }
}

/* Chroma of one plane as gv_tq codes it: AC levels of each block, then the DC levels of the four,
 * and the SSD of the reconstruction */
static int mix_chroma_levels(const int *residual, int qpc, int *dc_levels, int ac_levels[4][15], int *ssd)
{
    int coef[4][16], dc[4], dc_t[4], dcq[4], bad;
    for (int b = 0; b < 4; b++) {
        int diff[16];
        for (int i = 0; i < 16; i++) {
            diff[i] = residual[(4 * (b >> 1) + (i >> 2)) * 8 + 4 * (b & 1) + (i & 3)];
        }
        gvm_fwd4x4(diff, coef[b]);
        dc[b] = coef[b][0];
        for (int k = 1; k < 16; k++) {
            ac_levels[b][k - 1] = gvm_quant(coef[b][gvm_zigzag[k]], qpc, gvm_zigzag[k], 0);
        }
    }
    gvm_hadamard2x2(dc, dc_t);
    for (int i = 0; i < 4; i++) {
        dc_levels[i] = gvm_quant_dc_chroma(dc_t[i], qpc, 0);
    }
    bad = gvm_dequant_dc_chroma(dc_levels, qpc, dcq);
    *ssd = 0;
    for (int b = 0; b < 4; b++) {
        int deq[16], res[16];
        deq[0] = dcq[b];
        for (int k = 1; k < 16; k++) {
            deq[gvm_zigzag[k]] = gvm_dequant(ac_levels[b][k - 1], qpc, gvm_zigzag[k]);
        }
        bad |= gvm_inv4x4(deq, res);
        for (int i = 0; i < 16; i++) {
            int src, pred;
            split_sample(residual[(4 * (b >> 1) + (i >> 2)) * 8 + 4 * (b & 1) + (i & 3)], &src, &pred);
            int error = src - gvm_clip(pred + res[i], 0, 255);
            *ssd += error * error;
        }
    }
    return bad ? -1 : 0;
}

static int mix_chroma_score(const int *residual, int *dc_levels, int ac_levels[4][15], int *ssd)
{
    int total, ones, bits, zeros = 0;
    if (mix_chroma_levels(residual, 0, dc_levels, ac_levels, ssd) < 0) {
        return -1000000;
    }
    bits = gvm_cavlc_bits(dc_levels, 4, -1, &total, &ones);
    zeros += 4 - total;
    for (int b = 0; b < 4; b++) {
        bits += gvm_cavlc_bits(ac_levels[b], 15, 15, &total, &ones);
        zeros += 15 - total;
    }
    return -bits - 100 * zeros - MIX_SSD_BITS * *ssd;
}

static void mix_search_chroma(void)
{
    int best = -2000000;
    for (int start = 0; start < MIX_TRIES; start++) {
        int x[64], y[64], dc_levels[4], ac_levels[4][15], ssd;
        /* every block starts as the light luma block, whose AC levels are already light, moved by
         * a small offset of its own for the DC levels */
        for (int b = 0; b < 4; b++) {
            int offset = rnd_range(-2, 2);
            for (int i = 0; i < 16; i++) {
                x[(4 * (b >> 1) + (i >> 2)) * 8 + 4 * (b & 1) + (i & 3)] = mix_light_residual[i] + offset;
            }
        }
        int score = mix_chroma_score(x, dc_levels, ac_levels, &ssd);
        for (int iter = 0; iter < 40000; iter++) {
            memcpy(y, x, sizeof(y));
            int k = rnd_range(0, 63);
            y[k] = clamp_sample(y[k] + rnd_range(-2, 2));
            if (rnd_range(0, 3) == 0) {
                k = rnd_range(0, 63);
                y[k] = clamp_sample(y[k] + rnd_range(-1, 1));
            }
            int next = mix_chroma_score(y, dc_levels, ac_levels, &ssd);
            if (next >= score) {
                score = next;
                memcpy(x, y, sizeof(x));
            }
        }
        if (score > best) {
            best = score;
            mix_chroma_score(x, mix_chroma_dc, mix_chroma_ac, &mix_chroma_ssd);
        }
    }
}

static int count_nonzero(const int *levels, int count)
{
    int total = 0;
    for (int i = 0; i < count; i++) {
        total += levels[i] != 0;
    }
    return total;
}

/* Lays out the macroblock with nheavy heavy luma blocks, the last of them the partial one when
 * part is set, and returns its macroblock_layer bits */
static int mix_layout(mb_t *m, int n, int nheavy, int part)
{
    memset(m->total, 0, sizeof(m->total));
    memset(m->tc_luma, 0, sizeof(m->tc_luma));
    memset(m->tc_chroma, 0, sizeof(m->tc_chroma));
    memset(m->level, 0, sizeof(m->level));
    for (int k = 0; k < 16; k++) {
        int b = mix_heavy_first ? k : 15 - k;
        const int *levels = (k < nheavy - part) ? mix_heavy : ((k < nheavy) ? mix_part : mix_light);
        memcpy(m->level[b], levels, sizeof(m->level[b]));
        m->total[b] = count_nonzero(levels, 16);
    }
    for (int b = 0; b < 16; b++) {
        int x = block_x(b), y = block_y(b);
        m->nc[b] = nc_luma(n, x, y);
        m->tc_luma[4 * y + x] = m->total[b];
    }
    m->nc[16] = 0;
    m->nc[17] = -1;
    m->nc[18] = -1;
    for (int c = 0; c < 2; c++) {
        memcpy(m->level[17 + c], mix_chroma_dc, sizeof(mix_chroma_dc));
        m->total[17 + c] = count_nonzero(mix_chroma_dc, 4);
    }
    for (int b = 19; b < 27; b++) {
        int comp = (b >= 23);
        int k = (b - 19) & 3;
        memcpy(m->level[b], mix_chroma_ac[k], sizeof(mix_chroma_ac[k]));
        m->total[b] = count_nonzero(mix_chroma_ac[k], 15);
        m->nc[b] = nc_chroma(n, comp, k & 1, k >> 1);
        m->tc_chroma[comp][k] = m->total[b];
    }
    int saved = rbsp_len;
    put_mb(m);
    int bits = rbsp_len - saved;
    rbsp_len = saved;
    return bits;
}

static void mix_mb(mb_t *m, int n)
{
    static const int mvd_x[4] = {256, 256, -256, -256};
    static const int mvd_y[4] = {128, 128, -128, -128};

    if (!mix_ready) {
        mix_search_luma(-1, mix_light, &mix_light_ssd);
        mix_search_luma(1000, mix_heavy, &mix_heavy_ssd);   /* no block reaches 1,000 bits */
        mix_search_chroma();
        mix_ready = 1;
    }
    m->mb_type = 3;
    m->nmvd = 4;
    for (int k = 0; k < 4; k++) {
        m->sub[k] = 0;
        m->mvd[k][0] = (n & 1) ? -mvd_x[k] : mvd_x[k];
        m->mvd[k][1] = (n & 1) ? -mvd_y[k] : mvd_y[k];
    }
    m->cbp = 47;
    m->dqp = 0;

    /* as many heavy blocks as fit, then one partial block for the bits left; none at limit 0 */
    int nheavy = 0;
    while (mix_limit > 0 && nheavy < 16 && mix_layout(m, n, nheavy + 1, 0) <= mix_limit) {
        nheavy++;
    }
    int part = 0;
    int total, ones;
    int light_bits = gvm_cavlc_bits(mix_light, 16, 16, &total, &ones);
    int cap = light_bits + mix_limit - mix_layout(m, n, nheavy, 0);
    while (mix_limit > 0 && nheavy < 16 && cap > light_bits) {
        int pick = cap < 1000 ? cap : 999;
        while (pick > light_bits && !mix_pool_found[pick]) {
            pick--;
        }
        if (pick <= light_bits) {
            break;
        }
        memcpy(mix_part, mix_pool[pick], sizeof(mix_part));
        int bits = mix_layout(m, n, nheavy + 1, 1);
        if (bits <= mix_limit) {
            nheavy++;
            part = 1;
            break;
        }
        cap = pick - (bits - mix_limit);
    }
    escape_levels = 0;
    mix_layout(m, n, nheavy, part);
    mix_heavy_count = nheavy;
    mix_escape_count = escape_levels;
    /* the partial block comes from the pool, which holds blocks without distortion only */
    mix_ssd = (nheavy - part) * mix_heavy_ssd + (16 - nheavy) * mix_light_ssd + 2 * mix_chroma_ssd;
}

/* The worked example of "CAVLC bit-length estimation": with nC 7 the block
 * takes 73 bits. The first macroblock carries it in luma block 0. */
static const int example_block[16] = {-2, -2, 1, 10, 0, 3, -1, 8, -4, 1, 5, -1, 4, 1, 0, 0};

static void directed_mb(void)
{
    mb_t *m = &mbs[0];
    int slice = m->slice;
    memset(m, 0, sizeof(*m));
    m->slice = slice;
    for (int k = 0; k < 16; k++) {
        m->i4_code[k] = 8;
        m->i4_mode[k] = 2;
    }
    m->mb_type = 0;
    m->nmvd = 1;
    m->cbp = 1;
    m->qp = frm.qp;
    for (int i = 0; i < 16; i++) {
        m->level[0][i] = example_block[i];
    }
    m->total[0] = 13;
    m->nc[0] = 7;
    for (int b = 1; b < 16; b++) {
        m->nc[b] = 0;
    }
    m->nc[17] = -1;
    m->nc[18] = -1;
    m->tc_luma[0] = 13;
}

/* Bits of the worked examples, measured with the reference writer */
int bsw_example_bits(int which)
{
    int saved = rbsp_len;
    int bits;
    if (which == 0) {
        put_block(example_block, 16, 7);
    } else {
        put_string(tok_0[10][2]);
    }
    bits = rbsp_len - saved;
    rbsp_len = saved;
    return bits;
}

/* mode 0: random, 1: P frame of long skip runs, 2: PCM heavy with start-code-like payloads,
 * 3: P frame with the worked example (nC not from the neighbours, so not decodable),
 * 4: I frame of I_PCM macroblocks with zero samples,
 * 5: I frame of CAVLC macroblocks at the bit limit with the most emulation prevention,
 * 6: I frame of CAVLC macroblocks at the bit limit with all 384 coefficients coded,
 * 7: P frame of mixed macroblocks, coefficient-bound and byte-bound blocks in each.
 * A negative slice_max sets the limit to the size of the first slice NAL unit. */
int bsw_new_frame(int mode, int force_idr, int slice_max, int dbf_idc)
{
    int qp_pred, slice = 0, pending = 0;

    memset(&frm, 0, sizeof(frm));
    frm.width = 168;
    frm.height = 136;
    frm.wmb = 11;
    frm.hmb = 9;
    frm.nmb = frm.wmb * frm.hmb;
    frm.idr = need_idr || force_idr;
    frm.pframe = !frm.idr && (mode == 7 || (mode < 4 && (mode == 1 || mode == 3 || rnd_range(0, 3) != 0)));
    frm.frame_num = frm.idr ? 0 : next_frame_num;
    frm.idr_id = next_idr_id;
    frm.qp = rnd_range(10, 45);
    frm.level_idc = 30;
    frm.slice_max = slice_max > 0 ? slice_max : 0;
    frm.dbf_idc = dbf_idc;
    frm.alpha = rnd_range(-6, 6);
    frm.beta = rnd_range(-6, 6);
    frm.cqp = rnd_range(-12, 12);
    if (mode == 7) {
        frm.qp = 0;
        frm.cqp = 0;
    }

    qp_pred = frm.qp;
    if (mode == 5) {
        /* the worst macroblocks are searched from the slice's real bit position */
        nal_begin(0x65);
        put_slice_header(0, qp_pred);
    }
    for (int n = 0; n < frm.nmb; n++) {
        int start = (n == 0) || (mode < 5 && rnd_range(0, 9) == 0) || (mode == 7 && slice_max > 0);
        if (start && n != 0) {
            slice++;
            qp_pred = (mode == 7) ? 0 : rnd_range(4, 48);
        }
        int saved_qp = qp_pred;
        dense_magnitude = 200;
        for (;;) {
            gen_mb(n, mode, &qp_pred, slice);
            if (mbs[n].skip) {
                break;
            }
            /* keep macroblock_layer within the encoder's 3,200-bit limit */
            int saved_len = rbsp_len;
            put_mb(&mbs[n]);
            int bits = rbsp_len - saved_len;
            if (mode == 5) {
                if (bits != worst_len || bits > 3200) {
                    fprintf(stderr, "bsw_model: worst macroblock of %d bits, searched %d\n", bits, worst_len);
                    exit(2);
                }
                break;
            }
            rbsp_len = saved_len;
            if (bits <= 3200) {
                break;
            }
            if (mode == 7) {
                fprintf(stderr, "bsw_model: mixed macroblock of %d bits\n", bits);
                exit(2);
            }
            qp_pred = saved_qp;
            dense_magnitude--;
        }
        mbs[n].slice_start = start;
    }

    if (mode == 3) {
        directed_mb();
    }

    /* skip runs and closing runs */
    for (int n = 0; n < frm.nmb; n++) {
        mb_t *m = &mbs[n];
        if (m->slice_start && n != 0) {
            m->end_run = pending;
            pending = 0;
        } else if (n == 0) {
            pending = 0;
        }
        m->skip_run = pending;
        if (m->skip) {
            pending++;
        } else {
            pending = 0;
        }
    }
    {
        mb_t *m = &mbs[frm.nmb - 1];
        m->slice_end = 1;
        if (!(m->slice_start && frm.nmb > 1)) {
            m->end_run = pending;
        }
    }

    write_frame();
    if (slice_max < 0) {
        /* a limit equal to the first slice's size, which must not count */
        frm.slice_max = first_slice_bytes;
        write_frame();
    }
    for (int n = 0; n < frm.nmb; n++) {
        pack_record(n);
    }
    return frm.nmb;
}

/* DPI ACCESSORS */

int bsw_desc_word(int index)
{
    uint32_t words[15];
    memset(words, 0, sizeof(words));
    set_field(words, 4, 1, frm.idr);
    set_field(words, 5, 1, frm.pframe);
    set_field(words, 6, 16, frm.frame_num);
    set_field(words, 22, 16, frm.idr_id);
    set_field(words, 38, 6, frm.qp);
    set_field(words, 44, 11, frm.width);
    set_field(words, 55, 11, frm.height);
    set_field(words, 66, 7, frm.wmb);
    set_field(words, 73, 7, frm.hmb);
    set_field(words, 80, 14, frm.nmb);
    set_field(words, 366, 8, frm.level_idc);
    set_field(words, 374, 16, frm.slice_max);
    set_field(words, 414, 2, frm.dbf_idc);
    set_field(words, 416, 4, frm.alpha);
    set_field(words, 420, 4, frm.beta);
    set_field(words, 424, 5, frm.cqp);
    return (int)words[index];
}

int bsw_tok_word(int mb, int index)
{
    uint32_t words[2] = {0, 0};
    int x = mb % frm.wmb, y = mb / frm.wmb;
    set_field(words, 2, 7, x);
    set_field(words, 9, 7, y);
    set_field(words, 16, 14, mb);
    set_field(words, 30, 1, x == 0);
    set_field(words, 31, 1, x == frm.wmb - 1);
    set_field(words, 32, 1, mb == 0);
    set_field(words, 33, 1, mb == frm.nmb - 1);
    return (int)words[index];
}

int bsw_hdr_word(int mb, int index)
{
    return (int)hdr_words[mb][index];
}

int bsw_level(int mb, int blk, int index)
{
    return mbs[mb].level[blk][index] & 0xffff;
}

int bsw_mb_bits(int mb)
{
    return mbs[mb].est_bits;
}

/* Bit limit of the mixed macroblocks, 0 for no heavy block, and where their heavy blocks go */
void bsw_mix_setup(int limit, int heavy_first)
{
    mix_limit = limit;
    mix_heavy_first = heavy_first;
}

int bsw_mix_heavy(void)
{
    return mix_heavy_count;
}

int bsw_mix_escapes(void)
{
    return mix_escape_count;
}

int bsw_mix_ssd(void)
{
    return mix_ssd;
}

/* Bits of a light (0) or heavy (1) luma block at nC 16 */
int bsw_mix_block_bits(int heavy)
{
    int total, ones;
    return gvm_cavlc_bits(heavy ? mix_heavy : mix_light, 16, 16, &total, &ones);
}

int bsw_exp_nbytes(void)
{
    return exp_count;
}

int bsw_exp_byte(int index)
{
    return exp_bytes[index];
}

int bsw_exp_qp_sum(void)
{
    return exp_qp_sum;
}

int bsw_exp_oversize(void)
{
    return exp_oversize;
}

int bsw_exp_ep(void)
{
    return exp_ep;
}

void bsw_seed(int seed)
{
    rng_state = 0x9e3779b97f4a7c15ull ^ (uint64_t)(uint32_t)seed;
    for (int k = 0; k < 8; k++) {
        rnd();
    }
}

/* STREAM FILE AND DECODER REFERENCE */

static FILE *stream_file;
static FILE *pcm_file;

int bsw_open(const char *stream_path, const char *pcm_path)
{
    stream_file = fopen(stream_path, "wb");
    pcm_file = fopen(pcm_path, "w");
    if (stream_file == NULL || pcm_file == NULL) {
        return 0;
    }
    fprintf(pcm_file, "168 136\n");
    return 1;
}

static uint8_t dut_bytes[MAX_BYTES];
static int     dut_count;

void bsw_dut_byte(int value)
{
    if (dut_count < MAX_BYTES) {
        dut_bytes[dut_count++] = (uint8_t)value;
    }
}

/* Appends the design's bytes of a completed frame to the stream file */
void bsw_commit(void)
{
    fwrite(dut_bytes, 1, (size_t)dut_count, stream_file);
    dut_count = 0;
}

/* Takes the generated frame as decoded: stream state moves on and its I_PCM
 * macroblocks become decoder references (only without deblocking) */
void bsw_advance(void)
{
    for (int n = 0; n < frm.nmb && frm.dbf_idc == 1; n++) {
        if (!mbs[n].pcm) {
            continue;
        }
        fprintf(pcm_file, "%d %d %d", decoded_frames, n % frm.wmb, n / frm.wmb);
        for (int i = 0; i < 384; i++) {
            fprintf(pcm_file, " %d", mbs[n].level[i / 16][i % 16] & 0xff);
        }
        fprintf(pcm_file, "\n");
    }
    decoded_frames++;
    if (frm.idr) {
        next_idr_id = (next_idr_id + 1) & 0xffff;
        next_frame_num = 1;
    } else {
        next_frame_num = (next_frame_num + 1) & 0xffff;
    }
    need_idr = 0;
}

int bsw_close(void)
{
    fclose(stream_file);
    fprintf(pcm_file, "frames %d\n", decoded_frames);
    fclose(pcm_file);
    return decoded_frames;
}

#ifdef __cplusplus
}
#endif
