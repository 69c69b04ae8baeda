// REGISTER LATENCY UNDER BURSTS OF RECORDS WITHOUT CODING

// Checks every access against the bounds and keeps what came before it, so
// that an access over its bound can be reported with the accesses and host
// actions around it. Latency is counted as in gv_reg_latency.
class gv_burst_latency;
    virtual gv_axil_if vif;
    int        read_max;
    int        write_max;
    longint    now;
    int        reads;
    int        writes;
    int        worst_read = -1;
    int        worst_write = -1;
    longint    read_total;
    longint    write_total;
    bit [15:0] worst_read_addr;
    bit [15:0] worst_write_addr;
    longint    worst_read_cycle;
    longint    worst_write_cycle;
    int        reads_over;
    int        writes_over;
    string     over[$];           // the first accesses over their bound, with their context
    longint    recent_end[$];     // accesses and host actions of the last cycles
    string     recent[$];

    function new(virtual gv_axil_if vif, int read_max, int write_max);
        this.vif = vif;
        this.read_max = read_max;
        this.write_max = write_max;
    endfunction

    function void note(string text);
        recent_end.push_back(now);
        recent.push_back($sformatf("  %0d: %s", now, text));
        while (recent_end.size() > 0 && recent_end[0] < now - 400) begin
            void'(recent_end.pop_front());
            void'(recent.pop_front());
        end
    endfunction

    function string context_text(longint start);
        string text = "";
        foreach (recent[i]) if (recent_end[i] >= start - 100) text = {text, "\n", recent[i]};
        return text;
    endfunction

    function void taken(bit is_write, bit [15:0] addr, longint start, int latency);
        int bound = is_write ? write_max : read_max;
        note($sformatf("%s %h answered, %0d cycles from %0d", is_write ? "write" : "read", addr,
                       latency, start));
        if (latency <= bound) return;
        if (is_write) writes_over++;
        else reads_over++;
        if (over.size() < 8)
            over.push_back($sformatf("%s %h from cycle %0d answered in %0d cycles, bound %0d; before it:%s",
                                     is_write ? "write" : "read", addr, start, latency, bound,
                                     context_text(start)));
    endfunction

    task run(longint first_cycle);
        longint    ar_start = -1;
        longint    aw_start = -1;
        longint    w_start = -1;
        bit        r_seen = 0;
        bit        b_seen = 0;
        bit [15:0] read_addr;
        bit [15:0] write_addr;
        now = first_cycle;
        forever begin
            @(posedge vif.clk);
            now++;
            if (!vif.rst_n) begin
                ar_start = -1;
                aw_start = -1;
                w_start = -1;
                r_seen = 0;
                b_seen = 0;
                continue;
            end

            // reads
            if (vif.rvalid && !r_seen && ar_start >= 0) begin
                int latency = int'(now - ar_start);
                reads++;
                read_total += latency;
                if (latency > worst_read) begin
                    worst_read = latency;
                    worst_read_addr = read_addr;
                    worst_read_cycle = now;
                end
                taken(0, read_addr, ar_start, latency);
                r_seen = 1;
            end
            if (vif.rvalid && vif.rready) begin
                ar_start = -1;
                r_seen = 0;
            end
            if (ar_start < 0 && vif.arvalid) begin
                ar_start = now;
                read_addr = vif.araddr;
            end

            // writes
            if (vif.bvalid && !b_seen && aw_start >= 0 && w_start >= 0) begin
                int latency = int'(now - (aw_start > w_start ? aw_start : w_start));
                writes++;
                write_total += latency;
                if (latency > worst_write) begin
                    worst_write = latency;
                    worst_write_addr = write_addr;
                    worst_write_cycle = now;
                end
                taken(1, write_addr, aw_start > w_start ? aw_start : w_start, latency);
                b_seen = 1;
            end
            if (vif.bvalid && vif.bready) begin
                aw_start = -1;
                w_start = -1;
                b_seen = 0;
            end
            if (aw_start < 0 && vif.awvalid) begin
                aw_start = now;
                write_addr = vif.awaddr;
            end
            if (w_start < 0 && vif.wvalid) w_start = now;
        end
    endtask
