#include "gvm_internal.h"
#include "gvm_stream.h"

static const int rc_delta[8] = { -3, -2, -1, 0, 0, 1, 2, 3 };

void rc_init(gvm_stream *s)
{
    s->rc.initialised = 0;
}

/* FRAME QP AT DISPATCH */
int gvm_rc_request(gvm_rc_state *rc, const gvm_config *cfg, int intra)
{
    int offset = intra ? cfg->i_qp_offset : 0;

    if (!rc->initialised) {
        rc->initialised = 1;
        rc->fullness = (uint32_t)cfg->fullness_bits;
        rc->base_qp = cfg->qp;
    }

    /* The update of this frame uses the limits recorded here */
    rc->frame_is_i = intra;
    rc->frame_cbr = cfg->rc_enable;
    rc->frame_target = (uint32_t)cfg->target_bits & 0xFFFFFF;
    rc->frame_bucket = (uint32_t)cfg->bucket_bits;
    rc->frame_qp_min = cfg->qp_min;
    rc->frame_qp_max = cfg->qp_max;
    if (!cfg->rc_enable)
        return gvm_clip(cfg->qp + offset, 0, 51);
    return gvm_clip(rc->base_qp + offset, cfg->qp_min, cfg->qp_max);
}

/* BUCKET UPDATE, with the frame's bytes as written (start codes included) */
void gvm_rc_update(gvm_rc_state *rc, uint32_t frame_bits)
{
    int64_t bucket = rc->frame_bucket;
    int64_t fullness;
    int zone = 0, delta;

    if (!rc->initialised || !rc->frame_cbr)
        return;
    fullness = rc->fullness + (int64_t)frame_bits - rc->frame_target;
    fullness = fullness < 0 ? 0 : (fullness > bucket ? bucket : fullness);
    rc->fullness = fullness;
    for (int k = 1; k <= 7; k++)
        zone += 8 * fullness >= k * bucket;
    delta = rc_delta[zone];
    if (rc->frame_is_i)
        delta = gvm_clip(delta, -1, 1);
    rc->base_qp = gvm_clip(rc->base_qp + delta, rc->frame_qp_min, rc->frame_qp_max);
}

/* REQUESTED QP OF MACROBLOCK index, spent = mb_bits summed over MBs 0..index-2 */
int gvm_rc_mb_request(int frame_qp, int qp_min, int qp_max, uint32_t target, int mbs, int index, int64_t spent)
{
    int64_t excess, share;
    int z = 0;

    if (index >= 2) {
        excess = 32 * (spent * mbs - (int64_t)target * (index - 1));
        share = (int64_t)target * mbs;
        for (int k = 1; k <= 12; k++) {
            z += excess >= k * share;
            z -= excess <= -(k * share);
        }
    }
    return gvm_clip(frame_qp + z, qp_min, qp_max);
}

int rc_frame_qp(gvm_stream *s)
{
    return gvm_rc_request(&s->rc, &s->config, !s->is_p);
}

void rc_frame_start(gvm_stream *s)
{
    s->rc.mb_reported = 0;
    s->rc.spent = 0;
    s->rc.spent_lag = 0;
}

/* q_i, the frame QP when the macroblock law is off */
int rc_mb_request(gvm_stream *s, int n)
{
    const gvm_config *cfg = &s->config;

    if (!cfg->rc_enable || !cfg->mb_rc)
        return s->frame_qp;
    return gvm_rc_mb_request(s->frame_qp, cfg->qp_min, cfg->qp_max, s->rc.frame_target, s->nmb, n, s->rc.spent_lag);
}

/* QP of a decision pass: the request clamped around QP_pred by DQP_MAX */
int rc_mb_qp(gvm_stream *s, int n, int qp_pred)
{
    int low = gvm_clip(qp_pred - s->config.dqp_max, 0, 51);
    int high = gvm_clip(qp_pred + s->config.dqp_max, 0, 51);

    if (!s->config.rc_enable || !s->config.mb_rc)
        return s->frame_qp;
    return gvm_clip(rc_mb_request(s, n), low, high);
}

/* bits as mode decision reports them on mb_bits */
void rc_mb_done(gvm_stream *s, int n, int bits)
{
    s->rc.mb_reported = n + 1;
    s->rc.spent_lag = s->rc.spent;
    s->rc.spent += bits;
}

void rc_frame_done(gvm_stream *s, int frame_bits)
{
    gvm_rc_update(&s->rc, (uint32_t)frame_bits);
}
