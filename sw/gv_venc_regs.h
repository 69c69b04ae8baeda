#ifndef GV_VENC_REGS_H
#define GV_VENC_REGS_H

#include <stdint.h>

/* PAGES */
#define GV_GLOBAL_BASE          0x0000u
#define GV_STREAM_BASE(s)       (0x1000u + 0x100u * (uint32_t)(s))

/* GLOBAL PAGE */
#define GV_REG_ID               0x000u
#define GV_REG_CAPS             0x004u
#define GV_REG_IRQ_STATUS       0x010u
#define GV_REG_IRQ_ENABLE       0x014u

#define GV_ID_VALUE             0x47560100u

#define GV_CAPS_NUM_STREAMS(v)  ((v) & 0x1fu)
#define GV_CAPS_INTER_ENABLE    (1u << 8)
#define GV_CAPS_JOB_SLOTS(v)    (((v) >> 16) & 0x7u)
#define GV_CAPS_FRAME_SLOTS(v)  (((v) >> 24) & 0x7u)

#define GV_IRQ_CPL(s)           (1u << (s))
#define GV_IRQ_ERR(s)           (1u << (16 + (s)))

/* STREAM PAGE */
#define GV_S_ENABLE             0x00u
#define GV_S_CMD                0x04u
#define GV_S_STATUS             0x08u
#define GV_S_PROGRESS           0x0Cu
#define GV_S_CFG_STATUS         0x10u
#define GV_S_CFG_SIZE           0x20u
#define GV_S_CFG_SEQ            0x24u
#define GV_S_CFG_DBF            0x28u
#define GV_S_CFG_RC             0x2Cu
#define GV_S_CFG_RC_LIMIT       0x30u
#define GV_S_CFG_TARGET         0x34u
#define GV_S_CFG_BUCKET         0x38u
#define GV_S_CFG_FULLNESS       0x3Cu
#define GV_S_CFG_SLICE          0x40u
#define GV_S_CFG_SKIP           0x44u
#define GV_S_CFG_IDR_PERIOD     0x48u
#define GV_S_CFG_RING_BASE_LO   0x4Cu
#define GV_S_CFG_RING_BASE_HI   0x50u
#define GV_S_CFG_RING_SIZE      0x54u
#define GV_S_JOB_SRC_Y_LO       0x60u
#define GV_S_JOB_SRC_Y_HI       0x64u
#define GV_S_JOB_SRC_UV_LO      0x68u
#define GV_S_JOB_SRC_UV_HI      0x6Cu
#define GV_S_JOB_SRC_STRIDE     0x70u
#define GV_S_JOB_REC_Y_LO       0x74u
#define GV_S_JOB_REC_Y_HI       0x78u
#define GV_S_JOB_REC_UV_LO      0x7Cu
#define GV_S_JOB_REC_UV_HI      0x80u
#define GV_S_JOB_TAG            0x84u
#define GV_S_JOB_PUSH           0x88u
#define GV_S_CPL_HEAD           0x90u
#define GV_S_CPL_BYTES          0x94u
#define GV_S_CPL_OFFSET         0x98u
#define GV_S_CPL_INFO           0x9Cu
#define GV_S_CPL_REF_TAG        0xA0u
#define GV_S_CPL_POP            0xA4u
#define GV_S_RING_RD_PTR        0xB0u
#define GV_S_RING_WR_PTR        0xB4u
#define GV_S_CNT_DONE           0xC0u
#define GV_S_CNT_OVERFLOW       0xC4u
#define GV_S_CNT_ERROR          0xC8u
#define GV_S_CNT_BYTES          0xCCu
#define GV_S_REF                0xD0u

#define GV_SREG(s, off)         (GV_STREAM_BASE(s) + (off))

/* ENABLE AND CMD */
#define GV_ENABLE               (1u << 0)
#define GV_CMD_COMMIT           (1u << 0)
#define GV_CMD_FORCE_IDR        (1u << 1)
#define GV_CMD_ABORT            (1u << 2)
#define GV_CMD_RESET            (1u << 3)

/* STATUS */
#define GV_STATUS_STATE(v)      ((v) & 0x3u)
#define GV_STATUS_IN_FLIGHT     (1u << 2)
#define GV_STATUS_IDR_PENDING   (1u << 3)
#define GV_STATUS_JOBS_HELD(v)  (((v) >> 4) & 0x7u)
#define GV_STATUS_JOBS_QUEUED(v) (((v) >> 8) & 0x7u)
#define GV_STATUS_RECORDS(v)    (((v) >> 12) & 0x7u)
#define GV_STATUS_STOP_CAUSE(v) (((v) >> 16) & 0xfu)