endclass

// SIXTEEN STREAMS WITH RECORDS THAT NEED NO CODING
// Streams 0 and 1 code 96x64 frames with four jobs held. Streams 2 to 7 hold
// four jobs each under a configuration that failed its check, so every job
// completes CONFIG_ERROR at its turn for a free slot. Streams 8 to 15 code
// one IDR and then, every round, take four jobs of 32x32, some of which are
// dispatched into the two slots the coding streams leave, and are aborted or
// reset together. In one kind of round they are disabled after the pushes
// and stopped at the first record after a quiet spell. In the other all four
// slots are held and the rejected queues full when they are stopped, so the
// killed frames free slots that no coding stream can take and every rejected
// job follows the ABORTED and CANCELLED records. Meanwhile a poller reads and
// a writer writes back to back, each with a gap of 0 to 2 cycles so that the
// accesses meet the engine in every phase, beside the pushes, pops, commits
// and stops.
localparam int BurstCoding = 2;
localparam int BurstRejectFirst = 2;
localparam int BurstStopFirst = 8;

function automatic bit burst_rejecting(int stream);
    return stream >= BurstRejectFirst && stream < BurstStopFirst;
endfunction

// A configuration that fails the check with the given code
function automatic gv_stream_cfg burst_bad_cfg(gv_stream_cfg good, int code);
    gv_stream_cfg bad = good.copy();
    case (code)
        1: bad.width = 65;
        2: bad.level_idc = 9;
        3: bad.qp = 52;
        4: begin
            bad.cbr = 1;
            bad.target_bits = 0;
            bad.bucket_bits = 48000;
            bad.fullness_bits = 0;
        end
        5: bad.dbf_idc = 3;
        default: bad.cqp_offset = 13;
    endcase
    return bad;
endfunction

// Pushes with the staging registers as they stand until the stream holds
// four jobs. The record service is held, so that each job is on the
// scoreboard before its record can be read.
task automatic push_rejected(int stream, int gen);
    gv_stream_state st = board.state(stream);
    host.service.get();
    while (st.pending.size() < 4) begin
        gv_job job = new();
        job.stream = stream;
        job.tag = st.next_tag;
        job.frame = -1;
        job.width = 16;
        job.height = 16;
        job.gen = gen;
        job.expect_status = 5;
        host.swrite(stream, "GV_S_JOB_TAG", job.tag);
        host.swrite(stream, "GV_S_JOB_PUSH", 1);
        st.next_tag++;
        board.pushed(job);
    end
    host.service.put();
endtask

