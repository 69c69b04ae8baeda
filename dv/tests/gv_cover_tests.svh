// EVERY RECORD STATUS ON EVERY STREAM
// Each stream goes through OVERFLOW, BUS_ERROR, CONFIG_ERROR, ABORTED with
// CANCELLED, and DONE in that order, with the sixteen streams running side by
// side. The sizes cycle through one MB, two MBs, three MBs and a cropped size
// so that the records without a frame type come in every width class.
function automatic int status_count(int stream, int status);
    gv_stream_state s = board.state(stream);
    return s.status_count.exists(status) ? s.status_count[status] : 0;
endfunction

task automatic expect_stop(int stream, int cause, string label);
    int unsigned value;
    host.sread(stream, "GV_S_STATUS", value);
    check(gv_regs_state(value) == 0 && gv_regs_stop_cause(value) == cause,
          $sformatf("stream %0d: STATUS %h after the %s, expected stopped with cause %0d", stream,
                    value, label, cause));
    host.sread(stream, "GV_S_REF", value);
    check((value & reg_const("GV_REF_VALID")) == 0,
          $sformatf("stream %0d: reference kept after the %s", stream, label));
endtask

// Waits for the first source read of a job, so that the frame is in flight.
task automatic wait_first_read(gv_job job, int limit = 20000);
    int waited = 0;
    while (waited < limit) begin
        @(posedge clk);
        waited++;
        if (axi.arvalid === 1'b1 && axi.arready === 1'b1 && axi.araddr >= job.src_y &&
            axi.araddr < job.src_y + 40'(job.src_stride * job.height))
            return;
    end
    check(0, $sformatf("stream %0d tag %0d: no source read within %0d cycles", job.stream, job.tag,
                       limit));
endtask

// Pushes a job and a second one behind it, and aborts once the first is in
// flight. The frame can start while the second job is pushed, so the watch
// for its first read begins before that push.
task automatic abort_in_flight(int stream, inout int frame, output gv_job job, output gv_job queued);
    bit started = 0;
    gv_job watched;

    host.push(stream, frame++, job);
    job.allow[0] = 1;
    job.allow[3] = 1;
    watched = job;
    fork
        begin
            wait_first_read(watched);
            started = 1;
        end
    join_none
    host.push(stream, frame++, queued);
    queued.allow[0] = 1;
    queued.allow[3] = 1;
    queued.allow[4] = 1;
    wait (started);
    repeat (20) @(posedge clk);
    host.swrite(stream, "GV_S_CMD", reg_const("GV_CMD_ABORT"));
    host.wait_idle(stream);
    expect_stop(stream, 3, "abort");
    board.stop_drained(stream);
endtask

function automatic gv_stream_cfg status_cfg(int stream);
    int sizes[4][2] = '{'{16, 16}, '{32, 32}, '{48, 32}, '{40, 24}};
    gv_stream_cfg cfg = clip_cfg(stream, 24, sizes[stream % 4][0], sizes[stream % 4][1]);
    cfg.ring_size = 64;
    return cfg;
endfunction

task automatic status_walk(int stream, gv_stream_cfg small_ring);
    gv_stream_cfg cfg;
    gv_stream_cfg bad;
    gv_job job;
    gv_job queued;
    int result;
    int frame = 0;

    // OVERFLOW: the first IDR cannot fit a ring of 64 bytes
    host.push(stream, frame++, job);
    job.expect_status = 1;
    host.wait_idle(stream);
    check(job.was_idr, $sformatf("stream %0d: the first frame was dropped as a P frame", stream));

    // a ring change on the stopped stream, then BUS_ERROR on the IDR again.
    // It is the only job held, because a push behind it could meet the stop.
    host.enable(stream, 0);
    cfg = small_ring.copy();
    cfg.ring_base = 0;
    cfg.ring_size = 16 * 1024;
    host.commit(stream, cfg, result, 0);
    host.enable(stream);
    host.error_next_source = RESP_SLVERR;
    host.push(stream, frame++, job);
    job.expect_status = 2;
    host.wait_idle(stream);
    check(job.was_idr, $sformatf("stream %0d: the frame after a dropped IDR ended BUS_ERROR as a P frame",
                                 stream));
    expect_stop(stream, 2, "bus error");

    // CONFIG_ERROR under a rejected commit
    bad = cfg.copy();
    bad.width = 33;
    host.commit(stream, bad, result, 1);
    host.enable(stream);
    push_frame(stream, frame++, -1, 5);
    host.wait_idle(stream);

    // ABORTED with the next job CANCELLED, tried again if the frame finishes first
    host.commit(stream, cfg, result, 0);
    for (int attempt = 0; attempt < 4 && (status_count(stream, 3) == 0 ||
                                          status_count(stream, 4) == 0); attempt++) begin
        host.enable(stream);
        abort_in_flight(stream, frame, job, queued);
    end

    // DONE
    host.enable(stream);
    push_frame(stream, frame++, 1);
    push_frame(stream, frame++, 0);
    host.wait_idle(stream);
endtask

// Four streams at a time. Each group is started from this thread, because
// the stream argument of start_stream, whose body forks, was shared between
// calls from forked threads in Verilator 5.052.
task automatic test_e2e_status16();
    static int finished;
    int unsigned value;

    start_services();
    for (int group = 0; group < 4; group++) begin
        finished = 0;
        for (int s = 4 * group; s < 4 * group + 4; s++) start_stream(s, status_cfg(s));
        for (int s = 4 * group; s < 4 * group + 4; s++)
            fork
                automatic int stream = s;
                begin
                    status_walk(stream, board.state(stream).cfg);
                    finished++;
                end
            join_none
        repeat (10) @(posedge clk);
        while (finished < 4) @(posedge clk);
    end
    finish_streams();
    for (int s = 0; s < 16; s++) begin
        for (int status = 0; status < 6; status++)
            check(status_count(s, status) > 0,
                  $sformatf("stream %0d: no %s record", s, status_name(status)));
        host.sread(s, "GV_S_CNT_OVERFLOW", value);
        check(value == status_count(s, 1), $sformatf("stream %0d: CNT_OVERFLOW %0d, expected %0d", s,
                                                     value, status_count(s, 1)));
        host.sread(s, "GV_S_CNT_ERROR", value);
        check(value == status_count(s, 2) + status_count(s, 3),
              $sformatf("stream %0d: CNT_ERROR %0d, expected %0d", s, value,
                        status_count(s, 2) + status_count(s, 3)));
    end
endtask

// A FRAME THAT ENDS EXACTLY AT THE RING END
// A first pass codes a 32x32 sequence in a large ring, one frame at a time,
// and notes every size until it finds P frames J..K-1 (two or more) whose
// bytes are a multiple of 64, after which the following frames wrap in a ring
// of exactly those bytes. Of the sums of P frames 1..2n for n = 0..64, two
// agree modulo 64, so the run is always found within 128 P frames. A replay
// on a second stream codes the same frames and changes to that ring before
// frame J, so frame K-1 ends at the ring end and a later frame wraps. The
// host frees the whole ring before each frame of the replay, so every frame
// smaller than the ring fits. The replayed frames must have the sizes of the
// first pass.
localparam int RingPlanMax = 136;

// Returns the frame that wraps, or -1 when the frames after the run give no wrap
// before a frame too large for the ring.
function automatic int ring_wrap_frame(int sizes[$], int last, int ring);
    int position = 0;
    for (int f = last; f < sizes.size(); f++) begin
        if (sizes[f] >= ring) return -1;
        if (position + sizes[f] > ring) return f;
        position = (position + sizes[f]) % ring;
    end
    return -1;
endfunction

task automatic test_e2e_ring_end();
    int sizes[$];
    int sums[$] = '{0};                 // bytes of frames 0..n-1
    int run_first[$];                   // runs whose bytes are a multiple of 64
    int run_last[$];
    int first = -1;
    int last = -1;
    int wrap = -1;
    int ring = 0;
    int result;
    int wraps = 0;
    int unsigned value;
    gv_stream_cfg cfg = clip_cfg(0, 26, 32, 32);
    gv_stream_cfg resized;
    gv_stream_state s = board.state(0);

    // first pass
    start_services();
    start_stream(0, cfg);
    while (wrap < 0 && sizes.size() < RingPlanMax) begin
        longint bytes_before = s.bytes_since_reset;
        int frames;
        push_frame(0, sizes.size(), sizes.size() == 0);
        host.wait_idle(0);
        sizes.push_back(int'(s.bytes_since_reset - bytes_before));
        sums.push_back(sums[sums.size() - 1] + sizes[sizes.size() - 1]);
        frames = sizes.size();
        for (int j = 1; j + 2 <= frames; j++)
            if ((sums[frames] - sums[j]) % 64 == 0) begin
                run_first.push_back(j);
                run_last.push_back(frames);
            end
        foreach (run_first[r]) begin
            int total = sums[run_last[r]] - sums[run_first[r]];
            if (wrap < 0) wrap = ring_wrap_frame(sizes, run_last[r], total);
            if (wrap >= 0 && ring == 0) begin
                first = run_first[r];
                last = run_last[r];
                ring = total;
            end
        end
    end
    if (wrap < 0) begin
        check(0, $sformatf("no run of P frames in %0d frames ends at a ring end with a wrap after it",
                           sizes.size()));
        return;
    end
    $display("e2e_ring_end: frames %0d to %0d in a ring of %0d bytes, frame %0d wraps, %0d frames planned",
             first, last - 1, ring, wrap, sizes.size());

    // replay
    cfg = clip_cfg(1, 26, 32, 32);
    start_stream(1, cfg);
    s = board.state(1);
    for (int f = 0; f <= wrap; f++) begin
        longint bytes_before = s.bytes_since_reset;
        int position = s.ring_wr;

        // the ring change keeps the reference, so the frame after it is a P frame
        if (f == first) begin
            host.enable(1, 0);
            while (s.ring_rd != s.ring_wr) @(posedge clk);
            resized = cfg.copy();
            resized.ring_base = 0;
            resized.ring_size = ring;
            host.commit(1, resized, result, 0);
            host.enable(1);
            position = 0;
        end
        push_frame(1, f, f == 0);
        host.wait_idle(1);
        check(s.bytes_since_reset - bytes_before == sizes[f],
              $sformatf("replayed frame %0d has %0d bytes, %0d in the first pass", f,
                        s.bytes_since_reset - bytes_before, sizes[f]));
        if (f >= first && position + int'(s.bytes_since_reset - bytes_before) > ring) wraps++;
        if (f == last - 1) begin
            host.sread(1, "GV_S_RING_WR_PTR", value);
            check(value == 0 && s.ring_wr == 0,
                  $sformatf("frame %0d should end at the ring end: RING_WR_PTR %0d, scoreboard %0d", f,
                            value, s.ring_wr));
        end
        if (f >= first) while (s.ring_rd != s.ring_wr) @(posedge clk);
    end
    check(wraps > 0, "no replayed frame wrapped to the start of the ring");
    finish_streams();
endtask

// RESET WITH MEMORY TRANSACTIONS OUTSTANDING
// The block is reset while reads and writes of two streams are still
// outstanding in the memory model. No response of them is given after the
// reset, and both streams must start again with an IDR that decodes.
task automatic test_e2e_reset_busy();
    gv_stream_cfg cfg0 = clip_cfg(0);
    gv_stream_cfg cfg1 = clip_cfg(1, 30, 64, 48);
    int reads;
    int writes;
    int waited = 0;
    int result;
    int unsigned value;
    string names[$] = '{"GV_S_ENABLE", "GV_S_RING_WR_PTR", "GV_S_CNT_DONE", "GV_S_CNT_BYTES",
                         "GV_S_REF", "GV_S_CPL_HEAD", "GV_S_PROGRESS"};

    // The rings are large enough for every frame of the test, so the host
    // never moves the read pointer and no pointer write can meet the reset.
    start_services();
    host.commit(0, cfg0, result, 0);
    host.commit(1, cfg1, result, 0);
    host.enable(0);
    host.enable(1);
    for (int f = 0; f < 3; f++) begin
        push_frame(0, f, f == 0);
        push_frame(1, f, f == 0);
    end
    while (board.state(0).done_frames < 1) @(posedge clk);

    // reset with the register bus held idle, once reads and writes are pending
    host.epoch++;
    host.service.get();
    master.bus.get();
    while (!(mem.reads.size() > 0 && mem.writes.size() + mem.responses.size() > 0) && waited < 20000) begin
        @(posedge clk);
        waited++;
    end
    reads = mem.reads.size();
    writes = mem.writes.size() + mem.responses.size();
    check(reads > 0 && writes > 0, $sformatf("%0d reads and %0d writes pending at the reset", reads,
                                             writes));
    $display("e2e_reset_busy: reset at cycle %0d with %0d reads and %0d writes pending", cycle, reads,
             writes);
    rst_n <= 0;
    repeat (8) @(posedge clk);
    board.reset_all();
    rst_n <= 1;
    master.bus.put();
    host.service.put();

    for (int s = 0; s < 2; s++) begin
        host.sread(s, "GV_S_STATUS", value);
        check(value == reg_const("GV_STATUS_IDR_PENDING"),
              $sformatf("stream %0d STATUS %h after reset", s, value));
        foreach (names[i]) begin
            host.sread(s, names[i], value);
            check(value == 0, $sformatf("stream %0d %s = %h after reset", s, names[i], value));
        end
    end

    // both streams again, each from an IDR
    host.enable_irq(32'hffff_ffff);
    host.commit(0, cfg0, result, 0);
    host.commit(1, cfg1, result, 0);
    host.enable(0);
    host.enable(1);
    for (int f = 3; f < 5; f++) begin
        push_frame(0, f, f == 3);
        push_frame(1, f, f == 3);
    end
    finish_streams();
endtask

// INTRA 16x16 AC BLOCKS WITH nC FROM 4 TO 7
// The top left of the mandelbrot clip at QP 6 gives Intra 16x16 macroblocks
// with coded AC blocks next to busier ones.
task automatic test_e2e_intra16_nc();
    start_services();
    start_stream(0, clip_cfg(0, 6, 96, 48));
    for (int f = 0; f < 3; f++) push_frame(0, f, f == 0);
    finish_streams();
endtask

// RECORDS OF I FRAMES IN THE INTRA-ONLY BUILD
// A frame that is neither IDR nor P exists only in the intra-only build. It
// ends DONE, OVERFLOW (in a ring of 64 bytes), BUS_ERROR and ABORTED here,
// each record with both type bits 0, and a job behind the abort ends
// CANCELLED.
task automatic test_e2e_intra_status();
    gv_stream_cfg cfg = clip_cfg(0, 24, 48, 32);
    gv_stream_cfg tiny;
    gv_stream_state s;
    gv_job job;
    gv_job queued;
    int result;
    int frame = 0;

    start_services();
    start_stream(0, cfg);
    s = board.state(0);
    push_frame(0, frame++, 1);
    push_frame(0, frame++, 0);
    host.wait_idle(0);

    // OVERFLOW
    host.enable(0, 0);
    while (s.ring_rd != s.ring_wr) @(posedge clk);
    tiny = cfg.copy();
    tiny.ring_base = 0;
    tiny.ring_size = 64;
    host.commit(0, tiny, result, 0);
    host.enable(0);
    host.push(0, frame++, job);
    job.expect_status = 1;
    host.wait_idle(0);
    check(!job.was_idr, "the I frame dropped as OVERFLOW is reported as an IDR");

    // BUS_ERROR, with no job behind it that could meet the stop
    host.enable(0, 0);
    cfg = cfg.copy();
    cfg.ring_base = 0;
    host.commit(0, cfg, result, 0);
    host.enable(0);
    host.error_next_source = RESP_SLVERR;
    host.push(0, frame++, job);
    job.expect_status = 2;
    host.wait_idle(0);
    check(!job.was_idr, "the I frame ended by BUS_ERROR is reported as an IDR");
    expect_stop(0, 2, "bus error");

    // ABORTED with the next job CANCELLED, each try behind an IDR so that the
    // killed frame is an I frame
    for (int attempt = 0; attempt < 4 && (status_count(0, 3) == 0 || status_count(0, 4) == 0);
         attempt++) begin
        host.enable(0);
        push_frame(0, frame++, 1);
        host.wait_idle(0);
        abort_in_flight(0, frame, job, queued);
        check(!job.was_idr && !queued.was_idr, "a frame behind a DONE IDR is reported as an IDR");
    end
    check(status_count(0, 3) > 0, "no abort caught a frame in flight");

    host.enable(0);
    push_frame(0, frame++, 1);
    push_frame(0, frame++, 0);
    finish_streams();
    for (int status = 0; status < 5; status++)
        check(status_count(0, status) > 0, $sformatf("no %s record", status_name(status)));
endtask
