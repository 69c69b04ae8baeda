// BUFFER PLACEMENT
// The AXI tests pack their buffers from a 64-byte address with no guard
// between them, in the order source luma, reconstruction luma, source
// chroma, reconstruction chroma. Each plane then has neighbours that belong
// to another ID, so the memory model's ID roles catch an access that runs
// past a plane into the next one.
bit [39:0] axi_next[int];         // next free address of each stream's arena

function automatic bit [39:0] axi_place(int stream, longint unsigned size);
    bit [39:0] base = axi_next[stream];
    axi_next[stream] += 40'(size);
    return base;
endfunction

// Places the next job's buffers and pushes it, with no wait in between, so
// that another stream's push cannot take the placed addresses.
task automatic axi_push(int stream, int frame, int src_stride, output gv_job job,
                        input int expect_idr = -1);
    gv_stream_state s = board.state(stream);
    int rec_stride = gv_regs_rec_stride(s.cfg.width_mbs());
    int hmb = s.cfg.height_mbs();
    bit [39:0] src_y;
    bit [39:0] src_uv;
    bit [39:0] rec_y;
    bit [39:0] rec_uv;

    while (s.pending.size() >= 4) @(posedge clk);
    src_y = axi_place(stream, src_stride * s.cfg.height);
    rec_y = axi_place(stream, rec_stride * 16 * hmb);
    src_uv = axi_place(stream, src_stride * s.cfg.height / 2);
    rec_uv = axi_place(stream, rec_stride * 8 * hmb);
    host.alloc.placed = '{src_y, src_uv, rec_y, rec_uv};
    host.next_src_stride = src_stride;
    host.push(stream, frame, job);
    job.expect_idr = expect_idr;
endtask

