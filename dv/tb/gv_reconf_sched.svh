// DRAWN CONFIGURATION
typedef enum int {DRAW_START, DRAW_RETARGET, DRAW_RESIZE} gv_draw_mode;

// A retarget or resize starts from the configuration in use (held) and draws only its own fields.
class gv_cfg_draw extends gv_stream_cfg;
    gv_draw_mode  mode = DRAW_START;
    gv_stream_cfg held = new();
    bit           fits_qcif = 1;  // the stream's clip holds a QCIF picture

    rand bit qcif;
    rand bit new_rate;
    rand bit new_slice;
    rand bit new_dbf;
    rand bit new_skip;
    rand bit new_cqp;

    constraint c_fixed {
        level_idc == 30;
        mb_rc == 0;
        dqp_max == 0;
        idr_period == 0;
    }

    // FIRST CONFIGURATION OF A STREAM
    constraint c_start {
        if (mode == DRAW_START) {
            fits_qcif -> qcif dist {1 := 15, 0 := 85};
            !fits_qcif -> !qcif;
            qcif -> width == 176 && height == 144;
            !qcif -> width dist {16 := 4, 32 := 4, 48 := 1, 64 := 1, 80 := 1, 96 := 1};
            !qcif -> height inside {16, 18, 24, 32, 40, 50, 56, 72};
            cqp_offset == 0;
            cbr dist {1 := 30, 0 := 70};
            cbr -> qp inside {[20:36]} && qp_min == 16 && qp_max == 44 &&
                   (i_qp_offset >= -3 && i_qp_offset <= 0) && bucket_bits == 8 * target_bits &&
                   fullness_bits == bucket_bits / 2;
            !cbr -> qp_min == 10 && qp_max == 51 && i_qp_offset == 0 && target_bits == 0 &&
                    bucket_bits == 0 && fullness_bits == 0;
            new_rate && new_slice && new_dbf && new_skip && !new_cqp;
        }
    }

    // RETARGET: each group of fields that need no IDR changes with a chance of 40%
    constraint c_retarget {
        if (mode == DRAW_RETARGET) {
            width == held.width;
            height == held.height;
            cqp_offset == held.cqp_offset;
            new_rate dist {1 := 40, 0 := 60};
            new_slice dist {1 := 40, 0 := 60};
            new_dbf dist {1 := 40, 0 := 60};
            new_skip dist {1 := 40, 0 := 60};
            !new_cqp;
        }
    }

    // RESIZE: a height that is not a multiple of 16
    constraint c_resize {
        if (mode == DRAW_RESIZE) {
            width inside {16, 32, 48, 64, 80, 96};
            height inside {18, 24, 40, 50, 56, 72};
            new_cqp dist {1 := 30, 0 := 70};
            new_cqp -> (cqp_offset >= -4 && cqp_offset <= 4);
            !new_cqp -> cqp_offset == held.cqp_offset;
            !new_rate && !new_slice && !new_dbf && !new_skip;
        }
    }

    // HELD FIELDS
    // A bucket smaller than a new target grows to eight frames of it.
    constraint c_held {
        if (mode != DRAW_START) {
            !qcif;
            cbr == held.cbr;
            qp_min == held.qp_min;
            qp_max == held.qp_max;
            i_qp_offset == held.i_qp_offset;
            fullness_bits == held.fullness_bits;
            (!new_rate || cbr) -> qp == held.qp;
            (!new_rate || !cbr) -> target_bits == held.target_bits;
            (cbr && held.bucket_bits < target_bits) -> bucket_bits == 8 * target_bits;
            !(cbr && held.bucket_bits < target_bits) -> bucket_bits == held.bucket_bits;
            !new_slice -> slice_max_bytes == held.slice_max_bytes && ep_reserve == held.ep_reserve;
            !new_dbf -> dbf_idc == held.dbf_idc && dbf_alpha == held.dbf_alpha &&
                        dbf_beta == held.dbf_beta;
            !new_skip -> skip_threshold == held.skip_threshold;
        }
    }

    // REDRAWN GROUPS
    constraint c_groups {
        new_rate && cbr -> target_bits inside {[2000:20000]};
        new_rate && !cbr -> qp inside {[18:40]};
        new_slice -> slice_max_bytes dist {0 := 50, [120:400] :/ 50};
        new_slice && slice_max_bytes == 0 -> ep_reserve == 0;
        new_slice && slice_max_bytes != 0 -> ep_reserve inside {[4:16]};
        new_skip -> skip_threshold inside {0, 100, 400, 1000};
    }

    // Every caller seeds through here. Verilator declared srandom twice in the base class when
    // it was called on this class from two scopes.
    function void reseed(int unsigned value);
        srandom(value);
    endfunction

    function void hold(gv_stream_cfg c, gv_draw_mode next_mode);
        held = c.copy();
        mode = next_mode;
    endfunction

    // The schedule commits a plain configuration. The ring stays that of the held one.
    function gv_stream_cfg take();
        gv_stream_cfg c = copy();
        c.ring_base = held.ring_base;
        c.ring_size = held.ring_size;
        return c;
    endfunction
