/* Bit counts of CAVLC residual blocks and macroblock syntax, written from ITU-T H.264 clauses 7.3.5, 9.1 and 9.2. */
#include <stdint.h>
#include <stdlib.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Table 9-5 code lengths, [TotalCoeff][TrailingOnes], one table per nC range */
static const int token_len[4][17][4] = {
    { /* 0 <= nC < 2 */
        {1, 0, 0, 0}, {6, 2, 0, 0}, {8, 6, 3, 0}, {9, 8, 7, 5}, {10, 9, 8, 6},
        {11, 10, 9, 7}, {13, 11, 10, 8}, {13, 13, 11, 9}, {13, 13, 13, 10},
        {14, 14, 13, 11}, {14, 14, 14, 13}, {15, 15, 14, 14}, {15, 15, 15, 14},
        {16, 15, 15, 15}, {16, 16, 16, 15}, {16, 16, 16, 16}, {16, 16, 16, 16}},
    { /* 2 <= nC < 4 */
        {2, 0, 0, 0}, {6, 2, 0, 0}, {6, 5, 3, 0}, {7, 6, 6, 4}, {8, 6, 6, 4},
        {8, 7, 7, 5}, {9, 8, 8, 6}, {11, 9, 9, 6}, {11, 11, 11, 7},
        {12, 11, 11, 9}, {12, 12, 12, 11}, {12, 12, 12, 11}, {13, 13, 13, 12},
        {13, 13, 13, 13}, {13, 14, 13, 13}, {14, 14, 14, 13}, {14, 14, 14, 14}},
    { /* 4 <= nC < 8 */
        {4, 0, 0, 0}, {6, 4, 0, 0}, {6, 5, 4, 0}, {6, 5, 5, 4}, {7, 5, 5, 4},
        {7, 5, 5, 4}, {7, 6, 6, 4}, {7, 6, 6, 4}, {8, 7, 7, 5},
        {8, 8, 7, 6}, {9, 8, 8, 7}, {9, 9, 8, 8}, {9, 9, 9, 8},
        {10, 9, 9, 9}, {10, 10, 10, 10}, {10, 10, 10, 10}, {10, 10, 10, 10}},
    { /* 8 <= nC, fixed length */
        {6, 0, 0, 0}, {6, 6, 0, 0}, {6, 6, 6, 0}, {6, 6, 6, 6}, {6, 6, 6, 6},
        {6, 6, 6, 6}, {6, 6, 6, 6}, {6, 6, 6, 6}, {6, 6, 6, 6},
        {6, 6, 6, 6}, {6, 6, 6, 6}, {6, 6, 6, 6}, {6, 6, 6, 6},
        {6, 6, 6, 6}, {6, 6, 6, 6}, {6, 6, 6, 6}, {6, 6, 6, 6}}};

/* Table 9-5, nC = -1 */
static const int token_len_cdc[5][4] = {
    {2, 0, 0, 0}, {6, 1, 0, 0}, {6, 6, 3, 0}, {6, 7, 7, 6}, {6, 8, 8, 7}};

/* Tables 9-7 and 9-8, [TotalCoeff - 1][total_zeros] */
static const int zeros_len[15][16] = {
    {1, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 9},
    {3, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 6, 6, 6, 6},
    {4, 3, 3, 3, 4, 4, 3, 3, 4, 5, 5, 6, 5, 6},
    {5, 3, 4, 4, 3, 3, 3, 4, 3, 4, 5, 5, 5},
    {4, 4, 4, 3, 3, 3, 3, 3, 4, 5, 4, 5},
    {6, 5, 3, 3, 3, 3, 3, 3, 4, 3, 6},
    {6, 5, 3, 3, 3, 2, 3, 4, 3, 6},
    {6, 4, 5, 3, 2, 2, 3, 3, 6},
    {6, 6, 4, 2, 2, 3, 2, 5},
    {5, 5, 3, 2, 2, 2, 4},
    {4, 4, 3, 3, 1, 3},
    {4, 4, 2, 1, 3},
    {3, 3, 1, 2},
    {2, 2, 1},
    {1, 1}};

/* Table 9-9 (a), chroma DC 4:2:0 */
static const int zeros_len_cdc[3][4] = {{1, 2, 3, 3}, {1, 2, 2, 0}, {1, 1, 0, 0}};

/* Table 9-10, [min(zerosLeft, 7) - 1][run_before] */
static const int run_len[7][15] = {
    {1, 1}, {1, 2, 2}, {2, 2, 2, 2}, {2, 2, 2, 3, 3}, {2, 2, 3, 3, 3, 3},
    {2, 3, 3, 3, 3, 3, 3}, {3, 3, 3, 3, 3, 3, 3, 4, 5, 6, 7, 8, 9, 10, 11}};

