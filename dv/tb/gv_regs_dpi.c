#include <string.h>

#include "../../sw/gv_venc_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ENTRY(name) {#name, name},

static const struct {
    const char *name;
    unsigned value;
} constants[] = {
    ENTRY(GV_GLOBAL_BASE)
    ENTRY(GV_REG_ID)
    ENTRY(GV_REG_CAPS)
    ENTRY(GV_REG_IRQ_STATUS)
    ENTRY(GV_REG_IRQ_ENABLE)
    ENTRY(GV_ID_VALUE)
    ENTRY(GV_CAPS_INTER_ENABLE)
    ENTRY(GV_S_ENABLE)
    ENTRY(GV_S_CMD)
    ENTRY(GV_S_STATUS)
    ENTRY(GV_S_PROGRESS)
    ENTRY(GV_S_CFG_STATUS)
    ENTRY(GV_S_CFG_SIZE)
    ENTRY(GV_S_CFG_SEQ)
    ENTRY(GV_S_CFG_DBF)
    ENTRY(GV_S_CFG_RC)
    ENTRY(GV_S_CFG_RC_LIMIT)
    ENTRY(GV_S_CFG_TARGET)
    ENTRY(GV_S_CFG_BUCKET)
    ENTRY(GV_S_CFG_FULLNESS)
    ENTRY(GV_S_CFG_SLICE)
    ENTRY(GV_S_CFG_SKIP)
    ENTRY(GV_S_CFG_IDR_PERIOD)
    ENTRY(GV_S_CFG_RING_BASE_LO)
    ENTRY(GV_S_CFG_RING_BASE_HI)
    ENTRY(GV_S_CFG_RING_SIZE)
    ENTRY(GV_S_JOB_SRC_Y_LO)
    ENTRY(GV_S_JOB_SRC_Y_HI)
    ENTRY(GV_S_JOB_SRC_UV_LO)
    ENTRY(GV_S_JOB_SRC_UV_HI)
    ENTRY(GV_S_JOB_SRC_STRIDE)
    ENTRY(GV_S_JOB_REC_Y_LO)
    ENTRY(GV_S_JOB_REC_Y_HI)
    ENTRY(GV_S_JOB_REC_UV_LO)
    ENTRY(GV_S_JOB_REC_UV_HI)
    ENTRY(GV_S_JOB_TAG)
    ENTRY(GV_S_JOB_PUSH)
    ENTRY(GV_S_CPL_HEAD)
    ENTRY(GV_S_CPL_BYTES)
    ENTRY(GV_S_CPL_OFFSET)
    ENTRY(GV_S_CPL_INFO)
    ENTRY(GV_S_CPL_REF_TAG)
    ENTRY(GV_S_CPL_POP)
    ENTRY(GV_S_RING_RD_PTR)
    ENTRY(GV_S_RING_WR_PTR)
    ENTRY(GV_S_CNT_DONE)
    ENTRY(GV_S_CNT_OVERFLOW)
    ENTRY(GV_S_CNT_ERROR)
    ENTRY(GV_S_CNT_BYTES)
    ENTRY(GV_S_REF)
    ENTRY(GV_ENABLE)
    ENTRY(GV_CMD_COMMIT)
    ENTRY(GV_CMD_FORCE_IDR)
    ENTRY(GV_CMD_ABORT)
    ENTRY(GV_CMD_RESET)
    ENTRY(GV_STATUS_IN_FLIGHT)
    ENTRY(GV_STATUS_IDR_PENDING)
    ENTRY(GV_STATE_STOPPED)
    ENTRY(GV_STATE_RUNNING)
    ENTRY(GV_STATE_DRAINING)
    ENTRY(GV_STATE_ABORTING)
    ENTRY(GV_CFG_COMMIT_PENDING)
    ENTRY(GV_CFG_GEN_REJECTED)
    ENTRY(GV_CFG_OK)
    ENTRY(GV_CFG_ERR_SIZE)
    ENTRY(GV_CFG_ERR_LEVEL)
    ENTRY(GV_CFG_ERR_QP)
    ENTRY(GV_CFG_ERR_RC)
    ENTRY(GV_CFG_ERR_DBF)
    ENTRY(GV_CFG_ERR_CQP)
    ENTRY(GV_CFG_ERR_SLICE)
    ENTRY(GV_CFG_ERR_RING)
    ENTRY(GV_CFG_ERR_RING_BUSY)
    ENTRY(GV_CFG_RC_CBR)
    ENTRY(GV_CFG_RC_MB_RC)
    ENTRY(GV_CPL_P_FRAME)
    ENTRY(GV_CPL_IDR)
    ENTRY(GV_CPL_VALID)
    ENTRY(GV_CPL_OWN_RELEASED)
    ENTRY(GV_CPL_REF_RELEASED)
    ENTRY(GV_ST_DONE)
    ENTRY(GV_ST_OVERFLOW)
    ENTRY(GV_ST_BUS_ERROR)
    ENTRY(GV_ST_ABORTED)
    ENTRY(GV_ST_CANCELLED)
    ENTRY(GV_ST_CONFIG_ERROR)
    ENTRY(GV_REF_VALID)
    ENTRY(GV_JOB_SLOTS)
    ENTRY(GV_ALIGN)
};

