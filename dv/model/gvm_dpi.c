#include <stddef.h>
#include <stdlib.h>
#include <string.h>

#include "gvm_internal.h"
#include "gvm_stream.h"

/* The scoreboard writes source samples one at a time into a staging frame,
   sets configuration fields by name and reads results back as ints, so that
   every argument is a chandle, an int or a string. */
typedef struct dpi_handle {
    gvm_stream *stream;
    gvm_config config;
    int dirty;
    uint8_t *plane[3];
    int plane_w, plane_h;
} dpi_handle;

void *gvm_dpi_new(void)
{
    dpi_handle *h = (dpi_handle *)calloc(1, sizeof(*h));
    h->stream = gvm_stream_new();
    gvm_config_default(&h->config);
    h->dirty = 1;
    return h;
}

void gvm_dpi_free(void *handle)
{
    dpi_handle *h = (dpi_handle *)handle;
    if (!h)
        return;
    gvm_stream_free(h->stream);
    for (int p = 0; p < 3; p++)
        free(h->plane[p]);
    free(h);
}

void gvm_dpi_set(void *handle, const char *field, int value)
{
    if (!handle)
        return;
    dpi_handle *h = (dpi_handle *)handle;
    static const struct {
        const char *name;
        size_t offset;
    } fields[] = {
        { "width", offsetof(gvm_config, width) },
        { "height", offsetof(gvm_config, height) },
        { "level_idc", offsetof(gvm_config, level_idc) },
        { "qp", offsetof(gvm_config, qp) },
        { "chroma_qp_offset", offsetof(gvm_config, chroma_qp_offset) },
        { "dbf_idc", offsetof(gvm_config, dbf_idc) },
        { "dbf_alpha", offsetof(gvm_config, dbf_alpha) },
        { "dbf_beta", offsetof(gvm_config, dbf_beta) },
        { "slice_max_bytes", offsetof(gvm_config, slice_max_bytes) },
        { "ep_reserve", offsetof(gvm_config, ep_reserve) },
        { "skip_threshold", offsetof(gvm_config, skip_threshold) },
        { "idr_period", offsetof(gvm_config, idr_period) },
        { "exhaustive", offsetof(gvm_config, exhaustive) },
        { "cbr", offsetof(gvm_config, rc_enable) },
        { "i_qp_offset", offsetof(gvm_config, i_qp_offset) },
        { "target_bits", offsetof(gvm_config, target_bits) },
        { "bucket_bits", offsetof(gvm_config, bucket_bits) },
        { "fullness_bits", offsetof(gvm_config, fullness_bits) },
        { "qp_min", offsetof(gvm_config, qp_min) },
        { "qp_max", offsetof(gvm_config, qp_max) },
        { "dqp_max", offsetof(gvm_config, dqp_max) },
        { "mb_rc", offsetof(gvm_config, mb_rc) },
        { "inter_enable", offsetof(gvm_config, inter_enable) },
        { "entropy", offsetof(gvm_config, entropy) },
        { "cabac_init_idc", offsetof(gvm_config, cabac_init_idc) },
    };

    if (!strcmp(field, "reset")) {
        gvm_stream_reset(h->stream);
        return;
    }
    if (!strcmp(field, "abort")) {
        gvm_stream_abort(h->stream);
        return;
    }
    if (!strcmp(field, "drop_frame")) {
        gvm_stream_drop_frame(h->stream);
        return;
    }
    if (!strcmp(field, "rc_frame_lost")) {
        rc_frame_dropped(h->stream);
        return;
    }
    if (!strcmp(field, "force_idr")) {
        gvm_stream_force_idr(h->stream);
        return;
    }
    for (size_t i = 0; i < sizeof(fields) / sizeof(fields[0]); i++)
        if (!strcmp(field, fields[i].name)) {
            *(int *)((char *)&h->config + fields[i].offset) = value;
            h->dirty = 1;
            return;
        }
}

/* plane 0 luma, 1 Cb, 2 Cr, coordinates inside the configured W x H */
void gvm_dpi_put_sample(void *handle, int plane, int x, int y, int value)
{
    if (!handle)
        return;
    dpi_handle *h = (dpi_handle *)handle;
    if (h->plane_w != h->config.width || h->plane_h != h->config.height) {
        for (int p = 0; p < 3; p++) {
            free(h->plane[p]);
            h->plane[p] = (uint8_t *)calloc((size_t)h->config.width * h->config.height, 1);
        }
        h->plane_w = h->config.width;
        h->plane_h = h->config.height;
    }
    if (x < 0 || y < 0 || x >= (plane ? h->plane_w / 2 : h->plane_w) || y >= (plane ? h->plane_h / 2 : h->plane_h))
        return;
    h->plane[plane][y * (plane ? h->plane_w / 2 : h->plane_w) + x] = (uint8_t)value;
}

