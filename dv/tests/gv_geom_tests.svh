// FRAME GEOMETRY, SLICES AND QP AT THE LIMITS OF THE CONFIGURATION
function automatic gv_stream_cfg geom_cfg(int stream, int width, int height, int qp = 28);
    return clip_cfg(stream, qp, width, height);
endfunction

task automatic expect_done(int stream, int frames);
    check(board.state(stream).done_frames == frames,
          $sformatf("stream %0d: %0d frames DONE, expected %0d", stream,
                    board.state(stream).done_frames, frames));
endtask

// One macroblock row at the widest size, one macroblock column at the
// tallest, and a single macroblock, side by side.
task automatic test_e2e_geom_edges();
    start_services();
    start_stream(0, geom_cfg(0, 1920, 16));
    start_stream(1, geom_cfg(1, 16, 1920));
    start_stream(2, geom_cfg(2, 16, 16));
    for (int f = 0; f < 3; f++)
        for (int s = 0; s < 3; s++) push_frame(s, f, f == 0);
    finish_streams();
    for (int s = 0; s < 3; s++) expect_done(s, 3);
endtask

// Cropping on both axes. 1858 leaves one beat at the end of every source and
// reference row, and 18x18 and 50x34 have chroma planes of odd size.
task automatic test_e2e_geom_crop();
    start_services();
    start_stream(0, geom_cfg(0, 1858, 30));
    start_stream(1, geom_cfg(1, 18, 18));
    start_stream(2, geom_cfg(2, 50, 34));
    for (int f = 0; f < 2; f++) push_frame(0, f, f == 0);
    for (int f = 0; f < 3; f++) begin
        push_frame(1, f, f == 0);
        push_frame(2, f, f == 0);
    end
    finish_streams();
    expect_done(0, 2);
    expect_done(1, 3);
    expect_done(2, 3);
endtask

// SLICE LIMITS
// The smallest limit the commit check allows (EP_RESERVE + 64) on a single
// row, on a single macroblock of noise and with the largest EP_RESERVE.
task automatic test_e2e_geom_slices();
    gv_stream_cfg row = geom_cfg(0, 1920, 16, 20);
    gv_stream_cfg single = geom_cfg(1, 16, 16, 10);
    gv_stream_cfg reserved = geom_cfg(2, 64, 48, 24);
    gv_stream_state s;

    row.slice_max_bytes = 64;
    row.ep_reserve = 0;
    single.slice_max_bytes = 64;
    single.ep_reserve = 0;
    reserved.slice_max_bytes = 255 + 64;
    reserved.ep_reserve = 255;
    start_services();
    start_stream(0, row);
    start_stream(1, single);
    start_stream(2, reserved);
    for (int f = 0; f < 3; f++)
        for (int stream = 0; stream < 3; stream++) push_frame(stream, f, f == 0);
    finish_streams();

    for (int stream = 0; stream < 3; stream++) begin
        s = board.state(stream);
        expect_done(stream, 3);
        $display("e2e_geom_slices: stream %0d, %0d slices in %0d frames, at least %0d a frame, %0d over the limit",
                 stream, s.slice_nals, s.done_frames, s.fewest_slices, s.oversize_nals);
    end
    check(board.state(0).fewest_slices >= 2, "a frame of the single row was not cut into slices");
    check(board.state(0).oversize_nals > 0, "no macroblock of the row went over 64 bytes alone");
    check(board.state(1).oversize_nals == 3, "the noise macroblock was not over the limit in every frame");
    check(board.state(2).slice_nals > 3, "the 64-byte budget left by EP_RESERVE 255 cut no slice");
endtask

// Binary noise codes as I_PCM with many zero bytes, so emulation prevention
// bytes come into every slice. A slice of several macroblocks must stay
// within the limit without EP_RESERVE too, or be counted in OVERSIZE.
task automatic test_e2e_geom_ep();
    gv_stream_cfg bare = geom_cfg(0, 64, 48, 12);
    gv_stream_cfg reserved = geom_cfg(1, 64, 48, 12);

    bare.slice_max_bytes = 1600;
    bare.ep_reserve = 0;
    reserved.slice_max_bytes = 1600;
    reserved.ep_reserve = 255;
    start_services();
    start_stream(0, bare);
    start_stream(1, reserved);
    for (int f = 0; f < 3; f++)
        for (int stream = 0; stream < 2; stream++) push_frame(stream, f, f == 0);
    finish_streams();

    for (int stream = 0; stream < 2; stream++) begin
        gv_stream_state s = board.state(stream);
        expect_done(stream, 3);
        $display("e2e_geom_ep: stream %0d, %0d slices in %0d frames, %0d emulation prevention bytes, %0d slices over the limit",
                 stream, s.slice_nals, s.done_frames, s.ep_bytes, s.oversize_nals);
        check(s.ep_bytes > 0, $sformatf("stream %0d: no emulation prevention byte", stream));
        check(s.fewest_slices >= 2, $sformatf("stream %0d: a frame in one slice", stream));
    end
    check(board.state(0).oversize_nals > 0,
          "no slice went over the limit through emulation prevention without EP_RESERVE");
