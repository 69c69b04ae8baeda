// HELPERS
function automatic gv_stream_cfg clip_cfg(int stream, int qp = 28, int width = 0, int height = 0);
    gv_stream_cfg cfg = new();
    cfg.width = (width > 0) ? width : host.clip_width[stream];
    cfg.height = (height > 0) ? height : host.clip_height[stream];
    cfg.qp = qp;
    cfg.qp_min = 0;
    cfg.qp_max = 51;
    cfg.level_idc = 30;
    cfg.ring_size = 256 * 1024;
    return cfg;
endfunction

task automatic start_services(bit use_irq = 1);
    if (use_irq) begin
        host.enable_irq(32'hffff_ffff);
        fork
            host.irq_service();
        join_none
    end else begin
        fork
            host.poll_service();
        join_none
    end
endtask

task automatic start_stream(int stream, gv_stream_cfg cfg);
    int result;
    host.commit(stream, cfg, result, 0);
    host.enable(stream);
    fork
        host.drain(stream);
    join_none
endtask

// Pushes once the stream holds fewer than four jobs.
task automatic push_frame(int stream, int frame, int expect_idr = -1, int expect_status = -1);
    gv_job job;
    while (board.state(stream).pending.size() >= 4) @(posedge clk);
    host.push(stream, frame, job);
    job.expect_idr = expect_idr;
    job.expect_status = expect_status;
endtask

task automatic wait_streams();
    foreach (board.streams[s]) host.wait_idle(s);
endtask

// Registers that must agree with the scoreboard once a stream is quiet.
task automatic check_stream_registers(int stream);
    gv_stream_state s = board.state(stream);
    int unsigned value;
    host.sread(stream, "GV_S_RING_WR_PTR", value);
    check(value == s.ring_wr, $sformatf("stream %0d RING_WR_PTR %0d, expected %0d", stream, value,
                                        s.ring_wr));
    host.sread(stream, "GV_S_CNT_DONE", value);
    check(value == s.done_since_reset, $sformatf("stream %0d CNT_DONE %0d, expected %0d", stream,
                                                 value, s.done_since_reset));
    host.sread(stream, "GV_S_CNT_BYTES", value);
    check(value == 32'(s.bytes_since_reset), $sformatf("stream %0d CNT_BYTES %0d, expected %0d",
                                                       stream, value, s.bytes_since_reset));
    host.sread(stream, "GV_S_STATUS", value);
    check(gv_regs_jobs_held(value) == 0 && gv_regs_records(value) == 0,
          $sformatf("stream %0d STATUS %h with every record popped", stream, value));
    host.sread(stream, "GV_S_REF", value);
    if (s.reference != null)
        check((value & reg_const("GV_REF_VALID")) != 0 && gv_regs_ref_tag(value) == s.reference.tag,
              $sformatf("stream %0d REF %h, expected tag %0d", stream, value, s.reference.tag));
endtask

task automatic finish_streams();
    wait_streams();
    foreach (board.streams[s]) check_stream_registers(s);
endtask

// END-TO-END TESTS
task automatic test_e2e_qcif();
    start_services();
    start_stream(0, clip_cfg(0));
    for (int f = 0; f < 5; f++) push_frame(0, f, f == 0);
    finish_streams();
    check(board.state(0).done_frames == 5, "five frames expected DONE");
endtask

// Two cropped sizes side by side. The memory model faults every source
// byte read at or right of WIDTH, or at or below HEIGHT.
task automatic test_e2e_crop();
    start_services();
    start_stream(0, clip_cfg(0));
    start_stream(1, clip_cfg(1));
    for (int f = 0; f < 3; f++) begin
        push_frame(0, f, f == 0);
        push_frame(1, f, f == 0);
    end
    finish_streams();
endtask

// P frames one and two macroblocks wide, with a third stream queued behind.
task automatic test_e2e_narrow();
    start_services();
    start_stream(0, clip_cfg(0, 28, 16, 48));
    start_stream(1, clip_cfg(1, 28, 32, 32));
    start_stream(2, clip_cfg(2, 28, 64, 48));
    for (int f = 0; f < 4; f++) push_frame(0, f, f == 0);
    for (int f = 0; f < 4; f++) push_frame(1, f, f == 0);
    for (int f = 0; f < 2; f++) push_frame(2, f, f == 0);
    finish_streams();
endtask

task automatic test_e2e_axi_harsh();
    start_services();
    start_stream(0, clip_cfg(0));
    for (int f = 0; f < 3; f++) push_frame(0, f, f == 0);
    finish_streams();
endtask