/* frame_type: enum gvm_frame_type. Returns 0, or -1 on a rejected configuration */
int gvm_dpi_encode(void *handle, int frame_type)
{
    if (!handle)
        return -1;
    dpi_handle *h = (dpi_handle *)handle;
    if (h->dirty) {
        if (gvm_stream_configure(h->stream, &h->config))
            return -1;
        h->dirty = 0;
    }
    if (!h->plane[0] || h->plane_w != h->config.width || h->plane_h != h->config.height)
        return -1;
    return gvm_encode_frame(h->stream, h->plane[0], h->plane_w, h->plane[1], h->plane[2], h->plane_w / 2, frame_type);
}

int gvm_dpi_num_bytes(void *handle)
{
    if (!handle)
        return 0;
    int count;
    gvm_bytes(((dpi_handle *)handle)->stream, &count);
    return count;
}

int gvm_dpi_byte(void *handle, int index)
{
    if (!handle)
        return -1;
    int count;
    const uint8_t *bytes = gvm_bytes(((dpi_handle *)handle)->stream, &count);
    return index >= 0 && index < count ? bytes[index] : -1;
}

/* Deblocked MB-aligned reconstruction */
int gvm_dpi_recon_sample(void *handle, int plane, int x, int y)
{
    if (!handle)
        return -1;
    dpi_handle *h = (dpi_handle *)handle;
    int stride;
    const uint8_t *data = gvm_recon(h->stream, plane, &stride);
    int height = plane ? 8 * h->stream->hmb : 16 * h->stream->hmb;
    if (x < 0 || y < 0 || x >= stride || y >= height)
        return -1;
    return data[y * stride + x];
}

