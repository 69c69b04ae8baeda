// KILL OF THE FIRST MACROBLOCK AFTER POWER-UP
// State that mode decision writes as it codes a macroblock holds its random
// power-up value until the first macroblock has written it, so each run kills
// stream 0's first frame while that macroblock is in mode decision. Streams
// 8 and 7 push behind stream 0, and streams 1, 11 and 15 wait enabled. The
// bound checkers stay on, so a checker that fires on the abandoned
// macroblock fails the run.
typedef enum int {KILL_ABORT, KILL_RESET, KILL_ERROR} kill_kind_e;

// source bursts of the first four-MB group, one per luma and chroma row
function automatic bit kill_first_group_burst(gv_job job, bit [39:0] addr);
    if (addr >= job.src_y && addr < job.src_y + 40'(job.src_stride * job.height))
        return (addr - job.src_y) % job.src_stride < 64;
    if (addr >= job.src_uv && addr < job.src_uv + 40'(job.src_stride * job.height / 2))
        return (addr - job.src_uv) % job.src_stride < 64;
    return 0;
endfunction

function automatic bit kill_first_group_in(gv_job job, int issued);
    if (issued < job.height + job.height / 2) return 0;
    foreach (mem.reads[i])
        if (kill_first_group_burst(job, mem.reads[i].addr)) return 0;
    return 1;
endfunction

// The delay counts from the cycle in which the last burst of the first group
// has been read in, so that the memory latency of the frame's reads drops
// out. A sweep by hand can set it with +kill_delay.
task automatic test_e2e_kill_first(kill_kind_e kind, int delay);
    int streams[$];
    int sizes[16][2];
    gv_stream_state s = board.state(0);
    gv_job job;
    gv_job others[int];
    gv_error_range planted;
    longint first_read = -1;
    longint group_in = -1;
    longint kill_cycle = -1;
    longint answered;
    longint drained;
    int issued = 0;
    int outstanding;
    int unsigned progress;
    int unsigned value;
    bit watching = 1;
    string name = (kind == KILL_ABORT) ? "ABORT" : (kind == KILL_RESET) ? "CMD.RESET" : "SLVERR";

    void'($value$plusargs("kill_delay=%d", delay));
    if (BuildStreams == 1) streams = '{0};
    else streams = '{0, 1, 11, 8, 7, 15};
    sizes[0] = '{(kind == KILL_ERROR) ? 128 : 64, 16};
    sizes[1] = '{32, 32};
    sizes[7] = '{48, 16};
    sizes[8] = '{32, 16};
    sizes[11] = '{16, 32};
    sizes[15] = '{48, 32};
    if (BuildStreams == 1) check_build();
    start_services();
    foreach (streams[i])
        start_stream(streams[i], clip_cfg(streams[i], 26 + i, sizes[streams[i]][0],
                                          sizes[streams[i]][1]));

    // first group of stream 0's frame
    fork
        while (watching) begin
            @(negedge clk);
            if (job != null && axi.arvalid === 1'b1 && axi.arready === 1'b1 &&
                kill_first_group_burst(job, axi.araddr)) begin
                issued++;
                if (first_read < 0) first_read = mem.cycle + 1;
            end
            if (job != null && group_in < 0 && kill_first_group_in(job, issued)) group_in = mem.cycle;
        end
    join_none

    // The jobs are staged first, so that the three pushes and ENABLE 0 hold
    // the register bus for a few cycles only. The error kill takes a row of
    // the second four-MB group, whose response is held until the kill, so
    // that it holds up no read of the first group.
    host.push(0, 0, job, RESP_OKAY, -1, -1, 0, 1);
    if (kind == KILL_ERROR) begin
        planted = mem.plant_error(job.src_y + 40'd64, 64, RESP_SLVERR, 1, 0, 1, 0);
        mem.hold_errors[0] = 1;
    end
    if (BuildStreams > 1) begin
        host.push(8, 0, others[8], RESP_OKAY, -1, -1, 0, 1);
        host.push(7, 0, others[7], RESP_OKAY, -1, -1, 0, 1);
    end
    job.expect_idr = 1;
    job.expect_status = (kind == KILL_ERROR) ? 2 : 3;
    host.swrite(0, "GV_S_JOB_PUSH", 1);
    host.pushed(job);
    if (BuildStreams > 1) begin
        host.swrite(8, "GV_S_JOB_PUSH", 1);
        host.pushed(others[8]);
        host.swrite(7, "GV_S_JOB_PUSH", 1);
        host.pushed(others[7]);
        host.enable(8, 0);
    end

    // kill
    while (group_in < 0) @(posedge clk);
    while (mem.cycle < group_in + delay - 12) @(posedge clk);
    host.sread(0, "GV_S_PROGRESS", progress);
    while (mem.cycle < group_in + delay) @(posedge clk);
    if (kind == KILL_ERROR) begin
        mem.hold_errors[0] = 0;
        while (bound.taken_in(planted.base, planted.size, first_read) < 0 && job.status < 0)
            @(posedge clk);
        kill_cycle = bound.taken_in(planted.base, planted.size, first_read);
        answered = kill_cycle;
    end else begin
        err_write_stop(0, kind == KILL_RESET, kill_cycle, answered, outstanding);
    end
    $display("e2e_kill_first: %s %0d cycles after the first group was read in (first read %0d cycles before it, cycle %0d)",
             name, kill_cycle - group_in, group_in - first_read, first_read);
    check(kill_cycle >= group_in && kill_cycle - group_in <= delay + 30,
          $sformatf("the %s reached the frame %0d cycles after its first group was read in, set for %0d",
                    name, kill_cycle - group_in, delay));
    check(gv_regs_progress_mbs(progress) == 0,
          $sformatf("PROGRESS %0d before the %s, the first macroblock is past mode decision",
                    gv_regs_progress_mbs(progress), name));

    // outcome
    while (s.pending.size() != 0) @(posedge clk);
    watching = 0;
    drained = mem.cycle - answered;
    $display("e2e_kill_first: the frame ended %s, %0d cycles after the %s", status_name(job.status),
             drained, name);
    check(drained <= 4000, $sformatf("the drain took %0d cycles, limit 4,000", drained));
    host.sread(0, "GV_S_STATUS", value);
    check(gv_regs_state(value) == 0 && gv_regs_stop_cause(value) == ((kind == KILL_ERROR) ? 2 : 3) &&
          gv_regs_jobs_held(value) == 0 && (value & reg_const("GV_STATUS_IDR_PENDING")) != 0,
          $sformatf("STATUS %h after the %s", value, name));
    host.sread(0, "GV_S_REF", value);
    check((value & reg_const("GV_REF_VALID")) == 0, $sformatf("REF %h after the %s", value, name));
    if (kind == KILL_ERROR) check(host.error_events.exists(0), "no error interrupt for the SLVERR");
    if (kind == KILL_RESET) board.stream_reset(0);

    // every stream goes on
    host.enable(0);
    push_frame(0, 1, 1);
    push_frame(0, 2, 0);
    if (BuildStreams > 1) begin
        host.enable(8);
        push_frame(8, 1, 0);
        push_frame(7, 1, 0);
        foreach (streams[i])
            if (streams[i] inside {1, 11, 15}) begin
                push_frame(streams[i], 0, 1);
                push_frame(streams[i], 1, 0);
            end
    end
    finish_streams();
    foreach (streams[i])
        check(board.state(streams[i]).done_frames == 2,
              $sformatf("stream %0d: %0d frames DONE, expected 2", streams[i],
                        board.state(streams[i]).done_frames));
endtask
