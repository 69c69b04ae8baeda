// REGISTER LATENCY
// Worst register latency under full load, in cycles, as the interface note
// gives it (section Registers). A read counts
// from the first cycle with ARVALID to the first with RVALID, a write from the
// later of the first cycles with AWVALID and WVALID to the first with BVALID.
// +read_latency_max and +write_latency_max override them.
localparam int RegReadLatencyMax = 37;
localparam int RegWriteLatencyMax = 37;

// Watches the register port and keeps the latency of every access.
class gv_reg_latency;
    virtual gv_axil_if vif;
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
    int        read_counts[int];    // accesses by latency
    int        write_counts[int];

    function new(virtual gv_axil_if vif);
        this.vif = vif;
    endfunction

    // A response is taken before a new valid is looked at, so the next access
    // is seen even if it starts in the cycle its predecessor ends.
    // Cycles are counted on from first_cycle.
    task run(longint first_cycle);
        longint    now = first_cycle;
        longint    ar_start = -1;
        longint    aw_start = -1;
        longint    w_start = -1;
        bit        r_seen = 0;
        bit        b_seen = 0;
        bit [15:0] read_addr;
        bit [15:0] write_addr;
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
                read_counts[latency] = read_counts.exists(latency) ? read_counts[latency] + 1 : 1;
                if (latency > worst_read) begin
                    worst_read = latency;
                    worst_read_addr = read_addr;
                    worst_read_cycle = now;
                end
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
                write_counts[latency] = write_counts.exists(latency) ? write_counts[latency] + 1 : 1;
                if (latency > worst_write) begin
                    worst_write = latency;
                    worst_write_addr = write_addr;
                    worst_write_cycle = now;
                end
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

    // Smallest latency that the given share of the accesses do not exceed
    function int percentile(int counts[int], int total, real share);
        int seen = 0;
        foreach (counts[latency]) begin
            seen += counts[latency];
            if (seen >= share * total) return latency;
        end
        return -1;
    endfunction
endclass

function automatic bit streams_done(int streams, int frames);
    for (int s = 0; s < streams; s++)
        if (board.state(s).done_frames < frames) return 0;
    return 1;
endfunction

// SIXTEEN STREAMS WITH THE HOST ON THE REGISTER PORT
// Every stream codes 16x16 frames with its four job slots kept full, so the
// control unit completes and dispatches frames as fast as the pipeline runs.
// Beside the pushes, the interrupt service's IRQ_STATUS reads and clears,
// the pops and the ring pointer writes, a poller reads the STATUS of every
// stream in turn back to back. Reads take the read channel on their own, so
// a read can wait behind a write of the host as well. The worst read and
// write latency must stay within the bounds above.
task automatic test_e2e_reg_latency16();
    gv_reg_latency watch = new(axil);
    int read_max = RegReadLatencyMax;
    int write_max = RegWriteLatencyMax;
    int frames = 10;
    int reads_before;
    int writes_before;
    int polls = 0;
    int steady_polls = 0;         // while every stream still has frames to push
    int steady_full = 0;
    longint steady_jobs = 0;
    int pushers_done = 0;
    bit poller_done = 0;
    longint start;

    void'($value$plusargs("read_latency_max=%d", read_max));
    void'($value$plusargs("write_latency_max=%d", write_max));
    start_services();
    for (int s = 0; s < 16; s++) start_stream(s, clip_cfg(s, 22 + s % 12, 16, 16));
    master.split_channels = 1;

    // Counting starts with both channels held, so no access is half seen.
    master.bus.get();
    master.read_bus.get();
    reads_before = master.reads;
    writes_before = master.writes;
    start = cycle;
    fork
        watch.run(cycle);
    join_none
    master.read_bus.put();
    master.bus.put();

    for (int s = 0; s < 16; s++)
        fork
            automatic int stream = s;
            begin
                for (int f = 0; f < frames; f++) push_frame(stream, f, f == 0);
                pushers_done++;
            end
        join_none
    // The poller stops on the scoreboard, not on a flag of this task, because
    // a process of fork..join_none gets its own copy in Verilator of a local
    // that the process only reads.
    fork
        begin
            while (!streams_done(16, frames)) begin
                for (int s = 0; s < 16 && !streams_done(16, frames); s++) begin
                    int unsigned value;
                    host.sread(s, "GV_S_STATUS", value);
                    polls++;
                    if (pushers_done == 0) begin
                        steady_polls++;
                        steady_jobs += gv_regs_jobs_held(value);
                        steady_full += int'(gv_regs_jobs_held(value) == 4);
                    end
                    check(gv_regs_jobs_held(value) <= 4,
                          $sformatf("stream %0d STATUS %h holds more than four jobs", s, value));
                end
            end
            poller_done = 1;
        end
    join_none

    repeat (100) @(posedge clk);
    while (!poller_done) @(posedge clk);
    finish_streams();

    // The watcher takes the edge that ends the last access in its own thread,
    // which can run after this one, so the counts are compared at the falling
    // edge after it.
    master.bus.get();
    master.read_bus.get();
    @(negedge clk);
    check(watch.reads == master.reads - reads_before && watch.writes == master.writes - writes_before,
          $sformatf("latency taken of %0d reads and %0d writes, the master made %0d and %0d",
                    watch.reads, watch.writes, master.reads - reads_before,
                    master.writes - writes_before));
    master.read_bus.put();
    master.bus.put();
    master.split_channels = 0;
    check(watch.reads > 0 && watch.writes > 0 && steady_polls > 0,
          $sformatf("%0d reads, %0d writes and %0d STATUS polls measured", watch.reads,
                    watch.writes, steady_polls));
    $display("%s: %0d frames over 16 streams in %0d cycles, %0d STATUS polls", test_name,
             board.records, cycle - start, polls);
    $display("%s: until the first stream pushed its last frame, %0d polls found %.2f jobs held on average and four in %0d",
             test_name, steady_polls, real'(steady_jobs) / steady_polls, steady_full);
    $display("%s: %0d reads, worst %0d cycles (address %h, cycle %0d), mean %.1f, 99th percentile %0d, best %0d",
             test_name, watch.reads, watch.worst_read, watch.worst_read_addr,
             watch.worst_read_cycle, real'(watch.read_total) / watch.reads,
             watch.percentile(watch.read_counts, watch.reads, 0.99),
             watch.percentile(watch.read_counts, watch.reads, 0.0));
    $display("%s: %0d writes, worst %0d cycles (address %h, cycle %0d), mean %.1f, 99th percentile %0d, best %0d",
             test_name, watch.writes, watch.worst_write, watch.worst_write_addr,
             watch.worst_write_cycle, real'(watch.write_total) / watch.writes,
             watch.percentile(watch.write_counts, watch.writes, 0.99),
             watch.percentile(watch.write_counts, watch.writes, 0.0));
    check(watch.worst_read <= read_max,
          $sformatf("worst read latency %0d cycles, bound %0d", watch.worst_read, read_max));
    check(watch.worst_write <= write_max,
          $sformatf("worst write latency %0d cycles, bound %0d", watch.worst_write, write_max));
endtask
