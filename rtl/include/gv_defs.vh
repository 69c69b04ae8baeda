// Shared widths, field layouts and encodings of Guapore-VENC
`ifndef GV_DEFS_VH
`define GV_DEFS_VH

// GLOBAL SIZES
`define GV_ADDR_W          40
`define GV_AXI_DATA_W      128
`define GV_AXI_STRB_W      16
`define GV_AXI_ID_W        4
`define GV_AXIL_ADDR_W     16
`define GV_NUM_SLOTS       4
`define GV_SLOT_W          2
`define GV_MAX_STREAMS     16
`define GV_STREAM_W        4
`define GV_MBX_W           7
`define GV_MBY_W           7
`define GV_MBN_W           14
`define GV_MV_W            10
`define GV_MVD_W           11
`define GV_QP_W            6
`define GV_PIX_W           8
`define GV_LEVEL_W         16
`define GV_SRC_SLOT_W      3
`define GV_MAX_WIDTH_MBS   120
`define GV_MAX_FRAME_MBS   8704

// AXI IDS
`define GV_ARID_SRC        4'd0
`define GV_ARID_REF        4'd1
`define GV_AWID_DBF        4'd2
`define GV_AWID_ODMA       4'd3

// MB TOKEN
`define GV_TOK_SLOT_LSB    0
`define GV_TOK_MBX_LSB     2
`define GV_TOK_MBY_LSB     9
`define GV_TOK_MBN_LSB     16
`define GV_TOK_ROW_FIRST   30
`define GV_TOK_ROW_LAST    31
`define GV_TOK_FRM_FIRST   32
`define GV_TOK_FRM_LAST    33
`define GV_TOK_W           34

// FRAME DESCRIPTOR
`define GV_D_STREAM_LSB    0     // 4
`define GV_D_IDR           4     // IDR with SPS and PPS
`define GV_D_PFRAME        5     // 1 = P, 0 = I
`define GV_D_FRAME_NUM_LSB 6     // 16
`define GV_D_IDR_ID_LSB    22    // 16
`define GV_D_QP_LSB        38    // 6, frame QP
`define GV_D_WIDTH_LSB     44    // 11, luma width in pixels
`define GV_D_HEIGHT_LSB    55    // 11
`define GV_D_WMB_LSB       66    // 7, width in MBs
`define GV_D_HMB_LSB       73    // 7
`define GV_D_NMB_LSB       80    // 14, MBs in the frame
`define GV_D_SRC_Y_LSB     94    // 40
`define GV_D_SRC_UV_LSB    134   // 40
`define GV_D_SRC_STR_LSB   174   // 16, source stride in bytes
`define GV_D_REF_Y_LSB     190   // 40
`define GV_D_REF_UV_LSB    230   // 40
`define GV_D_REC_Y_LSB     270   // 40
`define GV_D_REC_UV_LSB    310   // 40
`define GV_D_REC_STR_LSB   350   // 16, reference and reconstruction stride
`define GV_D_LEVEL_LSB     366   // 8, level_idc
`define GV_D_SLICE_MAX_LSB 374   // 16, slice_max_bytes, 0 = one slice
`define GV_D_EP_RES_LSB    390   // 8, emulation prevention reserve in bytes
`define GV_D_SKIP_THR_LSB  398   // 16, early-skip threshold, 0 = off
`define GV_D_DBF_IDC_LSB   414   // 2, disable_deblocking_filter_idc
`define GV_D_DBF_ALPHA_LSB 416   // 4, slice_alpha_c0_offset_div2, signed
`define GV_D_DBF_BETA_LSB  420   // 4, slice_beta_offset_div2, signed
`define GV_D_CQP_OFS_LSB   424   // 5, chroma_qp_index_offset, signed
`define GV_D_MB_RC         429   // MB-level rate control on (MB_RC and CBR)
`define GV_D_TARGET_LSB    430   // 24, target bits of this frame
`define GV_D_QP_MIN_LSB    454   // 6
`define GV_D_QP_MAX_LSB    460   // 6
`define GV_D_DQP_MAX_LSB   466   // 3, largest |mb_qp_delta|
`define GV_D_GEN_LSB       469   // 8, configuration generation
`define GV_D_W             480

// MB RECORD HEADER (MD to BSW)
`define GV_R_SKIP          0     // P_Skip
`define GV_R_INTRA         1
`define GV_R_I16           2
`define GV_R_PCM           3
`define GV_R_MBTYPE_LSB    4     // 5, mb_type value as coded in this slice type
`define GV_R_SUBTYPE_LSB   9     // 8, sub_mb_type per 8x8, 2 bits each
`define GV_R_I4MODE_LSB    17    // 64, per 4x4 block: 8 = predicted mode, 0..7 = rem_intra4x4_pred_mode
`define GV_R_CMODE_LSB     81    // 2, intra_chroma_pred_mode
`define GV_R_CBP_LSB       83    // 6, coded_block_pattern (bits 3..0 luma, 5..4 chroma)
`define GV_R_DQP_LSB       89    // 7, mb_qp_delta, signed
`define GV_R_QP_LSB        96    // 6, QP of this MB (QP_pred when no mb_qp_delta)
`define GV_R_SLICE_START   102   // first MB of a slice
`define GV_R_SLICE_END     103   // last MB of a slice
`define GV_R_SKIP_RUN_LSB  104   // 14, skipped MBs before this coded MB in the slice
`define GV_R_END_RUN_LSB   118   // 14, closing mb_skip_run written at the slice end
`define GV_R_EST_BITS_LSB  132   // 13, exact bits of this MB (its skip run, then macroblock_layer)
`define GV_R_END_BITS_LSB  145   // 8, exact bits of the closing skip run
`define GV_R_NMVD_LSB      153   // 5, number of mvd pairs
`define GV_R_MVD_LSB       158   // 16 pairs of 2 x 11 bits, x first, in syntax order
`define GV_R_TC_LSB        510   // 27 x 5, total_coeff per block
`define GV_R_NC_LSB        645   // 27 x 6, nC per block, signed, -1 for chroma DC
`define GV_R_OVERSIZE      807   // a lone MB over the slice limit
`define GV_R_W             808

