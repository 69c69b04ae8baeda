#include "gvm_internal.h"
#include "gvm_stream.h"

static const int rc_delta[8] = { -3, -2, -1, 0, 0, 1, 2, 3 };

void rc_init(gvm_stream *s)
{
    s->rc.initialised = 0;
}

/* FRAME QP AT DISPATCH */
int rc_frame_qp(gvm_stream *s)
{
    const gvm_config *cfg = &s->config;
    int offset;

    if (!s->rc.initialised) {
        s->rc.initialised = 1;
        s->rc.fullness = (uint32_t)cfg->fullness_bits;
        s->rc.base_qp = cfg->qp;
    }
    s->rc.frame_is_i = !s->is_p;
    offset = s->is_p ? 0 : cfg->i_qp_offset;
    if (!cfg->rc_enable)
        return gvm_clip(cfg->qp + offset, 0, 51);
    return gvm_clip(s->rc.base_qp + offset, cfg->qp_min, cfg->qp_max);
}

void rc_frame_start(gvm_stream *s)
{
    s->rc.frame_bits_so_far = 0;
}

/* Every macroblock of a frame uses the frame QP */
int rc_mb_qp(gvm_stream *s, int n, int qp_pred)
{
    (void)n;
    (void)qp_pred;
    return s->frame_qp;
}

void rc_mb_done(gvm_stream *s, int n, int bits)
{
    (void)n;
    s->rc.frame_bits_so_far += bits;
}

/* BUCKET UPDATE, with the frame's bytes as written (start codes included) */
void rc_frame_done(gvm_stream *s, int frame_bits)
{
    const gvm_config *cfg = &s->config;
    int64_t bucket = (uint32_t)cfg->bucket_bits;
    int64_t bits = frame_bits;
    int64_t fullness;
    int zone = 0, delta;

    if (!cfg->rc_enable)
        return;
    fullness = s->rc.fullness + bits - cfg->target_bits;
    fullness = fullness < 0 ? 0 : (fullness > bucket ? bucket : fullness);
    s->rc.fullness = fullness;
    for (int k = 1; k <= 7; k++)
        zone += 8 * fullness >= k * bucket;
    delta = rc_delta[zone];
    if (s->rc.frame_is_i)
        delta = gvm_clip(delta, -1, 1);
    s->rc.base_qp = gvm_clip(s->rc.base_qp + delta, cfg->qp_min, cfg->qp_max);
}