// Ring bytes of DONE frames pushed one at a time into a ring that does not
// wrap. After each frame, nothing past its end may have been written, and
// every earlier frame must still hold its bytes.
task automatic axi_frames_in_order(int stream, int frames, int src_stride);
    gv_stream_state s = board.state(stream);
    byte unsigned kept[$];
    gv_job job;

    for (int f = 0; f < frames; f++) begin
        int unwritten_tail = 0;
        int changed = 0;

        axi_push(stream, f, src_stride, job, f == 0);
        host.wait_idle(stream);
        if (s.ring_wr < kept.size()) begin
            check(0, $sformatf("stream %0d wrapped its ring of %0d bytes, the test needs a larger one",
                               stream, s.ring.size));
            return;
        end
        for (int i = kept.size(); i < s.ring_wr; i++) kept.push_back(mem.peek(s.ring.base + 40'(i)));
        for (int i = 0; i < s.ring_wr; i++)
            if (mem.peek(s.ring.base + 40'(i)) != kept[i]) changed++;
        for (int i = s.ring_wr; i < s.ring.size; i++)
            if (!mem.written(s.ring.base + 40'(i))) unwritten_tail++;
        check(changed == 0, $sformatf("stream %0d frame %0d: %0d bytes of earlier frames changed",
                                      stream, f, changed));
        check(unwritten_tail == s.ring.size - s.ring_wr,
              $sformatf("stream %0d frame %0d ends at ring offset %0d, and %0d bytes past it were written",
                        stream, f, s.ring_wr, s.ring.size - s.ring_wr - unwritten_tail));
    end
    $display("e2e_axi: stream %0d wrote %0d ring bytes in %0d frames, ring of %0d at %h",
             stream, s.ring_wr, frames, s.ring.size, s.ring.base);
endtask

// Frames pushed one at a time, each after the host has freed the whole
// ring, so that a frame that fits in size minus one bytes must end DONE.
task automatic axi_frames_drained(int stream, int frames, int src_stride, ref int sizes[$]);
    gv_stream_state s = board.state(stream);
    gv_job job;

    for (int f = 0; f < frames; f++) begin
        longint bytes_before = s.bytes_since_reset;
        int done_before = s.done_frames;

        while (s.ring_rd != s.ring_wr) @(posedge clk);
        axi_push(stream, f, src_stride, job);
        job.allow[1] = 1;
        host.wait_idle(stream);
        sizes.push_back(s.done_frames > done_before ? int'(s.bytes_since_reset - bytes_before) : -1);
    end
endtask

function automatic bit axi_crossed(bit [39:0] line);
    foreach (mem.regions[i])
        if (mem.regions[i].base < line && mem.regions[i].base + 40'(mem.regions[i].size) > line &&
            mem.regions[i].kind != REGION_RING)
            return 1;
    return 0;
endfunction

function automatic string axi_sizes_text(int sizes[$]);
    string text = "";
    foreach (sizes[i]) text = {text, (i > 0) ? " " : "", $sformatf("%0d", sizes[i])};
    return text;
endfunction

// TESTS
// A cropped 88x40 stream with its buffers packed across 4 KB boundaries,
// source strides of 128 and 192 bytes, and a ring of 1,344 bytes that
// starts 192 bytes below a 4 KB boundary, so that frames wrap at the ring
// end and split at the boundary. The first job's reconstruction luma
// crosses the 4 GB line at 0xF1_0000_0000, where address bit 32 carries.
// Beside it, a 32x32 stream is coded one frame at a time into a ring that
// starts 64 bytes below a boundary.
task automatic test_e2e_axi_edges();
    gv_stream_cfg cfg0 = clip_cfg(0, 28, 88, 40);
    gv_stream_cfg cfg1 = clip_cfg(1, 28, 32, 32);
    gv_stream_state s0 = board.state(0);

    axi_next[0] = 40'hf1_0000_0000 - 40'h2000 - 40'd192;
    cfg0.ring_size = 1344;
    cfg0.ring_base = axi_place(0, cfg0.ring_size);
    start_services();
    start_stream(0, cfg0);

    axi_next[1] = 40'hf2_0000_1000 - 40'd64;
    cfg1.ring_size = 4096;
    cfg1.ring_base = axi_place(1, cfg1.ring_size);
    start_stream(1, cfg1);

    fork
        for (int f = 0; f < 6; f++) begin
            gv_job job;
            axi_push(0, f, (f % 2 == 0) ? 128 : 192, job, f == 0);
        end
        axi_frames_in_order(1, 4, 64);
    join
    finish_streams();
    check(s0.done_frames == 6, $sformatf("stream 0: %0d of 6 frames DONE", s0.done_frames));
    check(s0.bytes_since_reset > s0.ring.size,
          $sformatf("stream 0 wrote %0d bytes, not enough to wrap its ring of %0d",
                    s0.bytes_since_reset, s0.ring.size));
    check(s0.ring.guard_hits == 0, "stream 0 wrote unread ring data");
    check(axi_crossed(40'hf1_0000_0000), "no buffer of stream 0 crosses the 4 GB line");
    $display("e2e_axi_edges: stream 0 wrote %0d bytes into its ring of %0d, %0d read bursts, %0d write bursts",
             s0.bytes_since_reset, s0.ring.size, mem.read_bursts, mem.write_bursts);
endtask

// The smallest ring (64 bytes) on a 16x16 stream, placed in the last 64
// bytes below a 4 KB boundary with the stream's source luma right after
// it, and a 128-byte ring that straddles a boundary on a second stream.
// Frames are first pushed once the host has freed the whole ring, so one
// that fits in size minus one bytes must end DONE. A run at QP 10 then
// overflows the 64-byte ring, and a last run is pushed back to back, so
// that the room of each frame depends on how far the host has drained.
task automatic test_e2e_axi_ring_min();
    gv_stream_cfg cfg0 = clip_cfg(0, 51, 16, 16);
    gv_stream_cfg cfg1 = clip_cfg(1, 51, 16, 16);
    gv_stream_state s0 = board.state(0);
    gv_stream_state s1 = board.state(1);
    int sizes0[$];
    int sizes1[$];
    int result;

    axi_next[0] = 40'hf2_0000_1000 - 40'd64;
    cfg0.ring_size = 64;
    cfg0.ring_base = axi_place(0, cfg0.ring_size);
    axi_next[1] = 40'hf3_0000_1000 - 40'd64;
    cfg1.ring_size = 128;
    cfg1.ring_base = axi_place(1, cfg1.ring_size);
    start_services();
    start_stream(0, cfg0);
    start_stream(1, cfg1);

    fork
        begin
            axi_frames_drained(0, 6, 64, sizes0);
            cfg0.qp = 10;
            host.commit(0, cfg0, result, 0);
            axi_frames_drained(0, 2, 64, sizes0);
            cfg0.qp = 51;
            host.commit(0, cfg0, result, 0);
            for (int f = 8; f < 14; f++) begin
                gv_job job;
                axi_push(0, f, 64, job);
                job.allow[1] = 1;
            end
        end
        axi_frames_drained(1, 12, 128, sizes1);
    join
    finish_streams();
    $display("e2e_axi_ring_min: DONE sizes (-1 dropped) in 64 bytes %s, in 128 bytes %s",
             axi_sizes_text(sizes0), axi_sizes_text(sizes1));

    foreach (sizes0[f])
        if (f != 6 && f != 7)
            check(sizes0[f] > 0, $sformatf("stream 0 frame %0d at QP 51 did not fit a ring of 64 bytes", f));
    check(sizes0[6] < 0 || sizes0[7] < 0, "no frame at QP 10 overflowed the ring of 64 bytes");
    foreach (sizes1[f])
        check(sizes1[f] > 0, $sformatf("stream 1 frame %0d did not fit a ring of 128 bytes", f));
    check(s0.bytes_since_reset > 2 * s0.ring.size && s1.bytes_since_reset > s1.ring.size,
          $sformatf("the rings did not wrap (%0d and %0d bytes)", s0.bytes_since_reset,
                    s1.bytes_since_reset));
    check(s0.status_count.exists(1), "stream 0 never overflowed");
    $display("e2e_axi_ring_min: stream 0 %0d DONE, %0d OVERFLOW, %0d bytes, stream 1 %0d bytes",
             s0.done_frames, s0.status_count.exists(1) ? s0.status_count[1] : 0,
             s0.bytes_since_reset, s1.bytes_since_reset);
endtask

// A 48x32 picture has reconstruction rows of 48 bytes in a 64-byte stride.
// The interface note asks for full strobes on every reconstruction beat, and
// here a beat with no strobe set is a fault as well.
task automatic test_e2e_axi_recon_strobes();
    mem.strict_recon_strobes = 1;
    start_services();
    start_stream(0, clip_cfg(0, 28, 48, 32));
    for (int f = 0; f < 2; f++) push_frame(0, f, f == 0);
    finish_streams();
endtask

// Responses of one ID, or the first read, are answered EXOKAY, which the
// encoder must take as OKAY. Every frame is compared with the model.
task automatic test_e2e_axi_exokay(int id, int count);
    int exokay[2];
    int other[2];
    bit is_write = id >= 2;

    mem.add_error(40'h0, 40'hff_ffff_ffff, 2'b01, !is_write, is_write, count, id);
    fork
        forever begin
            @(posedge clk);
            if (axi.rvalid === 1'b1 && axi.rready === 1'b1) begin
                if (axi.rresp == 2'b01) exokay[0]++;
                else other[0]++;
            end
            if (axi.bvalid === 1'b1 && axi.bready === 1'b1) begin
                if (axi.bresp == 2'b01) exokay[1]++;
                else other[1]++;
            end
        end
    join_none
    start_services();
    start_stream(0, clip_cfg(0, 28, 64, 48));
    start_stream(1, clip_cfg(1, 28, 64, 48));
    for (int f = 0; f < 3; f++) begin
        push_frame(0, f, f == 0);
        push_frame(1, f, f == 0);
    end
    finish_streams();
    foreach (board.streams[s])
        check(board.streams[s].done_frames == 3 && !host.error_events.exists(s),
              $sformatf("stream %0d: %0d of 3 frames DONE under EXOKAY", s,
                        board.streams[s].done_frames));
    check(exokay[is_write] > 0, "no response was EXOKAY");
    $display("e2e_axi_exokay: R beats %0d EXOKAY and %0d other, B %0d EXOKAY and %0d other",
             exokay[0], other[0], exokay[1], other[1]);
endtask

// An SLVERR on the first reference read of a P frame, and later a DECERR
// on the first ring write of another P frame, each of which must end its
// frame BUS_ERROR, stop the stream and raise its error event. RING_WR_PTR
// must stay where it was, and the next DONE frame starts there.
task automatic test_e2e_axi_error_ids();
    gv_stream_state s = board.state(0);
    int unsigned value;
    int unsigned pointer;

    start_services();
    start_stream(0, clip_cfg(0, 28, 64, 48));
    push_frame(0, 0, 1);
    host.wait_idle(0);

    mem.add_error(40'h0, 40'hff_ffff_ffff, RESP_SLVERR, 1, 0, 1, 1);
    push_frame(0, 1, 0, 2);
    host.wait_idle(0);
    axi_check_stopped("reference read error");

    host.enable(0);
    push_frame(0, 2, 1);
    host.wait_idle(0);

    value = s.ring_wr;
    mem.add_error(40'h0, 40'hff_ffff_ffff, RESP_DECERR, 0, 1, 1, 3);
    push_frame(0, 3, 0, 2);
    host.wait_idle(0);
    axi_check_stopped("ring write error");
    host.sread(0, "GV_S_RING_WR_PTR", pointer);
    check(pointer == value, $sformatf("RING_WR_PTR %0d after a ring write error, was %0d", pointer,
                                      value));

    host.enable(0);
    push_frame(0, 4, 1);
    push_frame(0, 5, 0);
    finish_streams();
    check(mem.error_ranges[0].remaining == 0 && mem.error_ranges[1].remaining == 0,
          "a planted error response was never given");
    check(host.error_events.exists(0) && host.error_events[0] == 2,
          $sformatf("%0d error events, expected 2", host.error_events.exists(0) ?
                    host.error_events[0] : 0));
endtask

task automatic axi_check_stopped(string what);
    int unsigned value;
    host.sread(0, "GV_S_STATUS", value);
    check(gv_regs_state(value) == 0 && gv_regs_stop_cause(value) == 2,
          $sformatf("STATUS %h after a %s", value, what));
    host.sread(0, "GV_S_REF", value);
    check((value & reg_const("GV_REF_VALID")) == 0, $sformatf("reference kept after a %s", what));
endtask

// Rings and job buffers off their 64-byte alignment. Each bad ring commit
// must fail with RESULT 8, and each push with one address or the stride
// off must answer SLVERR with nothing queued and nothing fetched. A push
// of the same job with every field aligned then encodes.
task automatic test_e2e_axi_alignment();
    gv_stream_cfg cfg = clip_cfg(0, 28, 32, 32);
    gv_stream_cfg bad;
    string fields[4] = '{"GV_S_JOB_SRC_Y_LO", "GV_S_JOB_SRC_UV_LO", "GV_S_JOB_REC_Y_LO",
                         "GV_S_JOB_REC_UV_LO"};
    int offsets[4] = '{16, 32, 48, 1};
    int strides[4] = '{0, 32, 96, 65};
    int sizes[3] = '{0, 96, 32};
    int unsigned value;
    int result;

    start_services();
    bad = cfg.copy();
    bad.ring_base = 40'hf4_0000_0000 + 40'd32;
    bad.ring_size = 4096;
    host.commit(0, bad, result, 8);
    foreach (sizes[i]) begin
        bad.ring_base = 40'hf4_0000_0000;
        bad.ring_size = sizes[i];
        host.commit(0, bad, result, 8);
    end
    start_stream(0, cfg);

    foreach (fields[i]) begin
        axi_stage(64);
        host.swrite(0, fields[i], 32'h0001_0000 + offsets[i]);
        host.swrite(0, "GV_S_JOB_PUSH", 1, RESP_SLVERR);
    end
    foreach (strides[i]) begin
        axi_stage(strides[i]);
        host.swrite(0, "GV_S_JOB_PUSH", 1, RESP_SLVERR);
    end
    host.sread(0, "GV_S_STATUS", value);
    check(gv_regs_jobs_held(value) == 0, $sformatf("STATUS %h after refused pushes", value));
    repeat (2000) @(posedge clk);
    check(mem.read_bursts == 0 && mem.write_bursts == 0,
          $sformatf("%0d reads and %0d writes after refused pushes", mem.read_bursts,
                    mem.write_bursts));

    push_frame(0, 0, 1);
    push_frame(0, 1, 0);
    finish_streams();
endtask

// Staging registers of a job at 64-byte addresses, with the stride given
task automatic axi_stage(int stride);
    string fields[4] = '{"GV_S_JOB_SRC_Y_LO", "GV_S_JOB_SRC_UV_LO", "GV_S_JOB_REC_Y_LO",
                         "GV_S_JOB_REC_UV_LO"};
    foreach (fields[i]) host.swrite(0, fields[i], 32'h0001_0000 + i * 32'h1000);
    host.swrite(0, "GV_S_JOB_SRC_STRIDE", stride);
endtask