endtask

// Every macroblock but the last is noise and is coded alone as I_PCM. The
// last one stays still, so in a P frame it is skipped and starts a slice of
// its own. At 50x34 the last macroblock is mostly padding.
task automatic test_e2e_geom_last_skip();
    gv_stream_cfg full = geom_cfg(0, 64, 48, 12);
    gv_stream_cfg cropped = geom_cfg(1, 50, 34, 12);

    full.slice_max_bytes = 64;
    cropped.slice_max_bytes = 64;
    start_services();
    start_stream(0, full);
    start_stream(1, cropped);
    for (int f = 0; f < 3; f++)
        for (int stream = 0; stream < 2; stream++) push_frame(stream, f, f == 0);
    finish_streams();

    for (int stream = 0; stream < 2; stream++) begin
        gv_stream_state s = board.state(stream);
        expect_done(stream, 3);
        $display("e2e_geom_last_skip: stream %0d, %0d slices in %0d frames, %0d P frames end in a slice of the last macroblock",
                 stream, s.slice_nals, s.done_frames, s.last_mb_slices);
        check(s.last_mb_slices == 2,
              $sformatf("stream %0d: the P frames did not end in a slice of the last macroblock", stream));
    end
endtask

// QP LIMITS
// Constant QP 51 and 0 with I_QP_OFFSET pushing past the range and the
// chroma offset at both ends, then CBR with QP_MIN equal to QP_MAX at 0 and
// at 51, each with a target that pulls the other way.
task automatic test_e2e_geom_qp();
    gv_stream_cfg high = geom_cfg(0, 64, 48, 51);
    gv_stream_cfg low = geom_cfg(1, 32, 32, 0);
    gv_stream_cfg pinned_low = geom_cfg(2, 32, 32, 30);
    gv_stream_cfg pinned_high = geom_cfg(3, 64, 48, 10);

    high.i_qp_offset = 7;
    high.cqp_offset = 12;
    low.i_qp_offset = -8;
    low.cqp_offset = -12;

    pinned_low.cbr = 1;
    pinned_low.mb_rc = 1;
    pinned_low.dqp_max = 7;
    pinned_low.qp_min = 0;
    pinned_low.qp_max = 0;
    pinned_low.i_qp_offset = 6;
    pinned_low.target_bits = 800;
    pinned_low.bucket_bits = 4000;
    pinned_low.fullness_bits = 4000;

    pinned_high.cbr = 1;
    pinned_high.mb_rc = 1;
    pinned_high.dqp_max = 7;
    pinned_high.qp_min = 51;
    pinned_high.qp_max = 51;
    pinned_high.i_qp_offset = -6;
    pinned_high.target_bits = 200000;
    pinned_high.bucket_bits = 400000;
    pinned_high.fullness_bits = 0;

    start_services();
    start_stream(0, high);
    start_stream(1, low);
    start_stream(2, pinned_low);
    start_stream(3, pinned_high);
    for (int f = 0; f < 3; f++)
        for (int s = 0; s < 4; s++) push_frame(s, f, f == 0);
    finish_streams();
    for (int s = 0; s < 4; s++) expect_done(s, 3);
    check(board.state(2).qp_seen.size() == 1 && board.state(2).qp_seen.exists(0),
          "AVG_QP left 0 with QP_MIN and QP_MAX at 0");
    check(board.state(3).qp_seen.size() == 1 && board.state(3).qp_seen.exists(51),
          "AVG_QP left 51 with QP_MIN and QP_MAX at 51");
    check(board.state(0).qp_seen.size() == 1 && board.state(0).qp_seen.exists(51),
          "AVG_QP left 51 at constant QP 51");
    check(board.state(1).qp_seen.size() == 1 && board.state(1).qp_seen.exists(0),
          "AVG_QP left 0 at constant QP 0");
endtask

