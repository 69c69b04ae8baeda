#include <string.h>

#include "gvm_internal.h"
#include "gvm_stream.h"

/* LAW CONSTANTS */
#define SHARE_SHIFT 3
#define SHARE_LIMIT 5
#define RAMP        320
#define M_LIMIT     48
#define M_DEAD      10
#define ROW_MAX     ((1 << 24) - 1)
#define PLAN_MAX    ((1 << 24) - 1)

static const int log2_frac[16] = { 1, 2, 3, 5, 6, 7, 8, 9, 10, 11, 12, 13, 13, 14, 15, 16 };
static const int exp6_q8[6] = { 256, 287, 323, 362, 406, 456 };

static int64_t clip64(int64_t value, int64_t low, int64_t high)
{
    return value < low ? low : (value > high ? high : value);
}

/* L(x) in Q4, L(0) = 0 */
int gvm_rc_log2(uint64_t x)
{
    int p = 63, f;

    if (x == 0)
        return 0;
    while (!(x >> p))
        p--;
    f = p >= 4 ? (int)((x >> (p - 4)) & 15) : (int)((x << (4 - p)) & 15);
    return 16 * p + log2_frac[f];
}

/* bits spent at qp carried to the frame QP */
int64_t gvm_rc_scale(int bits, int qp, int frame_qp)
{
    int d = qp - frame_qp;
    int a = d >= 0 ? d / 6 : -((-d + 5) / 6);
    int r = d - 6 * a;
    int64_t x = (int64_t)bits * exp6_q8[r];

    return a >= 0 ? (x << a) >> 8 : x >> (8 - a);
}

static int qp_steps(int d)
{
    return (6 * d + 8) >> 4;
}

void rc_init(gvm_stream *s)
{
    memset(&s->rc, 0, sizeof(s->rc));
}

/* FRAME QP AT DISPATCH, with the frame's plan T' in *plan */
int gvm_rc_request(gvm_rc_state *rc, const gvm_config *cfg, int intra, int mbs, uint32_t *plan)
{
    int offset = intra ? cfg->i_qp_offset : 0;
    int64_t target = (uint32_t)cfg->target_bits & 0xFFFFFF;
    int64_t bucket = (uint32_t)cfg->bucket_bits;
    int64_t limit = target >> SHARE_LIMIT;
    int64_t share;
    int type = intra ? 1 : 0;

    if (!rc->initialised) {
        rc->initialised = 1;
        rc->fullness = (uint32_t)cfg->fullness_bits;
    }
    rc->frame_is_i = intra;
    rc->frame_cbr = cfg->rc_enable;
    rc->frame_target = (uint32_t)target;
    rc->frame_bucket = (uint32_t)bucket;

    if (!cfg->rc_enable) {
        *plan = (uint32_t)target;
        return gvm_clip(cfg->qp + offset, 0, 51);
    }
    share = clip64((rc->fullness - (bucket >> 1)) >> SHARE_SHIFT, -limit, limit);
    *plan = (uint32_t)clip64(target - share, 0, PLAN_MAX);
    if (!rc->complexity_valid[type])
        return gvm_clip(cfg->qp + offset, cfg->qp_min, cfg->qp_max);
    return gvm_clip((rc->complexity[type] - 6 * (gvm_rc_log2(*plan) - gvm_rc_log2((uint64_t)mbs)) + 8) >> 4,
                    cfg->qp_min, cfg->qp_max);
}

/* SLOT SUMS AT FRAME START: the profile is taken and marked invalid */
void gvm_rc_frame_start(gvm_rc_frame *f, gvm_rc_state *rc, int frame_qp, uint32_t plan, int width, int height,
                        int law, int qp_min, int qp_max)
{
    memset(f, 0, sizeof(*f));
    f->law = law;
    f->frame_qp = frame_qp;
    f->plan = plan;
    f->width = width;
    f->height = height;
    f->mbs = width * height;
    f->qp_min = qp_min;
    f->qp_max = qp_max;
    f->is_i = rc->frame_is_i;
    f->cbr = rc->frame_cbr;
    f->target = rc->frame_target;
    f->bucket = rc->frame_bucket;
    f->use_profile = rc->profile_valid && rc->profile_width == width && rc->profile_height == height &&
                     rc->profile_total > 0;
    if (f->use_profile) {
        memcpy(f->old_rows, rc->profile, sizeof(f->old_rows));
        f->old_total = rc->profile_total;
        f->plan_total = 2 * (uint64_t)f->mbs * (uint64_t)rc->profile_total;
        f->profile_plan = (uint64_t)f->mbs * (uint64_t)rc->profile_total;
    } else {
        f->plan_total = (uint64_t)f->mbs;
        f->profile_plan = (uint64_t)f->mbs;
    }
    rc->profile_valid = 0;
}

static uint64_t row_weight(const gvm_rc_frame *f, int row)
{
    if (!f->use_profile)
        return 1;
    return (uint64_t)f->old_rows[row] * (uint64_t)f->height + (uint64_t)f->old_total;
}

/* the profile's own share, without the uniform half */
static uint64_t row_profile(const gvm_rc_frame *f, int row)
{
    if (!f->use_profile)
        return 1;
    return (uint64_t)f->old_rows[row] * (uint64_t)f->height;
}