task automatic test_e2e_reg_burst16();
    gv_burst_latency probe = new(axil, RegReadLatencyMax, RegWriteLatencyMax);
    gv_reg_latency   watch = new(axil);
    bit [39:0]       unmapped;
    int              reads_before;
    int              writes_before;
    int              rejected_pushes = 0;
    int              cancelled_due = 0;
    int              stops = 0;
    int              resets = 0;
    int              most_cancelled = 0;      // jobs queued under the stops of one round
    int              most_killed = 0;         // frames in flight under them
    int              held_rounds = 0;         // rounds stopped with all four slots held
    int              rounds = 0;
    int              tail_rounds = 0;         // rounds after the coding streams have finished
    int              delay_before = master.response_delay_max;
    int              skew_before = master.address_skew_max;
    longint          start;

    // State shared with the forked pushers, poller and writer is static,
    // because Verilator gives a join_none process its own copy of an
    // automatic local.
    static gv_stream_cfg good[16];
    static int           gen[16];                 // generation of the rejected jobs pushed now
    static bit           rejected_gen[16][int];   // every generation rejected on the stream
    static int           frames;
    static int           coding_left;
    static int           frame_next[16];
    static bit           loading;
    static bit           poller_done;
    static bit           writer_done;
    static int           polls;
    static int           left[16];                // jobs queued or in flight at the last poll
    static longint       last_poll[16];
    static longint       poll_gap_total;
    static int           poll_gaps;
    static longint       left_seen[$];            // cycle of each record the poller saw leave a queue

    frames = 12;
    coding_left = BurstCoding;
    loading = 1;
    poller_done = 0;
    writer_done = 0;
    polls = 0;
    poll_gap_total = 0;
    poll_gaps = 0;
    left_seen.delete();
    for (int s = 0; s < 16; s++) begin
        gen[s] = 0;
        rejected_gen[s].delete();
        frame_next[s] = 0;
        last_poll[s] = 0;
    end

    // SETUP
    void'($value$plusargs("read_latency_max=%d", probe.read_max));
    void'($value$plusargs("write_latency_max=%d", probe.write_max));
    master.response_delay_min = 0;
    master.response_delay_max = 0;
    master.address_skew_max = 0;
    master.split_channels = 1;
    master.bus.get();
    master.read_bus.get();
    reads_before = master.reads;
    writes_before = master.writes;
    start = cycle;
    fork
        watch.run(cycle);
        probe.run(cycle);
    join_none
    master.read_bus.put();
    master.bus.put();
    start_services();

    for (int s = 0; s < BurstCoding; s++) start_stream(s, clip_cfg(s, 24 + 3 * s, 96, 64));
    for (int s = BurstStopFirst; s < 16; s++) begin
        good[s] = clip_cfg(s, 26 + s % 4, 32, 32);
        start_stream(s, good[s]);
        push_frame(s, frame_next[s]++, 1);
    end

    // Rejected streams keep one set of staging values, in memory that belongs
    // to no region, so that any access made for their jobs is an error.
    unmapped = host.alloc.take(1 << 20);
    for (int s = BurstRejectFirst; s < BurstStopFirst; s++) begin
        int result;
        int unsigned value;
        good[s] = clip_cfg(s, 28, 16, 16);
        good[s].ring_base = host.alloc.take(good[s].ring_size);
        host.commit(s, burst_bad_cfg(good[s], 1 + s % 6), result, 1 + s % 6);
        host.sread(s, "GV_S_CFG_STATUS", value);
        gen[s] = gv_regs_cfg_gen(value);
        rejected_gen[s][gen[s]] = 1;
        check((value & reg_const("GV_CFG_GEN_REJECTED")) != 0,
              $sformatf("stream %0d CFG_STATUS %h after a failing commit", s, value));
        host.enable(s);
        host.swrite(s, "GV_S_JOB_SRC_Y_LO", unmapped[31:0]);
        host.swrite(s, "GV_S_JOB_SRC_Y_HI", 32'(unmapped[39:32]));
        host.swrite(s, "GV_S_JOB_SRC_UV_LO", unmapped[31:0] + 32'h4_0000);
        host.swrite(s, "GV_S_JOB_SRC_UV_HI", 32'(unmapped[39:32]));
        host.swrite(s, "GV_S_JOB_SRC_STRIDE", 64);
        host.swrite(s, "GV_S_JOB_REC_Y_LO", unmapped[31:0] + 32'h8_0000);
        host.swrite(s, "GV_S_JOB_REC_Y_HI", 32'(unmapped[39:32]));
        host.swrite(s, "GV_S_JOB_REC_UV_LO", unmapped[31:0] + 32'hc_0000);
        host.swrite(s, "GV_S_JOB_REC_UV_HI", 32'(unmapped[39:32]));
    end
    for (int s = BurstStopFirst; s < 16; s++) host.wait_idle(s);

    // CODING STREAMS
    for (int s = 0; s < BurstCoding; s++)
        fork
            automatic int stream = s;
            begin
                for (int f = 0; f < frames; f++) push_frame(stream, f, f == 0);
                coding_left--;
            end
        join_none

    // POLLER
    // STATUS of every stream in turn, IRQ_STATUS, and the head record of one
    // rejected stream. A drop in the jobs queued or in flight of a stream that
    // codes nothing is a record written, which gives the burst figures.
    foreach (left[s]) left[s] = -1;
    fork
        begin
            int turn = 0;
            while (loading) begin
                for (int s = 0; s < 16 && loading; s++) begin
                    int unsigned value;
                    int now_left;
                    host.sread(s, "GV_S_STATUS", value);
                    polls++;
                    now_left = gv_regs_jobs_queued(value) + ((value & reg_const("GV_STATUS_IN_FLIGHT")) != 0);
                    check(gv_regs_jobs_held(value) <= 4,
                          $sformatf("stream %0d STATUS %h holds more than four jobs", s, value));
                    if (burst_rejecting(s))
                        check(gv_regs_state(value) == 1 && (value & reg_const("GV_STATUS_IN_FLIGHT")) == 0 &&
                              gv_regs_stop_cause(value) == 0,
                              $sformatf("stream %0d STATUS %h, expected running with no frame in flight",
                                        s, value));
                    if (s >= BurstRejectFirst && left[s] > now_left)
                        repeat (left[s] - now_left) left_seen.push_back(cycle);
                    left[s] = now_left;
                    if (last_poll[s] > 0) begin
                        poll_gap_total += cycle - last_poll[s];
                        poll_gaps++;
                    end
                    last_poll[s] = cycle;
                    repeat (gv_rng::range(0, 2)) @(posedge clk);
                end
                if (loading) begin
                    int stream = BurstRejectFirst + turn++ % (BurstStopFirst - BurstRejectFirst);
                    int unsigned head;
                    int unsigned value;
                    host.read_reg(reg_const("GV_REG_IRQ_STATUS"), value, RESP_OKAY, "IRQ_STATUS");
                    host.sread(stream, "GV_S_CPL_HEAD", head);
                    if ((head & reg_const("GV_CPL_VALID")) != 0)
                        check(gv_regs_cpl_status(head) == 5 && rejected_gen[stream].exists(gv_regs_cpl_gen(head)) &&
                              (head & (reg_const("GV_CPL_P_FRAME") | reg_const("GV_CPL_IDR"))) == 0,
                              $sformatf("stream %0d CPL_HEAD %h, expected CONFIG_ERROR without a type under a rejected generation",
                                        stream, head));
                    host.sread(stream, "GV_S_CPL_BYTES", value);
                    check(value == 0, $sformatf("stream %0d CPL_BYTES %0d", stream, value));
                    host.sread(stream, "GV_S_CPL_OFFSET", value);
                    check(value == 0, $sformatf("stream %0d CPL_OFFSET %0d", stream, value));
                    host.sread(stream, "GV_S_CPL_INFO", value);
                    check(gv_regs_cpl_avg_qp(value) == 0 && gv_regs_cpl_oversize(value) == 0 &&
                          (value & reg_const("GV_CPL_REF_RELEASED")) == 0,
                          $sformatf("stream %0d CPL_INFO %h", stream, value));
                end
            end
            poller_done = 1;
        end
    join_none

    // WRITER
    // IRQ_ENABLE and the source stride of the rejected streams, each written
    // with the value it already holds.
    fork
        begin
            int turn = 0;
            while (loading) begin
                if (turn++ % 2 == 0) host.enable_irq(32'hffff_ffff);
                else host.swrite(BurstRejectFirst + turn % (BurstStopFirst - BurstRejectFirst),
                                 "GV_S_JOB_SRC_STRIDE", 64);
                repeat (gv_rng::range(0, 2)) @(posedge clk);
            end
            writer_done = 1;
        end
    join_none

    // ROUNDS
    // Two rounds follow the coding streams' last frame. With no coding stream
    // left to take a slot, the stopped streams can hold all four, and four
    // kills then meet.
    while (tail_rounds < 2) begin
        bit hold_slots;
        int queued[16];
        int queued_total = 0;
        int killed = 0;
        int stop_list[$];
        bit reset_stream[16];
        longint first_stop;
        longint last_stop;
        int waited = 0;

        if (coding_left == 0 && rounds >= 3) begin
            for (int s = 0; s < BurstCoding; s++) host.wait_idle(s);
            tail_rounds++;
        end
        hold_slots = rounds % 2 == 1 || tail_rounds > 0;

        // A new rejected generation every third round
        if (rounds % 3 == 2)
            for (int s = BurstRejectFirst; s < BurstStopFirst; s++) begin
                int result;
                int unsigned value;
                int code = 1 + (s + rounds) % 6;
                host.commit(s, burst_bad_cfg(good[s], code), result, code);
                host.sread(s, "GV_S_CFG_STATUS", value);
                gen[s] = gv_regs_cfg_gen(value);
                rejected_gen[s][gen[s]] = 1;
                probe.note($sformatf("stream %0d committed a configuration failing with code %0d", s, code));
            end

        // Fill every queue
        fork
            begin
                for (int s = BurstRejectFirst; s < 16; s++)
                    fork
                        automatic int stream = s;
                        begin
                            gv_stream_state st = board.state(stream);
                            if (burst_rejecting(stream)) begin
                                push_rejected(stream, gen[stream]);
                            end else begin
                                host.enable(stream);
                                while (st.pending.size() < 4) push_frame(stream, frame_next[stream]++);
                            end
                        end
                    join_none
                wait fork;
            end
        join

        // Slots held and rejected queues topped up before the stops
        if (hold_slots) begin
            int held = 0;
            longint since = cycle;
            while (held < 4 && cycle - since < 60000) begin
                held = 0;
                for (int s = 0; s < 16; s++) begin
                    int unsigned value;
                    host.sread(s, "GV_S_STATUS", value);
                    held += (value & reg_const("GV_STATUS_IN_FLIGHT")) != 0;
                end
            end
            probe.note($sformatf("%0d frames in flight before the rejected queues are topped up", held));
            held_rounds += held == 4;
            fork
                begin
                    for (int s = BurstRejectFirst; s < BurstStopFirst; s++)
                        fork
                            automatic int stream = s;
                            push_rejected(stream, gen[stream]);
                        join_none
                    wait fork;
                end
            join
        end

        // Disabled, the stopping streams dispatch nothing more, so the jobs
        // queued now are the ones the stop must cancel. A frame in flight may
        // still end DONE before the stop reaches it.
        for (int s = BurstStopFirst; s < 16; s++) host.enable(s, 0);
        for (int s = BurstStopFirst; s < 16; s++) begin
            gv_stream_state st = board.state(s);
            int unsigned value;
            int in_flight;
            host.sread(s, "GV_S_STATUS", value);
            queued[s] = gv_regs_jobs_queued(value);
            in_flight = (value & reg_const("GV_STATUS_IN_FLIGHT")) != 0;
            check(st.pending.size() >= queued[s] + in_flight,
                  $sformatf("stream %0d STATUS %h with %0d jobs on the scoreboard", s, value,
                            st.pending.size()));
            for (int i = 0; i < queued[s] && i < st.pending.size(); i++)
                st.pending[st.pending.size() - 1 - i].expect_status = 4;
            if (in_flight && st.pending.size() > queued[s])
                st.pending[st.pending.size() - 1 - queued[s]].allow[3] = 1;
            queued_total += queued[s];
            killed += in_flight;
            reset_stream[s] = (s + rounds) % 2 == 1 && !in_flight && gv_regs_records(value) == 0;
            stop_list.push_back(s);
        end
        stop_list.shuffle();

        // Wait for a quiet line, then stop at the next record
        waited = 0;
        if (!hold_slots) begin
            while (axil.irq === 1'b1 && waited < 20000) begin
                @(posedge clk);
                waited++;
            end
            waited = 0;
            while (axil.irq !== 1'b1 && waited < 100000) begin
                @(posedge clk);
                waited++;
            end
            if (rounds % 4 == 2) repeat (gv_rng::range(0, 300)) @(posedge clk);
        end

        first_stop = cycle;
        foreach (stop_list[i]) begin
            int s = stop_list[i];
            gv_stream_state st = board.state(s);
            if (reset_stream[s] && (st.consumed.size() != 0 || st.ring_rd != st.ring_wr)) reset_stream[s] = 0;
            probe.note($sformatf("stream %0d %s with %0d jobs queued", s,
                                 reset_stream[s] ? "RESET" : "ABORT", queued[s]));
            host.swrite(s, "GV_S_CMD", reg_const(reset_stream[s] ? "GV_CMD_RESET" : "GV_CMD_ABORT"));
            cancelled_due += queued[s];
            stops++;
            resets += reset_stream[s];
        end
        last_stop = cycle;
        $display("%s: round %0d, %0d stops written in cycles %0d to %0d, %0d jobs queued and %0d frames in flight under them",
                 test_name, rounds, stop_list.size(), first_stop, last_stop, queued_total, killed);
        if (queued_total > most_cancelled) most_cancelled = queued_total;
        if (killed > most_killed) most_killed = killed;

        // Every stop drains and leaves its stream stopped
        foreach (stop_list[i]) begin
            int s = stop_list[i];
            gv_stream_state st = board.state(s);
            int unsigned value;
            host.wait_idle(s);
            // The first record after the stop began must release the reference.
            if (queued[s] > 0)
                check(st.reference == null,
                      $sformatf("stream %0d: the stop's records kept reference %0d", s,
                                st.reference == null ? -1 : st.reference.tag));
            do host.sread(s, "GV_S_CMD", value);
            while ((value & (reg_const("GV_CMD_ABORT") | reg_const("GV_CMD_RESET"))) != 0);
            host.sread(s, "GV_S_STATUS", value);
            check(gv_regs_state(value) == 0 && gv_regs_stop_cause(value) == 3 &&
                  gv_regs_jobs_held(value) == 0 && (value & reg_const("GV_STATUS_IDR_PENDING")) != 0,
                  $sformatf("stream %0d STATUS %h after the stop", s, value));
            host.sread(s, "GV_S_REF", value);
            check((value & reg_const("GV_REF_VALID")) == 0,
                  $sformatf("stream %0d REF %h after the stop", s, value));
            board.stop_drained(s);
            st.expect_idr = 1;
`ifdef GV_MODEL
            board.model.stop(s);
`endif
            if (reset_stream[s]) begin
                string names[6] = '{"GV_S_CNT_DONE", "GV_S_CNT_OVERFLOW", "GV_S_CNT_ERROR",
                                    "GV_S_CNT_BYTES", "GV_S_RING_WR_PTR", "GV_S_RING_RD_PTR"};
                foreach (names[n]) begin
                    string name = names[n];
                    host.sread(s, name, value);
                    check(value == 0, $sformatf("stream %0d %s %0d after the reset", s, name, value));
                end
                host.sread(s, "GV_S_CFG_STATUS", value);
                check(gv_regs_cfg_gen(value) == gv_regs_cfg_active_gen(value) &&
                      (value & (reg_const("GV_CFG_COMMIT_PENDING") | reg_const("GV_CFG_GEN_REJECTED"))) == 0,
                      $sformatf("stream %0d CFG_STATUS %h after the reset", s, value));
                board.stream_reset(s);
            end
        end
        rounds++;
    end

    // END OF THE LOAD
    wait_streams();
    for (int s = BurstRejectFirst; s < BurstStopFirst; s++) rejected_pushes += board.state(s).next_tag;
    loading = 0;
    while (!poller_done || !writer_done) @(posedge clk);
    finish_streams();
    for (int s = 0; s < BurstCoding; s++)
        check(board.state(s).done_frames == frames,
              $sformatf("stream %0d coded %0d frames DONE, expected %0d", s,
                        board.state(s).done_frames, frames));
    for (int s = BurstRejectFirst; s < BurstStopFirst; s++) begin
        int unsigned value;
        host.sread(s, "GV_S_CFG_STATUS", value);
        check(gv_regs_cfg_gen(value) == gen[s] && (value & reg_const("GV_CFG_GEN_REJECTED")) != 0 &&
              (value & reg_const("GV_CFG_COMMIT_PENDING")) == 0,
              $sformatf("stream %0d CFG_STATUS %h at the end, generation %0d rejected", s, value, gen[s]));
    end

    master.bus.get();
    master.read_bus.get();
    @(posedge clk);
    check(watch.reads == master.reads - reads_before && watch.writes == master.writes - writes_before &&
          probe.reads == watch.reads && probe.writes == watch.writes,
          $sformatf("latency taken of %0d reads and %0d writes (%0d and %0d by the probe), the master made %0d and %0d",
                    watch.reads, watch.writes, probe.reads, probe.writes, master.reads - reads_before,
                    master.writes - writes_before));
    check(probe.worst_read == watch.worst_read && probe.worst_write == watch.worst_write,
          $sformatf("the probe's worst latencies %0d and %0d differ from the watcher's %0d and %0d",
                    probe.worst_read, probe.worst_write, watch.worst_read, watch.worst_write));
    master.read_bus.put();
    master.bus.put();
    master.split_channels = 0;
    master.response_delay_max = delay_before;
    master.address_skew_max = skew_before;

    // RECORDS
    begin
        int counts[6];
        int burst = 0;
        int burst_max = 0;
        longint burst_first;
        longint burst_span = 0;
        int poll_period = poll_gaps > 0 ? int'(poll_gap_total / poll_gaps) : 0;
        foreach (board.streams[s])
            foreach (board.streams[s].status_count[status])
                if (status < 6) counts[status] += board.streams[s].status_count[status];
        // A burst goes on while each record is seen within two poll periods of the last.
        foreach (left_seen[i]) begin
            if (i == 0 || left_seen[i] - left_seen[i - 1] > 2 * poll_period) begin
                burst = 0;
                burst_first = left_seen[i];
            end
            burst++;
            if (burst > burst_max) begin
                burst_max = burst;
                burst_span = left_seen[i] - burst_first;
            end
        end
        $display("%s: %0d rounds, %0d stops (%0d resets), at most %0d jobs queued and %0d frames in flight under one round's stops, %0d rounds stopped with all four slots held",
                 test_name, rounds, stops, resets, most_cancelled, most_killed, held_rounds);
        $display("%s: records DONE %0d, ABORTED %0d, CANCELLED %0d, CONFIG_ERROR %0d; %0d rejected pushes, %0d jobs cancelled by the stops",
                 test_name, counts[0], counts[3], counts[4], counts[5], rejected_pushes, cancelled_due);
        $display("%s: largest burst of records on the rejected and stopped streams %0d, seen over %0d cycles with each stream polled every %0d cycles",
                 test_name, burst_max, burst_span, poll_period);
        check(counts[5] == rejected_pushes,
              $sformatf("%0d CONFIG_ERROR records for %0d rejected jobs", counts[5], rejected_pushes));
        check(counts[4] == cancelled_due,
              $sformatf("%0d CANCELLED records for %0d jobs queued at a stop", counts[4], cancelled_due));
        check(most_cancelled >= 3 * (16 - BurstStopFirst),
              $sformatf("at most %0d jobs queued under one round's stops", most_cancelled));
        check(held_rounds > 0, "no round was stopped with all four slots held");
    end

    // LATENCY
    $display("%s: %0d reads, worst %0d cycles (address %h, cycle %0d), mean %.1f", test_name,
             probe.reads, probe.worst_read, probe.worst_read_addr, probe.worst_read_cycle,
             real'(probe.read_total) / probe.reads);
    $display("%s: %0d writes, worst %0d cycles (address %h, cycle %0d), mean %.1f", test_name,
             probe.writes, probe.worst_write, probe.worst_write_addr, probe.worst_write_cycle,
             real'(probe.write_total) / probe.writes);
    $display("%s: %0d polls, %0d cycles from the first access", test_name, polls, cycle - start);
    foreach (probe.over[i]) check(0, probe.over[i]);
    check(probe.reads_over == 0 && probe.writes_over == 0,
          $sformatf("%0d reads over %0d cycles and %0d writes over %0d cycles", probe.reads_over,
                    probe.read_max, probe.writes_over, probe.write_max));
endtask
