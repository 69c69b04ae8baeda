// BUILD CHECKS
// CAPS must describe the build under test. The single-stream build has no
// page for stream 1 or above, so those addresses are unmapped.
task automatic check_build();
    int unsigned value;
    host.read_reg(reg_const("GV_REG_CAPS"), value, RESP_OKAY, "CAPS");
    check(gv_regs_caps_streams(value) == BuildStreams &&
          ((value & reg_const("GV_CAPS_INTER_ENABLE")) != 0) == BuildInter &&
          gv_regs_caps_job_slots(value) == 4 && gv_regs_caps_frame_slots(value) == 4,
          $sformatf("CAPS %h in the %s build", value, BuildName));
    if (BuildStreams == 1) begin
        host.read_reg(gv_regs_stream_base(1) + reg_const("GV_S_STATUS"), value, RESP_SLVERR,
                      "stream 1 STATUS");
        check(value == 0, $sformatf("unmapped stream 1 STATUS read returned %h", value));
        host.write_reg(gv_regs_stream_base(1) + reg_const("GV_S_ENABLE"), 1, RESP_SLVERR,
                       "stream 1 ENABLE");
        host.read_reg(gv_regs_stream_base(15) + reg_const("GV_S_CFG_STATUS"), value, RESP_SLVERR,
                      "stream 15 CFG_STATUS");
        host.write_reg(gv_regs_stream_base(15) + reg_const("GV_S_JOB_PUSH"), 1, RESP_SLVERR,
                       "stream 15 JOB_PUSH");
        host.read_reg(reg_const("GV_REG_IRQ_ENABLE"), value, RESP_OKAY, "IRQ_ENABLE");
        host.write_reg(reg_const("GV_REG_IRQ_ENABLE"), 32'hffff_ffff, RESP_OKAY, "IRQ_ENABLE");
        host.read_reg(reg_const("GV_REG_IRQ_ENABLE"), value, RESP_OKAY, "IRQ_ENABLE");
        check(value == 32'h0001_0001, $sformatf("IRQ_ENABLE %h with one stream", value));
        host.write_reg(reg_const("GV_REG_IRQ_ENABLE"), 0, RESP_OKAY, "IRQ_ENABLE");
    end
endtask

// The schedule asks for a block reset. The test owns the reset pin, so it
// applies the reset here.
task automatic serve_block_reset(gv_reconf_sched sched);
    forever begin
        @(posedge clk);
        if (!sched.block_reset_request) continue;
        host.epoch++;
        apply_reset(8);
        sched.block_reset_request = 0;
    end
endtask

// RANDOM RECONFIGURATION
task automatic test_reconf_random(int block_reset_percent = 30);
    gv_reconf_sched sched = new(host, board, mem, axi);
    sched.block_reset_percent = block_reset_percent;
    sched.num_streams = BuildStreams;
    sched.max_streams = BuildStreams;
    sched.inter_enable = BuildInter;
    if (BuildStreams == 1) begin
        sched.jobs_min = 16;
        sched.jobs_max = 24;
        sched.max_actions = 30;
    end
    check_build();
    start_services();
    fork
        serve_block_reset(sched);
    join_none
    sched.run();
    sched.final_check();
    sched.report();
    foreach (board.streams[s]) check_stream_registers(s);
    check(sched.errors == 0, $sformatf("%0d schedule faults", sched.errors));
endtask

// SIXTEEN STREAMS
task automatic test_e2e_streams16();
    int sizes[8][2] = '{'{16, 16}, '{32, 16}, '{48, 32}, '{16, 32}, '{32, 32}, '{48, 16},
                        '{16, 48}, '{32, 48}};
    start_services();
    for (int s = 0; s < 16; s++) begin
        gv_stream_cfg cfg = clip_cfg(s, 22 + s % 12, sizes[s % 8][0], sizes[s % 8][1]);
        start_stream(s, cfg);
    end
    for (int s = 0; s < 16; s++)
        fork
            automatic int stream = s;
            begin
                for (int f = 0; f < 3; f++) push_frame(stream, f, f == 0);
            end
        join_none
    repeat (100) @(posedge clk);
    for (int s = 0; s < 16; s++) while (board.state(s).done_frames < 3) @(posedge clk);
    finish_streams();
endtask

// IDR request and resize written while a QCIF frame is in its middle rows.
// The queued job is the next dispatch, so it must be an IDR. Jobs pushed
// after the resize carry a height that is not a multiple of 16.
task automatic test_e2e_idr_resize_midframe();
    gv_stream_cfg cfg = clip_cfg(0);
    gv_stream_cfg resized;
    gv_stream_state s;
    gv_job job;
    int unsigned value;
    int result;
    int mbs = cfg.width_mbs() * cfg.height_mbs();

    start_services();
    start_stream(0, cfg);
    s = board.state(0);
    push_frame(0, 0, 1);
    push_frame(0, 1, 0);
    push_frame(0, 2, 1);
    while (s.done_frames < 1) @(posedge clk);
    do begin
        repeat (100) @(posedge clk);
        host.sread(0, "GV_S_PROGRESS", value);
    end while (gv_regs_progress_mbs(value) < mbs / 3);
    check(s.done_frames == 1 && gv_regs_progress_mbs(value) < mbs,
          $sformatf("frame 1 not in flight at the requests (PROGRESS %0d)", value));
    host.swrite(0, "GV_S_CMD", reg_const("GV_CMD_FORCE_IDR"));
    resized = cfg.copy();
    resized.width = 144;
    resized.height = 90;
    host.commit(0, resized, result, 0);
    host.sread(0, "GV_S_PROGRESS", value);
    check(s.done_frames == 1 && gv_regs_progress_mbs(value) < mbs,
          $sformatf("frame 1 finished before the requests were written (PROGRESS %0d)", value));
    push_frame(0, 3, 1);
    push_frame(0, 4, 0);
    push_frame(0, 5, 0);
    finish_streams();
    host.sread(0, "GV_S_CMD", value);
    check((value & reg_const("GV_CMD_FORCE_IDR")) == 0, "FORCE_IDR still pending");
    host.sread(0, "GV_S_CFG_STATUS", value);
    check(gv_regs_cfg_active_gen(value) == gv_regs_cfg_gen(value) &&
          (value & reg_const("GV_CFG_COMMIT_PENDING")) == 0,
          $sformatf("CFG_STATUS %h after the resized frames", value));
endtask

// CMD.RESET of a CBR stream with a frame in flight, two jobs queued and a
// commit pending, while a second stream runs.
task automatic test_e2e_stream_reset();
    gv_stream_cfg cfg = clip_cfg(0, 30);
    gv_stream_cfg pending_cfg;
    gv_stream_state s;
    gv_job jobs[3];
    int unsigned value;
    int unsigned gen_before;
    int result;
    longint reset_cycle;
    longint drained;
    string names[6] = '{"GV_S_CNT_DONE", "GV_S_CNT_OVERFLOW", "GV_S_CNT_ERROR", "GV_S_CNT_BYTES",
                        "GV_S_RING_WR_PTR", "GV_S_RING_RD_PTR"};

    cfg.cbr = 1;
    cfg.target_bits = 6000;
    cfg.bucket_bits = 48000;
    cfg.fullness_bits = 24000;
    cfg.qp_min = 18;
    cfg.qp_max = 44;
    cfg.i_qp_offset = -2;
    start_services();
    start_stream(0, cfg);
    start_stream(1, clip_cfg(1, 28, 64, 48));
    s = board.state(0);
    for (int f = 0; f < 3; f++) push_frame(0, f, f == 0);
    host.wait_idle(0);
    fork
        for (int f = 0; f < 6; f++) push_frame(1, f, f == 0);
    join_none
    while (s.ring_rd != s.ring_wr || s.consumed.size() != 0) @(posedge clk);
    host.sread(0, "GV_S_CNT_DONE", value);
    check(value == 3, $sformatf("CNT_DONE %0d before the reset", value));

    for (int f = 0; f < 3; f++) host.push(0, 3 + f, jobs[f]);
    jobs[0].expect_status = 3;
    jobs[1].expect_status = 4;
    jobs[2].expect_status = 4;
    host.sread(0, "GV_S_CFG_STATUS", value);
    gen_before = gv_regs_cfg_gen(value);
    pending_cfg = cfg.copy();
    pending_cfg.dbf_alpha = 3;
    host.commit(0, pending_cfg, result, 0);
    do begin
        repeat (50) @(posedge clk);
        host.sread(0, "GV_S_PROGRESS", value);
    end while (gv_regs_progress_mbs(value) < 5);

    host.swrite(0, "GV_S_CMD", reg_const("GV_CMD_RESET"));
    reset_cycle = cycle;
    while (s.pending.size() != 0) @(posedge clk);
    drained = cycle - reset_cycle;
    $display("e2e_stream_reset: drained %0d cycles after the reset write", drained);
    check(drained <= 4000, $sformatf("reset drain took %0d cycles, limit 4,000", drained));

    host.sread(0, "GV_S_STATUS", value);
    check(gv_regs_state(value) == 0 && gv_regs_stop_cause(value) == 3 &&
          gv_regs_jobs_held(value) == 0 && (value & reg_const("GV_STATUS_IDR_PENDING")) != 0,
          $sformatf("STATUS %h after the reset", value));
    host.sread(0, "GV_S_CMD", value);
    check(value == 0, $sformatf("CMD %h after the reset drained", value));
    // copied out first, as in the schedule's stop task
    foreach (names[i]) begin
        string name = names[i];
        host.sread(0, name, value);
        check(value == 0, $sformatf("%s %0d after the reset", name, value));
    end
    host.sread(0, "GV_S_REF", value);
    check(value == 0, $sformatf("REF %h after the reset", value));
    host.sread(0, "GV_S_CFG_STATUS", value);
    check(gv_regs_cfg_gen(value) == gen_before && gv_regs_cfg_active_gen(value) == gen_before &&
          (value & (reg_const("GV_CFG_COMMIT_PENDING") | reg_const("GV_CFG_GEN_REJECTED"))) == 0,
          $sformatf("CFG_STATUS %h after the reset, generation before the dropped commit %0d",
                    value, gen_before));
    board.stream_reset(0);
    s.cfg = cfg.copy();

    // The rate control starts again from QP and FULLNESS, which the model
    // comparison of the next frames shows.
    host.enable(0);
    push_frame(0, 6, 1);
    push_frame(0, 7, 0);
    push_frame(0, 8, 0);
    finish_streams();
    check(board.state(1).done_frames == 6, "the other stream lost a frame");
    check(s.status_count.exists(3) && s.status_count[3] == 1 && s.status_count.exists(4) &&
          s.status_count[4] == 2, "expected one ABORTED and two CANCELLED records");
