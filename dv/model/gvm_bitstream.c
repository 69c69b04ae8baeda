#include <stdlib.h>
#include <string.h>

#include "gvm_internal.h"

/* BIT WRITER */
void gvm_bw_init(gvm_bitwriter *bw, int count_only)
{
    bw->bits = 0;
    bw->capacity = count_only ? 0 : 4096;
    bw->data = count_only ? NULL : (uint8_t *)calloc((size_t)bw->capacity, 1);
}

void gvm_bw_free(gvm_bitwriter *bw)
{
    free(bw->data);
    bw->data = NULL;
    bw->capacity = 0;
    bw->bits = 0;
}

void gvm_bw_put(gvm_bitwriter *bw, uint32_t value, int length)
{
    if (bw->data) {
        int need = (bw->bits + length + 7) / 8 + 1;
        if (need > bw->capacity) {
            int grown = bw->capacity * 2 > need ? bw->capacity * 2 : need * 2;
            bw->data = (uint8_t *)realloc(bw->data, (size_t)grown);
            memset(bw->data + bw->capacity, 0, (size_t)(grown - bw->capacity));
            bw->capacity = grown;
        }
        for (int i = length - 1; i >= 0; i--) {
            if ((value >> i) & 1)
                bw->data[bw->bits >> 3] |= (uint8_t)(0x80 >> (bw->bits & 7));
            bw->bits++;
        }
    } else {
        bw->bits += length;
    }
}

void gvm_bw_ue(gvm_bitwriter *bw, unsigned value)
{
    int length = gvm_ue_len(value);
    int prefix = length / 2;
    gvm_bw_put(bw, 0, prefix);
    gvm_bw_put(bw, value + 1, prefix + 1);
}

void gvm_bw_se(gvm_bitwriter *bw, int value)
{
    gvm_bw_ue(bw, value > 0 ? 2u * (unsigned)value - 1u : 2u * (unsigned)(-value));
}

void gvm_bw_trailing(gvm_bitwriter *bw)
{
    gvm_bw_put(bw, 1, 1);
    while (bw->bits & 7)
        gvm_bw_put(bw, 0, 1);
}

/* PARAMETER SETS */
void gvm_write_sps(gvm_bitwriter *bw, const gvm_config *config)
{
    int wmb = (config->width + 15) / 16, hmb = (config->height + 15) / 16;
    int crop_right = (16 * wmb - config->width) / 2;
    int crop_bottom = (16 * hmb - config->height) / 2;

    /* Main sets constraint_set1_flag only, Constrained Baseline sets flags 0 and 1 */
    gvm_bw_put(bw, config->entropy == GVM_ENTROPY_CABAC ? 77 : 66, 8);
    gvm_bw_put(bw, config->entropy == GVM_ENTROPY_CABAC ? 0x40 : 0xC0, 8);
    gvm_bw_put(bw, (uint32_t)config->level_idc, 8);
    gvm_bw_ue(bw, 0);
    gvm_bw_ue(bw, 12);
    gvm_bw_ue(bw, 2);
    gvm_bw_ue(bw, 1);
    gvm_bw_put(bw, 0, 1);
    gvm_bw_ue(bw, (unsigned)(wmb - 1));
    gvm_bw_ue(bw, (unsigned)(hmb - 1));
    gvm_bw_put(bw, 1, 1);
    gvm_bw_put(bw, 1, 1);
    if (crop_right || crop_bottom) {
        gvm_bw_put(bw, 1, 1);
        gvm_bw_ue(bw, 0);
        gvm_bw_ue(bw, (unsigned)crop_right);
        gvm_bw_ue(bw, 0);
        gvm_bw_ue(bw, (unsigned)crop_bottom);
    } else {
        gvm_bw_put(bw, 0, 1);
    }
    gvm_bw_put(bw, 0, 1);
    gvm_bw_trailing(bw);
}

void gvm_write_pps(gvm_bitwriter *bw, const gvm_config *config)
{
    gvm_bw_ue(bw, 0);
    gvm_bw_ue(bw, 0);
    gvm_bw_put(bw, config->entropy == GVM_ENTROPY_CABAC, 1);
    gvm_bw_put(bw, 0, 1);
    gvm_bw_ue(bw, 0);
    gvm_bw_ue(bw, 0);
    gvm_bw_ue(bw, 0);
    gvm_bw_put(bw, 0, 1);
    gvm_bw_put(bw, 0, 2);
    gvm_bw_se(bw, 0);
    gvm_bw_se(bw, 0);
    gvm_bw_se(bw, config->chroma_qp_offset);
    gvm_bw_put(bw, 1, 1);
    gvm_bw_put(bw, 0, 1);
    gvm_bw_put(bw, 0, 1);
    gvm_bw_trailing(bw);
}

