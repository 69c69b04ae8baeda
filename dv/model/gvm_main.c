#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gv_model.h"

static void usage(void)
{
    fprintf(stderr,
            "usage: gvm -i in.yuv -W width -H height [-n frames] [-f i420|nv12] [-q qp]\n"
            "           [-o out.264] [-r recon.yuv] [-s slice_max_bytes] [-R ep_reserve]\n"
            "           [-l level_idc] [-t skip_threshold] [-p idr_period] [-d dbf_idc]\n"
            "           [-a alpha_div2] [-b beta_div2] [-c chroma_qp_offset] [-e]\n"
            "           [-B target_bits_per_frame] [-K bucket_bits] [-F fullness_bits]\n"
            "           [-I i_qp_offset] [-L qp_min] [-U qp_max] [-m] [-Q dqp_max] [-N]\n"
            "           [-E] [-C cabac_init_idc]     (-E: CABAC, Main profile)\n"
            "           [-w base|r1|r2|r3|r4|none]  (bin bound rule, r4 unless studied)\n"
            "           [-T target_bits:FRAME]   (new target from FRAME on)\n"
            "           [-J FRAME]                (IDR requested at FRAME)\n"
            "           [-z WIDTHxHEIGHT:FRAME]   (new size from FRAME on, at an IDR)\n"
            "           [-D mb_decisions.csv]\n");
}

static const char *const bin_rule_names[GVM_BIN_RULES] = { "base", "r1", "r2", "r3", "r4", "none" };

static double psnr(const uint8_t *a, int a_stride, const uint8_t *b, int b_stride, int w, int h)
{
    double sum = 0;
    for (int y = 0; y < h; y++)
        for (int x = 0; x < w; x++) {
            double d = (double)a[y * a_stride + x] - b[y * b_stride + x];
            sum += d * d;
        }
    if (sum == 0)
        return 99.0;
    return 10.0 * log10(255.0 * 255.0 * w * h / sum);
}

