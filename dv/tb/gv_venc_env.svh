import "DPI-C" function int unsigned gv_regs_const(input string name);
import "DPI-C" function int unsigned gv_regs_stream_base(input int stream);
import "DPI-C" function int unsigned gv_regs_cfg_size(input int width, input int height);
import "DPI-C" function int unsigned gv_regs_cfg_seq(input int level, input int cqp);
import "DPI-C" function int unsigned gv_regs_cfg_dbf(input int idc, input int alpha, input int beta);
import "DPI-C" function int unsigned gv_regs_cfg_rc(input int unsigned flags, input int qp,
                                                    input int qp_min, input int qp_max);
import "DPI-C" function int unsigned gv_regs_cfg_rc_limit(input int i_offset, input int dqp_max);
import "DPI-C" function int unsigned gv_regs_cfg_slice(input int max_bytes, input int reserve);
import "DPI-C" function int unsigned gv_regs_rec_stride(input int width_mbs);
import "DPI-C" function int unsigned gv_regs_caps_streams(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_caps_job_slots(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_caps_frame_slots(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_state(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_progress_mbs(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_jobs_held(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_jobs_queued(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_records(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_stop_cause(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_cfg_gen(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_cfg_active_gen(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_cfg_result(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_cpl_tag(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_cpl_status(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_cpl_gen(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_cpl_avg_qp(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_cpl_oversize(input int unsigned value);
import "DPI-C" function int unsigned gv_regs_ref_tag(input int unsigned value);

function automatic int unsigned reg_const(string name);
    int unsigned value = gv_regs_const(name);
    if (value == 32'hffff_ffff) $fatal(1, "register header has no %s", name);
    return value;
endfunction

function automatic string status_name(int status);
    case (status)
        0: return "DONE";
        1: return "OVERFLOW";
        2: return "BUS_ERROR";
        3: return "ABORTED";
        4: return "CANCELLED";
        5: return "CONFIG_ERROR";
        default: return $sformatf("STATUS_%0d", status);
    endcase
endfunction

// STREAM CONFIGURATION
class gv_stream_cfg;
    rand int width = 176;
    rand int height = 144;
    rand int level_idc = 30;
    rand int cqp_offset;
    rand int dbf_idc;
    rand int dbf_alpha;
    rand int dbf_beta;
    rand bit cbr;
    rand bit mb_rc;
    rand int qp = 28;
    rand int qp_min = 10;
    rand int qp_max = 51;
    rand int i_qp_offset;
    rand int dqp_max;
    rand int target_bits;
    rand int bucket_bits;
    rand int fullness_bits;
    rand int slice_max_bytes;
    rand int ep_reserve;
    rand int skip_threshold;
    rand int idr_period;
    bit [39:0] ring_base;
    int ring_size;

    // Register fields and the commit checks, so that a drawn configuration commits with RESULT 0
    constraint c_legal {
        width inside {[16:1920]};
        height inside {[16:1920]};
        width % 2 == 0;
        height % 2 == 0;
        ((width + 15) / 16) * ((height + 15) / 16) <= 8704;
        level_idc inside {10, 11, 12, 13, 20, 21, 22, 30, 31, 32, 40, 41, 42, 50, 51, 52};
        qp inside {[0:51]};
        qp_min inside {[0:51]};
        qp_max inside {[0:51]};
        qp_min <= qp_max;
        i_qp_offset >= -32 && i_qp_offset <= 31;
        dqp_max inside {[0:7]};
        target_bits inside {[0:16777215]};
        bucket_bits >= 0;
        fullness_bits >= 0;
        cbr -> target_bits > 0 && bucket_bits > 0 && fullness_bits <= bucket_bits;
        dbf_idc inside {[0:2]};
        dbf_alpha >= -6 && dbf_alpha <= 6;
        dbf_beta >= -6 && dbf_beta <= 6;
        cqp_offset >= -12 && cqp_offset <= 12;
        ep_reserve inside {[0:255]};
        slice_max_bytes inside {[0:65535]};
        slice_max_bytes == 0 || slice_max_bytes >= ep_reserve + 64;
        skip_threshold inside {[0:65535]};
        idr_period inside {[0:65535]};
    }

    function int width_mbs();
        return (width + 15) / 16;
    endfunction

    function int height_mbs();
        return (height + 15) / 16;
    endfunction

    function gv_stream_cfg copy();
        gv_stream_cfg other = new();
        other.width = width;
        other.height = height;
        other.level_idc = level_idc;
        other.cqp_offset = cqp_offset;
        other.dbf_idc = dbf_idc;
        other.dbf_alpha = dbf_alpha;
        other.dbf_beta = dbf_beta;
        other.cbr = cbr;
        other.mb_rc = mb_rc;
        other.qp = qp;
        other.qp_min = qp_min;
        other.qp_max = qp_max;
        other.i_qp_offset = i_qp_offset;
        other.dqp_max = dqp_max;
        other.target_bits = target_bits;
        other.bucket_bits = bucket_bits;
        other.fullness_bits = fullness_bits;
        other.slice_max_bytes = slice_max_bytes;
        other.ep_reserve = ep_reserve;
        other.skip_threshold = skip_threshold;
        other.idr_period = idr_period;
        other.ring_base = ring_base;
        other.ring_size = ring_size;
        return other;
    endfunction
endclass

// JOBS AND RECORDS
class gv_job;
    int        stream;
    int        tag;
    int        frame;           // index into the stream's clip
    int        width;
    int        height;
    int        gen;
    bit [39:0] src_y;
    bit [39:0] src_uv;
    int        src_stride;
    bit [39:0] rec_y;
    bit [39:0] rec_uv;
    int        rec_stride;
    gv_region  regions[$];
    int        expect_status = -1;     // -1: DONE
    int        expect_idr = -1;        // 1: IDR, 0: P, -1: either
    bit        allow[int];
    longint    push_cycle;
    longint    first_access = -1;      // first source read or reconstruction write
    longint    last_write = -1;        // last reconstruction write
    bit        typed;                  // the record carries the dispatched frame type
    bit        was_idr;
    bit        was_p;
    bit        refused;                // a push that met a stop and answered SLVERR
    int        status = -1;            // status of its record, once taken
    longint    record_cycle = -1;      // cycle its record was taken
    gv_stream_cfg cfg;                 // configuration committed when pushed
    rand int   gap;                    // cycles before the host pushes the next job
    int        gap_max;

    constraint c_gap {
        gap inside {[0:gap_max]};
    }
endclass

class gv_record;
    int  tag;
    int  status;
    bit  p_frame;
    bit  idr;
    bit  valid;
    int  gen;
    int  bytes;
    int  offset;
    int  avg_qp;
    int  oversize;
    bit  own_released;
    bit  ref_released;
    int  ref_tag;

    function string text();
        return $sformatf("tag %0d %s %s gen %0d bytes %0d offset %0d qp %0d%s%s", tag,
                         status_name(status), idr ? "IDR" : (p_frame ? "P" : "I"), gen, bytes,
                         offset, avg_qp, own_released ? " own-released" : "",
                         ref_released ? $sformatf(" ref-released %0d", ref_tag) : "");
    endfunction
endclass

`ifdef GV_MODEL
`include "gv_model_check.svh"
`endif

// BUFFER ALLOCATION
// Every buffer is followed by an unmapped guard of 4 KB, so an access that
// runs past a buffer lands outside every region.
class gv_allocator;
    bit [39:0] next_free = 40'h10_0000_0000;
    bit [39:0] placed[$];         // bases a test sets by hand, taken first and with no guard

    function bit [39:0] take(longint unsigned size);
        bit [39:0] base = next_free;
        if (placed.size() > 0) return placed.pop_front();
        next_free = next_free + 40'(((size + 4095) / 4096) * 4096) + 40'h1000;
        return base;
    endfunction
endclass

// PER-STREAM STATE OF THE SCOREBOARD
class gv_stream_state;
    int        stream;
    gv_stream_cfg cfg;           // last committed configuration
    gv_job     pending[$];       // pushed, record not yet popped, push order
    gv_job     reference;        // job whose reconstruction is the reference
    gv_region  ring;
    int        ring_wr;          // end of the last DONE frame
    int        ring_rd;          // host read pointer as last written
    int        consumed[$];      // ring offsets the host may advance to
    int        done_frames;
    int        done_since_reset;
    longint    bytes_since_reset;
    int        records;
    int        status_count[int];
    int        slice_nals;        // slice NAL units of DONE frames
    int        oversize_nals;     // OVERSIZE summed over DONE records
    int        fewest_slices;     // fewest slices in one DONE frame
    int        ep_bytes;          // emulation prevention bytes of DONE frames
    int        last_mb_slices;    // DONE P frames whose last slice holds only the last macroblock
    bit        qp_seen[int];      // AVG_QP values of DONE records
    int        stream_fd = 0;
    int        recon_fd = 0;
    int        next_tag;
    bit        expect_idr;
endclass

class gv_scoreboard;
    gv_axi_mem       mem;
    gv_stream_state  streams[int];
    string           outdir = "build";
    int              manifest_fd;
    int              config_fd;
    bit              inter_enable = 1;  // 0 in the intra-only build
    int              errors;
    int              records;
    int              max_frame_bytes;

    covergroup cg_record with function sample(int status, bit p_frame, bit idr, int width_class,
                                              int stream);
        cp_status: coverpoint status {
            bins done         = {0};
            bins overflow     = {1};
            bins bus_error    = {2};
            bins aborted      = {3};
            bins cancelled    = {4};
            bins config_error = {5};
        }
        cp_type: coverpoint {p_frame, idr} {
            bins idr = {2'b01};
            bins p   = {2'b10};
            bins none = {2'b00};
        }
        cp_width: coverpoint width_class {
            bins one_mb   = {1};
            bins two_mbs  = {2};
            bins narrow   = {3};
            bins wide     = {4};
            bins cropped  = {5};
        }
        cp_stream: coverpoint stream {
            bins first = {0};
            bins other = {[1:15]};
        }
        cp_stream_each: coverpoint stream {
            bins stream[] = {[0:15]};
        }
        x_status_type: cross cp_status, cp_type;
        x_width_type: cross cp_width, cp_type;
        x_status_stream: cross cp_status, cp_stream_each;
    endgroup

    // 0: the frame ends inside the ring, 1: exactly at its end, 2: it wraps to the start
    covergroup cg_ring with function sample(int ending);
        cp_end: coverpoint ending {
            bins before_end = {0};
            bins at_end     = {1};
            bins wrapping   = {2};
        }
    endgroup

`ifdef GV_MODEL
    gv_model_check model;
    bit            model_compare = 1;
`endif

    function new(gv_axi_mem mem, string outdir);
        this.mem = mem;
        this.outdir = outdir;
        cg_record = new();
        cg_ring = new();
`ifdef GV_MODEL
        model = new(mem);
`endif
    endfunction

    // With quiet set, faults are only counted, for the self-test.
    bit    quiet;
    string quiet_faults[$];

    function void fault(string text);
        errors++;
        if (quiet) begin
            quiet_faults.push_back(text);
            $display("scoreboard: expected fault: %s", text);
        end
        else $error("scoreboard: %s", text);
    endfunction

    function void open();
        manifest_fd = $fopen({outdir, "/frames.txt"}, "w");
        if (manifest_fd == 0) $fatal(1, "cannot write %s/frames.txt", outdir);
        config_fd = $fopen({outdir, "/configs.txt"}, "w");
        if (config_fd == 0) $fatal(1, "cannot write %s/configs.txt", outdir);
    endfunction

    function gv_stream_state state(int stream);
        if (!streams.exists(stream)) begin
            gv_stream_state s = new();
            s.stream = stream;
            streams[stream] = s;
        end
        return streams[stream];
    endfunction

    function int width_class(int width, int height);
        if (width % 16 != 0 || height % 16 != 0) return 5;
        if (width == 16) return 1;
        if (width == 32) return 2;
        if (width <= 64) return 3;
        return 4;
    endfunction

    function void retire(gv_job job);
        foreach (job.regions[i]) job.regions[i].active = 0;
    endfunction

    // Output files are opened on the first DONE frame of a stream.
    function void open_stream_files(gv_stream_state s);
        if (s.stream_fd != 0) return;
        s.stream_fd = $fopen($sformatf("%s/stream%0d.264", outdir, s.stream), "wb");
        s.recon_fd = $fopen($sformatf("%s/recon%0d.yuv", outdir, s.stream), "wb");
        if (s.stream_fd == 0 || s.recon_fd == 0) $fatal(1, "cannot write into %s", outdir);
    endfunction

    // A DONE frame must leave one byte of the ring free. The host read pointer
    // is taken as last written, which can only give the frame more room than
    // the output DMA saw.
    function void check_ring_room(gv_stream_state s, gv_record record);
        int size = s.ring.size;
        int room = int'((longint'(s.ring_rd) - record.offset - 1 + 2 * longint'(size)) % size);
        if (record.bytes > room)
            fault($sformatf("stream %0d tag %0d: %0d bytes from ring offset %0d reach the read pointer %0d (room %0d of %0d)",
                            s.stream, record.tag, record.bytes, record.offset, s.ring_rd, room,
                            size));
    endfunction

    function void extract_bitstream(gv_stream_state s, gv_record record,
                                    ref byte unsigned bytes[$]);
        int size = s.ring.size;
        check_ring_room(s, record);
        if (record.offset != s.ring_wr)
            fault($sformatf("stream %0d tag %0d starts at ring offset %0d, expected %0d", s.stream,
                            record.tag, record.offset, s.ring_wr));
        if (record.bytes <= 0 || record.bytes >= size)
            fault($sformatf("stream %0d tag %0d: %0d bytes in a ring of %0d", s.stream, record.tag,
                            record.bytes, size));
        cg_ring.sample(record.offset + record.bytes < size ? 0 : record.offset + record.bytes == size ? 1 : 2);
        for (int i = 0; i < record.bytes; i++) begin
            bit [39:0] a = s.ring.base + 40'((record.offset + i) % size);
            if (!mem.written(a)) begin
                fault($sformatf("stream %0d tag %0d: ring byte %0d never written", s.stream,
                                record.tag, i));
                break;
            end
            $fwrite(s.stream_fd, "%c", mem.peek(a));
            bytes.push_back(mem.peek(a));
        end
        s.ring_wr = (record.offset + record.bytes) % size;
        s.ring.ring_wr = s.ring_wr;
        s.consumed.push_back(s.ring_wr);
    endfunction

    // first_mb_in_slice of the slice whose header starts at byte start
    function int slice_first_mb(byte unsigned bytes[$], int start);
        int pos = 0;
        int zeros = 0;
        int value = 0;
        while (start + pos / 8 < bytes.size() && zeros < 16 &&
               ((bytes[start + pos / 8] >> (7 - pos % 8)) & 1) == 0) begin
            zeros++;
            pos++;
        end
        pos++;
        for (int k = 0; k < zeros; k++) begin
            if (start + pos / 8 < bytes.size())
                value = (value << 1) | ((bytes[start + pos / 8] >> (7 - pos % 8)) & 1);
            pos++;
        end
        return (1 << zeros) - 1 + value;
    endfunction

    function void tally_frame(gv_stream_state s, gv_record record, byte unsigned bytes[$], int mbs);
        int count = 0;
        int last = -1;
        for (int i = 0; i + 4 < bytes.size(); i++)
            if (bytes[i] == 0 && bytes[i + 1] == 0 && bytes[i + 2] == 0 && bytes[i + 3] == 1 &&
                (bytes[i + 4] & 8'h1f) inside {1, 5}) begin
                count++;
                last = i + 5;
            end
        if (record.p_frame && last >= 0 && slice_first_mb(bytes, last) == mbs - 1) s.last_mb_slices++;
        for (int i = 0; i + 2 < bytes.size(); i++)
            if (bytes[i] == 0 && bytes[i + 1] == 0 && bytes[i + 2] == 3) s.ep_bytes++;
        if (s.slice_nals == 0 || count < s.fewest_slices) s.fewest_slices = count;
        s.slice_nals += count;
        s.oversize_nals += record.oversize;
        s.qp_seen[record.avg_qp] = 1;
    endfunction

    function void dump_recon(gv_stream_state s, gv_job job);
        int wmb = (job.width + 15) / 16;
        int hmb = (job.height + 15) / 16;
        int missing = 0;
        for (int y = 0; y < 16 * hmb; y++)
            for (int x = 0; x < 16 * wmb; x++)
                if (!mem.written(job.rec_y + 40'(y * job.rec_stride + x))) missing++;
        for (int y = 0; y < 8 * hmb; y++)
            for (int x = 0; x < 16 * wmb; x++)
                if (!mem.written(job.rec_uv + 40'(y * job.rec_stride + x))) missing++;
        if (missing > 0)
            fault($sformatf("stream %0d tag %0d: %0d reconstruction bytes never written", s.stream,
                            job.tag, missing));
        for (int y = 0; y < job.height; y++)
            for (int x = 0; x < job.width; x++)
                $fwrite(s.recon_fd, "%c", mem.peek(job.rec_y + 40'(y * job.rec_stride + x)));
        for (int plane = 0; plane < 2; plane++)
            for (int y = 0; y < job.height / 2; y++)
                for (int x = 0; x < job.width / 2; x++)
                    $fwrite(s.recon_fd, "%c",
                            mem.peek(job.rec_uv + 40'(y * job.rec_stride + 2 * x + plane)));
    endfunction

    function void pushed(gv_job job);
        gv_stream_state s = state(job.stream);
        s.pending.push_back(job);
    endfunction

    // One record a job, in push order, with the generation latched at push.
    function void completed(int stream, gv_record record);
        gv_stream_state s = state(stream);
        gv_job job;
        byte unsigned bytes[$];
        records++;
        s.records++;
        if (s.pending.size() == 0) begin
            fault($sformatf("stream %0d: record with no job outstanding: %s", stream, record.text()));
            return;
        end
        job = s.pending.pop_front();
        if (record.tag != job.tag) begin
            fault($sformatf("stream %0d: record for tag %0d, expected tag %0d", stream, record.tag,
                            job.tag));
            return;
        end
        if (record.gen != (job.gen & 255))
            fault($sformatf("stream %0d tag %0d: generation %0d, pushed under %0d", stream, job.tag,
                            record.gen, job.gen));
        if (job.expect_status >= 0 && record.status != job.expect_status &&
            !job.allow.exists(record.status))
            fault($sformatf("stream %0d: %s, expected %s", stream, record.text(),
                            status_name(job.expect_status)));
        if (job.expect_status < 0 && record.status != 0 && !job.allow.exists(record.status))
            fault($sformatf("stream %0d: %s, expected DONE", stream, record.text()));
        job.typed = record.status <= 3;
        job.status = record.status;
        job.record_cycle = mem.cycle;
        job.was_idr = record.idr;
        job.was_p = record.p_frame;
        if (s.status_count.exists(record.status)) s.status_count[record.status]++;
        else s.status_count[record.status] = 1;
        cg_record.sample(record.status, record.p_frame, record.idr, width_class(job.width,
                         job.height), stream);

        // buffer release
        if (record.ref_released) begin
            if (s.reference == null)
                fault($sformatf("stream %0d tag %0d releases a reference that does not exist",
                                stream, job.tag));
            else begin
                if (record.ref_tag != s.reference.tag)
                    fault($sformatf("stream %0d tag %0d releases reference %0d, expected %0d",
                                    stream, job.tag, record.ref_tag, s.reference.tag));
                retire(s.reference);
                s.reference = null;
            end
        end
        if (record.status == 0) begin
            if (record.own_released) fault($sformatf("stream %0d tag %0d DONE releases its own buffer",
                                                     stream, job.tag));
            if (s.reference != null)
                fault($sformatf("stream %0d tag %0d DONE keeps reference %0d", stream, job.tag,
                                s.reference.tag));
            if (s.expect_idr && !record.idr)
                fault($sformatf("stream %0d tag %0d is not an IDR after a dropped IDR or a stop",
                                stream, job.tag));
            if (inter_enable && !record.idr && !record.p_frame && !s.expect_idr)
                fault($sformatf("stream %0d tag %0d: DONE with neither IDR nor P", stream, job.tag));
            if (!inter_enable && record.p_frame)
                fault($sformatf("stream %0d tag %0d: P frame from the intra-only build", stream,
                                job.tag));
            if (record.idr && record.p_frame)
                fault($sformatf("stream %0d tag %0d: both IDR and P", stream, job.tag));
            if (job.expect_idr == 1 && !record.idr)
                fault($sformatf("stream %0d tag %0d: P frame where an IDR was due", stream, job.tag));
            if (job.expect_idr == 0 && inter_enable && !record.p_frame)
                fault($sformatf("stream %0d tag %0d: not a P frame", stream, job.tag));
            if (job.expect_idr == 0 && !inter_enable && record.idr)
                fault($sformatf("stream %0d tag %0d: IDR where an I frame was due", stream, job.tag));
            s.expect_idr = 0;
            foreach (job.regions[i])
                if (job.regions[i].kind == REGION_SOURCE) begin
                    gv_region region = job.regions[i];
                    longint unread = region.first_unread();
                    if (unread >= 0)
                        fault($sformatf("stream %0d tag %0d: source plane %s (%0d x %0d) not read in full, %0d bytes read, first unread row %0d byte %0d",
                                        stream, job.tag, region.name, region.row_bytes, region.rows,
                                        region.visible_bytes_read, unread / region.row_bytes,
                                        unread % region.row_bytes));
                    region.visible_read.delete();
                    region.active = 0;
                end
            s.reference = job;
            s.done_frames++;
            s.done_since_reset++;
            s.bytes_since_reset += record.bytes;
            if (record.bytes > max_frame_bytes) max_frame_bytes = record.bytes;
            open_stream_files(s);
            extract_bitstream(s, record, bytes);
            tally_frame(s, record, bytes, ((job.width + 15) / 16) * ((job.height + 15) / 16));
            dump_recon(s, job);
`ifdef GV_MODEL
            if (job.cfg != null && model_compare) model.check_frame(job, record, bytes);
            else model.rc_skip(stream);
`endif
            $fwrite(manifest_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", stream,
                    job.tag, job.frame, job.width, job.height, record.idr, record.p_frame,
                    record.bytes, record.avg_qp, record.gen, record.oversize,
                    (job.cfg != null) ? job.cfg.slice_max_bytes : 0);
            // The header check compares every slice of the frame with this line.
            if (job.cfg != null)
                $fwrite(config_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
                        stream, job.tag, job.width, job.height, job.cfg.level_idc,
                        job.cfg.cqp_offset, job.cfg.cbr, job.cfg.qp, job.cfg.qp_min,
                        job.cfg.qp_max, job.cfg.i_qp_offset, job.cfg.dbf_idc, job.cfg.dbf_alpha,
                        job.cfg.dbf_beta, record.avg_qp, record.idr, record.p_frame,
                        job.cfg.cbr && job.cfg.mb_rc);
        end else begin
            if (!record.own_released)
                fault($sformatf("stream %0d: %s does not release its own buffer", stream,
                                record.text()));
            if (record.bytes != 0)
                fault($sformatf("stream %0d: %s reports bytes", stream, record.text()));
`ifdef GV_MODEL
            if (record.status >= 1 && record.status <= 3) model.frame_lost(stream);
`endif
            if (record.status == 1 && record.idr) s.expect_idr = 1;
            if (record.status == 2 || record.status == 3) begin
                s.expect_idr = 1;
`ifdef GV_MODEL
                model.stop(stream);
`endif
            end
            if ((record.status == 4 || record.status == 5) && (record.p_frame || record.idr))
                fault($sformatf("stream %0d: %s carries a frame type", stream, record.text()));
            retire(job);
        end
    endfunction

    // A stream reset clears the ring pointers and counters once every record
    // of the jobs pushed before it has been popped.
    function void stream_reset(int stream);
        gv_stream_state s = state(stream);
        s.ring_wr = 0;
        s.ring_rd = 0;
        s.consumed.delete();
        if (s.ring != null) begin
            s.ring.ring_rd = 0;
            s.ring.ring_wr = 0;
        end
        s.expect_idr = 1;
        s.done_since_reset = 0;
        s.bytes_since_reset = 0;
`ifdef GV_MODEL
        model.reset(stream);
`endif
    endfunction

    // A drained stop has released the reference. A stop that wrote no record
    // shows this only as REF.VALID 0, so the reference is dropped here.
    function void stop_drained(int stream);
        gv_stream_state s = state(stream);
        if (s.reference != null) retire(s.reference);
        s.reference = null;
    endfunction

    // A block reset drops every job and record, the references and the ring
    // pointers, so the next frame of every stream is an IDR.
    function void reset_all();
        foreach (streams[i]) begin
            gv_stream_state s = streams[i];
            foreach (s.pending[j]) retire(s.pending[j]);
            s.pending.delete();
            if (s.reference != null) retire(s.reference);
            s.reference = null;
            s.ring_wr = 0;
            s.ring_rd = 0;
            s.consumed.delete();
            if (s.ring != null) begin
                s.ring.ring_rd = 0;
                s.ring.ring_wr = 0;
            end
            s.expect_idr = 1;
`ifdef GV_MODEL
            model.restart(i);
`endif
            s.done_since_reset = 0;
            s.bytes_since_reset = 0;
        end
    endfunction

    function void final_check();
        foreach (streams[i]) begin
            gv_stream_state s = streams[i];
            if (s.pending.size() != 0)
                fault($sformatf("stream %0d: %0d jobs never completed (first tag %0d)", i,
                                s.pending.size(), s.pending[0].tag));
            if (s.stream_fd != 0) begin
                $fclose(s.stream_fd);
                $fclose(s.recon_fd);
            end
        end
        if (manifest_fd != 0) $fclose(manifest_fd);
        if (config_fd != 0) $fclose(config_fd);
    endfunction
endclass

// HOST AGENT
class gv_venc_host;
    gv_axil_master master;
    gv_axi_mem     mem;
    gv_scoreboard  board;
    gv_allocator   alloc;
    virtual gv_axil_if vif;

    int errors;
    int drain_delay_min = 10;
    int drain_delay_max = 200;
    bit use_irq = 1;
    int irq_events;
    int error_events[int];
    int epoch;                    // raised by every block reset
    int drains_dropped;           // pointer writes given up because a block reset came first
    bit [1:0] error_next_source;  // response planted on the next job's source reads
    bit [1:0] error_next_recon;   // response planted on the next job's reconstruction writes
    // One row of a plane of the stream's next job (0 source luma, 1 source chroma, 2 and 3
    // the reconstruction planes) answered error_next_resp once, to ARID 0 or AWID 2
    int       error_next_plane[int];
    int       error_next_row[int];
    bit [1:0] error_next_resp[int];
    gv_error_range last_planted[int];
    int       next_src_stride;    // source stride of the next job, 0 for the smallest
    event record_seen;
    std::semaphore service;            // held while one record is read and popped

    // clips, one per stream
    string clip_path[int];
    int    clip_width[int];
    int    clip_height[int];
    int    clip_frames[int];

    function new(gv_axil_master master, gv_axi_mem mem, gv_scoreboard board);
        this.master = master;
        this.vif = master.vif;
        this.mem = mem;
        this.board = board;
        alloc = new();
        service = new(1);
    endfunction

    function void fault(string text);
        errors++;
        $error("host: %s", text);
    endfunction

    function int unsigned sreg(int stream, string name);
        return gv_regs_stream_base(stream) + reg_const(name);
    endfunction

    // REGISTER ACCESS
    task write_reg(int unsigned addr, int unsigned data, bit [1:0] expect_resp = RESP_OKAY,
                   string what = "");
        bit [1:0] resp;
        master.write(addr[15:0], data, resp);
        if (resp != expect_resp)
            fault($sformatf("write %s (%h) = %h answered %0d, expected %0d", what, addr, data, resp,
                            expect_resp));
    endtask

    task read_reg(int unsigned addr, output int unsigned data, input bit [1:0] expect_resp = RESP_OKAY,
                  input string what = "");
        bit [1:0] resp;
        bit [31:0] value;
        master.read(addr[15:0], value, resp);
        data = value;
        if (resp != expect_resp)
            fault($sformatf("read %s (%h) answered %0d, expected %0d", what, addr, resp,
                            expect_resp));
    endtask

    task swrite(int stream, string name, int unsigned data, bit [1:0] expect_resp = RESP_OKAY);
        write_reg(sreg(stream, name), data, expect_resp, name);
    endtask

    task sread(int stream, string name, output int unsigned data);
        read_reg(sreg(stream, name), data, RESP_OKAY, name);
    endtask

    // CONFIGURATION
    task write_shadow(int stream, gv_stream_cfg cfg, bit [1:0] expect_resp = RESP_OKAY);
        int unsigned flags = (cfg.cbr ? reg_const("GV_CFG_RC_CBR") : 0) |
                             (cfg.mb_rc ? reg_const("GV_CFG_RC_MB_RC") : 0);
        swrite(stream, "GV_S_CFG_SIZE", gv_regs_cfg_size(cfg.width, cfg.height), expect_resp);
        swrite(stream, "GV_S_CFG_SEQ", gv_regs_cfg_seq(cfg.level_idc, cfg.cqp_offset), expect_resp);
        swrite(stream, "GV_S_CFG_DBF", gv_regs_cfg_dbf(cfg.dbf_idc, cfg.dbf_alpha, cfg.dbf_beta),
               expect_resp);
        swrite(stream, "GV_S_CFG_RC", gv_regs_cfg_rc(flags, cfg.qp, cfg.qp_min, cfg.qp_max),
               expect_resp);
        swrite(stream, "GV_S_CFG_RC_LIMIT", gv_regs_cfg_rc_limit(cfg.i_qp_offset, cfg.dqp_max),
               expect_resp);
        swrite(stream, "GV_S_CFG_TARGET", cfg.target_bits, expect_resp);
        swrite(stream, "GV_S_CFG_BUCKET", cfg.bucket_bits, expect_resp);
        swrite(stream, "GV_S_CFG_FULLNESS", cfg.fullness_bits, expect_resp);
        swrite(stream, "GV_S_CFG_SLICE", gv_regs_cfg_slice(cfg.slice_max_bytes, cfg.ep_reserve),
               expect_resp);
        swrite(stream, "GV_S_CFG_SKIP", cfg.skip_threshold, expect_resp);
        swrite(stream, "GV_S_CFG_IDR_PERIOD", cfg.idr_period, expect_resp);
        swrite(stream, "GV_S_CFG_RING_BASE_LO", cfg.ring_base[31:0], expect_resp);
        swrite(stream, "GV_S_CFG_RING_BASE_HI", 32'(cfg.ring_base[39:32]), expect_resp);
        swrite(stream, "GV_S_CFG_RING_SIZE", cfg.ring_size, expect_resp);
    endtask

    // Returns the check result of the commit. The ring is allocated here
    // when the configuration has none yet.
    task commit(int stream, gv_stream_cfg cfg, output int result, input int expect_result = 0);
        gv_stream_state s = board.state(stream);
        int unsigned status;
        int unsigned gen_before;
        if (cfg.ring_size > 0 && cfg.ring_base == 0) begin
            cfg.ring_base = alloc.take(cfg.ring_size);
        end
        sread(stream, "GV_S_CFG_STATUS", status);
        gen_before = gv_regs_cfg_gen(status);
        write_shadow(stream, cfg);
        swrite(stream, "GV_S_CMD", reg_const("GV_CMD_COMMIT"));
        sread(stream, "GV_S_CFG_STATUS", status);
        result = gv_regs_cfg_result(status);
        if (gv_regs_cfg_gen(status) != ((gen_before + 1) & 255))
            fault($sformatf("stream %0d: GEN %0d after COMMIT, was %0d", stream,
                            gv_regs_cfg_gen(status), gen_before));
        if (result != expect_result)
            fault($sformatf("stream %0d: COMMIT result %0d, expected %0d", stream, result,
                            expect_result));
        if (result == 0) begin
            if (s.ring == null || s.ring.base != cfg.ring_base || s.ring.size != cfg.ring_size) begin
                if (s.ring != null) s.ring.active = 0;
                s.ring = mem.add_region($sformatf("ring%0d", stream), REGION_RING, cfg.ring_base,
                                        cfg.ring_size, stream);
                s.ring.ring_guard = 1;
                s.ring_wr = 0;
                s.ring_rd = 0;
                s.consumed.delete();
            end
            s.cfg = cfg.copy();
        end
    endtask

    task enable(int stream, bit on = 1, bit [1:0] expect_resp = RESP_OKAY);
        swrite(stream, "GV_S_ENABLE", on ? reg_const("GV_ENABLE") : 0, expect_resp);
    endtask

    task enable_irq(int unsigned mask);
        write_reg(reg_const("GV_REG_IRQ_ENABLE"), mask, RESP_OKAY, "IRQ_ENABLE");
    endtask

    // JOBS
    // Allocates fresh source and reconstruction buffers, loads the source
    // frame from the stream's clip and pushes the job.
    // With may_refuse set, a push that meets a stop of the stream may answer SLVERR, and the job
    // then comes back with refused set and nothing queued.
    // With stage_only set the job is staged and JOB_PUSH is left to the caller,
    // which hands the job to pushed() once its push is answered OKAY.
    task push(int stream, int frame, output gv_job job, input bit [1:0] expect_resp = RESP_OKAY,
              input int width = -1, input int height = -1, input bit may_refuse = 0,
              input bit stage_only = 0);
        gv_stream_state s = board.state(stream);
        gv_region region;
        int unsigned cfg_status;
        int w = (width > 0) ? width : s.cfg.width;
        int h = (height > 0) ? height : s.cfg.height;
        int stride = (next_src_stride > 0) ? next_src_stride : ((w + 63) / 64) * 64;
        int rec_stride = gv_regs_rec_stride((w + 15) / 16);
        int hmb = (h + 15) / 16;

        job = new();
        job.stream = stream;
        job.tag = s.next_tag;
        job.frame = frame;
        job.width = w;
        job.height = h;
        job.src_stride = stride;
        job.rec_stride = rec_stride;
        job.src_y = alloc.take(stride * h);
        job.src_uv = alloc.take(stride * h / 2);
        job.rec_y = alloc.take(rec_stride * 16 * hmb);
        job.rec_uv = alloc.take(rec_stride * 8 * hmb);

        region = mem.add_region($sformatf("s%0d.t%0d.src_y", stream, job.tag), REGION_SOURCE,
                                job.src_y, stride * h, stream);
        mem.add_plane(region, w, h, stride);
        job.regions.push_back(region);
        region = mem.add_region($sformatf("s%0d.t%0d.src_uv", stream, job.tag), REGION_SOURCE,
                                job.src_uv, stride * h / 2, stream);
        mem.add_plane(region, w, h / 2, stride);
        job.regions.push_back(region);
        region = mem.add_region($sformatf("s%0d.t%0d.rec_y", stream, job.tag), REGION_RECON,
                                job.rec_y, rec_stride * 16 * hmb, stream);
        mem.add_plane(region, 16 * ((w + 15) / 16), 16 * hmb, rec_stride);
        job.regions.push_back(region);
        region = mem.add_region($sformatf("s%0d.t%0d.rec_uv", stream, job.tag), REGION_RECON,
                                job.rec_uv, rec_stride * 8 * hmb, stream);
        mem.add_plane(region, 16 * ((w + 15) / 16), 8 * hmb, rec_stride);
        job.regions.push_back(region);
        load_frame(stream, frame, job);
        // The error sits on the last luma row, so it lands late in the frame.
        if (error_next_source != RESP_OKAY)
            mem.add_error(job.src_y + 40'(stride * (h - 1)), stride, error_next_source, 1, 0, 1);
        if (error_next_recon != RESP_OKAY)
            mem.add_error(job.rec_y, rec_stride * 16 * hmb, error_next_recon, 0, 1, 1);
        last_planted[stream] = null;
        if (error_next_plane.exists(stream)) begin
            int plane = error_next_plane[stream];
            bit [39:0] bases[4] = '{job.src_y, job.src_uv, job.rec_y, job.rec_uv};
            int strides[4] = '{stride, stride, rec_stride, rec_stride};
            bit is_read = plane < 2;
            last_planted[stream] = mem.plant_error(bases[plane] + 40'(strides[plane] * error_next_row[stream]),
                                                   strides[plane], error_next_resp[stream], is_read,
                                                   !is_read, 1, is_read ? 0 : 2);
            error_next_plane.delete(stream);
        end
        error_next_source = RESP_OKAY;
        error_next_recon = RESP_OKAY;
        next_src_stride = 0;

        swrite(stream, "GV_S_JOB_SRC_Y_LO", job.src_y[31:0]);
        swrite(stream, "GV_S_JOB_SRC_Y_HI", 32'(job.src_y[39:32]));
        swrite(stream, "GV_S_JOB_SRC_UV_LO", job.src_uv[31:0]);
        swrite(stream, "GV_S_JOB_SRC_UV_HI", 32'(job.src_uv[39:32]));
        swrite(stream, "GV_S_JOB_SRC_STRIDE", stride);
        swrite(stream, "GV_S_JOB_REC_Y_LO", job.rec_y[31:0]);
        swrite(stream, "GV_S_JOB_REC_Y_HI", 32'(job.rec_y[39:32]));
        swrite(stream, "GV_S_JOB_REC_UV_LO", job.rec_uv[31:0]);
        swrite(stream, "GV_S_JOB_REC_UV_HI", 32'(job.rec_uv[39:32]));
        swrite(stream, "GV_S_JOB_TAG", job.tag);
        sread(stream, "GV_S_CFG_STATUS", cfg_status);
        job.gen = gv_regs_cfg_gen(cfg_status);
        job.push_cycle = mem.cycle;
        if (s.cfg != null) job.cfg = s.cfg.copy();
        if (stage_only) return;
        if (may_refuse) begin
            bit [1:0] resp;
            master.write(16'(sreg(stream, "GV_S_JOB_PUSH")), 1, resp);
            job.refused = resp == RESP_SLVERR;
            if (resp != RESP_OKAY && resp != RESP_SLVERR)
                fault($sformatf("stream %0d: JOB_PUSH answered %0d", stream, resp));
        end else begin
            swrite(stream, "GV_S_JOB_PUSH", 1, expect_resp);
        end
        if (expect_resp == RESP_OKAY && !job.refused) begin
            s.next_tag++;
            board.pushed(job);
        end else begin
            foreach (job.regions[i]) job.regions[i].active = 0;
        end
    endtask

    function void pushed(gv_job job);
        board.state(job.stream).next_tag++;
        board.pushed(job);
    endfunction

    // The clip file is NV12, frames back to back at the clip's own size.
    // A job smaller than the clip takes the top-left part of each frame.
    function void load_frame(int stream, int frame, gv_job job);
        int fd;
        int cw = clip_width[stream];
        int ch = clip_height[stream];
        longint frame_bytes = longint'(cw) * ch * 3 / 2;
        int value;
        if (!clip_path.exists(stream)) $fatal(1, "no clip for stream %0d", stream);
        if (job.width > cw || job.height > ch)
            $fatal(1, "job %0dx%0d larger than clip %0dx%0d", job.width, job.height, cw, ch);
        fd = $fopen(clip_path[stream], "rb");
        if (fd == 0) $fatal(1, "cannot read clip %s", clip_path[stream]);
        void'($fseek(fd, longint'(frame % clip_frames[stream]) * frame_bytes, 0));
        for (int y = 0; y < ch; y++)
            for (int x = 0; x < cw; x++) begin
                value = $fgetc(fd);
                if (value < 0) $fatal(1, "clip %s ends early", clip_path[stream]);
                if (y < job.height && x < job.width)
                    mem.poke(job.src_y + 40'(y * job.src_stride + x), value[7:0]);
            end
        for (int y = 0; y < ch / 2; y++)
            for (int x = 0; x < cw; x++) begin
                value = $fgetc(fd);
                if (value < 0) $fatal(1, "clip %s ends early", clip_path[stream]);
                if (y < job.height / 2 && x < job.width)
                    mem.poke(job.src_uv + 40'(y * job.src_stride + x), value[7:0]);
            end
        $fclose(fd);

        // Host memory right of WIDTH holds whatever it holds. A pattern unlike
        // the picture goes there so that a sample taken from it shows up.
        for (int y = 0; y < job.height; y++)
            for (int x = job.width; x < job.src_stride; x++) begin
                mem.poke(job.src_y + 40'(y * job.src_stride + x), 8'(x * 37 + y * 11));
                if (y < job.height / 2)
                    mem.poke(job.src_uv + 40'(y * job.src_stride + x), 8'(x * 53 + y * 7));
            end
    endfunction

    // COMPLETIONS
    task pop_all(int stream);
        int unsigned head;
        int unsigned value;
        gv_record record;
        forever begin
            service.get();
            sread(stream, "GV_S_CPL_HEAD", head);
            if ((head & reg_const("GV_CPL_VALID")) == 0) begin
                service.put();
                break;
            end
            record = new();
            record.valid = 1;
            record.tag = gv_regs_cpl_tag(head);
            record.status = gv_regs_cpl_status(head);
            record.p_frame = (head & reg_const("GV_CPL_P_FRAME")) != 0;
            record.idr = (head & reg_const("GV_CPL_IDR")) != 0;
            record.gen = gv_regs_cpl_gen(head);
            sread(stream, "GV_S_CPL_BYTES", value);
            record.bytes = value;
            sread(stream, "GV_S_CPL_OFFSET", value);
            record.offset = value;
            sread(stream, "GV_S_CPL_INFO", value);
            record.avg_qp = gv_regs_cpl_avg_qp(value);
            record.oversize = gv_regs_cpl_oversize(value);
            record.own_released = (value & reg_const("GV_CPL_OWN_RELEASED")) != 0;
            record.ref_released = (value & reg_const("GV_CPL_REF_RELEASED")) != 0;
            sread(stream, "GV_S_CPL_REF_TAG", value);
            record.ref_tag = gv_regs_ref_tag(value);
            $display("[%0d] stream %0d record %s", mem.cycle, stream, record.text());
            board.completed(stream, record);
            swrite(stream, "GV_S_CPL_POP", 1);
            service.put();
            ->record_seen;
        end
    endtask

    // Interrupt service: read the status, clear what was seen, then pop. A
    // record that lands after the clear sets its bit again, so none is lost.
    task irq_service();
        int unsigned status;
        forever begin
            @(posedge vif.clk);
            if (!vif.rst_n) continue;
            if (!irq_line()) continue;
            irq_events++;
            read_reg(reg_const("GV_REG_IRQ_STATUS"), status, RESP_OKAY, "IRQ_STATUS");
            if (status == 0) continue;
            write_reg(reg_const("GV_REG_IRQ_STATUS"), status, RESP_OKAY, "IRQ_STATUS");
            for (int s = 0; s < 16; s++) begin
                if (status[16 + s]) error_events[s] = error_events.exists(s) ? error_events[s] + 1 : 1;
                if (status[s]) pop_all(s);
            end
        end
    endtask

    function bit irq_line();
        return vif.irq === 1'b1;
    endfunction

    // Polling stands in for the interrupt when a test leaves it disabled.
    task poll_service(int period = 500);
        forever begin
            repeat (period) @(posedge vif.clk);
            if (!vif.rst_n) continue;
            foreach (board.streams[s])
                if (board.streams[s].pending.size() > 0) pop_all(s);
        end
    endtask

    // RING DRAINING
    // The host frees ring space some time after each frame has been copied
    // out, at a random rate.
    task drain(int stream);
        gv_stream_state s = board.state(stream);
        forever begin
            int start_epoch;
            @(posedge vif.clk);
            if (s.consumed.size() == 0 || !vif.rst_n) continue;
            start_epoch = epoch;
            repeat (gv_rng::range(drain_delay_min, drain_delay_max)) @(posedge vif.clk);

            // The epoch is checked with the register bus held, because a block reset takes the
            // bus as well. An offset of the ring before the reset is then never written after it.
            master.bus.get();
            if (epoch != start_epoch) drains_dropped++;
            if (s.consumed.size() != 0 && epoch == start_epoch && vif.rst_n) begin
                bit [1:0] resp;
                s.ring_rd = s.consumed.pop_front();
                s.ring.ring_rd = s.ring_rd;
                master.write_held(16'(sreg(stream, "GV_S_RING_RD_PTR")), s.ring_rd, resp);
                if (resp != RESP_OKAY)
                    fault($sformatf("stream %0d: RING_RD_PTR = %0d answered %0d", stream, s.ring_rd,
                                    resp));
            end
            master.bus.put();
        end
    endtask

    // Waits until every job pushed so far has its record.
    task wait_idle(int stream);
        gv_stream_state s = board.state(stream);
        while (s.pending.size() != 0) @(posedge vif.clk);
    endtask
endclass