endclass

// SCHEDULE ACTIONS
typedef enum int {
    ACT_ADD, ACT_RETARGET, ACT_RESIZE, ACT_FORCE_IDR, ACT_ABORT, ACT_RESET, ACT_REJECTED,
    ACT_BLOCK_RESET
} gv_action_kind;

class gv_reconf_action;
    rand gv_action_kind kind;
    rand int wait_cycles;   // before the action
    rand int pick;          // among the streams the action may go to
    rand bit mid_frame;     // a commit waits for a frame in its middle rows
    rand int bad_field;     // what a rejected commit breaks

    constraint c_kind {
        kind dist {ACT_ADD := 20, ACT_RETARGET := 25, ACT_RESIZE := 10, ACT_FORCE_IDR := 12,
                   ACT_ABORT := 10, ACT_RESET := 10, ACT_REJECTED := 8, ACT_BLOCK_RESET := 5};
    }
    constraint c_timing {
        wait_cycles inside {[300:6000]};
        mid_frame dist {1 := 50, 0 := 50};
    }
    constraint c_target {
        pick inside {[0:4095]};
        bad_field inside {[0:3]};
    }

    // A commit needs a later job to apply it.
    function bit needs_jobs();
        return kind inside {ACT_ADD, ACT_RETARGET, ACT_RESIZE, ACT_REJECTED};
    endfunction
endclass

// PLANS
class gv_stream_plan;
    int jobs_min = 4;
    int jobs_max = 9;

    rand int jobs;
    rand int drain_min;     // cycles from a copied frame to its pointer write
    rand int drain_max;
    rand int gap_max;       // between pushes

    constraint c_plan {
        jobs inside {[jobs_min:jobs_max]};
        drain_min inside {[5:100]};
        drain_max inside {[drain_min:drain_min + 3000]};
        gap_max inside {[0:4000]};
    }
endclass

class gv_sched_plan;
    int max_streams = 16;
    int block_reset_percent = 30;

    rand int first_streams;
    rand int block_roll;

    constraint c_plan {
        first_streams inside {[2:(max_streams / 2 > 2 ? max_streams / 2 : 2)]};
        block_roll inside {[0:99]};
    }

    function int block_resets();
        return block_roll < block_reset_percent;
    endfunction
endclass