// UNKNOWN NAMES
// An unknown name returns all ones, which the testbench treats as fatal.
unsigned gv_regs_const(const char *name)
{
    for (unsigned i = 0; i < sizeof(constants) / sizeof(constants[0]); i++)
        if (strcmp(constants[i].name, name) == 0)
            return constants[i].value;
    return 0xffffffffu;
}

// FIELD PACKING
unsigned gv_regs_stream_base(int stream) { return GV_STREAM_BASE(stream); }
unsigned gv_regs_cfg_size(int width, int height) { return GV_CFG_SIZE_VAL(width, height); }
unsigned gv_regs_cfg_seq(int level, int cqp) { return GV_CFG_SEQ_VAL(level, cqp); }
unsigned gv_regs_cfg_dbf(int idc, int alpha, int beta) { return GV_CFG_DBF_VAL(idc, alpha, beta); }
unsigned gv_regs_cfg_rc(unsigned flags, int qp, int qp_min, int qp_max)
{
    return GV_CFG_RC_VAL(flags, qp, qp_min, qp_max);
}
unsigned gv_regs_cfg_rc_limit(int i_offset, int dqp_max) { return GV_CFG_RC_LIMIT_VAL(i_offset, dqp_max); }
unsigned gv_regs_cfg_slice(int max_bytes, int reserve) { return GV_CFG_SLICE_VAL(max_bytes, reserve); }
unsigned gv_regs_rec_stride(int width_mbs) { return GV_REC_STRIDE(width_mbs); }

// FIELD DECODING
unsigned gv_regs_caps_streams(unsigned value) { return GV_CAPS_NUM_STREAMS(value); }
unsigned gv_regs_caps_job_slots(unsigned value) { return GV_CAPS_JOB_SLOTS(value); }
unsigned gv_regs_caps_frame_slots(unsigned value) { return GV_CAPS_FRAME_SLOTS(value); }
unsigned gv_regs_state(unsigned value) { return GV_STATUS_STATE(value); }
unsigned gv_regs_progress_mbs(unsigned value) { return GV_PROGRESS_MBS(value); }
unsigned gv_regs_jobs_held(unsigned value) { return GV_STATUS_JOBS_HELD(value); }
unsigned gv_regs_jobs_queued(unsigned value) { return GV_STATUS_JOBS_QUEUED(value); }
unsigned gv_regs_records(unsigned value) { return GV_STATUS_RECORDS(value); }
unsigned gv_regs_stop_cause(unsigned value) { return GV_STATUS_STOP_CAUSE(value); }
unsigned gv_regs_cfg_gen(unsigned value) { return GV_CFG_GEN(value); }
unsigned gv_regs_cfg_active_gen(unsigned value) { return GV_CFG_ACTIVE_GEN(value); }
unsigned gv_regs_cfg_result(unsigned value) { return GV_CFG_RESULT(value); }
unsigned gv_regs_cpl_tag(unsigned value) { return GV_CPL_TAG(value); }
unsigned gv_regs_cpl_status(unsigned value) { return GV_CPL_STATUS(value); }
unsigned gv_regs_cpl_gen(unsigned value) { return GV_CPL_GEN(value); }
unsigned gv_regs_cpl_avg_qp(unsigned value) { return GV_CPL_AVG_QP(value); }
unsigned gv_regs_cpl_oversize(unsigned value) { return GV_CPL_OVERSIZE(value); }
unsigned gv_regs_ref_tag(unsigned value) { return GV_REF_TAG(value); }

#ifdef __cplusplus
}
#endif
