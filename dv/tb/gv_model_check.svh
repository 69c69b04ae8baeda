// Frame-level comparison with the reference model. The model encodes each
// DONE frame from the same source with the frame type the encoder chose, so
// its own frame type decision is not compared here.
class gv_model_check;
    gv_axi_mem mem;
    chandle    handle[int];
    int        errors;
    int        frames;
    int        mismatched_frames;
    int        max_layer_bits;
    int        max_mvs_pair;
    int        show = 5;
    bit        inter_enable = 1;
    int        frame_qps[int][$];    // per stream, the model's frame QP of every DONE frame
    int        frame_bytes[int][$];
    int        mb_qp_moved;          // MBs whose QP differs from their frame QP
    int        rc_frames[int][$];    // per stream, FRAME_NUM of each started frame not yet checked
    int        rc_reports[int][$][$]; // and its reports: bits, coded QP and request, three entries a MB
    int        rc_checked_mbs;

    function new(gv_axi_mem mem);
        this.mem = mem;
    endfunction

    function void fault(string text);
        errors++;
        $error("model: %s", text);
    endfunction

    function chandle stream_handle(int stream);
        if (!handle.exists(stream)) handle[stream] = gvm_dpi_new();
        return handle[stream];
    endfunction

    // SLICE QP OF THE FIRST SLICE, read from the frame's bytes
    function int first_slice_qp(byte unsigned bytes[$]);
        byte unsigned rbsp[$];
        int pos;
        int zeros = 0;
        int nal_type;
        int start = -1;

        for (int i = 0; i + 4 < bytes.size(); i++)
            if (bytes[i] == 0 && bytes[i + 1] == 0 && bytes[i + 2] == 0 && bytes[i + 3] == 1 &&
                (bytes[i + 4] & 8'h1f) inside {1, 5}) begin
                start = i + 4;
                break;
            end
        if (start < 0) return -1;
        nal_type = bytes[start] & 8'h1f;
        for (int i = start + 1; i < bytes.size() && rbsp.size() < 64; i++) begin
            if (zeros >= 2 && bytes[i] == 3) begin
                zeros = 0;
                continue;
            end
            rbsp.push_back(bytes[i]);
            zeros = (bytes[i] == 0) ? zeros + 1 : 0;
        end
        pos = 0;
        void'(read_ue(rbsp, pos));
        begin
            int slice_type = read_ue(rbsp, pos);
            void'(read_ue(rbsp, pos));
            void'(read_bits(rbsp, pos, 16));
            if (nal_type == 5) void'(read_ue(rbsp, pos));
            if (slice_type == 5) void'(read_bits(rbsp, pos, 2));
            void'(read_bits(rbsp, pos, nal_type == 5 ? 2 : 1));
        end
        begin
            int code = read_ue(rbsp, pos);
            return 26 + ((code & 1) ? (code + 1) / 2 : -(code / 2));
        end
    endfunction

    function int read_bits(byte unsigned rbsp[$], ref int pos, input int count);
        int value = 0;
        for (int k = 0; k < count; k++) begin
            value = (value << 1) | ((pos / 8 < rbsp.size()) ? ((rbsp[pos / 8] >> (7 - pos % 8)) & 1) : 0);
            pos++;
        end
        return value;
    endfunction

    function int read_ue(byte unsigned rbsp[$], ref int pos);
        int lead = 0;
        while (read_bits(rbsp, pos, 1) == 0 && lead < 32) lead++;
        return (1 << lead) - 1 + read_bits(rbsp, pos, lead);
    endfunction

    function void reset(int stream);
        if (handle.exists(stream)) gvm_dpi_set(handle[stream], "reset", 1);
    endfunction

    // A block reset clears the whole encoder, idr_pic_id included, so the
    // stream starts again on a new model.
    function void restart(int stream);
        if (handle.exists(stream)) begin
            gvm_dpi_free(handle[stream]);
            handle.delete(stream);
        end
        rc_frames.delete(stream);
        rc_reports.delete(stream);
    endfunction

    // A DONE frame that is not compared drops its reports.
    function void rc_skip(int stream);
        if (rc_frames.exists(stream) && rc_frames[stream].size() > 0) begin
            void'(rc_frames[stream].pop_front());
            void'(rc_reports[stream].pop_front());
        end
    endfunction

    function void stop(int stream);
        if (handle.exists(stream)) gvm_dpi_set(handle[stream], "abort", 1);
    endfunction

    // A frame that started and did not complete DONE leaves the row profile invalid.
    function void frame_lost(int stream);
        if (handle.exists(stream)) gvm_dpi_set(handle[stream], "rc_frame_lost", 1);
        if (rc_frames.exists(stream) && rc_frames[stream].size() > 0) begin
            void'(rc_frames[stream].pop_front());
            void'(rc_reports[stream].pop_front());
        end
    endfunction

    function void rc_frame_start(int stream, int frame_num);
        int none[$];
        rc_frames[stream].push_back(frame_num);
        rc_reports[stream].push_back(none);
    endfunction

    function void rc_report(int stream, int bits, int qp, int request);
        int last;
        if (!rc_frames.exists(stream) || rc_frames[stream].size() == 0) begin
            fault($sformatf("stream %0d: a macroblock report outside a started frame", stream));
            return;
        end
        last = rc_frames[stream].size() - 1;
        rc_reports[stream][last].push_back(bits);
        rc_reports[stream][last].push_back(qp);
        rc_reports[stream][last].push_back(request);
    endfunction

    // Every macroblock's reported bits, coded QP and rate-control request against the model
    function int check_rc_reports(chandle h, int stream, int mbs, string where);
        int reports[$];
        int bad = 0;
        if (!rc_frames.exists(stream) || rc_frames[stream].size() == 0) begin
            fault($sformatf("%s: no rate-control reports recorded for the frame", where));
            return 1;
        end
        if (rc_frames[stream][0] != gvm_dpi_frame_field(h, "frame_num"))
            fault($sformatf("%s: reports of FRAME_NUM %0d, the model coded %0d", where, rc_frames[stream][0],
                            gvm_dpi_frame_field(h, "frame_num")));
        void'(rc_frames[stream].pop_front());
        reports = rc_reports[stream].pop_front();
        if (reports.size() != 3 * mbs) begin
            fault($sformatf("%s: %0d macroblock reports, %0d macroblocks", where, reports.size() / 3, mbs));
            return 1;
        end
        for (int mb = 0; mb < mbs; mb++) begin
            int bits = gvm_dpi_mb_field(h, mb, "rc_bits", 0);
            int qp = gvm_dpi_mb_field(h, mb, "qp", 0);
            int request = gvm_dpi_mb_field(h, mb, "rc_request", 0);
            if (reports[3 * mb] != bits || reports[3 * mb + 1] != qp || reports[3 * mb + 2] != request) begin
                if (bad == 0)
                    fault($sformatf("%s: MB %0d reported %0d bits at QP %0d on request %0d, the model %0d, %0d, %0d",
                                    where, mb, reports[3 * mb], reports[3 * mb + 1], reports[3 * mb + 2], bits,
                                    qp, request));
                bad++;
            end
            rc_checked_mbs++;
        end
        return bad;
    endfunction

    function void configure(chandle h, gv_stream_cfg cfg);
        gvm_dpi_set(h, "width", cfg.width);
        gvm_dpi_set(h, "height", cfg.height);
        gvm_dpi_set(h, "level_idc", cfg.level_idc);
        gvm_dpi_set(h, "qp", cfg.qp);
        gvm_dpi_set(h, "chroma_qp_offset", cfg.cqp_offset);
        gvm_dpi_set(h, "dbf_idc", cfg.dbf_idc);
        gvm_dpi_set(h, "dbf_alpha", cfg.dbf_alpha);
        gvm_dpi_set(h, "dbf_beta", cfg.dbf_beta);
        gvm_dpi_set(h, "slice_max_bytes", cfg.slice_max_bytes);
        gvm_dpi_set(h, "ep_reserve", cfg.ep_reserve);
        gvm_dpi_set(h, "skip_threshold", cfg.skip_threshold);
        gvm_dpi_set(h, "idr_period", cfg.idr_period);
        gvm_dpi_set(h, "cbr", cfg.cbr);
        gvm_dpi_set(h, "i_qp_offset", cfg.i_qp_offset);
        gvm_dpi_set(h, "target_bits", cfg.target_bits);
        gvm_dpi_set(h, "bucket_bits", cfg.bucket_bits);
        gvm_dpi_set(h, "fullness_bits", cfg.fullness_bits);
        gvm_dpi_set(h, "qp_min", cfg.qp_min);
        gvm_dpi_set(h, "qp_max", cfg.qp_max);
        gvm_dpi_set(h, "dqp_max", cfg.dqp_max);
        gvm_dpi_set(h, "mb_rc", cfg.mb_rc);
        gvm_dpi_set(h, "inter_enable", inter_enable);
    endfunction

    function void check_frame(gv_job job, gv_record record, byte unsigned bytes[$]);
        chandle h = stream_handle(job.stream);
        int     count;
        int     diffs = 0;
        int     wmb = (job.width + 15) / 16;
        int     hmb = (job.height + 15) / 16;
        int     previous_mvs = 0;
        string  where = $sformatf("stream %0d tag %0d", job.stream, job.tag);

        frames++;
        configure(h, job.cfg);
        for (int y = 0; y < job.height; y++)
            for (int x = 0; x < job.width; x++)
                gvm_dpi_put_sample(h, 0, x, y, mem.peek(job.src_y + 40'(y * job.src_stride + x)));
        for (int y = 0; y < job.height / 2; y++)
            for (int x = 0; x < job.width / 2; x++) begin
                bit [39:0] a = job.src_uv + 40'(y * job.src_stride + 2 * x);
                gvm_dpi_put_sample(h, 1, x, y, mem.peek(a));
                gvm_dpi_put_sample(h, 2, x, y, mem.peek(a + 1));
            end
        if (gvm_dpi_encode(h, record.idr ? GVM_FRAME_IDR :
                              (record.p_frame ? GVM_FRAME_P : GVM_FRAME_I)) != 0) begin
            fault($sformatf("%s: the model refused the frame", where));
            return;
        end

        // frame QP from the model's own rate control, run alongside from the same configuration
        frame_qps[job.stream].push_back(gvm_dpi_frame_field(h, "qp"));
        frame_bytes[job.stream].push_back(gvm_dpi_num_bytes(h));
        if (first_slice_qp(bytes) != gvm_dpi_frame_field(h, "qp")) begin
            fault($sformatf("%s: frame QP %0d, the model chose %0d", where, first_slice_qp(bytes),
                            gvm_dpi_frame_field(h, "qp")));
            diffs++;
        end
        if (record.avg_qp != gvm_dpi_frame_field(h, "avg_qp")) begin
            fault($sformatf("%s: mean MB QP %0d in the record, the model has %0d", where, record.avg_qp,
                            gvm_dpi_frame_field(h, "avg_qp")));
            diffs++;
        end
        for (int mb = 0; mb < wmb * hmb; mb++)
            if (gvm_dpi_mb_field(h, mb, "qp", 0) != gvm_dpi_frame_field(h, "qp")) mb_qp_moved++;
        // A flattened netlist has no rate-control unit to probe, so its macroblock reports are
        // checked only in the RTL run that make gls compares it with.
`ifndef GV_NETLIST
        if (check_rc_reports(h, job.stream, wmb * hmb, where) != 0) diffs++;
`endif

        // bitstream
        count = gvm_dpi_num_bytes(h);
        if (count != bytes.size()) begin
            fault($sformatf("%s: %0d bytes, the model wrote %0d", where, bytes.size(), count));
            diffs++;
        end
        for (int i = 0; i < count && i < bytes.size(); i++)
            if (gvm_dpi_byte(h, i) != bytes[i]) begin
                fault($sformatf("%s: byte %0d is %02h, the model wrote %02h", where, i, bytes[i],
                                8'(gvm_dpi_byte(h, i))));
                diffs++;
                break;
            end

        // reconstruction, MB-aligned
        for (int y = 0; y < 16 * hmb && diffs < show; y++)
            for (int x = 0; x < 16 * wmb; x++) begin
                int value = mem.peek(job.rec_y + 40'(y * job.rec_stride + x));
                int expected = gvm_dpi_recon_sample(h, 0, x, y);
                if (value != expected) begin
                    fault($sformatf("%s: luma (%0d, %0d) is %0d, the model has %0d", where, x, y,
                                    value, expected));
                    diffs++;
                    break;
                end
            end
        for (int y = 0; y < 8 * hmb && diffs < show; y++)
            for (int x = 0; x < 16 * wmb; x++) begin
                int value = mem.peek(job.rec_uv + 40'(y * job.rec_stride + x));
                int expected = gvm_dpi_recon_sample(h, 1 + x % 2, x / 2, y);
                if (value != expected) begin
                    fault($sformatf("%s: chroma byte (%0d, %0d) is %0d, the model has %0d", where, x,
                                    y, value, expected));
                    diffs++;
                    break;
                end
            end
        if (diffs > 0) mismatched_frames++;

        // Per-MB limits, read from the model, which stands for the encoder
        // only where the bytes above matched.
        for (int mb = 0; mb < wmb * hmb; mb++) begin
            int kind = gvm_dpi_mb_field(h, mb, "kind", 0);
            int bits = gvm_dpi_mb_field(h, mb, "est_bits", 0);
            int mvs;
            if (record.p_frame && kind != 0) bits -= gvm_ue_len(gvm_dpi_mb_field(h, mb, "skip_run", 0));
            if (bits > max_layer_bits) max_layer_bits = bits;
            if (bits > 3200) fault($sformatf("%s: MB %0d carries %0d bits", where, mb, bits));
            mvs = (kind == 0) ? 1 : (kind <= 4 ? gvm_dpi_mb_field(h, mb, "n_mvd", 0) : 0);
            if (mb > 0 && mvs + previous_mvs > max_mvs_pair) max_mvs_pair = mvs + previous_mvs;
            if (job.cfg.level_idc >= 31 && mb > 0 && mvs + previous_mvs > 16)
                fault($sformatf("%s: MBs %0d and %0d carry %0d motion vectors", where, mb - 1, mb,
                                mvs + previous_mvs));
            previous_mvs = mvs;
        end
    endfunction
endclass