// Random reconfiguration schedule over many streams, each with its own job queue and ring.
class gv_reconf_sched;
    gv_venc_host       host;
    gv_scoreboard      board;
    gv_axi_mem         mem;
    virtual gv_axil_if vif;
    virtual gv_axi_if  axi;

    int  errors;
    int  num_streams = 16;
    bit  inter_enable = 1;
    int  max_actions = 50;
    int  max_streams = 16;
    int  jobs_min = 4;
    int  jobs_max = 9;
    int  block_reset_percent = 30;
    bit  block_reset_request;  // served by the test, which owns the reset pin
    int  action_count[string];
    longint drains[$];
    int  stops_at_ring_write;    // stops written while a ring write of the stream was outstanding

    // PER-STREAM STATE
    bit           started[int];
    bit           stopped[int];
    bit           idr_due[int];
    int           jobs_left[int];
    int           next_frame[int];
    int           epoch[int];
    int           drain_min[int];
    int           drain_max[int];
    int           gap_max[int];
    std::semaphore lock[int];
    gv_stream_cfg cfg[int];
    gv_job        jobs[int][$];        // every job pushed, push order

    // PORT VIEW OF EACH FRAME
    gv_job  owner[bit [39:0]];         // buffer base to job
    longint force_idr_cycle[int][$];
    int     geometry_faults;

    // RANDOM DRAWS
    // Each object draws from a seed taken from the test seed, so a run repeats in one simulator.
    // The two simulators solve the constraints differently and draw different schedules.
    gv_cfg_draw      draw;
    gv_reconf_action action;
    gv_stream_plan   stream_plan;
    gv_sched_plan    plan;

    function new(gv_venc_host host, gv_scoreboard board, gv_axi_mem mem, virtual gv_axi_if axi);
        this.host = host;
        this.board = board;
        this.mem = mem;
        this.vif = host.vif;
        this.axi = axi;
        draw = new();
        action = new();
        stream_plan = new();
        plan = new();
        draw.reseed(32'(gv_rng::next()));
        action.srandom(32'(gv_rng::next()));
        stream_plan.srandom(32'(gv_rng::next()));
        plan.srandom(32'(gv_rng::next()));
    endfunction

    function void drawn(bit ok, string what);
        if (!ok) $fatal(1, "reconf: no %s satisfies the constraints", what);
    endfunction

    function void fault(string text);
        errors++;
        $error("reconf @%0d: %s", mem.cycle, text);
    endfunction

    function void count(string kind, string detail);
        action_count[kind] = action_count.exists(kind) ? action_count[kind] + 1 : 1;
        $display("[%0d] reconf: %s", mem.cycle, detail);
    endfunction

    task tick(int cycles = 1);
        repeat (cycles) @(posedge vif.clk);
    endtask

    // CONFIGURATION DRAWS
    function gv_stream_cfg draw_cfg(int stream);
        gv_stream_cfg none = new();
        gv_stream_cfg c;
        draw.hold(none, DRAW_START);
        draw.fits_qcif = host.clip_width[stream] >= 176 && host.clip_height[stream] >= 144;
        drawn(draw.randomize(), "stream configuration");
        c = draw.take();
        c.ring_size = 256 * 1024;
        return c;
    endfunction

    function gv_stream_cfg redraw_cfg(int stream, gv_draw_mode mode);
        draw.hold(cfg[stream], mode);
        drawn(draw.randomize(), mode == DRAW_RESIZE ? "resize" : "retarget");
        return draw.take();
    endfunction

    // SERVICES OF ONE STREAM
    task start(int stream);
        int result;
        lock[stream] = new(1);
        cfg[stream] = draw_cfg(stream);
        started[stream] = 1;
        stopped[stream] = 0;
        next_frame[stream] = 0;
        epoch[stream] = 0;
        stream_plan.jobs_min = jobs_min;
        stream_plan.jobs_max = jobs_max;
        drawn(stream_plan.randomize(), "stream plan");
        jobs_left[stream] = stream_plan.jobs;
        drain_min[stream] = stream_plan.drain_min;
        drain_max[stream] = stream_plan.drain_max;
        gap_max[stream] = stream_plan.gap_max;
        idr_due[stream] = 1;
        host.commit(stream, cfg[stream], result, 0);
        host.enable(stream);
        $display("[%0d] reconf: stream %0d starts at %0dx%0d, %s, %0d jobs, drain %0d..%0d",
                 mem.cycle, stream, cfg[stream].width, cfg[stream].height,
                 cfg[stream].cbr ? "CBR" : $sformatf("QP %0d", cfg[stream].qp), jobs_left[stream],
                 drain_min[stream], drain_max[stream]);
        fork
            automatic int s = stream;
            begin
                fork
                    drain(s);
                join_none
                worker(s);
            end
        join_none
    endtask

    task worker(int stream);
        gv_stream_state s = board.state(stream);
        while (jobs_left[stream] > 0) begin
            gv_job job = null;
            tick();
            if (stopped[stream] || s.pending.size() >= 4 || !vif.rst_n) continue;
            lock[stream].get();
            if (!stopped[stream] && s.pending.size() < 4) begin
                host.push(stream, next_frame[stream], job);
                next_frame[stream]++;
                jobs_left[stream]--;
                jobs[stream].push_back(job);
                foreach (job.regions[i]) owner[job.regions[i].base] = job;
                if (idr_due[stream]) job.expect_idr = 1;
                idr_due[stream] = 0;
            end
            lock[stream].put();
            if (job == null) continue;
            job.gap_max = gap_max[stream];
            job.srandom(32'(gv_rng::next()));
            drawn(job.randomize(), "job");
            tick(job.gap);
        end
    endtask

    // The host frees ring space at its own rate. A stream or block reset
    // moves the epoch, so a pointer of the old ring is never written.
    task drain(int stream);
        gv_stream_state s = board.state(stream);
        forever begin
            int start_epoch;
            tick();
            if (s.consumed.size() == 0 || !vif.rst_n) continue;
            start_epoch = epoch[stream];
            tick(gv_rng::range(drain_min[stream], drain_max[stream]));
            lock[stream].get();
            if (s.consumed.size() != 0 && epoch[stream] == start_epoch && vif.rst_n) begin
                s.ring_rd = s.consumed.pop_front();
                s.ring.ring_rd = s.ring_rd;
                host.swrite(stream, "GV_S_RING_RD_PTR", s.ring_rd);
            end
            lock[stream].put();
        end
    endtask

    // Waits, within a bound, for the stream's frame in flight to be past its
    // first macroblock and before its last.
    task wait_mid_frame(int stream, int limit = 20000);
        int unsigned value;
        int mbs = cfg[stream].width_mbs() * cfg[stream].height_mbs();
        for (int waited = 0; waited < limit; waited += 40) begin
            host.sread(stream, "GV_S_PROGRESS", value);
            if (gv_regs_progress_mbs(value) >= 1 && gv_regs_progress_mbs(value) < mbs) return;
            tick(40);
        end
    endtask

    task wait_no_commit(int stream, output bit clear, input int limit = 40000);
        int unsigned value;
        clear = 0;
        for (int waited = 0; waited < limit; waited += 50) begin
            host.sread(stream, "GV_S_CFG_STATUS", value);
            if ((value & reg_const("GV_CFG_COMMIT_PENDING")) == 0) begin
                clear = 1;
                return;
            end
            tick(50);
        end
    endtask

    // ACTIONS
    task do_commit(int stream, gv_stream_cfg next, bit sequence_change, bit mid_frame, string what);
        int result;
        bit clear;
        wait_no_commit(stream, clear);
        if (!clear || stopped[stream]) return;
        lock[stream].get();
        if (mid_frame) wait_mid_frame(stream, 4000);
        // Only a change of a sequence-level field makes the frame an IDR, so a resize that draws the
        // same size and offsets does not
        sequence_change = next.width != cfg[stream].width || next.height != cfg[stream].height ||
                          next.level_idc != cfg[stream].level_idc ||
                          next.cqp_offset != cfg[stream].cqp_offset;
        host.commit(stream, next, result, 0);
        cfg[stream] = next;
        if (sequence_change) idr_due[stream] = 1;
        count(what, $sformatf("%s of stream %0d: %0dx%0d %s slice %0d dbf %0d/%0d/%0d skip %0d", what,
                        stream, next.width, next.height,
                        next.cbr ? $sformatf("CBR target %0d", next.target_bits) :
                                   $sformatf("QP %0d", next.qp), next.slice_max_bytes,
                        next.dbf_idc, next.dbf_alpha, next.dbf_beta, next.skip_threshold));
        lock[stream].put();
    endtask

    task do_force_idr(int stream);
        lock[stream].get();
        wait_mid_frame(stream, 4000);
        force_idr_cycle[stream].push_back(mem.cycle);
        host.swrite(stream, "GV_S_CMD", reg_const("GV_CMD_FORCE_IDR"));
        count("force_idr", $sformatf("FORCE_IDR of stream %0d", stream));
        lock[stream].put();
    endtask

    // A rejected commit, one job under it, then the good configuration again.
    task do_rejected(int stream, int bad_field);
        gv_stream_cfg bad;
        gv_job job;
        int result;
        int expected;
        bit clear;
        wait_no_commit(stream, clear);
        if (!clear || stopped[stream]) return;
        lock[stream].get();
        bad = cfg[stream].copy();
        case (bad_field)
            0: begin
                bad.width = bad.width + 1;
                expected = 1;
            end
            1: begin
                bad.qp_min = 40;
                bad.qp_max = 30;
                expected = 3;
            end
            2: begin
                bad.dbf_alpha = 7;
                expected = 5;
            end
            default: begin
                bad.slice_max_bytes = 40;
                bad.ep_reserve = 8;
                expected = 7;
            end
        endcase
        host.commit(stream, bad, result, expected);
        if (board.state(stream).pending.size() < 4) begin
            host.push(stream, next_frame[stream], job);
            job.expect_status = 5;
            jobs[stream].push_back(job);
        end
        host.commit(stream, cfg[stream], result, 0);
        count("rejected", $sformatf("rejected commit (result %0d) of stream %0d", expected, stream));
        lock[stream].put();
    endtask

    // Ring writes of a stream from AW to B in the memory model. One still
    // outstanding once a stop's register write is answered was issued before
    // the kill, so the output DMA held the killed frame.
    function int ring_writes_outstanding(int stream);
        gv_region ring = board.state(stream).ring;
        int count = 0;
        if (ring == null) return 0;
        foreach (mem.writes[i]) if (ring.contains(mem.writes[i].addr, mem.writes[i].addr)) count++;
        foreach (mem.responses[i])
            if (ring.contains(mem.responses[i].addr, mem.responses[i].addr)) count++;
        return count;
    endfunction

    // Abort or stream reset, timed in the middle of a frame when one runs.
    task do_stop(int stream, bit reset);
        gv_stream_state s = board.state(stream);
        int unsigned value;
        longint stop_cycle;
        longint drained;
        bit clear = 1;
        bit met_ring_write;
        string note;
        int aborted_before = s.status_count.exists(3) ? s.status_count[3] : 0;
        if (reset) wait_no_commit(stream, clear);
        if (!clear) reset = 0;
        lock[stream].get();
        wait_mid_frame(stream, 6000);
        foreach (s.pending[i]) begin
            s.pending[i].allow[0] = 1;
            s.pending[i].allow[3] = 1;
            s.pending[i].allow[4] = 1;
        end
        stopped[stream] = 1;
        epoch[stream]++;
        host.swrite(stream, "GV_S_CMD", reg_const(reset ? "GV_CMD_RESET" : "GV_CMD_ABORT"));
        stop_cycle = mem.cycle;
        met_ring_write = ring_writes_outstanding(stream) > 0;
        if (met_ring_write) stops_at_ring_write++;
        while (s.pending.size() != 0) tick();
        drained = mem.cycle - stop_cycle;
        drains.push_back(drained);
        if (met_ring_write) note = ", a ring write outstanding";
        count(reset ? "reset" : "abort", $sformatf("%s of stream %0d drained in %0d cycles%s",
                                                   reset ? "RESET" : "ABORT", stream, drained, note));
        if (drained > 4000)
            fault($sformatf("stream %0d: %s drained in %0d cycles, limit 4,000", stream,
                            reset ? "reset" : "abort", drained));
        if (s.status_count.exists(3) && s.status_count[3] > aborted_before + 1)
            fault($sformatf("stream %0d: more than one ABORTED record for one stop", stream));

        host.sread(stream, "GV_S_STATUS", value);
        if (gv_regs_state(value) != 0 || gv_regs_stop_cause(value) != 3 ||
            gv_regs_jobs_held(value) != 0)
            fault($sformatf("stream %0d: STATUS %h after the stop", stream, value));
        host.sread(stream, "GV_S_REF", value);
        if ((value & reg_const("GV_REF_VALID")) != 0)
            fault($sformatf("stream %0d: REF %h after the stop", stream, value));
        board.stop_drained(stream);
        host.sread(stream, "GV_S_CMD", value);
        if ((value & (reg_const("GV_CMD_ABORT") | reg_const("GV_CMD_RESET"))) != 0)
            fault($sformatf("stream %0d: CMD %h once the stop drained", stream, value));
        if (reset) begin
            string names[6] = '{"GV_S_CNT_DONE", "GV_S_CNT_OVERFLOW", "GV_S_CNT_ERROR",
                                "GV_S_CNT_BYTES", "GV_S_RING_WR_PTR", "GV_S_RING_RD_PTR"};
            // The name is copied out of the array before the call. Verilator passes an indexed string
            // through a bound check, and the compiler's coroutine code then frees that temporary twice.
            foreach (names[i]) begin
                string name = names[i];
                host.sread(stream, name, value);
                if (value != 0) fault($sformatf("stream %0d: %s %0d after reset", stream, name, value));
            end
            host.sread(stream, "GV_S_CFG_STATUS", value);
            if (gv_regs_cfg_gen(value) != gv_regs_cfg_active_gen(value) ||
                (value & (reg_const("GV_CFG_COMMIT_PENDING") | reg_const("GV_CFG_GEN_REJECTED"))) != 0)
                fault($sformatf("stream %0d: CFG_STATUS %h after reset", stream, value));
            board.stream_reset(stream);
        end
        s.expect_idr = 1;
        idr_due[stream] = 1;
        host.enable(stream);
        stopped[stream] = 0;
        lock[stream].put();
    endtask

    task do_block_reset();
        int result;
        foreach (started[s]) lock[s].get();
        foreach (started[s]) epoch[s]++;
        count("block_reset", "block reset");
        block_reset_request = 1;
        while (block_reset_request) tick();
        host.enable_irq(32'hffff_ffff);
        foreach (started[s]) begin
            host.commit(s, cfg[s], result, 0);
            host.enable(s);
            idr_due[s] = 1;
        end
        foreach (started[s]) lock[s].put();
    endtask

    // SCHEDULE
    // A commit needs a later job to apply it, so it goes only to a stream
    // with jobs still to push.
    function int pick_stream(bit need_jobs, int pick);
        int list[$];
        foreach (started[s])
            if (!stopped[s] && (jobs_left[s] > 0 || (!need_jobs && board.state(s).pending.size() > 0)))
                list.push_back(s);
        if (list.size() == 0) return -1;
        return list[pick % list.size()];
    endfunction

    // An add with every stream started becomes a retarget, and a block reset beyond the run's
    // allowance does nothing.
    task run();
        int block_reset_left;
        plan.max_streams = max_streams;
        plan.block_reset_percent = block_reset_percent;
        drawn(plan.randomize(), "schedule plan");
        block_reset_left = plan.block_resets();
        fork
            monitor();
        join_none
        for (int s = 0; s < plan.first_streams && s < max_streams; s++) start(s);
        for (int n = 0; n < max_actions; n++) begin
            int stream;
            drawn(action.randomize(), "action");
            tick(action.wait_cycles);
            if (block_reset_percent >= 100 && block_reset_left > 0 && n == max_actions / 2) begin
                block_reset_left--;
                do_block_reset();
                continue;
            end
            stream = pick_stream(action.needs_jobs(), action.pick);
            if (action.kind == ACT_ADD && started.size() < max_streams) begin
                int next = started.size();
                start(next);
                count("add", $sformatf("stream %0d added", next));
                continue;
            end
            if (stream < 0) continue;
            case (action.kind)
                ACT_ADD, ACT_RETARGET:
                    do_commit(stream, redraw_cfg(stream, DRAW_RETARGET), 0, action.mid_frame, "retarget");
                ACT_RESIZE:
                    do_commit(stream, redraw_cfg(stream, DRAW_RESIZE), 1, action.mid_frame, "resize");
                ACT_FORCE_IDR: do_force_idr(stream);
                ACT_ABORT: do_stop(stream, 0);
                ACT_RESET: do_stop(stream, 1);
                ACT_REJECTED: do_rejected(stream, action.bad_field);
                ACT_BLOCK_RESET:
                    if (block_reset_left > 0) begin
                        block_reset_left--;
                        do_block_reset();
                    end
            endcase
        end
        while (started.size() < max_streams) start(started.size());
        foreach (started[s]) while (jobs_left[s] > 0 || board.state(s).pending.size() > 0) tick(10);
    endtask

    // PORT CHECKS
    // Every source read, reference read and reconstruction write is tied to
    // the job whose buffer it touches.
    task monitor();
        forever begin
            @(posedge vif.clk);
            if (axi.arvalid === 1'b1 && axi.arready === 1'b1) begin
                gv_region region = mem.find_region(axi.araddr, axi.araddr);
                if (region != null && owner.exists(region.base)) begin
                    gv_job job = owner[region.base];
                    if (region.kind == REGION_SOURCE && job.first_access < 0)
                        job.first_access = mem.cycle;
                    if (region.kind == REGION_RECON && job.last_write >= mem.cycle)
                        fault($sformatf("stream %0d tag %0d read as reference before its last write",
                                        job.stream, job.tag));
                end
            end
            if (axi.awvalid === 1'b1 && axi.awready === 1'b1 && axi.awid == 4'd2) begin
                gv_region region = mem.find_region(axi.awaddr, axi.awaddr);
                if (region != null && owner.exists(region.base) && region.kind == REGION_RECON) begin
                    gv_job job = owner[region.base];
                    longint offset = longint'(axi.awaddr - region.base);
                    int row = int'(offset / region.stride);
                    int column = int'(offset % region.stride);
                    int bytes = 16 * (int'(axi.awlen) + 1);
                    job.last_write = mem.cycle;
                    if (job.first_access < 0) job.first_access = mem.cycle;
                    // Whole 64-byte blocks are written, so a row may run from
                    // 16 * WMB up to the stride.
                    if (row >= region.rows || column + bytes > region.stride) begin
                        geometry_faults++;
                        fault($sformatf("stream %0d tag %0d: reconstruction write row %0d columns %0d..%0d outside its %0d x %0d picture (stride %0d)",
                                        job.stream, job.tag, row, column, column + bytes - 1,
                                        region.row_bytes, region.rows, region.stride));
                    end
                end
            end
        end
    endtask

    // Frames of one stream never overlap at the ports, and a FORCE_IDR is
    // taken by one of the first two frames that start after it.
    function void final_check();
        foreach (jobs[s]) begin
            gv_job list[$] = jobs[s];
            gv_job previous = null;
            foreach (list[i]) begin
                gv_job job = list[i];
                if (job.first_access < 0) continue;
                if (previous != null && job.first_access <= previous.last_write)
                    fault($sformatf("stream %0d: tag %0d starts at cycle %0d, before tag %0d wrote its last (cycle %0d)",
                                    s, job.tag, job.first_access, previous.tag, previous.last_write));
                previous = job;
            end
        end
        foreach (force_idr_cycle[s]) begin
            longint writes[$] = force_idr_cycle[s];
            gv_job list[$] = jobs[s];
            foreach (writes[k]) begin
                int seen = 0;
                bit idr = 0;
                foreach (list[i]) begin
                    gv_job job = list[i];
                    if (job.first_access <= writes[k] || !job.typed) continue;
                    seen++;
                    idr |= job.was_idr;
                    if (seen == 2) break;
                end
                if (seen == 2 && !idr)
                    fault($sformatf("stream %0d: no IDR among the two frames after FORCE_IDR at cycle %0d",
                                    s, writes[k]));
            end
        end
    endfunction

    function void report();
        string text = "";
        longint longest = 0;
        foreach (action_count[name]) text = {text, $sformatf(" %s %0d", name, action_count[name])};
        foreach (drains[i]) if (drains[i] > longest) longest = drains[i];
        $display("reconf: %0d streams, actions:%s, %0d stops drained in at most %0d cycles, %0d of them with a ring write outstanding",
                 started.size(), text, drains.size(), longest, stops_at_ring_write);
    endfunction
endclass