/* Table 9-4, chroma_format_idc 1: coded_block_pattern by codeNum */
static const int cbp_intra_by_code[48] = {
    47, 31, 15, 0, 23, 27, 29, 30, 7, 11, 13, 14, 39, 43, 45, 46,
    16, 3, 5, 10, 12, 19, 21, 26, 28, 35, 37, 42, 44, 1, 2, 4,
    8, 17, 18, 20, 24, 6, 9, 22, 25, 32, 33, 34, 36, 40, 38, 41};
static const int cbp_inter_by_code[48] = {
    0, 16, 1, 2, 4, 8, 32, 3, 5, 10, 12, 15, 47, 7, 11, 13,
    14, 6, 9, 31, 35, 37, 42, 44, 33, 34, 36, 40, 39, 43, 45, 46,
    17, 18, 20, 24, 19, 21, 26, 28, 23, 27, 29, 30, 22, 25, 38, 41};

typedef struct {
    int token;
    int ones;
    int levels;
    int zeros;
    int runs;
    int total_coeff;
    int trailing_ones;
    int escapes;
    int uncodable;
} parts_t;

static parts_t last_parts;

/* Length of level_prefix and level_suffix for one levelCode, found by trying every
 * level_prefix the decoder of clause 9.2.2.1 accepts in a Constrained Baseline stream */
static int level_length(int level_code, int suffix_length, int *escape)
{
    for (int prefix = 0; prefix <= 15; prefix++) {
        int size;
        if (prefix == 14 && suffix_length == 0)
            size = 4;
        else if (prefix >= 15)
            size = prefix - 3;
        else
            size = suffix_length;
        int base = (prefix < 15 ? prefix : 15) << suffix_length;
        if (prefix >= 15 && suffix_length == 0)
            base += 15;
        int span = size > 0 ? (1 << size) : 1;
        if (level_code >= base && level_code < base + span) {
            *escape = (prefix == 15);
            return prefix + 1 + size;
        }
    }
    return -1;
}

static parts_t count_block(const int *coeff, int max_coeff, int nc)
{
    parts_t p = {0};
    int level_val[16];
    int run_val[16];
    int total = 0;
    int ones = 0;
    int zeros = 0;
    int i;

    /* Levels in reverse scan order, each with the zeros below it */
    for (i = max_coeff - 1; i >= 0; i--) {
        if (coeff[i] != 0) {
            int run = 0;
            int j = i - 1;
            while (j >= 0 && coeff[j] == 0) {
                run++;
                j--;
            }
            level_val[total] = coeff[i];
            run_val[total] = run;
            total++;
        }
    }
    for (i = 0; i < total && ones < 3; i++) {
        if (abs(level_val[i]) != 1)
            break;
        ones++;
    }
    p.total_coeff = total;
    p.trailing_ones = ones;

    /* coeff_token */
    if (max_coeff == 4) {
        p.token = token_len_cdc[total][ones];
    } else {
        int column = nc < 2 ? 0 : nc < 4 ? 1 : nc < 8 ? 2 : 3;
        p.token = token_len[column][total][ones];
    }
    if (total == 0)
        return p;

    /* trailing_ones_sign_flag */
    p.ones = ones;

    /* level_prefix and level_suffix */
    int suffix_length = (total > 10 && ones < 3) ? 1 : 0;
    for (i = ones; i < total; i++) {
        int v = level_val[i];
        int level_code = v > 0 ? 2 * v - 2 : -2 * v - 1;
        if (i == ones && ones < 3)
            level_code -= 2;
        int escape = 0;
        int len = level_length(level_code, suffix_length, &escape);
        if (len < 0)
            p.uncodable = 1;
        else
            p.levels += len;
        p.escapes += escape;
        if (suffix_length == 0)
            suffix_length = 1;
        if (abs(v) > (3 << (suffix_length - 1)) && suffix_length < 6)
            suffix_length++;
    }

    /* total_zeros */
    for (i = 0; i < total; i++)
        zeros += run_val[i];
    if (total < max_coeff) {
        if (max_coeff == 4)
            p.zeros = zeros_len_cdc[total - 1][zeros];
        else
            p.zeros = zeros_len[total - 1][zeros];
    }

    /* run_before */
    int zeros_left = zeros;
    for (i = 0; i < total - 1 && zeros_left > 0; i++) {
        int table = zeros_left < 7 ? zeros_left - 1 : 6;
        p.runs += run_len[table][run_val[i]];
        zeros_left -= run_val[i];
    }
    return p;
}

/* kind 0: 16 coefficients, 1: AC in scan 1..15, 2: chroma DC in scan 0..3 */
int model_block_bits(int kind, int nc, const svBitVecVal *levels, int *total_coeff, int *uncodable)
{
    int coeff[16];
    int all[16];
    int max_coeff = kind == 1 ? 15 : kind == 2 ? 4 : 16;
    for (int i = 0; i < 16; i++) {
        uint32_t word = levels[i / 2];
        all[i] = (int16_t)((word >> (16 * (i % 2))) & 0xffff);
    }
    for (int i = 0; i < max_coeff; i++)
        coeff[i] = kind == 1 ? all[i + 1] : all[i];
    last_parts = count_block(coeff, max_coeff, nc);
    *total_coeff = last_parts.total_coeff;
    *uncodable = last_parts.uncodable;
    return last_parts.token + last_parts.ones + last_parts.levels + last_parts.zeros + last_parts.runs;
}