// RESOLUTION CHANGES
// One stream goes from a full-width row to a single macroblock and on to a
// cropped row, each change an IDR. Four jobs are held at 1920x16 when the
// first resize is committed. They keep their size, and a push against the
// full queue is refused. At 18x18 a change of LEVEL_IDC alone and of
// CQP_OFFSET alone must give an IDR, while a change of QP and slice limit,
// and a commit of the same configuration, must not. 30x30 has the macroblocks
// of 18x18 and only its cropping differs, which must still give an IDR.
task automatic test_e2e_geom_resize();
    gv_stream_cfg cfg = geom_cfg(0, 1920, 16);
    gv_stream_cfg next;
    gv_job refused;
    int result;
    int frame = 0;

    start_services();
    start_stream(0, cfg);
    for (int f = 0; f < 4; f++) push_frame(0, frame++, f == 0);

    // The first 1920x16 frame takes tens of thousands of cycles, so no
    // record can free a slot before the refused push.
    next = cfg.copy();
    next.width = 18;
    next.height = 18;
    host.commit(0, next, result, 0);
    check(board.state(0).pending.size() == 4 && board.state(0).records == 0,
          "the 1920x16 jobs were not all held at the resize commit");
    host.push(0, frame, refused, RESP_SLVERR);
    check(board.state(0).records == 0, "a record arrived before the push against the full queue");
    push_frame(0, frame++, 1);
    push_frame(0, frame++, 0);
    host.wait_idle(0);

    // sequence-level fields one at a time
    next.level_idc = 52;
    host.commit(0, next, result, 0);
    push_frame(0, frame++, 1);
    host.wait_idle(0);

    next.qp = 34;
    next.slice_max_bytes = 100;
    next.ep_reserve = 4;
    host.commit(0, next, result, 0);
    push_frame(0, frame++, 0);
    host.wait_idle(0);

    next.cqp_offset = -3;
    host.commit(0, next, result, 0);
    push_frame(0, frame++, 1);
    host.wait_idle(0);

    host.commit(0, next, result, 0);
    push_frame(0, frame++, 0);
    host.wait_idle(0);

    // same macroblocks, other cropping
    next = next.copy();
    next.width = 30;
    next.height = 30;
    host.commit(0, next, result, 0);
    push_frame(0, frame++, 1);
    push_frame(0, frame++, 0);
    host.wait_idle(0);

    // single macroblock, cropped row, full row at level 10
    next = next.copy();
    next.width = 16;
    next.height = 16;
    host.commit(0, next, result, 0);
    push_frame(0, frame++, 1);
    push_frame(0, frame++, 0);
    host.wait_idle(0);

    next = next.copy();
    next.width = 1858;
    next.height = 30;
    next.slice_max_bytes = 0;
    next.ep_reserve = 0;
    host.commit(0, next, result, 0);
    push_frame(0, frame++, 1);
    host.wait_idle(0);

    next = next.copy();
    next.width = 1920;
    next.height = 16;
    next.level_idc = 10;
    host.commit(0, next, result, 0);
    push_frame(0, frame++, 1);
    push_frame(0, frame++, 0);
    finish_streams();
    expect_done(0, frame);
endtask

// A resize to 1858x30 is pending when CMD.RESET stops a 1920x16 frame in
// flight. The reset drops the commit, so the next job still codes 1920x16,
// while CFG_SIZE keeps the shadow's 1858x30. Committed again, the new size
// takes effect with an IDR.
task automatic test_e2e_geom_reset_resize();
    gv_stream_cfg cfg = geom_cfg(0, 1920, 16);
    gv_stream_cfg resized;
    gv_stream_state s;
    gv_job jobs[3];
    int unsigned value;
    int unsigned gen_before;
    int result;

    start_services();
    start_stream(0, cfg);
    s = board.state(0);
    push_frame(0, 0, 1);
    host.wait_idle(0);
    while (s.ring_rd != s.ring_wr || s.consumed.size() != 0) @(posedge clk);

    for (int f = 0; f < 3; f++) host.push(0, 1 + f, jobs[f]);
    jobs[0].expect_status = 3;
    jobs[1].expect_status = 4;
    jobs[2].expect_status = 4;
    host.sread(0, "GV_S_CFG_STATUS", value);
    gen_before = gv_regs_cfg_gen(value);
    resized = cfg.copy();
    resized.width = 1858;
    resized.height = 30;
    host.commit(0, resized, result, 0);
    do begin
        repeat (50) @(posedge clk);
        host.sread(0, "GV_S_PROGRESS", value);
    end while (gv_regs_progress_mbs(value) < 5);
    host.swrite(0, "GV_S_CMD", reg_const("GV_CMD_RESET"));
    host.wait_idle(0);

    host.sread(0, "GV_S_CFG_STATUS", value);
    check(gv_regs_cfg_gen(value) == gen_before && gv_regs_cfg_active_gen(value) == gen_before &&
          (value & (reg_const("GV_CFG_COMMIT_PENDING") | reg_const("GV_CFG_GEN_REJECTED"))) == 0,
          $sformatf("CFG_STATUS %h after the reset, generation before the dropped commit %0d",
                    value, gen_before));
    host.sread(0, "GV_S_CFG_SIZE", value);
    check(value == gv_regs_cfg_size(1858, 30), $sformatf("CFG_SIZE %h after the reset", value));
    board.stream_reset(0);
    s.cfg = cfg.copy();

    host.enable(0);
    push_frame(0, 4, 1);
    push_frame(0, 5, 0);
    host.wait_idle(0);
    host.commit(0, resized, result, 0);
    push_frame(0, 6, 1);
    finish_streams();
    expect_done(0, 4);
    check(s.status_count.exists(3) && s.status_count[3] == 1 && s.status_count.exists(4) &&
          s.status_count[4] == 2, "expected one ABORTED and two CANCELLED records");