int gvm_dpi_mb_field(void *handle, int mb, const char *field, int index)
{
    const gvm_mb *m = handle ? gvm_mb_result(((dpi_handle *)handle)->stream, mb) : NULL;
    int i = index < 0 ? 0 : index;
    if (!m)
        return 0;
    if (!strcmp(field, "kind")) return m->kind;
    if (!strcmp(field, "mb_type")) return m->mb_type;
    if (!strcmp(field, "sub_type")) return m->sub_type[i & 3];
    if (!strcmp(field, "i4_mode")) return m->i4_mode[i & 15];
    if (!strcmp(field, "i4_code")) return m->i4_code[i & 15];
    if (!strcmp(field, "i16_mode")) return m->i16_mode;
    if (!strcmp(field, "chroma_mode")) return m->chroma_mode;
    if (!strcmp(field, "cbp")) return m->cbp;
    if (!strcmp(field, "qp")) return m->qp;
    if (!strcmp(field, "qp_delta")) return m->qp_delta;
    if (!strcmp(field, "has_qp_delta")) return m->has_qp_delta;
    if (!strcmp(field, "dbf_qp")) return m->kind == GVM_KIND_PCM ? 0 : m->qp;
    if (!strcmp(field, "nz")) {
        /* raster 4x4 index; Intra 16x16 blocks count their AC levels only */
        static const int raster_to_blk[16] = { 0, 1, 4, 5, 2, 3, 6, 7, 8, 9, 12, 13, 10, 11, 14, 15 };
        return m->total_coeff[raster_to_blk[i & 15]] != 0;
    }
    if (!strcmp(field, "mv_x")) return m->mv[i & 15][0];
    if (!strcmp(field, "mv_y")) return m->mv[i & 15][1];
    if (!strcmp(field, "n_mvd")) return m->n_mvd;
    if (!strcmp(field, "mvd_x")) return m->mvd[i & 15][0];
    if (!strcmp(field, "mvd_y")) return m->mvd[i & 15][1];
    if (!strcmp(field, "level")) return m->levels[(i >> 4) % GVM_NUM_BLK][i & 15];
    if (!strcmp(field, "total_coeff")) return m->total_coeff[i % GVM_NUM_BLK];
    if (!strcmp(field, "nc")) return m->nc[i % GVM_NUM_BLK];
    if (!strcmp(field, "slice_start")) return m->slice_start;
    if (!strcmp(field, "slice_end")) return m->slice_end;
    if (!strcmp(field, "slice_index")) return m->slice_index;
    if (!strcmp(field, "skip_run")) return m->skip_run;
    if (!strcmp(field, "end_run")) return m->end_run;
    if (!strcmp(field, "record_end_run") || !strcmp(field, "record_end_bits")) {
        /* The MB record carries the closing run of the previous slice on the
           first MB of the next slice, and its own on the last MB of the frame
           unless that MB starts a slice itself. */
        const gvm_stream *s = ((dpi_handle *)handle)->stream;
        const gvm_mb *closing = m->slice_start && mb > 0 ? m - 1 : (mb == s->nmb - 1 ? m : NULL);
        if (!closing)
            return 0;
        return field[11] == 'r' ? closing->end_run : closing->end_bits;
    }
    if (!strcmp(field, "est_bits")) return m->est_bits;
    if (!strcmp(field, "est_q8")) return m->est_q8;
    if (!strcmp(field, "est_bins")) return m->est_bins;
    if (!strcmp(field, "est_cycles")) return m->est_cycles;
    if (!strcmp(field, "rc_bits")) return m->rc_bits;
    if (!strcmp(field, "rc_request")) return m->rc_request;
    if (!strcmp(field, "end_bits")) return m->end_bits;
    if (!strcmp(field, "layer_bits")) return m->kind == GVM_KIND_SKIP ? 0 : m->layer_bits;
    if (!strcmp(field, "oversize")) return m->oversize;
    if (!strcmp(field, "early_skip")) return m->early_skip;
    if (!strcmp(field, "pcm")) return m->pcm[i % 384];

    /* SEARCH RESULTS OF P FRAMES */
    {
        const gvm_ime_result *ime = gvm_ime(((dpi_handle *)handle)->stream, mb);
        const gvm_fme_result *fme = gvm_fme(((dpi_handle *)handle)->stream, mb);
        if (!strcmp(field, "ime_mv_x")) return ime->mv[i % 41][0];
        if (!strcmp(field, "ime_mv_y")) return ime->mv[i % 41][1];
        if (!strcmp(field, "ime_cost")) return ime->cost[i % 41];
        if (!strcmp(field, "ime_sub_type")) return ime->sub_type[i & 3];
        if (!strcmp(field, "ime_pred_x")) return ime->pred[0];
        if (!strcmp(field, "ime_pred_y")) return ime->pred[1];
        if (!strcmp(field, "ime_skip_x")) return ime->skip_mv[0];
        if (!strcmp(field, "ime_skip_y")) return ime->skip_mv[1];
        if (!strcmp(field, "ime_early_skip")) return ime->early_skip;
        if (!strcmp(field, "fme_mv_x")) return fme->mv[(i >> 4) & 3][i & 15][0];
        if (!strcmp(field, "fme_mv_y")) return fme->mv[(i >> 4) & 3][i & 15][1];
        if (!strcmp(field, "fme_cost")) return fme->cost[i & 3];
    }
    return 0;
}

int gvm_dpi_frame_field(void *handle, const char *field)
{
    if (!handle)
        return 0;
    const gvm_stream *s = ((dpi_handle *)handle)->stream;
    if (!strcmp(field, "idr")) return s->is_idr;
    if (!strcmp(field, "p")) return s->is_p;
    if (!strcmp(field, "qp")) return s->frame_qp;
    if (!strcmp(field, "bytes")) return s->nbytes;
    if (!strcmp(field, "slices")) return s->slices;
    if (!strcmp(field, "mbs")) return s->nmb;
    if (!strcmp(field, "width_mbs")) return s->wmb;
    if (!strcmp(field, "height_mbs")) return s->hmb;
    if (!strcmp(field, "frame_num")) return s->coded_frame_num;
    if (!strcmp(field, "idr_pic_id")) return s->saved.idr_pic_id;
    if (!strcmp(field, "avg_qp")) return gvm_frame_avg_qp(s);
    if (!strcmp(field, "oversize_nals")) return s->oversize_nals > 255 ? 255 : s->oversize_nals;
    if (!strcmp(field, "bit_mismatch")) return s->bit_mismatch;
    if (!strcmp(field, "rc_fullness")) return (int)s->rc.fullness;
    if (!strcmp(field, "rc_plan")) return (int)s->rc_plan;
    if (!strcmp(field, "rc_initialised")) return s->rc.initialised;
    if (!strcmp(field, "config_result")) return gvm_config_check(&((dpi_handle *)handle)->config);
    return 0;
}

/* RATE CONTROL ALONE: one state per stream and one frame per slot, driven
   like gv_rc's ports. A frame start takes what the stream's last request
   recorded, and reports and updates name their slot. */
