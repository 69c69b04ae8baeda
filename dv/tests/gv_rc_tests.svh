// RATE CONTROL TESTS
// Each is compared frame by frame with the reference model, which runs its
// own rate control from the same configuration.

function automatic gv_stream_cfg cbr_cfg(int stream, int qp, int target, bit mb_rc, int dqp_max);
    gv_stream_cfg cfg = clip_cfg(stream, qp);
    cfg.cbr = 1;
    cfg.mb_rc = mb_rc;
    cfg.dqp_max = dqp_max;
    cfg.target_bits = target;
    cfg.bucket_bits = 10 * target;
    cfg.fullness_bits = 5 * target;
    cfg.qp_min = 10;
    cfg.qp_max = 48;
    return cfg;
endfunction

// Commits a new configuration once the previous commit has applied.
task automatic recommit(int stream, gv_stream_cfg cfg);
    int result;
    int unsigned value;
    do begin
        repeat (20) @(posedge clk);
        host.sread(stream, "GV_S_CFG_STATUS", value);
    end while ((value & reg_const("GV_CFG_COMMIT_PENDING")) != 0);
    host.commit(stream, cfg, result, 0);
endtask

function automatic int distinct_frame_qps(int stream);
    int seen[int];
`ifdef GV_MODEL
    foreach (board.model.frame_qps[stream][i]) seen[board.model.frame_qps[stream][i]] = 1;
`endif
    return seen.num();
endfunction

task automatic require_model();
`ifndef GV_MODEL
    check(0, "this test compares with the reference model and needs its build");
`endif
endtask

// Frame-level CBR on an IDR and five P frames, the bucket small enough that
// the frame QP moves.
task automatic test_e2e_cbr();
    gv_stream_cfg cfg = cbr_cfg(0, 30, 4000, 0, 0);
    cfg.i_qp_offset = -3;
    require_model();
    start_services();
    start_stream(0, cfg);
    for (int f = 0; f < 6; f++) push_frame(0, f, f == 0);
    finish_streams();
    check(board.state(0).done_frames == 6, "six frames expected DONE");
    check(distinct_frame_qps(0) >= 3, $sformatf("%0d distinct frame QPs", distinct_frame_qps(0)));
endtask

// MB-level rate control with DQP_MAX 2 and 4 on two streams side by side,
// and a retarget of the first stream after its second frame.
task automatic test_e2e_mbrc_model();
    gv_stream_cfg first = cbr_cfg(0, 30, 6000, 1, 2);
    gv_stream_cfg second = cbr_cfg(1, 26, 9000, 1, 4);
    require_model();
    first.i_qp_offset = -2;
    start_services();
    start_stream(0, first);
    start_stream(1, second);
    for (int f = 0; f < 4; f++) begin
        push_frame(0, f, f == 0);
        push_frame(1, f, f == 0);
        if (f == 1) begin
            first = first.copy();
            first.target_bits = 12000;
            recommit(0, first);
        end
    end
    finish_streams();
    check(board.state(0).done_frames == 4 && board.state(1).done_frames == 4, "four frames a stream");
`ifdef GV_MODEL
    check(board.model.mb_qp_moved > 0, "no macroblock QP moved away from its frame QP");
    $display("e2e_mbrc_model: %0d macroblocks away from their frame QP", board.model.mb_qp_moved);
`endif
endtask

// MB-level control with a 250-byte slice limit, so that macroblocks are
// decided again at a new slice, whose QP_pred is the frame QP.
task automatic test_e2e_mbrc_slices();
    gv_stream_cfg cfg = cbr_cfg(0, 24, 12000, 1, 4);
    require_model();
    cfg.slice_max_bytes = 250;
    start_services();
    start_stream(0, cfg);
    for (int f = 0; f < 4; f++) push_frame(0, f, f == 0);
    finish_streams();
`ifdef GV_MODEL
    check(board.model.mb_qp_moved > 0, "no macroblock QP moved away from its frame QP");
`endif
endtask