/* q_i from the sums of k reports */
static int request_from(const gvm_rc_frame *f, const gvm_rc_sums *sums)
{
    int64_t left = (int64_t)f->plan - sums->spent;
    int weight = 0, lm = 0, lr, d;

    if (!f->law)
        return f->frame_qp;
    if (left <= 0)
        return f->qp_max;
    for (int n = 1; n <= 16; n++)
        weight += (uint64_t)RAMP * sums->profiled >= (uint64_t)n * f->profile_plan;
    if (weight > 0) {
        lm = (int)clip64(gvm_rc_log2((uint64_t)sums->scaled) + gvm_rc_log2(f->profile_plan) -
                         gvm_rc_log2(sums->profiled) - gvm_rc_log2(f->plan), -M_LIMIT, M_LIMIT);
        lm = lm > M_DEAD ? lm - M_DEAD : (lm < -M_DEAD ? lm + M_DEAD : 0);
    }
    lr = gvm_rc_log2(f->plan_total - sums->planned) + gvm_rc_log2(f->plan) - gvm_rc_log2(f->plan_total) -
         gvm_rc_log2((uint64_t)left);
    d = ((weight * lm) >> 4) + lr;
    return gvm_clip(f->frame_qp + qp_steps(d), f->qp_min, f->qp_max);
}

/* request of the next macroblock, from all reports but the last */
int gvm_rc_mb_request(const gvm_rc_frame *f)
{
    return request_from(f, &f->lagged);
}

/* one report; a finished row is written into the stream's profile */
void gvm_rc_mb_report(gvm_rc_frame *f, gvm_rc_state *rc, int bits, int qp)
{
    int64_t scaled = gvm_rc_scale(bits, qp, f->frame_qp);
    int row = f->current.reported / f->width;

    f->lagged = f->current;
    f->current.spent += bits;
    f->current.scaled += scaled;
    f->current.planned += row_weight(f, row);
    f->current.profiled += row_profile(f, row);
    f->current.reported++;
    f->row_sum += scaled;
    if (f->current.reported % f->width == 0) {
        uint32_t word = (uint32_t)clip64(f->row_sum, 0, ROW_MAX);
        if (row < GVM_RC_ROWS)
            rc->profile[row] = word;
        f->new_total += word;
        f->row_sum = 0;
    }
}

/* FRAME DONE with its bits as written; the frame's type is the one its slot recorded */
void gvm_rc_update(gvm_rc_state *rc, const gvm_rc_frame *f, uint32_t frame_bits, int intra)
{
    int type = f->is_i ? 1 : 0;

    (void)intra;
    int measured;

    if (!rc->initialised)
        return;
    if (f->cbr)
        rc->fullness = clip64(rc->fullness + (int64_t)frame_bits - f->target, 0, f->bucket);

    /* new complexity, averaged with the last one of the type */
    measured = 16 * f->frame_qp +
               6 * (gvm_rc_log2((uint64_t)f->current.scaled) - gvm_rc_log2((uint64_t)f->current.spent)) +
               6 * (gvm_rc_log2(frame_bits) - gvm_rc_log2((uint64_t)f->mbs));
    if (rc->complexity_valid[type])
        measured = (rc->complexity[type] + measured) >> 1;
    rc->complexity[type] = measured;
    rc->complexity_valid[type] = 1;
    rc->profile_valid = 1;
    rc->profile_width = f->width;
    rc->profile_height = f->height;
    rc->profile_total = f->new_total;
}

/* STREAM HOOKS OF THE ENCODER */
int rc_frame_qp(gvm_stream *s)
{
    uint32_t plan;
    int qp = gvm_rc_request(&s->rc, &s->config, !s->is_p, s->nmb, &plan);

    s->rc_plan = plan;
    return qp;
}

void rc_frame_start(gvm_stream *s)
{
    gvm_rc_frame_start(&s->rc_frame, &s->rc, s->frame_qp, s->rc_plan, s->wmb, s->hmb,
                       s->config.rc_enable && s->config.mb_rc, s->config.qp_min, s->config.qp_max);
}

/* q_i, the frame QP when the macroblock law is off */
int rc_mb_request(gvm_stream *s, int n)
{
    (void)n;
    return gvm_rc_mb_request(&s->rc_frame);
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

/* bits as mode decision reports them on mb_bits, with the coded QP */
void rc_mb_done(gvm_stream *s, int n, int bits, int qp)
{
    (void)n;
    gvm_rc_mb_report(&s->rc_frame, &s->rc, bits, qp);
}

void rc_frame_done(gvm_stream *s, int frame_bits)
{
    gvm_rc_update(&s->rc, &s->rc_frame, (uint32_t)frame_bits, !s->is_p);
}

void rc_frame_dropped(gvm_stream *s)
{
    s->rc.profile_valid = 0;
}

void gvm_frame_rc_sums(const gvm_stream *s, int *plan, long long *spent, long long *scaled)
{
    *plan = (int)s->rc_plan;
    *spent = s->rc_frame.current.spent;
    *scaled = s->rc_frame.current.scaled;
}