// Reset while frames are in flight, then a push and a read, each in the
// first cycle after a reset ends.
task automatic test_e2e_reset();
    gv_stream_cfg cfg = clip_cfg(0);
    int unsigned value;
    int unsigned push_addr;
    bit [31:0] data;
    bit [1:0] resp;

    start_services();
    start_stream(0, cfg);
    for (int f = 0; f < 4; f++) push_frame(0, f, f == 0);
    while (board.state(0).done_frames < 1) @(posedge clk);
    do begin
        repeat (100) @(posedge clk);
        host.sread(0, "GV_S_PROGRESS", value);
    end while ((value & 32'h3fff) < 10);

    push_addr = host.sreg(0, "GV_S_JOB_PUSH");
    host.epoch++;
    apply_reset(8);
    master.bus.get();
    master.write_held(push_addr[15:0], 1, resp, 4'hf, 0);
    master.bus.put();
    check(resp == RESP_SLVERR, $sformatf("push in the first cycle after reset answered %0d", resp));
    host.read_reg(reg_const("GV_REG_ID"), value, RESP_OKAY, "ID");
    check(value == reg_const("GV_ID_VALUE"), $sformatf("ID %h after reset", value));
    host.sread(0, "GV_S_CFG_STATUS", value);
    check(value == 32'h0020_0000, $sformatf("CFG_STATUS %h after reset", value));
    host.sread(0, "GV_S_STATUS", value);
    check(value == reg_const("GV_STATUS_IDR_PENDING"), $sformatf("STATUS %h after reset", value));
    host.sread(0, "GV_S_ENABLE", value);
    check(value == 0, $sformatf("ENABLE %h after reset", value));
    host.sread(0, "GV_S_RING_WR_PTR", value);
    check(value == 0, $sformatf("RING_WR_PTR %h after reset", value));
    host.read_reg(reg_const("GV_REG_IRQ_ENABLE"), value, RESP_OKAY, "IRQ_ENABLE");
    check(value == 0, $sformatf("IRQ_ENABLE %h after reset", value));

    host.epoch++;
    apply_reset(3);
    master.bus.get();
    master.read_held(reg_const("GV_REG_ID"), data, resp, 0);
    master.bus.put();
    check(resp == RESP_OKAY && data == reg_const("GV_ID_VALUE"),
          $sformatf("ID read in the first cycle after reset: %h resp %0d", data, resp));

    host.enable_irq(32'hffff_ffff);
    start_stream(0, cfg);
    for (int f = 4; f < 6; f++) push_frame(0, f, f == 4);
    finish_streams();
endtask

// A RING POINTER WRITE THAT MEETS A BLOCK RESET
// The host's drain takes the offset of a copied frame and then waits for the
// register bus, which the test holds across a block reset. The drain must give
// the write up, since after the reset the ring size is 0 and RING_RD_PTR
// answers SLVERR.
task automatic test_e2e_reset_drain();
    gv_stream_cfg cfg = clip_cfg(0, 28, 32, 32);
    longint copied;

    host.drain_delay_min = 400;
    host.drain_delay_max = 400;
    start_services();
    start_stream(0, cfg);
    push_frame(0, 0, 1);
    @(host.record_seen);
    copied = cycle;

    repeat (200) @(posedge clk);
    host.service.get();
    master.bus.get();
    while (cycle < copied + 420) @(posedge clk);
    host.epoch++;
    rst_n <= 0;
    repeat (8) @(posedge clk);
    board.reset_all();
    rst_n <= 1;
    master.bus.put();
    host.service.put();
    repeat (20) @(posedge clk);
    check(host.drains_dropped == 1,
          $sformatf("%0d pointer writes given up at the reset, expected 1", host.drains_dropped));

    host.drain_delay_min = 10;
    host.drain_delay_max = 200;
    host.enable_irq(32'hffff_ffff);
    start_stream(0, cfg);
    for (int f = 1; f < 4; f++) push_frame(0, f, f == 1);
    finish_streams();
endtask

// A read error ends the frame as BUS_ERROR and cancels the queued job. A
// write error on a reconstruction does the same. Each stop is followed by
// an IDR that decodes. The job behind the read error may meet the stop, and
// its push then answers SLVERR. A push after the stop always does.
task automatic test_e2e_bus_error();
    gv_stream_cfg cfg = clip_cfg(0, 28, 64, 48);
    int unsigned value;
    gv_job job;
    gv_job behind;
    longint error_cycle = -1;

    start_services();
    start_stream(0, cfg);
    push_frame(0, 0, 1);
    host.wait_idle(0);

    host.error_next_source = RESP_SLVERR;
    fork
        while (error_cycle < 0) begin
            @(posedge clk);
            if (axi.rvalid === 1'b1 && axi.rready === 1'b1 && axi.rresp[1] === 1'b1) error_cycle = cycle;
        end
    join_none
    push_frame(0, 1, -1, 2);
    host.push(0, 2, behind, RESP_OKAY, -1, -1, 1);
    behind.expect_status = 4;
    check(!behind.refused || error_cycle >= 0,
          "the push behind the read error was refused before any error response");
    host.wait_idle(0);
    host.sread(0, "GV_S_STATUS", value);
    check(gv_regs_state(value) == 0 && gv_regs_stop_cause(value) == 2,
          $sformatf("STATUS %h after a read error", value));
    host.sread(0, "GV_S_REF", value);
    check((value & reg_const("GV_REF_VALID")) == 0, "reference kept after a bus error stop");
    check(host.error_events.exists(0), "no error interrupt for the bus error");
    $display("e2e_bus_error: the job behind the read error was %s",
             behind.refused ? "refused by the stop" : "queued and cancelled");

    host.push(0, 2, job, RESP_SLVERR);
    host.sread(0, "GV_S_STATUS", value);
    check(gv_regs_jobs_held(value) == 0, $sformatf("STATUS %h after a push to the stopped stream", value));

    host.enable(0);
    push_frame(0, 3, 1);
    push_frame(0, 4, 0);
    host.wait_idle(0);

    host.error_next_recon = RESP_DECERR;
    push_frame(0, 5, -1, 2);
    host.wait_idle(0);
    host.sread(0, "GV_S_STATUS", value);
    check(gv_regs_stop_cause(value) == 2, $sformatf("STATUS %h after a write error", value));

    // a push right after the error response, which may meet the stop
    host.enable(0);
    host.error_next_source = RESP_SLVERR;
    error_cycle = -1;
    fork
        while (error_cycle < 0) begin
            @(posedge clk);
            if (axi.rvalid === 1'b1 && axi.rready === 1'b1 && axi.rresp[1] === 1'b1) error_cycle = cycle;
        end
    join_none
    push_frame(0, 6, 1, 2);
    while (error_cycle < 0) @(posedge clk);
    host.push(0, 7, behind, RESP_OKAY, -1, -1, 1);
    behind.expect_status = 4;
    host.wait_idle(0);
    $display("e2e_bus_error: the job pushed after the error response was %s",
             behind.refused ? "refused by the stop" : "queued and cancelled");

    host.enable(0);
    push_frame(0, 8, 1);
    finish_streams();
endtask

// Abort of a stream with a frame in flight while a second stream runs. The
// drain from the abort write to the stream's last record is measured
// against 4,000 cycles, and the other stream must lose no frame.
task automatic test_e2e_abort();
    gv_stream_cfg cfg = clip_cfg(0);
    gv_stream_state s;
    int unsigned value;
    longint abort_cycle;
    longint drained;
    int records_before;

    start_services();
    start_stream(0, cfg);
    start_stream(1, clip_cfg(1));
    s = board.state(0);
    push_frame(0, 0, 1);
    for (int f = 0; f < 4; f++) push_frame(1, f, f == 0);
    host.wait_idle(0);
    for (int f = 1; f < 4; f++) begin
        gv_job job;
        while (s.pending.size() >= 4) @(posedge clk);
        host.push(0, f, job);
        job.allow[0] = 1;
        job.allow[3] = 1;
        job.allow[4] = 1;
    end

    // abort once the first of these frames is well under way
    do begin
        repeat (50) @(posedge clk);
        host.sread(0, "GV_S_PROGRESS", value);
    end while ((value & 32'h3fff) < 20 && s.pending.size() == 3);
    records_before = s.records;
    host.swrite(0, "GV_S_CMD", reg_const("GV_CMD_ABORT"));
    abort_cycle = cycle;
    while (s.pending.size() != 0) @(posedge clk);
    drained = cycle - abort_cycle;
    $display("e2e_abort: %0d records drained %0d cycles after the abort write",
             s.records - records_before, drained);
    check(drained <= 4000, $sformatf("abort drain took %0d cycles, limit 4,000", drained));
    check(s.status_count.exists(3) && s.status_count[3] == 1,
          "the frame in flight did not complete ABORTED exactly once");
    host.sread(0, "GV_S_STATUS", value);
    check(gv_regs_state(value) == 0 && gv_regs_stop_cause(value) == 3,
          $sformatf("STATUS %h after the abort", value));
    host.sread(0, "GV_S_REF", value);
    check((value & reg_const("GV_REF_VALID")) == 0, "reference kept after the abort");

    host.enable(0);
    push_frame(0, 4, 1);
    finish_streams();
    check(board.state(1).done_frames == 4, "the other stream lost a frame");
endtask

// Slice limits in mid-row, with long skip runs on the QCIF stream and low-QP
// noise on the second. The stream check measures every NAL unit against the
// limit and the OVERSIZE count of its record.
task automatic test_e2e_slices();
    gv_stream_cfg cfg = clip_cfg(0);
    gv_stream_cfg noise = clip_cfg(1, 12);
    cfg.slice_max_bytes = 250;
    cfg.ep_reserve = 8;
    noise.slice_max_bytes = 200;
    noise.ep_reserve = 16;
    start_services();
    start_stream(0, cfg);
    start_stream(1, noise);
    for (int f = 0; f < 4; f++) push_frame(0, f, f == 0);
    for (int f = 0; f < 2; f++) push_frame(1, f, f == 0);
    finish_streams();
endtask

// Random retargets (rate, slice limit, deblocking offsets and early skip) committed between pushes,
// while earlier frames are in flight. The deblocking mode stays that of the first configuration.
// Each frame is compared with the model under the configuration its job was pushed with.
task automatic test_e2e_reconfig();
    gv_stream_cfg cfg = clip_cfg(0, 30, 64, 48);
    gv_cfg_draw draw = new();
    bit drawn;
    int result;
    int unsigned value;

    draw.reseed(32'(gv_rng::next()));
    start_services();
    start_stream(0, cfg);
    for (int f = 0; f < 8; f++) begin
        push_frame(0, f, f == 0);
        draw.hold(cfg, DRAW_RETARGET);
        drawn = draw.randomize() with { dbf_idc == held.dbf_idc; };
        check(drawn, "no retarget satisfies the constraints");
        if (draw.new_rate || draw.new_slice || draw.new_dbf || draw.new_skip) begin
            do begin
                repeat (20) @(posedge clk);
                host.sread(0, "GV_S_CFG_STATUS", value);
            end while ((value & reg_const("GV_CFG_COMMIT_PENDING")) != 0);
            cfg = draw.take();
            host.commit(0, cfg, result, 0);
            $display("e2e_reconfig: commit after frame %0d, QP %0d, slice %0d/%0d, skip threshold %0d, alpha %0d, beta %0d",
                     f, cfg.qp, cfg.slice_max_bytes, cfg.ep_reserve, cfg.skip_threshold,
                     cfg.dbf_alpha, cfg.dbf_beta);
        end
    end
    finish_streams();
endtask

// FORCE_IDR written while a frame is in flight takes effect at the next
// dispatch, which is either that frame's successor or, if the write beat
// the dispatch, the frame itself.
task automatic test_e2e_force_idr();
    gv_stream_cfg cfg = clip_cfg(0, 28, 64, 48);
    gv_stream_state s;
    int unsigned value;

    start_services();
    start_stream(0, cfg);
    s = board.state(0);
    push_frame(0, 0, 1);
    push_frame(0, 1, 0);
    do begin
        repeat (20) @(posedge clk);
        host.sread(0, "GV_S_PROGRESS", value);
    end while ((value & 32'h3fff) < 4 || s.done_frames < 1);
    host.swrite(0, "GV_S_CMD", reg_const("GV_CMD_FORCE_IDR"));
    push_frame(0, 2, 1);
    push_frame(0, 3, 0);
    finish_streams();
    host.sread(0, "GV_S_CMD", value);
    check((value & reg_const("GV_CMD_FORCE_IDR")) == 0, "FORCE_IDR still pending");
endtask

// A stream at level_idc 31, compared with the model, which also counts the
// vectors of every two consecutive macroblocks.
task automatic test_e2e_level31();
    gv_stream_cfg cfg = clip_cfg(0);
    cfg.level_idc = 31;
    start_services();
    start_stream(0, cfg);
    for (int f = 0; f < 3; f++) push_frame(0, f, f == 0);
    finish_streams();
endtask

// Aborts of stream 0 while stream 1 runs with a small slice limit, so that
// mode decision decides macroblocks again at every slice end. The first
// abort lands early in a frame, with stream 1 in flight. The second lands in
// the last macroblock row while a reconstruction write is outstanding.
// Each drain is measured from the abort write to the last record as the
// host pops it.
function automatic bit recon_of(int stream, bit [39:0] addr);
    gv_region region = mem.find_region(addr, addr);
    return region != null && region.kind == REGION_RECON && region.stream == stream;
endfunction

// Reconstruction writes of a stream from AW to B.
function automatic int recon_writes_outstanding(int stream);
    int count = 0;
    foreach (mem.writes[i]) if (recon_of(stream, mem.writes[i].addr)) count++;
    foreach (mem.responses[i]) if (recon_of(stream, mem.responses[i].addr)) count++;
    return count;
endfunction

task automatic push_abortable(int stream, int frame);
    gv_job job;
    while (board.state(stream).pending.size() >= 4) @(posedge clk);
    host.push(stream, frame, job);
    job.allow[0] = 1;
    job.allow[3] = 1;
    job.allow[4] = 1;
endtask

task automatic abort_and_measure(int stream, string label);
    gv_stream_state s = board.state(stream);
    int aborted_before = s.status_count.exists(3) ? s.status_count[3] : 0;
    int records_before = s.records;
    int unsigned value;
    longint abort_cycle;
    longint drained;

    host.swrite(stream, "GV_S_CMD", reg_const("GV_CMD_ABORT"));
    abort_cycle = cycle;
    while (s.pending.size() != 0) @(posedge clk);
    drained = cycle - abort_cycle;
    $display("e2e_abort_slices: %s, %0d records drained %0d cycles after the abort write", label,
             s.records - records_before, drained);
    check(drained <= 4000, $sformatf("%s: drain took %0d cycles, limit 4,000", label, drained));
    check(s.status_count.exists(3) && s.status_count[3] == aborted_before + 1,
          $sformatf("%s: the frame in flight did not complete ABORTED exactly once", label));
    host.sread(stream, "GV_S_STATUS", value);
    check(gv_regs_state(value) == 0 && gv_regs_stop_cause(value) == 3,
          $sformatf("%s: STATUS %h after the abort", label, value));
    host.sread(stream, "GV_S_REF", value);
    check((value & reg_const("GV_REF_VALID")) == 0,
          $sformatf("%s: reference kept after the abort", label));
endtask

task automatic test_e2e_abort_slices();
    gv_stream_cfg cfg = clip_cfg(0);
    gv_stream_cfg sliced = clip_cfg(1, 16);
    gv_stream_state s;
    int mbs = cfg.width_mbs() * cfg.height_mbs();
    int unsigned value;
    int unsigned other;
    int waited;

    sliced.slice_max_bytes = 100;
    sliced.ep_reserve = 8;
    start_services();
    start_stream(0, cfg);
    start_stream(1, sliced);
    s = board.state(0);
    push_frame(0, 0, 1);
    host.wait_idle(0);

    // early abort, stream 1 in flight
    fork
        for (int f = 0; f < 4; f++) push_frame(1, f, f == 0);
    join_none
    for (int f = 1; f < 4; f++) push_abortable(0, f);
    do host.sread(0, "GV_S_PROGRESS", value);
    while (gv_regs_progress_mbs(value) < 3 && s.pending.size() == 3);
    host.sread(1, "GV_S_STATUS", other);
    check((other & reg_const("GV_STATUS_IN_FLIGHT")) != 0,
          $sformatf("stream 1 not in flight at the first abort (STATUS %h)", other));
    abort_and_measure(0, "abort behind the sliced stream");

    // abort in the last row, reconstruction write outstanding
    host.enable(0);
    push_frame(0, 4, 1);
    host.wait_idle(0);
    push_abortable(0, 5);
    push_abortable(0, 6);
    do host.sread(0, "GV_S_PROGRESS", value);
    while (gv_regs_progress_mbs(value) < mbs - cfg.width_mbs() && s.pending.size() == 2);
    waited = 0;
    while (recon_writes_outstanding(0) == 0 && waited < 2000) begin
        @(posedge clk);
        waited++;
    end
    check(s.pending.size() == 2 && recon_writes_outstanding(0) > 0,
          "the second abort missed the last row of the frame or its reconstruction writes");
    abort_and_measure(0, "abort during reconstruction writeback");

    host.enable(0);
    push_frame(0, 7, 1);
    finish_streams();
    check(board.state(1).done_frames == 4, "the sliced stream lost a frame");
endtask

// A P frame of noise, coded in several slices, overflows a small ring. It is
// dropped with no byte published, and the next P frames predict from the
// last DONE frame and decode.
task automatic test_e2e_overflow_slices();
    gv_stream_cfg cfg = clip_cfg(0, 24);
    cfg.ring_size = 2048;
    cfg.slice_max_bytes = 300;
    cfg.ep_reserve = 8;
    start_services();
    start_stream(0, cfg);
    push_frame(0, 0, 1);
    host.wait_idle(0);
    push_frame(0, 1, 0, 1);
    host.wait_idle(0);
    push_frame(0, 2, 0);
    push_frame(0, 3, 0);
    finish_streams();
    check(board.state(0).status_count.exists(1) && board.state(0).status_count[1] == 1,
          "the noise P frame was not dropped as OVERFLOW");
    check(board.state(0).done_frames == 3, "three frames expected DONE");
endtask

// REGISTER TESTS
task automatic test_reg_basic();
    gv_stream_cfg cfg = clip_cfg(0, 28, 32, 32);
    int unsigned value;
    int result;
    string names[$];

    // reset values
    host.read_reg(reg_const("GV_REG_ID"), value, RESP_OKAY, "ID");
    check(value == reg_const("GV_ID_VALUE"), $sformatf("ID %h", value));
    host.read_reg(reg_const("GV_REG_CAPS"), value, RESP_OKAY, "CAPS");
    check(gv_regs_caps_streams(value) == 16 && (value & reg_const("GV_CAPS_INTER_ENABLE")) != 0 &&
          gv_regs_caps_job_slots(value) == 4 && gv_regs_caps_frame_slots(value) == 4,
          $sformatf("CAPS %h", value));
    host.read_reg(reg_const("GV_REG_IRQ_STATUS"), value, RESP_OKAY, "IRQ_STATUS");
    check(value == 0, $sformatf("IRQ_STATUS %h", value));
    host.read_reg(reg_const("GV_REG_IRQ_ENABLE"), value, RESP_OKAY, "IRQ_ENABLE");
    check(value == 0, $sformatf("IRQ_ENABLE %h", value));
    names = '{"GV_S_ENABLE", "GV_S_CMD", "GV_S_PROGRESS", "GV_S_CFG_SIZE",
              "GV_S_CFG_SEQ", "GV_S_CFG_DBF", "GV_S_CFG_RC", "GV_S_CFG_RC_LIMIT", "GV_S_CFG_TARGET",
              "GV_S_CFG_BUCKET", "GV_S_CFG_FULLNESS", "GV_S_CFG_SLICE", "GV_S_CFG_SKIP",
              "GV_S_CFG_IDR_PERIOD", "GV_S_CFG_RING_BASE_LO", "GV_S_CFG_RING_BASE_HI",
              "GV_S_CFG_RING_SIZE", "GV_S_JOB_SRC_Y_LO", "GV_S_JOB_SRC_STRIDE", "GV_S_JOB_TAG",
              "GV_S_JOB_PUSH", "GV_S_CPL_HEAD", "GV_S_CPL_BYTES", "GV_S_CPL_INFO", "GV_S_CPL_POP",
              "GV_S_RING_RD_PTR", "GV_S_RING_WR_PTR", "GV_S_CNT_DONE", "GV_S_CNT_ERROR", "GV_S_REF"};
    for (int s = 0; s < 16; s += 15)
        foreach (names[i]) begin
            host.sread(s, names[i], value);
            check(value == 0, $sformatf("stream %0d %s = %h after reset", s, names[i], value));
        end
    host.sread(3, "GV_S_CFG_STATUS", value);
    check(value == 32'h0020_0000, $sformatf("CFG_STATUS %h after reset", value));
    for (int s = 0; s < 16; s += 15) begin
        host.sread(s, "GV_S_STATUS", value);
        check(value == reg_const("GV_STATUS_IDR_PENDING"),
              $sformatf("stream %0d STATUS %h after reset, expected IDR_PENDING alone", s, value));
    end

    // unmapped and read-only
    host.read_reg(16'h0100, value, RESP_SLVERR, "global page end");
    check(value == 0, "unmapped read returned data");
    host.write_reg(16'h0ffc, 1, RESP_SLVERR, "between pages");
    host.read_reg(16'h2000, value, RESP_SLVERR, "past the last stream page");
    host.write_reg(16'h8000, 1, RESP_SLVERR, "high unmapped");
    host.write_reg(reg_const("GV_REG_ID"), 0, RESP_SLVERR, "ID");
    host.swrite(0, "GV_S_STATUS", 1, RESP_SLVERR);
    host.swrite(0, "GV_S_CPL_HEAD", 1, RESP_SLVERR);

    // IRQ_ENABLE storage
    host.write_reg(reg_const("GV_REG_IRQ_ENABLE"), 32'h0005_000a, RESP_OKAY, "IRQ_ENABLE");
    host.read_reg(reg_const("GV_REG_IRQ_ENABLE"), value, RESP_OKAY, "IRQ_ENABLE");
    check(value == 32'h0005_000a, $sformatf("IRQ_ENABLE read back %h", value));
    host.write_reg(reg_const("GV_REG_IRQ_ENABLE"), 0, RESP_OKAY, "IRQ_ENABLE");

    // push to a disabled stream, pop with no record
    host.commit(0, cfg, result, 0);
    host.swrite(0, "GV_S_CFG_SIZE", 0, RESP_SLVERR);
    host.swrite(0, "GV_S_CMD", reg_const("GV_CMD_COMMIT"), RESP_SLVERR);
    begin
        gv_job job;
        host.push(0, 0, job, RESP_SLVERR);
    end
    host.swrite(0, "GV_S_CPL_POP", 1, RESP_SLVERR);

    // push after the write that clears ENABLE, then a full queue
    host.enable(0);
    fork
        host.drain(0);
    join_none
    push_frame(0, 0, 1);
    host.enable(0, 0);
    begin
        gv_job job;
        host.push(0, 1, job, RESP_SLVERR);
    end
    host.enable(0);
    for (int f = 1; f < 4; f++) push_frame(0, f, 0);
    begin
        gv_job job;
        host.push(0, 4, job, RESP_SLVERR);
    end
    host.swrite(0, "GV_S_RING_RD_PTR", cfg.ring_size, RESP_SLVERR);

    // four records wait for the host, then drain by polling
    do begin
        repeat (200) @(posedge clk);
        host.sread(0, "GV_S_STATUS", value);
    end while (gv_regs_records(value) < 4);
    host.pop_all(0);
    host.swrite(0, "GV_S_CPL_POP", 1, RESP_SLVERR);
    finish_streams();
endtask

// TESTS OF THE KNOWN-ISSUES LIST

// Resize committed with three jobs queued at the old size: those keep the
// old size and generation, the first job pushed after the commit is an IDR
// at the new size.
task automatic test_e2e_resize();
    gv_stream_cfg old_cfg = clip_cfg(0, 28, 64, 48);
    gv_stream_cfg new_cfg;
    int result;

    start_services();
    start_stream(0, old_cfg);
    for (int f = 0; f < 3; f++) push_frame(0, f, f == 0);
    new_cfg = old_cfg.copy();
    new_cfg.width = 96;
    new_cfg.height = 64;
    host.commit(0, new_cfg, result, 0);
    push_frame(0, 3, 1);
    push_frame(0, 4, 0);
    finish_streams();
endtask

// A rejected commit: jobs pushed under it complete CONFIG_ERROR without any
// memory access, rather than running at the old size.
task automatic test_e2e_badcfg();
    gv_stream_cfg cfg = clip_cfg(0, 28, 64, 48);
    gv_stream_cfg bad;
    int result;
    int reads_before;
    int writes_before;
    int unsigned value;

    start_services();
    start_stream(0, cfg);
    push_frame(0, 0, 1);
    host.wait_idle(0);

    bad = cfg.copy();
    bad.width = 65;
    host.commit(0, bad, result, 1);
    host.sread(0, "GV_S_CFG_STATUS", value);
    check((value & reg_const("GV_CFG_GEN_REJECTED")) != 0, $sformatf("CFG_STATUS %h", value));
    repeat (200) @(posedge clk);
    check(host.error_events.exists(0), "no error interrupt for the rejected commit");

    reads_before = mem.read_bursts;
    writes_before = mem.write_bursts;
    push_frame(0, 1, -1, 5);
    push_frame(0, 2, -1, 5);
    host.wait_idle(0);
    check(mem.read_bursts == reads_before && mem.write_bursts == writes_before,
          $sformatf("%0d reads and %0d writes for jobs under a rejected generation",
                    mem.read_bursts - reads_before, mem.write_bursts - writes_before));

    host.commit(0, cfg, result, 0);
    push_frame(0, 3, 0);
    finish_streams();
endtask

// A stream enabled after reset and given a job without any COMMIT. The job
// completes CONFIG_ERROR under generation 0 with nothing read or written, and
// the stream encodes once a configuration is committed.
task automatic test_reg_nocommit();
    gv_stream_cfg cfg = clip_cfg(0, 28, 32, 32);
    gv_job job;
    int result;
    int unsigned value;

    start_services();
    host.enable(0);
    fork
        host.drain(0);
    join_none
    host.push(0, 0, job, RESP_OKAY, cfg.width, cfg.height);
    job.expect_status = 5;
    host.wait_idle(0);
    check(mem.read_bursts == 0 && mem.write_bursts == 0,
          $sformatf("%0d reads and %0d writes for a job pushed without a commit",
                    mem.read_bursts, mem.write_bursts));
    host.sread(0, "GV_S_CFG_STATUS", value);
    check(value == 32'h0020_0000, $sformatf("CFG_STATUS %h after a job without a commit", value));

    host.enable(0, 0);
    host.commit(0, cfg, result, 0);
    host.enable(0);
    push_frame(0, 1, 1);
    push_frame(0, 2, 0);
    finish_streams();
    check(board.state(0).done_frames == 2, "two frames expected DONE after the commit");
endtask

// An IDR that overflows the ring is dropped, and the next job is the IDR
// again, which decodes.
task automatic test_e2e_overflow();
    gv_stream_cfg cfg = clip_cfg(0, 24);
    cfg.ring_size = 4096;
    start_services();
    start_stream(0, cfg);
    push_frame(0, 0, -1, 1);
    host.wait_idle(0);
    push_frame(0, 1, 1);
    push_frame(0, 2, 0);
    push_frame(0, 3, 0);
    finish_streams();
endtask

// A ring change on a running stream is refused. Once the stream is stopped
// and every record popped it applies, with both pointers at zero.
task automatic test_e2e_ringchange();
    gv_stream_cfg cfg = clip_cfg(0, 28, 64, 48);
    gv_stream_cfg moved;
    int result;
    int unsigned value;

    start_services();
    start_stream(0, cfg);
    for (int f = 0; f < 3; f++) push_frame(0, f, f == 0);
    moved = cfg.copy();
    moved.ring_base = 0;
    host.commit(0, moved, result, 9);
    host.wait_idle(0);

    host.commit(0, cfg, result, 0);
    push_frame(0, 3, 0);
    host.wait_idle(0);

    host.enable(0, 0);
    while (board.state(0).ring_rd != board.state(0).ring_wr) @(posedge clk);
    moved.ring_base = 0;
    host.commit(0, moved, result, 0);
    host.enable(0);
    push_frame(0, 4, 0);
    host.wait_idle(0);
    host.sread(0, "GV_S_RING_RD_PTR", value);
    check(value == 0 || value == board.state(0).ring_rd, $sformatf("RING_RD_PTR %0d", value));
    finish_streams();
endtask

// Noise at QP 0: every frame must decode, and no frame may exceed 3,200
// bits a macroblock plus its headers.
task automatic test_e2e_qp0();
    gv_stream_cfg cfg = clip_cfg(0, 0);
    int mbs = cfg.width_mbs() * cfg.height_mbs();
    start_services();
    start_stream(0, cfg);
    push_frame(0, 0, 1);
    push_frame(0, 1, 0);
    finish_streams();
    check(board.max_frame_bytes * 8 <= mbs * 3200 + 2048,
          $sformatf("%0d bytes in a frame of %0d macroblocks", board.max_frame_bytes, mbs));
endtask

// THROUGHPUT
// An IDR and one P frame at 1920x1080 under the throughput memory profile.
// Each frame is timed from the first source read of its job to the cycle the
// host pops its record, so the interrupt service is counted in the figure.
task automatic test_tp_1080p();
    gv_stream_cfg cfg = clip_cfg(0, 28);
    gv_stream_state s;
    gv_job jobs[2];
    // static, because Verilator cannot write a captured associative array from the forked monitor
    static longint first_read[string];
    longint popped[2] = '{-1, -1};
    longint start;
    int mbs = cfg.width_mbs() * cfg.height_mbs();
    real per_mb;

    // A 1080p frame takes millions of cycles between records.
    first_read.delete();
    stall_cycles = 20000000;
    cfg.level_idc = 40;
    cfg.ring_size = 4 * 1024 * 1024;
    start_services();
    start_stream(0, cfg);
    s = board.state(0);

    // The regions exist before JOB_PUSH is written, so a read issued before
    // the push task returns is still seen.
    fork
        forever begin
            @(posedge clk);
            if (axi.arvalid === 1'b1 && axi.arready === 1'b1) begin
                gv_region region = mem.find_region(axi.araddr, axi.araddr);
                if (region != null && region.kind == REGION_SOURCE && !first_read.exists(region.name))
                    first_read[region.name] = cycle;
            end
            for (int f = 0; f < 2; f++)
                if (popped[f] < 0 && s.records > f) popped[f] = cycle;
        end
    join_none

    for (int f = 0; f < 2; f++) begin
        host.push(0, f, jobs[f]);
        jobs[f].expect_idr = (f == 0);
    end
    finish_streams();
    check(s.done_frames == 2, "an IDR and a P frame expected DONE");

    for (int f = 0; f < 2; f++) begin
        start = -1;
        foreach (jobs[f].regions[i])
            if (first_read.exists(jobs[f].regions[i].name) &&
                (start < 0 || first_read[jobs[f].regions[i].name] < start))
                start = first_read[jobs[f].regions[i].name];
        if (start < 0 || popped[f] < start) begin
            check(0, $sformatf("frame %0d: no source read or record to time", f));
            continue;
        end
        per_mb = real'(popped[f] - start) / mbs;
        $display("tp_1080p: %s frame, %0d cycles from the first source read to the record, %0d MBs, %.1f cycles per MB",
                 (f == 0) ? "IDR" : "P", popped[f] - start, mbs, per_mb);
        if (f == 1)
            check(per_mb <= 720.0, $sformatf("P frame takes %.1f cycles per MB, limit 720", per_mb));
    end
endtask

`include "gv_top_mbrc_tests.svh"
`include "gv_reconf_tests.svh"
`include "gv_rc_tests.svh"
`include "gv_cover_tests.svh"
`include "gv_reset_tests.svh"
`include "gv_reset_cut_tests.svh"
`include "gv_latency_tests.svh"
`include "gv_latency_burst_tests.svh"
`include "gv_jobs_tests.svh"
`include "gv_axi_tests.svh"
`include "gv_reg_map_tests.svh"
`include "gv_geom_tests.svh"
`include "gv_edge_tests.svh"
`include "gv_error_tests.svh"
`include "gv_engine_tests.svh"
`include "gv_write_order_tests.svh"
`include "gv_kill_first_tests.svh"

task automatic run_test(string name);
    case (name)
        "reconf_random", "reconf_random_1", "reconf_random_2", "reconf_random_3", "reconf_intra", "reconf_intra_2",
        "reconf_single":
            test_reconf_random();
        "reconf_reset":   test_reconf_random(100);
        "e2e_streams16":  test_e2e_streams16();
        "e2e_idr_resize_midframe": test_e2e_idr_resize_midframe();
        "e2e_stream_reset": test_e2e_stream_reset();
        "e2e_abort_md":   test_e2e_abort_md();
        "e2e_kill_queued": test_e2e_kill_queued();
        "tp_streams16":   test_tp_streams16();
        "reg_basic":      test_reg_basic();
        "reg_nocommit":   test_reg_nocommit();
        "reg_map_fields", "reg_map_fields_single": test_reg_map_fields();
        "reg_map_handshake": test_reg_map_handshake();
        "reg_map_one_at_a_time": test_reg_map_one_at_a_time();
        "reg_map_enable_strobe": test_reg_map_enable_strobe();
        "e2e_qcif":       test_e2e_qcif();
        "e2e_mbrc":       test_e2e_mbrc();
        "e2e_crop":       test_e2e_crop();
        "e2e_narrow":     test_e2e_narrow();
        "e2e_reset":      test_e2e_reset();
        "e2e_reset_drain": test_e2e_reset_drain();
        "e2e_reset_pending": test_e2e_reset_pending();
        "e2e_reset_pulse1": test_e2e_reset_pulse(1);
        "e2e_reset_pulse2": test_e2e_reset_pulse(2);
        "e2e_reset_cut":  test_e2e_reset_cut();
        "e2e_reg_latency16": test_e2e_reg_latency16();
        "e2e_reg_burst16": test_e2e_reg_burst16();
        "e2e_push_uncommitted", "e2e_push_uncommitted_single": test_e2e_push_uncommitted();
        "e2e_axi_harsh":  test_e2e_axi_harsh();
        "e2e_axi_edges":  test_e2e_axi_edges();
        "e2e_axi_ring_min": test_e2e_axi_ring_min();
        "e2e_axi_recon_strobes": test_e2e_axi_recon_strobes();
        "e2e_axi_exokay_ring": test_e2e_axi_exokay(3, -1);
        "e2e_axi_exokay_recon": test_e2e_axi_exokay(2, -1);
        "e2e_axi_exokay_read": test_e2e_axi_exokay(0, 1);
        "e2e_axi_error_ids": test_e2e_axi_error_ids();
        "e2e_axi_alignment": test_e2e_axi_alignment();
        "e2e_axi_aw_with_w": test_e2e_axi_aw_with_w(1);
        "e2e_axi_aw_with_w_streams4": test_e2e_axi_aw_with_w(4);
        "e2e_axi_w_before_aw": test_e2e_axi_w_before_aw();
        "e2e_axi_write_order_mix": test_e2e_axi_write_order_mix();
        "e2e_bus_error":  test_e2e_bus_error();
        "e2e_resize":     test_e2e_resize();
        "e2e_badcfg":     test_e2e_badcfg();
        "e2e_overflow":   test_e2e_overflow();
        "e2e_ringchange": test_e2e_ringchange();
        "e2e_qp0":        test_e2e_qp0();
        "e2e_abort":      test_e2e_abort();
        "e2e_slices":     test_e2e_slices();
        "e2e_reconfig":   test_e2e_reconfig();
        "e2e_force_idr":  test_e2e_force_idr();
        "e2e_level31":    test_e2e_level31();
        "e2e_abort_slices":    test_e2e_abort_slices();
        "e2e_overflow_slices": test_e2e_overflow_slices();
        "tp_1080p":       test_tp_1080p();
        "e2e_cbr":        test_e2e_cbr();
        "e2e_mbrc_model": test_e2e_mbrc_model();
        "e2e_prune_clips": test_e2e_prune_clips();
        "e2e_mbrc_slices": test_e2e_mbrc_slices();
        "prune_rotation1": test_prune_rotation1();
        "prune_rotation2": test_prune_rotation2();
        "rate_180k":      test_rate_180k();
        "rate_240k":      test_rate_240k();
        "rate_retarget":  test_rate_retarget();
        "rate_cut_noise": test_rate_cut_noise();
        "rate_bars_retarget": test_rate_bars_retarget();
        "rate_zoneplate_idr": test_rate_zoneplate_idr();
        "rate_life":      test_rate_life();
        "rate_perlin_retarget": test_rate_perlin_retarget();
        "rate_hald_idr":  test_rate_hald_idr();
        "rate_checker_cut": test_rate_checker_cut();
        "e2e_status16":   test_e2e_status16();
        "e2e_ring_end":   test_e2e_ring_end();
        "e2e_reset_busy": test_e2e_reset_busy();
        "e2e_intra16_nc": test_e2e_intra16_nc();
        "e2e_intra_status": test_e2e_intra_status();
        "e2e_jobs_queue": test_e2e_jobs_queue();
        "e2e_jobs_irq":   test_e2e_jobs_irq();
        "e2e_jobs_states": test_e2e_jobs_states();
        "e2e_jobs_types": test_e2e_jobs_types();
        "e2e_jobs_dispatch": test_e2e_jobs_dispatch();
        "e2e_jobs_records": test_e2e_jobs_records();
        "e2e_geom_edges": test_e2e_geom_edges();
        "e2e_geom_crop":  test_e2e_geom_crop();
        "e2e_geom_slices": test_e2e_geom_slices();
        "e2e_geom_ep":    test_e2e_geom_ep();
        "e2e_geom_last_skip": test_e2e_geom_last_skip();
        "e2e_geom_qp":    test_e2e_geom_qp();
        "e2e_geom_resize": test_e2e_geom_resize();
        "e2e_geom_reset_resize": test_e2e_geom_reset_resize();
        "e2e_geom_idr_period": test_e2e_geom_idr_period();
        "e2e_geom_commit": test_e2e_geom_commit();
        "e2e_edge_slots": test_e2e_edge_slots(1);
        "e2e_edge_slots_reuse": test_e2e_edge_slots(0);
        "e2e_edge_error_abort": test_e2e_edge_error_abort();
        "e2e_edge_handover": test_e2e_edge_handover();
        "e2e_edge_qp":    test_e2e_edge_qp();
        "e2e_edge_qp_commit": test_e2e_edge_qp_commit();
        "e2e_error_random", "e2e_error_random_2": test_e2e_error_random();
        "e2e_error_last_write": test_e2e_error_last_write();
        "e2e_error_ring": test_e2e_error_ring();
        "e2e_error_reset": test_e2e_error_reset();
        "e2e_error_abort_next": test_e2e_error_abort_next();
        "e2e_reg_worst":  test_e2e_reg_worst();
        "e2e_kill_first_abort_1": test_e2e_kill_first(KILL_ABORT, 64);
        "e2e_kill_first_abort_2": test_e2e_kill_first(KILL_ABORT, 70);
        "e2e_kill_first_abort_3": test_e2e_kill_first(KILL_ABORT, 136);
        "e2e_kill_first_abort_4": test_e2e_kill_first(KILL_ABORT, 148);
        "e2e_kill_first_reset_1": test_e2e_kill_first(KILL_RESET, 66);
        "e2e_kill_first_reset_2": test_e2e_kill_first(KILL_RESET, 72);
        "e2e_kill_first_reset_3": test_e2e_kill_first(KILL_RESET, 132);
        "e2e_kill_first_reset_4": test_e2e_kill_first(KILL_RESET, 144);
        "e2e_kill_first_error_1": test_e2e_kill_first(KILL_ERROR, 72);
        "e2e_kill_first_error_2": test_e2e_kill_first(KILL_ERROR, 78);
        "e2e_kill_first_error_3": test_e2e_kill_first(KILL_ERROR, 138);
        "e2e_kill_first_error_4": test_e2e_kill_first(KILL_ERROR, 154);
        "e2e_kill_first_intra_1": test_e2e_kill_first(KILL_RESET, 66);
        "e2e_kill_first_intra_2": test_e2e_kill_first(KILL_ABORT, 144);
        "e2e_kill_first_single_1": test_e2e_kill_first(KILL_ABORT, 68);
        "e2e_kill_first_single_2": test_e2e_kill_first(KILL_RESET, 148);
        default: $fatal(1, "unknown test %s", name);
    endcase
endtask