// COEFFICIENT BLOCK INDEX (MB record and BSW)
`define GV_BLK_I16DC       16
`define GV_BLK_CBDC        17
`define GV_BLK_CRDC        18
`define GV_BLK_CBAC0       19
`define GV_BLK_CRAC0       23
`define GV_NUM_BLK         27
`define GV_BLK_W           5

// MB TYPE CLASSES (P slice values; I slice values are these minus 5)
`define GV_MBT_P16X16      5'd0
`define GV_MBT_P16X8       5'd1
`define GV_MBT_P8X16       5'd2
`define GV_MBT_P8X8        5'd3
`define GV_MBT_P_INTRA     5'd5
`define GV_SUB_8X8         2'd0
`define GV_SUB_8X4         2'd1
`define GV_SUB_4X8         2'd2
`define GV_SUB_4X4         2'd3

// DEBLOCKING PARAMETERS (MD to DBF)
`define GV_F_QP_LSB        0     // 6
`define GV_F_INTRA         6
`define GV_F_NZ_LSB        7     // 16, nonzero luma coefficients per 4x4 block in raster order
`define GV_F_MV_LSB        23    // 16 x (2 x 10), per 4x4 block in raster order, x first
`define GV_F_SLICE_LSB     343   // 14, slice index in the frame
`define GV_F_PCM           357
`define GV_F_W             358

// MD DONE BROADCAST (MD to IME)
`define GV_MDI_MV_LSB      0     // 4 x (2 x 10), bottom row 4x4 blocks 12..15, x first
`define GV_MDI_INTER       80    // coded as P (skip included)
`define GV_MDI_W           81

// WINDOW AND SOURCE READ LATENCY
`define GV_WIN_RD_LAT      2
`define GV_SRC_RD_LAT      1
`define GV_BUF_RD_LAT      1

// IME RESULT (IME to FME), 41 partitions
`define GV_PART_16X16      0
`define GV_PART_16X8       1
`define GV_PART_8X16       3
`define GV_PART_8X8        5
`define GV_PART_8X4        9
`define GV_PART_4X8        17
`define GV_PART_4X4        25
`define GV_NUM_PART        41
`define GV_IPART_W         36    // mv x (10), mv y (10) in quarter pel, cost (16)
`define GV_IR_PART_LSB     0
`define GV_IR_SUB_LSB      1476  // 8, sub-type per 8x8
`define GV_IR_PRED_LSB     1484  // 20, estimated predictor x then y
`define GV_IR_ESKIP        1504  // early-skip flag
`define GV_IR_SKIPMV_LSB   1505  // 20, estimated skip vector
`define GV_IR_W            1525

// FME RESULT (FME to MD), four candidates
`define GV_CAND_16X16      0
`define GV_CAND_16X8       1
`define GV_CAND_8X16       2
`define GV_CAND_8X8        3
`define GV_FC_MV_LSB       0     // 16 x (2 x 10), per 4x4 block in raster order
`define GV_FC_COST_LSB     320   // 18
`define GV_FC_SUB_LSB      338   // 8, sub-types (8x8 candidate only)
`define GV_FC_W            346
`define GV_FR_CAND_LSB     0     // 4 candidates
`define GV_FR_PRED_LSB     1384  // 20, estimated predictor
`define GV_FR_ESKIP        1404
`define GV_FR_SKIPMV_LSB   1405  // 20
`define GV_FR_W            1425

// FINAL STATUS CODES
`define GV_ST_DONE         4'd0
`define GV_ST_OVERFLOW     4'd1
`define GV_ST_BUS_ERROR    4'd2
`define GV_ST_ABORTED      4'd3
`define GV_ST_CANCELLED    4'd4
`define GV_ST_CONFIG_ERROR 4'd5

`endif