int main(int argc, char **argv)
{
    const char *in_path = NULL, *out_path = NULL, *rec_path = NULL, *format = "i420", *mb_path = NULL;
    int frames = 1 << 30;
    gvm_config config;
    gvm_stream *stream;
    FILE *in, *out = NULL, *rec = NULL, *mb_log = NULL;
    uint8_t *frame, *cb, *cr;
    int total_bits = 0, coded = 0, failures = 0;
    int new_width = 0, new_height = 0, change_frame = -1;
    int new_target = 0, retarget_frame = -1;
    int idr_frame = -1;

    gvm_config_default(&config);
    for (int i = 1; i < argc; i++) {
        const char *arg = argv[i];
        const char *value = i + 1 < argc ? argv[i + 1] : NULL;
        if (!strcmp(arg, "-e")) {
            config.exhaustive = 1;
            continue;
        }
        if (!strcmp(arg, "-N")) {
            config.inter_enable = 0;
            continue;
        }
        if (!strcmp(arg, "-m")) {
            config.mb_rc = 1;
            continue;
        }
        if (!strcmp(arg, "-E")) {
            config.entropy = GVM_ENTROPY_CABAC;
            continue;
        }
        if (!value || arg[0] != '-' || strlen(arg) != 2) {
            usage();
            return 2;
        }
        i++;
        switch (arg[1]) {
        case 'i': in_path = value; break;
        case 'o': out_path = value; break;
        case 'r': rec_path = value; break;
        case 'D': mb_path = value; break;
        case 'f': format = value; break;
        case 'W': config.width = atoi(value); break;
        case 'H': config.height = atoi(value); break;
        case 'n': frames = atoi(value); break;
        case 'q': config.qp = atoi(value); break;
        case 's': config.slice_max_bytes = atoi(value); break;
        case 'R': config.ep_reserve = atoi(value); break;
        case 'l': config.level_idc = atoi(value); break;
        case 't': config.skip_threshold = atoi(value); break;
        case 'p': config.idr_period = atoi(value); break;
        case 'd': config.dbf_idc = atoi(value); break;
        case 'a': config.dbf_alpha = atoi(value); break;
        case 'b': config.dbf_beta = atoi(value); break;
        case 'c': config.chroma_qp_offset = atoi(value); break;
        case 'B': config.rc_enable = 1; config.target_bits = atoi(value); break;
        case 'K': config.bucket_bits = atoi(value); break;
        case 'F': config.fullness_bits = atoi(value); break;
        case 'I': config.i_qp_offset = atoi(value); break;
        case 'z':
            if (sscanf(value, "%dx%d:%d", &new_width, &new_height, &change_frame) != 3) {
                usage();
                return 2;
            }
            break;
        case 'T':
            if (sscanf(value, "%d:%d", &new_target, &retarget_frame) != 2) {
                usage();
                return 2;
            }
            break;
        case 'J': idr_frame = atoi(value); break;
        case 'Q': config.dqp_max = atoi(value); break;
        case 'C': config.cabac_init_idc = atoi(value); break;
        case 'L': config.qp_min = atoi(value); break;
        case 'U': config.qp_max = atoi(value); break;
        case 'w':
            config.bin_rule = -1;
            for (int r = 0; r < GVM_BIN_RULES; r++)
                if (!strcmp(value, bin_rule_names[r]))
                    config.bin_rule = r;
            if (config.bin_rule < 0) {
                usage();
                return 2;
            }
            break;
        default: usage(); return 2;
        }
    }
    if (!in_path) {
        usage();
        return 2;
    }

    stream = gvm_stream_new();
    if (gvm_stream_configure(stream, &config)) {
        fprintf(stderr, "gvm: bad configuration\n");
        return 2;
    }
    in = fopen(in_path, "rb");
    if (!in) {
        perror(in_path);
        return 2;
    }
    if (out_path && !(out = fopen(out_path, "wb"))) {
        perror(out_path);
        return 2;
    }
    if (rec_path && !(rec = fopen(rec_path, "wb"))) {
        perror(rec_path);
        return 2;
    }
    if (mb_path) {
        if (!(mb_log = fopen(mb_path, "w"))) {
            perror(mb_path);
            return 2;
        }
        fprintf(mb_log, "frame,mb,kind,mb_type,sub_types,qp,qp_delta,cbp,i16_mode,chroma_mode,"
                        "mv_x,mv_y,n_mvd,skip_run,end_run,est_bits,layer_bits,slice,cost,ssd\n");
    }

    {
        int largest_w = config.width > new_width ? config.width : new_width;
        int largest_h = config.height > new_height ? config.height : new_height;
        size_t largest = (size_t)largest_w * largest_h;
        frame = (uint8_t *)malloc(largest * 3 / 2);
        cb = (uint8_t *)malloc(largest / 4);
        cr = (uint8_t *)malloc(largest / 4);
        for (int f = 0; f < frames; f++) {
            int count, stride;
            const uint8_t *bytes;
            double p[3];
            int w, h;
            size_t luma, chroma;

            /* SIZE CHANGE */
            if (f == change_frame) {
                config.width = new_width;
                config.height = new_height;
                if (gvm_stream_configure(stream, &config)) {
                    fprintf(stderr, "gvm: bad size change\n");
                    return 2;
                }
            }
            if (f == retarget_frame) {
                config.target_bits = new_target;
                if (gvm_stream_configure(stream, &config)) {
                    fprintf(stderr, "gvm: bad retarget\n");
                    return 2;
                }
            }
            if (f == idr_frame)
                gvm_stream_force_idr(stream);
            w = config.width;
            h = config.height;
            luma = (size_t)w * h;
            chroma = luma / 4;
            if (fread(frame, 1, luma + 2 * chroma, in) != luma + 2 * chroma)
                break;

            /* SOURCE PLANES */
            if (!strcmp(format, "nv12")) {
                for (size_t k = 0; k < chroma; k++) {
                    cb[k] = frame[luma + 2 * k];
                    cr[k] = frame[luma + 2 * k + 1];
                }
            } else {
                memcpy(cb, frame + luma, chroma);
                memcpy(cr, frame + luma + chroma, chroma);
            }

            gvm_encode_frame(stream, frame, w, cb, cr, w / 2, GVM_FRAME_AUTO);
            bytes = gvm_bytes(stream, &count);
            if (out)
                fwrite(bytes, 1, (size_t)count, out);

            /* RECONSTRUCTION, CROPPED */
            for (int plane = 0; plane < 3; plane++) {
                const uint8_t *r = gvm_recon(stream, plane, &stride);
                const uint8_t *s = plane == 0 ? frame : (plane == 1 ? cb : cr);
                int pw = plane ? w / 2 : w, ph = plane ? h / 2 : h;
                p[plane] = psnr(r, stride, s, pw, pw, ph);
                if (rec)
                    for (int y = 0; y < ph; y++)
                        fwrite(r + y * stride, 1, (size_t)pw, rec);
            }
            if (gvm_bit_mismatch(stream))
                failures++;

            /* PER-MB DECISIONS */
            for (int n = 0; mb_log && n < gvm_num_mbs(stream); n++) {
                const gvm_mb *m = gvm_mb_result(stream, n);
                fprintf(mb_log, "%d,%d,%d,%d,%d%d%d%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%lld,%d\n", f, n,
                        m->kind, m->mb_type, m->sub_type[0], m->sub_type[1], m->sub_type[2], m->sub_type[3], m->qp,
                        m->qp_delta, m->cbp, m->i16_mode, m->chroma_mode, m->mv[0][0], m->mv[0][1], m->n_mvd,
                        m->skip_run, m->end_run, m->est_bits, m->layer_bits, m->slice_index, (long long)m->cost,
                        m->ssd);
            }
            {
                int kinds[8] = { 0 }, oversize = 0, early_skip = 0;
                int plan;
                long long spent, scaled;
                gvm_frame_rc_sums(stream, &plan, &spent, &scaled);
                for (int n = 0; n < gvm_num_mbs(stream); n++) {
                    kinds[gvm_mb_result(stream, n)->kind]++;
                    oversize += gvm_mb_result(stream, n)->oversize;
                    early_skip += gvm_mb_result(stream, n)->early_skip;
                }
                printf("frame %3d %s qp %2d slices %3d bits %8d psnr %6.2f %6.2f %6.2f"
                       " skip %d p16 %d p16x8 %d p8x16 %d p8 %d i4 %d i16 %d pcm %d oversize %d eskip %d"
                       " plan %d mbbits %lld scaled %lld avgqp %d%s\n", f,
                       gvm_frame_was_idr(stream) ? "IDR" : (gvm_frame_is_p(stream) ? "P  " : "I  "),
                       gvm_frame_qp(stream), gvm_frame_slices(stream), 8 * count, p[0], p[1], p[2],
                       kinds[0], kinds[1], kinds[2], kinds[3], kinds[4], kinds[5], kinds[6], kinds[7], oversize, early_skip,
                       plan, spent, scaled, gvm_frame_avg_qp(stream), gvm_bit_mismatch(stream) ? " BIT MISMATCH" : "");
            }
            if (config.entropy == GVM_ENTROPY_CABAC) {
                int slices, worst, mbs, bins, nal_bytes, words, all_words = 0, rejects = 0;
                int cycles_worst = 0, bound_pcm = 0;
                long long sum, cycles_sum = 0;
                gvm_frame_cabac_error(stream, &slices, &sum, &worst);
                for (int i = 0; gvm_frame_slice(stream, i, &mbs, &bins, &nal_bytes, &words); i++)
                    all_words += words;
                for (int n = 0; n < gvm_num_mbs(stream); n++) {
                    const gvm_mb *m = gvm_mb_result(stream, n);
                    rejects += m->bound_rejects;
                    cycles_sum += m->est_cycles;
                    if (m->est_cycles > cycles_worst)
                        cycles_worst = m->est_cycles;
                    bound_pcm += m->bound_pcm;
                }
                printf("cabac %3d slices %3d real minus estimate sum %lld worst %d zero_words %d bound_rejects %d"
                       " cycles_sum %lld cycles_worst %d bound_pcm %d\n",
                       f, slices, sum, worst, all_words, rejects, cycles_sum, cycles_worst, bound_pcm);
            }
            total_bits += 8 * count;
            coded++;
        }
    }
    printf("frames %d bits %d\n", coded, total_bits);
    fclose(in);
    if (out)
        fclose(out);
    if (rec)
        fclose(rec);
    if (mb_log)
        fclose(mb_log);
    free(frame);
    free(cb);
    free(cr);
    gvm_stream_free(stream);
    return failures ? 1 : (coded ? 0 : 1);
}
