#ifndef GVM_INTERNAL_H
#define GVM_INTERNAL_H

#include "gv_model.h"

extern const int gvm_quant_mf[6][3];
extern const int gvm_dequant_v[6][3];
extern const uint8_t gvm_chroma_qp_table[52];
extern const uint8_t gvm_token_len_table[4][68];
extern const uint8_t gvm_token_code_table[4][68];
extern const uint8_t gvm_cdc_token_len[20];
extern const uint8_t gvm_cdc_token_code[20];
extern const uint8_t gvm_total_zeros_len[15][16];
extern const uint8_t gvm_total_zeros_code[15][16];
extern const uint8_t gvm_cdc_total_zeros_len[3][4];
extern const uint8_t gvm_cdc_total_zeros_code[3][4];
extern const uint8_t gvm_run_len[7][15];
extern const uint8_t gvm_run_code[7][15];
extern const uint8_t gvm_dbf_alpha[52];
extern const uint8_t gvm_dbf_beta[52];
extern const uint8_t gvm_dbf_tc0[52][3];
extern const uint8_t gvm_blk_x[16];
extern const uint8_t gvm_blk_y[16];

int gvm_cbp_code(int cbp, int intra);
int gvm_pos_class(int raster);

static inline int gvm_clip(int value, int low, int high)
{
    return value < low ? low : (value > high ? high : value);
}

static inline int gvm_abs(int value)
{
    return value < 0 ? -value : value;
}

#endif