endtask

// Aborts of a one-MB-wide stream timed from the first source read of its
// frame, so that its macroblocks are in motion search or mode decision while
// the other one-MB-wide stream's macroblocks follow them.
task automatic test_e2e_abort_md();
    int delays[4] = '{40, 150, 350, 700};
    gv_stream_state s;
    gv_job job;
    gv_job queued;
    longint first_read;
    longint abort_cycle;
    longint drained;
    int unsigned value;
    int frame = 1;
    int other = 0;

    start_services();
    start_stream(0, clip_cfg(0, 28, 16, 64));
    start_stream(1, clip_cfg(1, 26, 16, 64));
    s = board.state(0);
    push_frame(0, 0, 1);
    host.wait_idle(0);
    fork
        for (int f = 0; f < 16; f++) push_frame(1, f, f == 0);
    join_none
    push_frame(0, frame++, 0);
    foreach (delays[k]) begin
        host.wait_idle(0);
        host.push(0, frame++, job);
        host.push(0, frame++, queued);
        job.allow[0] = 1;
        job.allow[3] = 1;
        queued.allow[0] = 1;
        queued.allow[3] = 1;
        queued.allow[4] = 1;
        first_read = -1;
        while (first_read < 0) begin
            @(posedge clk);
            if (axi.arvalid === 1'b1 && axi.arready === 1'b1 && axi.araddr >= job.src_y &&
                axi.araddr < job.src_y + 40'(job.src_stride * job.height))
                first_read = cycle;
        end
        repeat (delays[k]) @(posedge clk);
        host.sread(1, "GV_S_STATUS", value);
        if ((value & reg_const("GV_STATUS_IN_FLIGHT")) != 0) other++;
        host.swrite(0, "GV_S_CMD", reg_const("GV_CMD_ABORT"));
        abort_cycle = cycle;
        while (s.pending.size() != 0) @(posedge clk);
        drained = cycle - abort_cycle;
        $display("e2e_abort_md: abort %0d cycles after the first source read, drained in %0d cycles",
                 abort_cycle - first_read, drained);
        check(drained <= 4000, $sformatf("abort drain took %0d cycles, limit 4,000", drained));
        host.sread(0, "GV_S_STATUS", value);
        check(gv_regs_state(value) == 0 && gv_regs_stop_cause(value) == 3,
              $sformatf("STATUS %h after the abort", value));
        host.enable(0);
        push_frame(0, frame++, 1);
        push_frame(0, frame++, 0);
    end
    finish_streams();
    check(board.state(1).done_frames == 16, "the other stream lost a frame");
    check(other > 0, "the other stream was never in flight at an abort");
    check(s.status_count.exists(3) && s.status_count[3] >= 3,
          "fewer than three aborts caught a frame in flight");
endtask

// KILL OF A FRAME QUEUED BEHIND ANOTHER STREAM
// Stream 1's frame is dispatched while a QCIF P frame of stream 0 is in its
// middle rows, so it waits behind that frame in the dispatch order, with a
// frame of stream 2 behind it. Stream 1 is aborted there. Its waiting frame
// must end ABORTED without a single read or write, its queued jobs
// CANCELLED, and streams 0 and 2 must lose nothing.
function automatic longint unsigned job_bytes_read(gv_job job);
    longint unsigned bytes = 0;
    foreach (job.regions[i]) bytes += job.regions[i].bytes_read;
    return bytes;
endfunction

function automatic longint unsigned job_bytes_written(gv_job job);
    longint unsigned bytes = 0;
    foreach (job.regions[i]) bytes += job.regions[i].bytes_written;
    return bytes;
endfunction

task automatic test_e2e_kill_queued();
    gv_stream_cfg big = clip_cfg(0);
    gv_stream_state a;
    gv_stream_state b;
    gv_stream_state c;
    gv_job waiting;
    gv_job queued[2];
    gv_job behind;
    int mbs = big.width_mbs() * big.height_mbs();
    int unsigned status;
    int unsigned progress;
    int unsigned value;
    longint abort_cycle;
    longint drained;
    int done_before;

    start_services();
    start_stream(0, big);
    start_stream(1, clip_cfg(1, 26, 32, 32));
    start_stream(2, clip_cfg(2, 30, 48, 32));
    a = board.state(0);
    b = board.state(1);
    c = board.state(2);

    // stream 1 holds a reference, so its killed frame would have been a P frame
    push_frame(1, 0, 1);
    push_frame(2, 0, 1);
    push_frame(0, 0, 1);
    wait_streams();
    push_frame(0, 1, 0);
    do begin
        repeat (100) @(posedge clk);
        host.sread(0, "GV_S_PROGRESS", progress);
    end while (gv_regs_progress_mbs(progress) < mbs / 4);
    done_before = a.done_frames;

    // stream 1: one frame dispatched behind stream 0 and two queued, then stream 2 behind it
    host.push(1, 1, waiting);
    waiting.expect_status = 3;
    for (int j = 0; j < 2; j++) begin
        host.push(1, 2 + j, queued[j]);
        queued[j].expect_status = 4;
    end
    host.push(2, 1, behind);
    behind.expect_idr = 0;
    push_frame(0, 2, 0);

    // what the ports show of the wait
    host.sread(1, "GV_S_STATUS", status);
    check((status & reg_const("GV_STATUS_IN_FLIGHT")) != 0 && gv_regs_jobs_queued(status) == 2,
          $sformatf("stream 1 STATUS %h, expected a frame in flight and two jobs queued", status));
    host.sread(1, "GV_S_PROGRESS", value);
    check(gv_regs_progress_mbs(value) == 0, $sformatf("stream 1 PROGRESS %0d while it waits",
                                                      gv_regs_progress_mbs(value)));
    check(job_bytes_read(waiting) == 0 && job_bytes_written(waiting) == 0,
          "stream 1's waiting frame was read or written before the abort");
    host.sread(2, "GV_S_STATUS", status);
    check((status & reg_const("GV_STATUS_IN_FLIGHT")) != 0,
          $sformatf("stream 2 STATUS %h, expected a frame in flight", status));
    host.sread(0, "GV_S_PROGRESS", progress);
    check(a.done_frames == done_before && gv_regs_progress_mbs(progress) < mbs - 10,
          $sformatf("stream 0's frame is near its end (PROGRESS %0d of %0d) before the abort",
                    gv_regs_progress_mbs(progress), mbs));

    host.swrite(1, "GV_S_CMD", reg_const("GV_CMD_ABORT"));
    abort_cycle = cycle;
    while (b.pending.size() != 0) @(posedge clk);
    drained = cycle - abort_cycle;
    $display("e2e_kill_queued: abort at stream 0's macroblock %0d of %0d, 3 records drained %0d cycles after the abort write",
             gv_regs_progress_mbs(progress), mbs, drained);
    check(drained <= 4000, $sformatf("abort drain took %0d cycles, limit 4,000", drained));
    check(a.done_frames == done_before, "stream 0's frame ended before stream 1's records");
    check(waiting.was_p && !waiting.was_idr,
          "the killed frame's record does not carry the P type it was dispatched with");
    check(job_bytes_read(waiting) == 0 && job_bytes_written(waiting) == 0,
          "the killed frame was read or written");
    foreach (queued[j])
        check(job_bytes_read(queued[j]) == 0 && job_bytes_written(queued[j]) == 0,
              $sformatf("cancelled job %0d was read or written", queued[j].tag));
    host.sread(1, "GV_S_STATUS", status);
    check(gv_regs_state(status) == 0 && gv_regs_stop_cause(status) == 3 &&
          gv_regs_jobs_held(status) == 0 && (status & reg_const("GV_STATUS_IDR_PENDING")) != 0,
          $sformatf("stream 1 STATUS %h after the abort", status));
    host.sread(1, "GV_S_REF", value);
    check((value & reg_const("GV_REF_VALID")) == 0, "stream 1 kept its reference after the abort");
    host.sread(1, "GV_S_CMD", value);
    check(value == 0, $sformatf("stream 1 CMD %h once the abort drained", value));

    host.enable(1);
    push_frame(1, 4, 1);
    push_frame(1, 5, 0);
    finish_streams();
    check(a.done_frames == 3 && c.done_frames == 2, "stream 0 or stream 2 lost a frame");
    check(b.done_frames == 3 && b.status_count.exists(3) && b.status_count[3] == 1 &&
          b.status_count.exists(4) && b.status_count[4] == 2,
          "stream 1: expected three DONE, one ABORTED and two CANCELLED records");
endtask

// AGGREGATE THROUGHPUT
// Sixteen streams of 320x240 P frames under the throughput profile, timed
// over all streams from the first source read of a P frame to the pop of
// the last record.
task automatic test_tp_streams16();
    int rounds = 1;
    int mbs = 0;
    longint start = -1;
    longint stop;
    real per_mb;
    bit measuring;

    stall_cycles = 20000000;
    start_services();
    for (int s = 0; s < 16; s++) begin
        gv_stream_cfg cfg = clip_cfg(s, 28);
        cfg.ring_size = 1024 * 1024;
        start_stream(s, cfg);
        mbs += rounds * cfg.width_mbs() * cfg.height_mbs();
    end
    for (int s = 0; s < 16; s++) push_frame(s, 0, 1);
    wait_streams();

    fork
        forever begin
            @(posedge clk);
            if (measuring && start < 0 && axi.arvalid === 1'b1 && axi.arready === 1'b1 &&
                axi.arid == 4'd0)
                start = cycle;
        end
    join_none
    measuring = 1;
    for (int r = 0; r < rounds; r++)
        for (int s = 0; s < 16; s++) push_frame(s, 1 + r, 0);
    wait_streams();
    stop = cycle;
    finish_streams();
    if (start < 0) begin
        check(0, "no source read of a P frame to time");
        return;
    end
    per_mb = real'(stop - start) / mbs;
    $display("tp_streams16: %0d P macroblocks over 16 streams in %0d cycles, %.1f cycles per MB",
             mbs, stop - start, per_mb);
    check(per_mb <= 720.0, $sformatf("aggregate %.1f cycles per MB, limit 720", per_mb));
endtask