typedef struct dpi_rc {
    gvm_rc_state state[16];
    gvm_rc_frame slot[4];
    int slot_stream[4];
    uint32_t plan;
} dpi_rc;

void *gvm_dpi_rc_new(void)
{
    return calloc(1, sizeof(dpi_rc));
}

void gvm_dpi_rc_free(void *handle)
{
    free(handle);
}

int gvm_dpi_rc_request(void *handle, int stream, int intra, int qp, int qp_min, int qp_max, int i_qp_offset,
                       int cbr, int target, int bucket, int fullness, int mbs)
{
    dpi_rc *h = (dpi_rc *)handle;
    gvm_config cfg;

    if (!h)
        return -1;
    gvm_config_default(&cfg);
    cfg.qp = qp;
    cfg.qp_min = qp_min;
    cfg.qp_max = qp_max;
    cfg.i_qp_offset = i_qp_offset;
    cfg.rc_enable = cbr;
    cfg.target_bits = target;
    cfg.bucket_bits = bucket;
    cfg.fullness_bits = fullness;
    return gvm_rc_request(&h->state[stream & 15], &cfg, intra, mbs, &h->plan);
}

/* T' of the last request */
int gvm_dpi_rc_plan(void *handle)
{
    return handle ? (int)((dpi_rc *)handle)->plan : -1;
}

void gvm_dpi_rc_start(void *handle, int slot, int stream, int frame_qp, int plan, int width, int height, int law,
                      int qp_min, int qp_max)
{
    dpi_rc *h = (dpi_rc *)handle;

    if (!h)
        return;
    h->slot_stream[slot & 3] = stream & 15;
    gvm_rc_frame_start(&h->slot[slot & 3], &h->state[stream & 15], frame_qp, (uint32_t)plan & 0xFFFFFF, width,
                       height, law, qp_min, qp_max);
}

/* q_i of the slot's next macroblock */
int gvm_dpi_rc_mb_qp(void *handle, int slot)
{
    return handle ? gvm_rc_mb_request(&((dpi_rc *)handle)->slot[slot & 3]) : -1;
}

void gvm_dpi_rc_report(void *handle, int slot, int bits, int qp)
{
    dpi_rc *h = (dpi_rc *)handle;

    if (h)
        gvm_rc_mb_report(&h->slot[slot & 3], &h->state[h->slot_stream[slot & 3]], bits, qp);
}

/* intra comes with the update, as on gv_rc's port */
void gvm_dpi_rc_update(void *handle, int stream, int slot, int bits, int intra)
{
    dpi_rc *h = (dpi_rc *)handle;

    if (h)
        gvm_rc_update(&h->state[stream & 15], &h->slot[slot & 3], (uint32_t)bits, intra);
}

void gvm_dpi_rc_clear(void *handle, int stream)
{
    if (handle)
        memset(&((dpi_rc *)handle)->state[stream & 15], 0, sizeof(gvm_rc_state));
}

/* stream state, for messages and coverage */
long long gvm_dpi_rc_field(void *handle, int stream, const char *field)
{
    const gvm_rc_state *rc;

    if (!handle)
        return -1;
    rc = &((dpi_rc *)handle)->state[stream & 15];
    if (!strcmp(field, "fullness")) return rc->fullness;
    if (!strcmp(field, "complexity_i")) return rc->complexity_valid[1] ? rc->complexity[1] : -9999;
    if (!strcmp(field, "complexity_p")) return rc->complexity_valid[0] ? rc->complexity[0] : -9999;
    if (!strcmp(field, "profile_valid")) return rc->profile_valid;
    if (!strcmp(field, "profile_total")) return rc->profile_total;
    return -1;
}

long long gvm_dpi_rc_slot_field(void *handle, int slot, const char *field)
{
    const gvm_rc_frame *f;

    if (!handle)
        return -1;
    f = &((dpi_rc *)handle)->slot[slot & 3];
    if (!strcmp(field, "spent")) return f->current.spent;
    if (!strcmp(field, "scaled")) return f->current.scaled;
    if (!strcmp(field, "planned")) return (long long)f->current.planned;
    if (!strcmp(field, "plan_total")) return (long long)f->plan_total;
    if (!strcmp(field, "use_profile")) return f->use_profile;
    if (!strcmp(field, "frame_qp")) return f->frame_qp;
    if (!strcmp(field, "mbs")) return f->mbs;
    return -1;
}

int gvm_dpi_rc_log2(long long x)
{
    return gvm_rc_log2((uint64_t)x);
}