#define GV_STATE_STOPPED        0u
#define GV_STATE_RUNNING        1u
#define GV_STATE_DRAINING       2u
#define GV_STATE_ABORTING       3u

#define GV_PROGRESS_MBS(v)      ((v) & 0x3fffu)

/* CFG_STATUS */
#define GV_CFG_GEN(v)           ((v) & 0xffu)
#define GV_CFG_ACTIVE_GEN(v)    (((v) >> 8) & 0xffu)
#define GV_CFG_RESULT(v)        (((v) >> 16) & 0xfu)
#define GV_CFG_COMMIT_PENDING   (1u << 20)
#define GV_CFG_GEN_REJECTED     (1u << 21)

#define GV_CFG_OK               0u
#define GV_CFG_ERR_SIZE         1u
#define GV_CFG_ERR_LEVEL        2u
#define GV_CFG_ERR_QP           3u
#define GV_CFG_ERR_RC           4u
#define GV_CFG_ERR_DBF          5u
#define GV_CFG_ERR_CQP          6u
#define GV_CFG_ERR_SLICE        7u
#define GV_CFG_ERR_RING         8u
#define GV_CFG_ERR_RING_BUSY    9u

/* SHADOW CONFIGURATION FIELDS */
#define GV_CFG_SIZE_VAL(w, h)   (((uint32_t)(w) & 0x7ffu) | (((uint32_t)(h) & 0x7ffu) << 16))
#define GV_CFG_SEQ_VAL(level, cqp) \
    (((uint32_t)(level) & 0xffu) | (((uint32_t)(cqp) & 0x1fu) << 8))
#define GV_CFG_DBF_VAL(idc, alpha, beta) \
    (((uint32_t)(idc) & 0x3u) | (((uint32_t)(alpha) & 0xfu) << 4) | (((uint32_t)(beta) & 0xfu) << 8))
#define GV_CFG_RC_CBR           (1u << 0)
#define GV_CFG_RC_MB_RC         (1u << 1)
#define GV_CFG_RC_VAL(flags, qp, qp_min, qp_max) \
    ((uint32_t)(flags) | (((uint32_t)(qp) & 0x3fu) << 8) | \
     (((uint32_t)(qp_min) & 0x3fu) << 16) | (((uint32_t)(qp_max) & 0x3fu) << 24))
#define GV_CFG_RC_LIMIT_VAL(i_offset, dqp_max) \
    (((uint32_t)(i_offset) & 0x3fu) | (((uint32_t)(dqp_max) & 0x7u) << 8))
#define GV_CFG_SLICE_VAL(max_bytes, ep_reserve) \
    (((uint32_t)(max_bytes) & 0xffffu) | (((uint32_t)(ep_reserve) & 0xffu) << 16))

/* COMPLETION RECORD */
#define GV_CPL_TAG(v)           ((v) & 0xffffu)
#define GV_CPL_STATUS(v)        (((v) >> 16) & 0xfu)
#define GV_CPL_P_FRAME          (1u << 20)
#define GV_CPL_IDR              (1u << 21)
#define GV_CPL_VALID            (1u << 22)
#define GV_CPL_GEN(v)           (((v) >> 24) & 0xffu)
#define GV_CPL_AVG_QP(v)        ((v) & 0x3fu)
#define GV_CPL_OVERSIZE(v)      (((v) >> 8) & 0xffu)
#define GV_CPL_OWN_RELEASED     (1u << 16)
#define GV_CPL_REF_RELEASED     (1u << 17)

#define GV_ST_DONE              0u
#define GV_ST_OVERFLOW          1u
#define GV_ST_BUS_ERROR         2u
#define GV_ST_ABORTED           3u
#define GV_ST_CANCELLED         4u
#define GV_ST_CONFIG_ERROR      5u

/* REF */
#define GV_REF_TAG(v)           ((v) & 0xffffu)
#define GV_REF_VALID            (1u << 16)

/* SIZES */
#define GV_JOB_SLOTS            4u
#define GV_ALIGN                64u
#define GV_ALIGN64(x)           (((uint32_t)(x) + 63u) & ~63u)
#define GV_REC_STRIDE(wmb)      GV_ALIGN64(16u * (uint32_t)(wmb))

#endif