endtask

// IDR PERIOD
// Stream 0 runs a period of 3 with a FORCE_IDR in the middle, which starts
// the count again. Stream 1 has a period of 1. On stream 2 the noise P frame
// overflows the ring, and a dropped frame must not count towards the period.
task automatic test_e2e_geom_idr_period();
    gv_stream_cfg periodic = geom_cfg(0, 32, 32);
    gv_stream_cfg every = geom_cfg(1, 16, 16);
    gv_stream_cfg dropping = geom_cfg(2, 64, 64, 16);
    gv_job dropped;
    int types[] = '{1, 0, 0, 1, 0};
    int after_force[] = '{1, 0, 0, 1};

    periodic.idr_period = 3;
    every.idr_period = 1;
    dropping.idr_period = 3;
    dropping.ring_size = 4096;
    start_services();
    start_stream(0, periodic);
    start_stream(1, every);
    start_stream(2, dropping);

    foreach (types[i]) push_frame(0, i, types[i]);
    for (int f = 0; f < 4; f++) push_frame(1, f, 1);
    push_frame(2, 0, 1);
    push_frame(2, 2, 0);
    host.push(2, 1, dropped);
    dropped.expect_status = 1;
    push_frame(2, 3, 0);
    push_frame(2, 2, 1);
    push_frame(2, 3, 0);
    host.wait_idle(0);

    host.swrite(0, "GV_S_CMD", reg_const("GV_CMD_FORCE_IDR"));
    foreach (after_force[i]) push_frame(0, types.size() + i, after_force[i]);
    finish_streams();

    expect_done(0, types.size() + after_force.size());
    expect_done(1, 4);
    expect_done(2, 5);
    check(dropped.was_p, "the noise frame was not dispatched as a P frame");
endtask

// COMMIT CHECKS AT THE LIMITS
// Rejected values go to stream 0, whose shadow stays unlocked. An accepted
// commit locks the shadow until a dispatch, so each one has a stream of its
// own. Stream 0 codes an IDR and a P frame at the end.
task automatic geom_commit(int stream, gv_stream_cfg cfg, int expected, string label);
    int result;
    int unsigned value;
    host.commit(stream, cfg, result, expected);
    host.sread(stream, "GV_S_CFG_STATUS", value);
    if (expected == 0)
        check((value & reg_const("GV_CFG_COMMIT_PENDING")) != 0 &&
              (value & reg_const("GV_CFG_GEN_REJECTED")) == 0,
              $sformatf("%s: CFG_STATUS %h after an accepted commit", label, value));
    else
        check((value & reg_const("GV_CFG_COMMIT_PENDING")) == 0 &&
              (value & reg_const("GV_CFG_GEN_REJECTED")) != 0,
              $sformatf("%s: CFG_STATUS %h after a rejected commit", label, value));
    $display("e2e_geom_commit: stream %0d %s, RESULT %0d", stream, label, result);
endtask

