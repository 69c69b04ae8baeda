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
    int  big_percent = 15;     // chance that a stream is QCIF
    int  block_reset_percent = 30;
    bit  block_reset_request;  // served by the test, which owns the reset pin
    int  action_count[string];
    longint drains[$];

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

    int widths[6] = '{16, 32, 48, 64, 80, 96};
    int heights[8] = '{16, 18, 24, 32, 40, 50, 56, 72};

    function new(gv_venc_host host, gv_scoreboard board, gv_axi_mem mem, virtual gv_axi_if axi);
        this.host = host;
        this.board = board;
        this.mem = mem;
        this.vif = host.vif;
        this.axi = axi;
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
        gv_stream_cfg c = new();
        int clip_w = host.clip_width[stream];
        int clip_h = host.clip_height[stream];
        if (gv_rng::percent(big_percent) && clip_w >= 176 && clip_h >= 144) begin
            c.width = 176;
            c.height = 144;
        end else begin
            c.width = widths[gv_rng::range(0, gv_rng::percent(50) ? 1 : 5)];
            c.height = heights[gv_rng::range(0, 7)];
        end
        c.level_idc = 30;
        c.qp = gv_rng::range(20, 36);
        c.qp_min = 10;
        c.qp_max = 51;
        c.ring_size = 256 * 1024;
        if (gv_rng::percent(30)) begin
            c.cbr = 1;
            c.target_bits = gv_rng::range(2000, 20000);
            c.bucket_bits = 8 * c.target_bits;
            c.fullness_bits = c.bucket_bits / 2;
            c.qp_min = 16;
            c.qp_max = 44;
            c.i_qp_offset = gv_rng::range(-3, 0);
        end
        retarget(c, 1);
        return c;
    endfunction

    // Fields that need no IDR. Each one changes with the given chance.
    function void retarget(gv_stream_cfg c, bit all_fields);
        if (all_fields || gv_rng::percent(40)) begin
            if (c.cbr) c.target_bits = gv_rng::range(2000, 20000);
            else c.qp = gv_rng::range(18, 40);
        end
        if (all_fields || gv_rng::percent(40)) begin
            c.slice_max_bytes = gv_rng::percent(50) ? 0 : gv_rng::range(120, 400);
            c.ep_reserve = c.slice_max_bytes ? gv_rng::range(4, 16) : 0;
        end
        if (all_fields || gv_rng::percent(40)) begin
            c.dbf_idc = gv_rng::range(0, 2);
            c.dbf_alpha = gv_rng::range(-6, 6);
            c.dbf_beta = gv_rng::range(-6, 6);
        end
        if (all_fields || gv_rng::percent(40)) begin
            int thresholds[4] = '{0, 100, 400, 1000};
            c.skip_threshold = thresholds[gv_rng::range(0, 3)];
        end
        if (c.cbr && c.bucket_bits < c.target_bits) c.bucket_bits = 8 * c.target_bits;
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
        jobs_left[stream] = gv_rng::range(jobs_min, jobs_max);
        drain_min[stream] = gv_rng::range(5, 100);
        drain_max[stream] = drain_min[stream] + gv_rng::range(0, 3000);
        gap_max[stream] = gv_rng::range(0, 4000);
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
            gv_job job;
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
            tick(gv_rng::range(0, gap_max[stream]));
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
    task do_commit(int stream, gv_stream_cfg next, bit sequence_change, string what);
        int result;
        bit clear;
        wait_no_commit(stream, clear);
        if (!clear || stopped[stream]) return;
        lock[stream].get();
        if (gv_rng::percent(50)) wait_mid_frame(stream, 4000);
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
    task do_rejected(int stream);
        gv_stream_cfg bad;
        gv_job job;
        int result;
        int expected;
        bit clear;
        wait_no_commit(stream, clear);
        if (!clear || stopped[stream]) return;
        lock[stream].get();
        bad = cfg[stream].copy();
        case (gv_rng::range(0, 3))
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

    // Abort or stream reset, timed in the middle of a frame when one runs.
    task do_stop(int stream, bit reset);
        gv_stream_state s = board.state(stream);
        int unsigned value;
        longint stop_cycle;
        longint drained;
        bit clear = 1;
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
        while (s.pending.size() != 0) tick();
        drained = mem.cycle - stop_cycle;
        drains.push_back(drained);
        count(reset ? "reset" : "abort", $sformatf("%s of stream %0d drained in %0d cycles", reset ? "RESET" : "ABORT",
                        stream, drained));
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
    function int pick_stream(bit need_jobs);
        int list[$];
        foreach (started[s])
            if (!stopped[s] && (jobs_left[s] > 0 || (!need_jobs && board.state(s).pending.size() > 0)))
                list.push_back(s);
        if (list.size() == 0) return -1;
        return list[gv_rng::range(0, list.size() - 1)];
    endfunction

    task run();
        int first = gv_rng::range(2, max_streams / 2 > 2 ? max_streams / 2 : 2);
        int block_reset_left = gv_rng::percent(block_reset_percent);
        fork
            monitor();
        join_none
        for (int s = 0; s < first && s < max_streams; s++) start(s);
        for (int n = 0; n < max_actions; n++) begin
            int stream;
            int choice;
            tick(gv_rng::range(300, 6000));
            if (block_reset_percent >= 100 && block_reset_left > 0 && n == max_actions / 2) begin
                block_reset_left--;
                do_block_reset();
                continue;
            end
            choice = gv_rng::range(0, 99);
            stream = pick_stream(choice < 55 || (choice >= 87 && choice < 95));
            if (choice < 20 && started.size() < max_streams) begin
                int next = started.size();
                start(next);
                count("add", $sformatf("stream %0d added", next));
                continue;
            end
            if (stream < 0) continue;
            if (choice < 45) begin
                gv_stream_cfg next = cfg[stream].copy();
                retarget(next, 0);
                do_commit(stream, next, 0, "retarget");
            end else if (choice < 55) begin
                gv_stream_cfg next = cfg[stream].copy();
                next.width = widths[gv_rng::range(0, 5)];
                next.height = heights[gv_rng::range(1, 7)];
                while (next.height % 16 == 0) next.height = heights[gv_rng::range(1, 7)];
                if (gv_rng::percent(30)) next.cqp_offset = gv_rng::range(-4, 4);
                do_commit(stream, next, 1, "resize");
            end else if (choice < 67) do_force_idr(stream);
            else if (choice < 77) do_stop(stream, 0);
            else if (choice < 87) do_stop(stream, 1);
            else if (choice < 95) do_rejected(stream);
            else if (block_reset_left > 0) begin
                block_reset_left--;
                do_block_reset();
            end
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
        $display("reconf: %0d streams, actions:%s, %0d stops drained in at most %0d cycles",
                 started.size(), text, drains.size(), longest);
    endfunction
endclass
