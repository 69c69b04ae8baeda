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

// Codes one frame on the stream and keeps its last write response back, so
// that the frame completes when the test releases that response.
task automatic eng_park(int stream, output gv_write_response parked);
    gv_job job;
    mem.hold_writes[stream] = 1;
    host.push(stream, eng_frame[stream]++, job);
    park_last_write(stream, parked);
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

// A COMPLETION, A WRITE AND A DISPATCH AHEAD OF A READ
// Stream 1's frame is held at its last write response with its next job
// queued. Releasing the response makes the frame's completion due, and the
// queued job's dispatch follows it. A read of another stream is presented
// offset cycles after the release and a write two cycles after the read, so
// that at one offset the read becomes due as the completion is taken and the
// write comes due while it runs: the read then waits for the completion, the
// write and the dispatch (interface note, section Registers). A read is
// served just before, so that the completion has the first claim when both
// come due in one cycle. With the write
// presented two cycles before the read instead, the write can fall just
// after the dispatch that directly follows the completion, with the read
// ahead of it.
task automatic eng_turn_trial(int offset, bit write_first, inout gv_write_response parked);
    gv_job job;
    bit [1:0] resp;
    bit [1:0] write_resp;
    bit [31:0] data;
    int read_delay = write_first ? offset + 2 : offset;
    int write_delay = write_first ? offset : offset + 2;
    int aw_at;
    int w_at;
    int b_at;
    int ar_at;
    int r_at;

    host.push(1, eng_frame[1]++, job);
    mem.hold_writes[1] = 1;
    master.bus.get();
    // a read served last gives the completion the first claim
    raw_read(eng_addr(1, "GV_S_STATUS"), 0, 0, data, resp, ar_at, r_at);
    fork
        parked.held = 0;
        raw_read(eng_addr(2, "GV_S_STATUS"), read_delay, 0, data, resp, ar_at, r_at);
        raw_write(eng_addr(2, "GV_S_JOB_TAG"), 32'(offset), 4'hf, write_delay, write_delay, 0, write_resp,
                  aw_at, w_at, b_at);
    join
    master.bus.put();
    check(write_resp == RESP_OKAY && resp == RESP_OKAY, $sformatf("offset %0d: responses %0d and %0d", offset,
                                                                 write_resp, resp));
    eng_note(0, write_first ? 1000 + offset : offset, r_at - (read_delay + 1));
    eng_note(1, write_first ? 1000 + offset : offset, b_at - (write_delay + 1));
    jobs_take_all(1);
    park_last_write(1, parked);
endtask

task automatic test_e2e_reg_worst();
    int read_max = RegReadLatencyMax;
    int write_max = RegWriteLatencyMax;
    gv_write_response parked;
    string text = "";
    int best_offset = 0;

    void'($value$plusargs("read_latency_max=%d", read_max));
    void'($value$plusargs("write_latency_max=%d", write_max));
    jobs_exact_timing();
    start_stream(0, clip_cfg(0, 28, 16, 16));
    start_stream(1, clip_cfg(1, 28, 16, 16));
    start_stream(2, clip_cfg(2, 28, 16, 16));
    eng_frame[0] = 0;
    eng_frame[1] = 0;

    // a read against a push and the dispatch it starts
    for (int offset = -2; offset <= 12; offset++) eng_read_trial(offset);
    foreach (eng_read_at[offset]) text = {text, $sformatf(" %0d:%0d", offset, eng_read_at[offset])};
    $display("e2e_reg_worst: read latency by offset from a push (offset:cycles)%s", text);

    // a read and a write against a completion and the dispatch that follows it
    eng_read_at.delete();
    eng_write_at.delete();
    eng_park(1, parked);
    for (int offset = 0; offset <= 40; offset++) eng_turn_trial(offset, 0, parked);
    for (int offset = 0; offset <= 40; offset++) eng_turn_trial(offset, 1, parked);
    parked.held = 0;
    mem.hold_writes[1] = 0;
    text = "";
    foreach (eng_read_at[offset]) text = {text, $sformatf(" %0d:%0d/%0d", offset, eng_read_at[offset],
                                                          eng_write_at[offset])};
    $display("e2e_reg_worst: read and write latency by offset from the release (offset:read/write, write first from 1000)%s",
             text);
    $display("e2e_reg_worst: worst read %0d cycles (bound %0d), worst write %0d cycles (bound %0d)",
             eng_read_worst, read_max, eng_write_worst, write_max);
    check(eng_read_worst <= read_max, $sformatf("read latency %0d cycles, bound %0d", eng_read_worst, read_max));
    check(eng_write_worst <= write_max, $sformatf("write latency %0d cycles, bound %0d", eng_write_worst,
                                                  write_max));
    eng_collect(3);
    finish_streams();
endtask