// Four clips side by side, three frames each, every frame compared with the
// model's pruned decisions. Clip s takes QP 22, 28 or 34 by (s + rotation)
// mod 3, so rotations 0 to 2 give each clip every QP of the set.
task automatic prune_clips(int rotation);
    int qps[3] = '{22, 28, 34};
    require_model();
    start_services();
    for (int s = 0; s < 4; s++) start_stream(s, clip_cfg(s, qps[(s + rotation) % 3]));
    for (int f = 0; f < 3; f++)
        for (int s = 0; s < 4; s++) push_frame(s, f, f == 0);
    finish_streams();
endtask

task automatic test_e2e_prune_clips();
    prune_clips(0);
endtask

task automatic test_prune_rotation1();
    prune_clips(1);
endtask

task automatic test_prune_rotation2();
    prune_clips(2);
endtask

// RATE RUNS (outside CI)
// 60 frames with MB-level control. Each frame's target and size go to
// rate.txt for the rate report.
task automatic rate_run(int target, int retarget, int retarget_frame, int idr_frame = -1);
    gv_stream_cfg cfg = cbr_cfg(0, 30, target, 1, 4);
    int fd;
    int frames = host.clip_frames[0];
    require_model();
    start_services();
    start_stream(0, cfg);
    for (int f = 0; f < frames; f++) begin
        if (f == retarget_frame) begin
            host.wait_idle(0);
            cfg = cfg.copy();
            cfg.target_bits = retarget;
            recommit(0, cfg);
        end
        if (f == idr_frame) begin
            host.wait_idle(0);
            host.swrite(0, "GV_S_CMD", reg_const("GV_CMD_FORCE_IDR"));
        end
        push_frame(0, f, f == 0 || f == idr_frame);
    end
    finish_streams();
    check(board.state(0).done_frames == frames, $sformatf("%0d of %0d frames DONE",
                                                          board.state(0).done_frames, frames));
`ifdef GV_MODEL
    fd = $fopen({outdir, "/rate.txt"}, "w");
    foreach (board.model.frame_bytes[0][f])
        $fwrite(fd, "%0d %0d %0d %0d\n", f, (f >= retarget_frame && retarget_frame >= 0) ? retarget : target,
                board.model.frame_bytes[0][f], board.model.frame_qps[0][f]);
    $fclose(fd);
`endif
endtask

task automatic test_rate_180k();
    rate_run(6000, 0, -1);
endtask

task automatic test_rate_240k();
    rate_run(8000, 0, -1);
endtask

task automatic test_rate_retarget();
    rate_run(6000, 8000, 30);
endtask

// 320x240: mandelbrot, a cut to testsrc2 without an IDR, then a noise section
task automatic test_rate_cut_noise();
    rate_run(16000, 0, -1);
endtask

// 320x240: HD bars under a moving cellular automaton, retargeted down at frame 30
task automatic test_rate_bars_retarget();
    rate_run(19200, 14400, 30);
endtask

// 480x272: a moving zone plate with an IDR requested before frame 30
task automatic test_rate_zoneplate_idr();
    rate_run(32640, 0, -1, 30);
endtask

// 640x360: Life with mould
task automatic test_rate_life();
    rate_run(58880, 0, -1);
endtask

// NEW RATE RUNS, TARGETs from the rule of the verification note
// 640x360: Perlin clouds, retargeted up at frame 30
task automatic test_rate_perlin_retarget();
    rate_run(10368, 26048, 30);
endtask

// 320x240: a rotating Hald CLUT with an IDR requested before frame 30
task automatic test_rate_hald_idr();
    rate_run(45632, 0, -1, 30);
endtask

// 800x448: a scrolling wavy checkerboard, cut at frame 30 to moving gradients without an IDR
task automatic test_rate_checker_cut();
    rate_run(19392, 0, -1);
endtask
