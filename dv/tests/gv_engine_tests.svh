// LONGEST REGISTER WAITS BUILT AT THE PORTS
// The engine's work is started from the ports: a push that finds the engine
// idle and a slot free has its stream picked in the cycle its BVALID rises,
// and a frame completes once its last write response is taken, which the
// memory model holds back until the test releases it. The test owns the
// register bus during each trial and presents the access under test a swept
// number of cycles after the access that starts the engine's work, so that
// one offset meets the engine in the state of the worst case. Every latency
// is held to the bound of the interface note (section Registers).
int eng_frame[int];

// Latency of a read, from the first cycle of ARVALID to the first of RVALID,
// and of a write, from the first cycle with both AWVALID and WVALID to the
// first of BVALID
int eng_read_worst = -1;
int eng_write_worst = -1;
int eng_read_at[int];        // worst read latency at each offset
int eng_write_at[int];

function automatic bit [15:0] eng_addr(int stream, string name);
    return 16'(host.sreg(stream, name));
endfunction

// Takes every record of the streams that is ready, without the interrupt.
task automatic eng_collect(int streams);
    for (int s = 0; s < streams; s++) begin
        gv_stream_state st = board.state(s);
        int waited = 0;
        while (st.pending.size() != 0 && waited < 100000) begin
            jobs_take_all(s);
            if (st.pending.size() != 0) repeat (50) @(posedge clk);
            waited += 50;
        end
        check(st.pending.size() == 0, $sformatf("stream %0d: %0d jobs without a record", s, st.pending.size()));
    end
endtask

function automatic void eng_note(bit is_write, int offset, int latency);
    if (is_write) begin
        if (latency > eng_write_worst) eng_write_worst = latency;
        if (!eng_write_at.exists(offset) || latency > eng_write_at[offset]) eng_write_at[offset] = latency;
    end else begin
        if (latency > eng_read_worst) eng_read_worst = latency;
        if (!eng_read_at.exists(offset) || latency > eng_read_at[offset]) eng_read_at[offset] = latency;
    end
endfunction

// READ AGAINST A WRITE AND A DISPATCH
// A read of STATUS is served first, so the read has had its turn since the
// last completion or dispatch. Then a push is written, whose dispatch follows
// it, and a read is presented offset cycles after the push.
task automatic eng_read_trial(int offset);
    gv_job job;
    bit [1:0] resp;
    bit [1:0] push_resp;
    bit [31:0] data;
    int aw_at;
    int w_at;
    int b_at;
    int ar_at;
    int r_at;
    int write_delay = (offset < 0) ? -offset : 0;
    int read_delay = (offset > 0) ? offset : 0;

    host.push(0, eng_frame[0]++, job, RESP_OKAY, -1, -1, 0, 1);
    master.bus.get();
    raw_read(eng_addr(0, "GV_S_STATUS"), 0, 0, data, resp, ar_at, r_at);
    fork
        raw_write(eng_addr(0, "GV_S_JOB_PUSH"), 1, 4'hf, write_delay, write_delay, 0, push_resp, aw_at, w_at,
                  b_at);
        raw_read(eng_addr(0, "GV_S_PROGRESS"), read_delay, 0, data, resp, ar_at, r_at);
    join
    master.bus.put();
    check(push_resp == RESP_OKAY, $sformatf("push answered %0d", push_resp));
    if (push_resp == RESP_OKAY) host.pushed(job);
    eng_note(0, offset, r_at - (read_delay + 1));
    eng_note(1, -1, b_at - (write_delay + 1));
    eng_collect(1);
endtask

task automatic test_e2e_reg_worst();
    int read_max = RegReadLatencyMax;
    int write_max = RegWriteLatencyMax;
    string text = "";

    void'($value$plusargs("read_latency_max=%d", read_max));
    void'($value$plusargs("write_latency_max=%d", write_max));
    jobs_exact_timing();
    start_stream(0, clip_cfg(0, 28, 16, 16));
    eng_frame[0] = 0;
    for (int offset = -2; offset <= 12; offset++) eng_read_trial(offset);

    foreach (eng_read_at[offset]) text = {text, $sformatf(" %0d:%0d", offset, eng_read_at[offset])};
    $display("e2e_reg_worst: read latency by offset from the push (offset:cycles)%s", text);
    $display("e2e_reg_worst: worst read %0d cycles (bound %0d), worst write %0d cycles (bound %0d)",
             eng_read_worst, read_max, eng_write_worst, write_max);
    check(eng_read_worst <= read_max, $sformatf("read latency %0d cycles, bound %0d", eng_read_worst, read_max));
    check(eng_write_worst <= write_max, $sformatf("write latency %0d cycles, bound %0d", eng_write_worst,
                                                  write_max));
    finish_streams();
endtask