void gvm_write_slice_header(gvm_bitwriter *bw, const gvm_config *config, int first_mb,
                            int is_p, int is_idr, int frame_num, int idr_pic_id, int slice_qp)
{
    gvm_bw_ue(bw, (unsigned)first_mb);
    gvm_bw_ue(bw, is_p ? 5 : 7);
    gvm_bw_ue(bw, 0);
    gvm_bw_put(bw, (uint32_t)(frame_num & 0xFFFF), 16);
    if (is_idr)
        gvm_bw_ue(bw, (unsigned)(idr_pic_id & 0xFFFF));
    if (is_p) {
        gvm_bw_put(bw, 0, 1);
        gvm_bw_put(bw, 0, 1);
    }
    if (is_idr) {
        gvm_bw_put(bw, 0, 1);
        gvm_bw_put(bw, 0, 1);
    } else {
        gvm_bw_put(bw, 0, 1);
    }
    if (is_p && config->entropy == GVM_ENTROPY_CABAC)
        gvm_bw_ue(bw, (unsigned)config->cabac_init_idc);
    gvm_bw_se(bw, slice_qp - 26);
    gvm_bw_ue(bw, (unsigned)config->dbf_idc);
    if (config->dbf_idc != 1) {
        gvm_bw_se(bw, config->dbf_alpha);
        gvm_bw_se(bw, config->dbf_beta);
    }
}

/* MACROBLOCK LAYER */
static int residual_block(gvm_bitwriter *bw, const int *coef, int max_coeff, int nc)
{
    return gvm_bw_residual(bw, coef, max_coeff, nc);
}

int gvm_write_mb_layer(gvm_bitwriter *bw, const gvm_mb *mb)
{
    int start = bw->bits;
    int kind = mb->kind;
    int intra = kind == GVM_KIND_I4 || kind == GVM_KIND_I16 || kind == GVM_KIND_PCM;

    gvm_bw_ue(bw, (unsigned)mb->mb_type);

    /* I_PCM */
    if (kind == GVM_KIND_PCM) {
        while (bw->bits & 7)
            gvm_bw_put(bw, 0, 1);
        for (int i = 0; i < 384; i++)
            gvm_bw_put(bw, (uint32_t)mb->pcm[i], 8);
        return bw->bits - start;
    }

    /* PREDICTION */
    if (kind == GVM_KIND_P8X8)
        for (int i = 0; i < 4; i++)
            gvm_bw_ue(bw, (unsigned)mb->sub_type[i]);
    if (kind == GVM_KIND_I4) {
        for (int i = 0; i < 16; i++) {
            if (mb->i4_code[i] == 8) {
                gvm_bw_put(bw, 1, 1);
            } else {
                gvm_bw_put(bw, 0, 1);
                gvm_bw_put(bw, (uint32_t)mb->i4_code[i], 3);
            }
        }
    }
    if (intra)
        gvm_bw_ue(bw, (unsigned)mb->chroma_mode);
    else
        for (int i = 0; i < mb->n_mvd; i++) {
            gvm_bw_se(bw, mb->mvd[i][0]);
            gvm_bw_se(bw, mb->mvd[i][1]);
        }

    if (kind != GVM_KIND_I16)
        gvm_bw_ue(bw, (unsigned)gvm_cbp_code(mb->cbp, intra));
    if (mb->cbp == 0 && kind != GVM_KIND_I16)
        return bw->bits - start;
    gvm_bw_se(bw, mb->qp_delta);

    /* RESIDUAL */
    if (kind == GVM_KIND_I16) {
        if (residual_block(bw, mb->levels[GVM_BLK_I16DC], 16, mb->nc[GVM_BLK_I16DC]) < 0)
            return GVM_CAVLC_INVALID;
        if (mb->cbp & 15)
            for (int blk = 0; blk < 16; blk++)
                if (residual_block(bw, mb->levels[blk], 15, mb->nc[blk]) < 0)
                    return GVM_CAVLC_INVALID;
    } else {
        for (int blk = 0; blk < 16; blk++)
            if ((mb->cbp >> (blk >> 2)) & 1)
                if (residual_block(bw, mb->levels[blk], 16, mb->nc[blk]) < 0)
                    return GVM_CAVLC_INVALID;
    }
    if (mb->cbp & 0x30)
        for (int c = 0; c < 2; c++)
            if (residual_block(bw, mb->levels[GVM_BLK_CBDC + c], 4, -1) < 0)
                return GVM_CAVLC_INVALID;
    if (mb->cbp & 0x20)
        for (int blk = GVM_BLK_CBAC0; blk < GVM_NUM_BLK; blk++)
            if (residual_block(bw, mb->levels[blk], 15, mb->nc[blk]) < 0)
                return GVM_CAVLC_INVALID;
    return bw->bits - start;
}

/* NAL UNITS */
int gvm_nal_append(uint8_t **out, int *out_len, int *out_cap, int nal_type,
                   const uint8_t *rbsp, int rbsp_bytes)
{
    int zeros = 0, start = *out_len;
    int need = *out_len + 5 + rbsp_bytes + rbsp_bytes / 2 + 16;

    if (need > *out_cap) {
        *out_cap = need * 2;
        *out = (uint8_t *)realloc(*out, (size_t)*out_cap);
    }
    (*out)[(*out_len)++] = 0;
    (*out)[(*out_len)++] = 0;
    (*out)[(*out_len)++] = 0;
    (*out)[(*out_len)++] = 1;
    (*out)[(*out_len)++] = (uint8_t)(0x60 | nal_type);

    /* Insert emulation prevention after two zero bytes before any byte of 0..3 */
    for (int i = 0; i < rbsp_bytes; i++) {
        if (zeros >= 2 && rbsp[i] <= 3) {
            (*out)[(*out_len)++] = 3;
            zeros = 0;
        }
        (*out)[(*out_len)++] = rbsp[i];
        zeros = rbsp[i] == 0 ? zeros + 1 : 0;
    }
    return *out_len - start;
}