task automatic test_e2e_geom_commit();
    gv_stream_cfg base = geom_cfg(0, 16, 16);
    gv_stream_cfg cfg;

    start_services();

    // rejected
    cfg = base.copy(); cfg.width = 14;                       geom_commit(0, cfg, 1, "width 14");
    cfg = base.copy(); cfg.height = 14;                      geom_commit(0, cfg, 1, "height 14");
    cfg = base.copy(); cfg.width = 1922;                     geom_commit(0, cfg, 1, "width 1922");
    cfg = base.copy(); cfg.height = 1922;                    geom_commit(0, cfg, 1, "height 1922");
    cfg = base.copy(); cfg.width = 0; cfg.height = 0;        geom_commit(0, cfg, 1, "size 0x0");
    cfg = base.copy(); cfg.width = 17;                       geom_commit(0, cfg, 1, "width 17");
    cfg = base.copy(); cfg.height = 1919;                    geom_commit(0, cfg, 1, "height 1919");
    cfg = base.copy(); cfg.width = 1920; cfg.height = 1154;  geom_commit(0, cfg, 1, "8,760 MBs");
    cfg = base.copy(); cfg.width = 1154; cfg.height = 1920;  geom_commit(0, cfg, 1, "8,760 MBs upright");
    cfg = base.copy(); cfg.width = 1920; cfg.height = 1920;  geom_commit(0, cfg, 1, "1920x1920");
    cfg = base.copy(); cfg.level_idc = 53;                   geom_commit(0, cfg, 2, "level 53");
    cfg = base.copy(); cfg.level_idc = 14;                   geom_commit(0, cfg, 2, "level 14");
    cfg = base.copy(); cfg.level_idc = 0;                    geom_commit(0, cfg, 2, "level 0");
    cfg = base.copy(); cfg.qp_max = 52;                      geom_commit(0, cfg, 3, "QP_MAX 52");
    cfg = base.copy(); cfg.qp = 52;                          geom_commit(0, cfg, 3, "QP 52");
    cfg = base.copy(); cfg.qp_min = 31; cfg.qp_max = 30;     geom_commit(0, cfg, 3, "QP_MIN above QP_MAX");
    cfg = base.copy(); cfg.cqp_offset = -13;                 geom_commit(0, cfg, 6, "CQP_OFFSET -13");
    cfg = base.copy(); cfg.slice_max_bytes = 63;             geom_commit(0, cfg, 7, "slice 63, reserve 0");
    cfg = base.copy(); cfg.slice_max_bytes = 1;              geom_commit(0, cfg, 7, "slice 1, reserve 0");
    cfg = base.copy(); cfg.slice_max_bytes = 318; cfg.ep_reserve = 255;
    geom_commit(0, cfg, 7, "slice 318, reserve 255");
    cfg = base.copy(); cfg.width = 1922; cfg.level_idc = 53; cfg.qp = 52;
    geom_commit(0, cfg, 1, "width, level and QP");
    cfg = base.copy(); cfg.level_idc = 53; cfg.qp = 52; cfg.slice_max_bytes = 63;
    geom_commit(0, cfg, 2, "level, QP and slice");
    repeat (200) @(posedge clk);
    check(host.error_events.exists(0), "no error interrupt for the rejected commits");

    // accepted, one stream each
    cfg = base.copy(); cfg.level_idc = 10; cfg.qp = 51; cfg.qp_min = 51; cfg.qp_max = 51;
    cfg.slice_max_bytes = 64;
    geom_commit(1, cfg, 0, "16x16, level 10, QP 51..51, slice 64");
    cfg = base.copy(); cfg.width = 1920; cfg.level_idc = 52; cfg.qp = 0; cfg.qp_min = 0;
    cfg.qp_max = 0; cfg.slice_max_bytes = 319; cfg.ep_reserve = 255;
    geom_commit(2, cfg, 0, "1920x16, level 52, QP 0..0, slice 319 reserve 255");
    cfg = base.copy(); cfg.height = 1920; cfg.cqp_offset = -12;
    geom_commit(3, cfg, 0, "16x1920, CQP_OFFSET -12");
    cfg = base.copy(); cfg.width = 1920; cfg.height = 1152;
    geom_commit(4, cfg, 0, "1920x1152, 8,640 MBs");
    cfg = base.copy(); cfg.width = 1152; cfg.height = 1920;
    geom_commit(5, cfg, 0, "1152x1920, 8,640 MBs");
    cfg = base.copy(); cfg.width = 1918; cfg.height = 18;
    geom_commit(6, cfg, 0, "1918x18");
    cfg = base.copy(); cfg.slice_max_bytes = 65535; cfg.ep_reserve = 255;
    geom_commit(7, cfg, 0, "slice 65535, reserve 255");
    repeat (200) @(posedge clk);
    for (int s = 1; s < 8; s++)
        check(!host.error_events.exists(s), $sformatf("stream %0d: error interrupt for an accepted commit", s));

    // stream 0 still codes
    start_stream(0, base);
    push_frame(0, 0, 1);
    push_frame(0, 1, 0);
    finish_streams();
    expect_done(0, 2);
endtask