/* Parts of the last block counted: 0 coeff_token, 1 sign flags, 2 levels, 3 total_zeros,
 * 4 run_before, 5 TrailingOnes, 6 escapes */
int model_last_part(int which)
{
    switch (which) {
    case 0: return last_parts.token;
    case 1: return last_parts.ones;
    case 2: return last_parts.levels;
    case 3: return last_parts.zeros;
    case 4: return last_parts.runs;
    case 5: return last_parts.trailing_ones;
    default: return last_parts.escapes;
    }
}

/* Clause 9.2.1 */
int model_nc(int avail_left, int avail_top, int total_left, int total_top, int chroma_dc)
{
    if (chroma_dc)
        return -1;
    if (avail_left && avail_top)
        return (total_left + total_top + 1) >> 1;
    if (avail_left)
        return total_left;
    if (avail_top)
        return total_top;
    return 0;
}

/* Clause 9.1: ue(v) is 2 * leadingZeroBits + 1 bits */
static int ue_bits(unsigned value)
{
    int zeros = 0;
    while ((value + 1) >> (zeros + 1))
        zeros++;
    return 2 * zeros + 1;
}

/* Clause 9.1.1 mapping of se(v) */
static int se_bits(int value)
{
    return ue_bits(value > 0 ? 2u * (unsigned)value - 1u : 2u * (unsigned)(-value));
}

static int cbp_code(int cbp, int intra)
{
    for (int code = 0; code < 48; code++)
        if ((intra ? cbp_intra_by_code[code] : cbp_inter_by_code[code]) == cbp)
            return code;
    return -1;
}

/* Clause 7.3.5 macroblock_layer of a coded macroblock, plus mb_skip_run in P slices.
 * Returns the bits with the skip run, and the macroblock_layer alone in *layer_bits. */
int model_mb_bits(int p_slice, int skip_run, int mb_type, int sub_types, const svBitVecVal *i4_modes,
                  int chroma_mode, int cbp, int qp_delta, int num_mvd, const svBitVecVal *mvd,
                  const svBitVecVal *blk_bits, int *layer_bits)
{
    int bits = 0;
    int intra_type = p_slice ? mb_type - 5 : mb_type;
    int intra = intra_type >= 0;
    int i4 = intra && intra_type == 0;
    int i16 = intra && intra_type > 0;
    int blk[27];

    for (int k = 0; k < 27; k++) {
        int bit = 10 * k;
        uint64_t pair = blk_bits[bit / 32] | ((uint64_t)(bit / 32 + 1 < 9 ? blk_bits[bit / 32 + 1] : 0) << 32);
        blk[k] = (int)((pair >> (bit % 32)) & 0x3ff);
    }

    bits += ue_bits(mb_type);
    if (i4) {
        for (int b = 0; b < 16; b++) {
            int mode = (i4_modes[b / 8] >> (4 * (b % 8))) & 0xf;
            bits += (mode & 8) ? 1 : 1 + 3;
        }
    }
    if (intra)
        bits += ue_bits(chroma_mode);
    if (!intra && (mb_type == 3 || mb_type == 4)) {
        for (int s = 0; s < 4; s++)
            bits += ue_bits((sub_types >> (2 * s)) & 3);
    }
    if (!intra) {
        for (int c = 0; c < 2 * num_mvd; c++) {
            int bit = 11 * c;
            uint64_t pair = mvd[bit / 32] | ((uint64_t)(bit / 32 + 1 < 11 ? mvd[bit / 32 + 1] : 0) << 32);
            int raw = (int)((pair >> (bit % 32)) & 0x7ff);
            int value = raw >= 1024 ? raw - 2048 : raw;
            bits += se_bits(value);
        }
    }
    if (!i16)
        bits += ue_bits(cbp_code(cbp, intra));
    if ((cbp & 15) || (cbp >> 4) || i16) {
        bits += se_bits(qp_delta);
        if (i16) {
            bits += blk[16];
            if (cbp & 15)
                for (int b = 0; b < 16; b++)
                    bits += blk[b];
        } else {
            for (int b = 0; b < 16; b++)
                if (cbp & (1 << (b / 4)))
                    bits += blk[b];
        }
        if ((cbp >> 4) & 3) {
            bits += blk[17] + blk[18];
        }
        if ((cbp >> 4) & 2) {
            for (int b = 19; b < 27; b++)
                bits += blk[b];
        }
    }
    *layer_bits = bits;
    if (p_slice)
        bits += ue_bits(skip_run);
    return bits;
}

#ifdef __cplusplus
}
#endif
