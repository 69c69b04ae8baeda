// JOBS, RECORDS, STREAM STATES AND THE INTERRUPT

bit jobs_service_paused;         // records are left for the test to read
bit jobs_irq_watch;
int jobs_irq_high;               // cycles with irq high while watched

// HELPERS
// Register accesses presented in the cycle after the call, without the
// master's random skew, so that a test can place them against the engine.
task automatic jobs_write(int stream, string name, int unsigned data, output bit [1:0] resp,
                          input bit [3:0] strb = 4'hf);
    int unsigned addr = (stream < 0) ? reg_const(name) : host.sreg(stream, name);
    master.write(addr[15:0], data, resp, strb, 0);
endtask

task automatic jobs_write_expect(int stream, string name, int unsigned data, bit [1:0] expect_resp,
                                 string label, input bit [3:0] strb = 4'hf);
    bit [1:0] resp;
    jobs_write(stream, name, data, resp, strb);
    check(resp == expect_resp, $sformatf("%s: %s = %h answered %0d, expected %0d", label, name,
                                         data, resp, expect_resp));
endtask

task automatic jobs_read(int stream, string name, output int unsigned value);
    int unsigned addr = (stream < 0) ? reg_const(name) : host.sreg(stream, name);
    bit [31:0] data;
    bit [1:0] resp;
    master.read(addr[15:0], data, resp, 0);
    value = data;
    check(resp == RESP_OKAY, $sformatf("read %s answered %0d", name, resp));
endtask

function automatic string jobs_status_text(int unsigned value);
    return $sformatf("STATE %0d%s%s held %0d queued %0d records %0d cause %0d", gv_regs_state(value),
                     (value & reg_const("GV_STATUS_IN_FLIGHT")) != 0 ? " in-flight" : "",
                     (value & reg_const("GV_STATUS_IDR_PENDING")) != 0 ? " idr-pending" : "",
                     gv_regs_jobs_held(value), gv_regs_jobs_queued(value), gv_regs_records(value),
                     gv_regs_stop_cause(value));
endfunction

// -1 for a field that is not compared
task automatic jobs_expect_status(int stream, int state, int in_flight, int held, int queued,
                                  int records, int cause, string label);
    int unsigned value;
    jobs_read(stream, "GV_S_STATUS", value);
    check((state < 0 || gv_regs_state(value) == state) &&
          (in_flight < 0 || ((value & reg_const("GV_STATUS_IN_FLIGHT")) != 0) == in_flight) &&
          (held < 0 || gv_regs_jobs_held(value) == held) &&
          (queued < 0 || gv_regs_jobs_queued(value) == queued) &&
          (records < 0 || gv_regs_records(value) == records) &&
          (cause < 0 || gv_regs_stop_cause(value) == cause),
          $sformatf("%s: stream %0d STATUS %s", label, stream, jobs_status_text(value)));
endtask

task automatic jobs_wait_records(int stream, int count, string label, int limit = 40000);
    int unsigned value;
    int waited = 0;
    do begin
        repeat (20) @(posedge clk);
        waited += 20;
        host.sread(stream, "GV_S_STATUS", value);
    end while (gv_regs_records(value) < count && waited < limit);
    check(gv_regs_records(value) >= count,
          $sformatf("%s: stream %0d holds %0d records after %0d cycles, expected %0d", label,
                    stream, gv_regs_records(value), waited, count));
endtask

// Waits for the first source read of a job, so that its frame is in flight.
task automatic jobs_wait_read(gv_job job, string label, int limit = 20000);
    int waited = 0;
    while (job_bytes_read(job) == 0 && waited < limit) begin
        @(posedge clk);
        waited++;
    end
    check(job_bytes_read(job) > 0, $sformatf("%s: tag %0d not read within %0d cycles", label,
                                             job.tag, limit));
endtask

// RECORDS
// Reads the head record into the scoreboard without popping it. Besides the
// scoreboard's checks, a record other than DONE must report no offset, QP or
// oversize count, and a DONE frame at constant QP the QP of its type.
task automatic jobs_read_record(int stream, output int status);
    gv_stream_state s = board.state(stream);
    gv_job job = (s.pending.size() > 0) ? s.pending[0] : null;
    gv_record record;
    int unsigned head;
    int unsigned value;
    int frame_qp;

    host.sread(stream, "GV_S_CPL_HEAD", head);
    if ((head & reg_const("GV_CPL_VALID")) == 0) begin
        status = -1;
        return;
    end
    record = new();
    record.valid = 1;
    record.tag = gv_regs_cpl_tag(head);
    record.status = gv_regs_cpl_status(head);
    record.p_frame = (head & reg_const("GV_CPL_P_FRAME")) != 0;
    record.idr = (head & reg_const("GV_CPL_IDR")) != 0;
    record.gen = gv_regs_cpl_gen(head);
    host.sread(stream, "GV_S_CPL_BYTES", value);
    record.bytes = value;
    host.sread(stream, "GV_S_CPL_OFFSET", value);
    record.offset = value;
    host.sread(stream, "GV_S_CPL_INFO", value);
    record.avg_qp = gv_regs_cpl_avg_qp(value);
    record.oversize = gv_regs_cpl_oversize(value);
    record.own_released = (value & reg_const("GV_CPL_OWN_RELEASED")) != 0;
    record.ref_released = (value & reg_const("GV_CPL_REF_RELEASED")) != 0;
    host.sread(stream, "GV_S_CPL_REF_TAG", value);
    record.ref_tag = gv_regs_ref_tag(value);
    $display("[%0d] stream %0d record %s", cycle, stream, record.text());
    status = record.status;

    if (record.status != 0) begin
        check(record.offset == 0 && record.avg_qp == 0 && record.oversize == 0,
              $sformatf("stream %0d: %s with offset %0d, AVG_QP %0d, OVERSIZE %0d", stream,
                        record.text(), record.offset, record.avg_qp, record.oversize));
    end else if (job != null && job.cfg != null && !job.cfg.cbr && job.tag == record.tag) begin
        frame_qp = job.cfg.qp + (record.p_frame ? 0 : job.cfg.i_qp_offset);
        check(record.avg_qp == frame_qp, $sformatf("stream %0d: %s, expected AVG_QP %0d", stream,
                                                   record.text(), frame_qp));
    end
    board.completed(stream, record);
endtask

task automatic jobs_take(int stream, output int status);
    host.service.get();
    jobs_read_record(stream, status);
    if (status >= 0) host.swrite(stream, "GV_S_CPL_POP", 1);
    host.service.put();
    if (status >= 0) ->host.record_seen;
endtask

task automatic jobs_take_all(int stream);
    int status;
    do jobs_take(stream, status);
    while (status >= 0);
endtask

// Takes records until every job of the stream has one.
task automatic jobs_collect(int stream, string label, int limit = 40000);
    gv_stream_state s = board.state(stream);
    int waited = 0;
    jobs_take_all(stream);
    while (s.pending.size() != 0 && waited < limit) begin
        repeat (20) @(posedge clk);
        waited += 20;
        jobs_take_all(stream);
    end
    check(s.pending.size() == 0, $sformatf("%s: stream %0d has %0d jobs without a record after %0d cycles",
                                           label, stream, s.pending.size(), waited));
endtask

// Interrupt service: clear what was seen, then take every record of those streams.
task automatic jobs_service();
    int unsigned status;
    forever begin
        @(posedge clk);
        if (!rst_n || jobs_service_paused || !host.irq_line()) continue;
        host.read_reg(reg_const("GV_REG_IRQ_STATUS"), status, RESP_OKAY, "IRQ_STATUS");
        if (status == 0 || jobs_service_paused) continue;
        host.write_reg(reg_const("GV_REG_IRQ_STATUS"), status, RESP_OKAY, "IRQ_STATUS");
        for (int s = 0; s < 16; s++) begin
            if (status[16 + s]) host.error_events[s] = host.error_events.exists(s) ? host.error_events[s] + 1 : 1;
            if (status[s]) jobs_take_all(s);
        end
    end
endtask

task automatic jobs_start_service();
    host.enable_irq(32'hffff_ffff);
    fork
        jobs_service();
    join_none
endtask

// Waits until every job of the stream has its record taken.
task automatic jobs_wait_idle(int stream, string label, int limit = 60000);
    gv_stream_state s = board.state(stream);
    int waited = 0;
    while (s.pending.size() != 0 && waited < limit) begin
        @(posedge clk);
        waited++;
    end
    check(s.pending.size() == 0, $sformatf("%s: stream %0d has %0d jobs without a record after %0d cycles",
                                           label, stream, s.pending.size(), limit));
endtask

// Waits until the host has freed every byte of the ring it has copied out,
// so that no pointer write of the drain can meet a stream reset.
task automatic jobs_wait_drained(int stream);
    gv_stream_state s = board.state(stream);
    while (s.ring_rd != s.ring_wr || s.consumed.size() != 0) @(posedge clk);
endtask

// JOBS UNDER A REJECTED GENERATION
// They complete CONFIG_ERROR without a memory access, so they need no buffers.
// The staging registers hold aligned zero addresses and a stride of 64.
task automatic jobs_stage_rejected(int stream);
    string names[$] = '{"GV_S_JOB_SRC_Y_LO", "GV_S_JOB_SRC_Y_HI", "GV_S_JOB_SRC_UV_LO",
                        "GV_S_JOB_SRC_UV_HI", "GV_S_JOB_REC_Y_LO", "GV_S_JOB_REC_Y_HI",
                        "GV_S_JOB_REC_UV_LO", "GV_S_JOB_REC_UV_HI"};
    foreach (names[i]) begin
        string name = names[i];
        host.swrite(stream, name, 0);
    end
    host.swrite(stream, "GV_S_JOB_SRC_STRIDE", 64);
endtask

task automatic jobs_reject_stream(int stream);
    gv_stream_cfg bad = clip_cfg(0, 28, 33, 32);
    int result;
    host.commit(stream, bad, result, 1);
    host.enable(stream);
    jobs_stage_rejected(stream);
endtask

// The tag is staged first, and JOB_PUSH follows without skew.
task automatic jobs_push_rejected(int stream, output gv_job job, input string label,
                                  input bit [1:0] expect_resp = RESP_OKAY);
    gv_stream_state s = board.state(stream);
    int unsigned value;
    bit [1:0] resp;
    job = new();
    job.stream = stream;
    job.tag = s.next_tag;
    job.width = 16;
    job.height = 16;
    job.expect_status = reg_const("GV_ST_CONFIG_ERROR");
    host.sread(stream, "GV_S_CFG_STATUS", value);
    job.gen = gv_regs_cfg_gen(value);
    host.swrite(stream, "GV_S_JOB_TAG", job.tag);
    job.push_cycle = cycle;
    jobs_write(stream, "GV_S_JOB_PUSH", 1, resp);
    check(resp == expect_resp, $sformatf("%s: push of tag %0d answered %0d, expected %0d", label,
                                         job.tag, resp, expect_resp));
    if (resp == RESP_OKAY) begin
        s.next_tag++;
        board.pushed(job);
    end
endtask

// Register timing without the master's random skew and response delay, so
// that an offset counted from a response is the same in every run.
task automatic jobs_exact_timing();
    master.address_skew_max = 0;
    master.response_delay_min = 0;
    master.response_delay_max = 0;
endtask

function automatic int jobs_count(int stream, int status);
    gv_stream_state s = board.state(stream);
    return s.status_count.exists(status) ? s.status_count[status] : 0;
endfunction

// QUEUE AND RECORD ORDER
task automatic test_e2e_jobs_queue();
    gv_stream_cfg cfg = clip_cfg(0, 28, 32, 32);
    gv_stream_cfg bad;
    gv_job job;
    gv_job first;
    gv_job second;
    gv_job fill[4];
    int unsigned value;
    int status;
    int result;
    string label;
    string lows[$] = '{"GV_S_JOB_SRC_Y_LO", "GV_S_JOB_SRC_UV_LO", "GV_S_JOB_REC_Y_LO",
                       "GV_S_JOB_REC_UV_LO"};

    jobs_exact_timing();
    jobs_service_paused = 1;
    jobs_start_service();
    jobs_reject_stream(3);

    // staging rules
    host.swrite(3, "GV_S_JOB_SRC_STRIDE", 0);
    jobs_push_rejected(3, job, "stride 0", RESP_SLVERR);
    host.swrite(3, "GV_S_JOB_SRC_STRIDE", 96);
    jobs_push_rejected(3, job, "stride 96", RESP_SLVERR);
    host.swrite(3, "GV_S_JOB_SRC_STRIDE", 64);
    foreach (lows[i]) begin
        string name = lows[i];
        host.swrite(3, name, 32'h0000_1020);
        jobs_push_rejected(3, job, {name, " not a multiple of 64"}, RESP_SLVERR);
        host.swrite(3, name, 0);
    end
    jobs_expect_status(3, 1, 0, 0, 0, 0, 0, "after the refused pushes");

    // four records held, nothing queued
    for (int i = 0; i < 4; i++) jobs_push_rejected(3, fill[i], "queue fill");
    jobs_wait_records(3, 4, "queue fill");
    jobs_expect_status(3, 1, 0, 4, 0, 4, 0, "four records");
    jobs_push_rejected(3, job, "push against four records", RESP_SLVERR);
    jobs_expect_status(3, 1, 0, 4, 0, 4, 0, "after the push against four records");
    host.sread(3, "GV_S_CPL_HEAD", value);
    check(gv_regs_cpl_tag(value) == fill[0].tag,
          $sformatf("head tag %0d after the refused push, expected %0d", gv_regs_cpl_tag(value),
                    fill[0].tag));

    // a pop frees a slot for the next push
    jobs_read_record(3, status);
    jobs_write_expect(3, "GV_S_CPL_POP", 1, RESP_OKAY, "pop of a full stream");
    jobs_push_rejected(3, job, "push after a pop");
    jobs_push_rejected(3, job, "push against four held again", RESP_SLVERR);
    jobs_wait_records(3, 4, "refill");
    jobs_take_all(3);
    jobs_write_expect(3, "GV_S_CPL_POP", 1, RESP_SLVERR, "pop with no record");
    jobs_expect_status(3, 1, 0, 0, 0, 0, 0, "every record popped");

    // push against the rejection of the job before it
    for (int d = 0; d < 24; d++) begin
        label = $sformatf("push %0d cycles after the previous push", d);
        jobs_push_rejected(3, first, "first push");
        repeat (d) @(posedge clk);
        jobs_push_rejected(3, second, label);
        jobs_wait_records(3, 2, label);
        jobs_expect_status(3, 1, 0, 2, 0, 2, 0, label);
        jobs_take_all(3);
    end

    // pop against the rejection record of the next job
    for (int d = 0; d < 24; d++) begin
        label = $sformatf("pop %0d cycles after a push", d);
        jobs_push_rejected(3, first, "head");
        jobs_wait_records(3, 1, "head");
        jobs_read_record(3, status);
        jobs_push_rejected(3, second, label);
        repeat (d) @(posedge clk);
        jobs_write_expect(3, "GV_S_CPL_POP", 1, RESP_OKAY, label);
        jobs_wait_records(3, 1, label);
        jobs_expect_status(3, 1, 0, 1, 0, 1, 0, label);
        host.sread(3, "GV_S_CPL_HEAD", value);
        check((value & reg_const("GV_CPL_VALID")) != 0 && gv_regs_cpl_tag(value) == second.tag,
              $sformatf("%s: head %h, expected tag %0d", label, value, second.tag));
        jobs_take_all(3);
    end

    // records kept through an abort and a stream reset
    jobs_push_rejected(3, first, "kept record");
    jobs_push_rejected(3, second, "kept record");
    jobs_wait_records(3, 2, "kept records");
    jobs_write_expect(3, "GV_S_CMD", reg_const("GV_CMD_ABORT"), RESP_OKAY, "abort with two records");
    jobs_expect_status(3, 0, 0, 2, 0, 2, 3, "two records through an abort");
    jobs_write_expect(3, "GV_S_CMD", reg_const("GV_CMD_RESET"), RESP_OKAY, "reset with two records");
    repeat (50) @(posedge clk);
    jobs_expect_status(3, 0, 0, 2, 0, 2, 3, "two records through a stream reset");
    host.sread(3, "GV_S_CPL_HEAD", value);
    check((value & reg_const("GV_CPL_VALID")) != 0 && gv_regs_cpl_tag(value) == first.tag,
          $sformatf("head %h after the stream reset, expected tag %0d", value, first.tag));
    jobs_take_all(3);
    board.stream_reset(3);

    // a rejected job behind a frame in flight, and a P frame after it
    jobs_service_paused = 0;
    start_stream(0, cfg);
    push_frame(0, 0, 1);
    do begin
        repeat (20) @(posedge clk);
        host.sread(0, "GV_S_CFG_STATUS", value);
    end while ((value & reg_const("GV_CFG_COMMIT_PENDING")) != 0);
    bad = cfg.copy();
    bad.width = 33;
    host.commit(0, bad, result, 1);
    push_frame(0, 1, -1, reg_const("GV_ST_CONFIG_ERROR"));
    jobs_expect_status(0, 1, 1, 2, 1, 0, 0, "rejected job behind the IDR");
    host.commit(0, cfg, result, 0);
    push_frame(0, 2, 0);
    push_frame(0, 3, 0);
    jobs_wait_idle(0, "order across statuses");
    check(jobs_count(0, 0) == 3 && jobs_count(0, 5) == 1,
          $sformatf("stream 0: %0d DONE and %0d CONFIG_ERROR records, expected 3 and 1",
                    jobs_count(0, 0), jobs_count(0, 5)));
    finish_streams();
endtask

// INTERRUPT
// The line is sampled from the third cycle after the response of the write
// that changed it, and must then hold for 16 cycles.
task automatic jobs_expect_irq(bit level, string label);
    repeat (3) @(negedge clk);
    for (int i = 0; i < 16; i++) begin
        if (axil.irq !== level) begin
            check(0, $sformatf("%s: irq %b, expected %b", label, axil.irq, level));
            break;
        end
        @(negedge clk);
    end
endtask

task automatic jobs_expect_irq_status(int unsigned expected, string label);
    int unsigned value;
    jobs_read(-1, "GV_REG_IRQ_STATUS", value);
    check(value == expected, $sformatf("%s: IRQ_STATUS %h, expected %h", label, value, expected));
endtask

task automatic jobs_irq_enable(int unsigned mask, bit level, string label);
    jobs_write_expect(-1, "GV_REG_IRQ_ENABLE", mask, RESP_OKAY, label);
    jobs_expect_irq(level, label);
endtask

task automatic jobs_irq_clear(int unsigned bits, bit level, string label, input bit [3:0] strb = 4'hf);
    jobs_write_expect(-1, "GV_REG_IRQ_STATUS", bits, RESP_OKAY, label, strb);
    jobs_expect_irq(level, label);
endtask

task automatic jobs_irq_watcher();
    forever begin
        @(negedge clk);
        if (jobs_irq_watch && axil.irq === 1'b1) jobs_irq_high++;
    end
endtask

task automatic test_e2e_jobs_irq();
    gv_stream_cfg cfg = clip_cfg(0, 28, 32, 32);
    gv_stream_cfg tiny = clip_cfg(1, 28, 32, 32);
    gv_stream_state s;
    gv_job job;
    gv_job queued;
    int unsigned value;
    int status;
    int seen_high;
    int ended_set = 0;
    string label;

    jobs_exact_timing();
    fork
        jobs_irq_watcher();
    join_none

    // events under IRQ_ENABLE 0
    jobs_irq_watch = 1;
    jobs_expect_irq_status(0, "after reset");
    jobs_reject_stream(2);
    jobs_expect_irq_status(32'h0004_0000, "rejected commit");
    jobs_push_rejected(2, job, "masked record");
    jobs_wait_records(2, 1, "masked record");
    jobs_expect_irq_status(32'h0004_0004, "record and rejected commit");
    jobs_irq_watch = 0;
    check(jobs_irq_high == 0, $sformatf("irq high in %0d cycles with IRQ_ENABLE 0", jobs_irq_high));

    // mask
    jobs_irq_enable(32'h0000_0020, 0, "IRQ_ENABLE of another stream");
    jobs_irq_enable(32'h0020_0000, 0, "IRQ_ENABLE of another stream's error");
    jobs_irq_enable(32'h0000_0004, 1, "IRQ_ENABLE of the completion bit");
    jobs_irq_enable(32'h0004_0000, 1, "IRQ_ENABLE of the error bit");
    jobs_irq_enable(32'hffff_ffff, 1, "IRQ_ENABLE of every bit");

    // clear
    jobs_irq_clear(32'h0020_0020, 1, "clear of bits not set");
    jobs_expect_irq_status(32'h0004_0004, "clear of bits not set");
    jobs_irq_clear(32'h0000_0000, 1, "clear of nothing");
    jobs_expect_irq_status(32'h0004_0004, "clear of nothing");
    jobs_irq_clear(32'hffff_ffff, 1, "clear through lanes 0 and 1", 4'b0011);
    jobs_expect_irq_status(32'h0004_0000, "clear through lanes 0 and 1");
    jobs_irq_enable(32'h0000_ffff, 0, "error bit masked");
    jobs_irq_clear(32'hffff_ffff, 0, "clear through lanes 2 and 3", 4'b1100);
    jobs_expect_irq_status(0, "clear through lanes 2 and 3");
    jobs_irq_enable(32'hffff_ffff, 0, "every bit enabled, none set");

    // a record left unpopped, its pop, and an abort with no job set nothing
    jobs_irq_watch = 1;
    jobs_irq_high = 0;
    repeat (50) @(posedge clk);
    jobs_expect_status(2, 1, 0, 1, 0, 1, 0, "record left after the clear");
    jobs_take_all(2);
    repeat (50) @(posedge clk);
    jobs_write_expect(2, "GV_S_CMD", reg_const("GV_CMD_ABORT"), RESP_OKAY, "abort with no job");
    repeat (50) @(posedge clk);
    jobs_irq_watch = 0;
    jobs_expect_irq_status(0, "after the pop and the abort with no job");
    check(jobs_irq_high == 0, $sformatf("irq high in %0d cycles after the pop and the abort",
                                        jobs_irq_high));

    // a new record raises the line, and its clear drops it with the record unpopped
    jobs_write_expect(2, "GV_S_ENABLE", 1, RESP_OKAY, "enable after the abort");
    jobs_push_rejected(2, job, "enabled record");
    jobs_wait_records(2, 1, "enabled record");
    jobs_expect_irq(1, "enabled record");
    jobs_expect_irq_status(32'h0000_0004, "enabled record");
    jobs_irq_clear(32'h0000_0004, 0, "clear with the record unpopped");
    jobs_take_all(2);

    // DONE, OVERFLOW, BUS_ERROR and ABORTED
    start_stream(0, cfg);
    tiny.ring_size = 64;
    start_stream(1, tiny);
    s = board.state(0);
    host.push(0, 0, job);
    job.expect_idr = 1;
    jobs_wait_records(0, 1, "DONE");
    jobs_expect_irq_status(32'h0000_0001, "DONE");
    jobs_irq_clear(32'h0000_0001, 0, "DONE");
    jobs_take_all(0);

    host.push(1, 0, job);
    job.expect_status = 1;
    jobs_wait_records(1, 1, "OVERFLOW");
    jobs_expect_irq_status(32'h0000_0002, "OVERFLOW");
    jobs_irq_clear(32'h0000_0002, 0, "OVERFLOW");
    jobs_take_all(1);

    host.error_next_source = RESP_SLVERR;
    host.push(0, 1, job);
    job.expect_status = 2;
    jobs_wait_records(0, 1, "BUS_ERROR");
    jobs_expect_status(0, 0, 0, 1, 0, 1, 2, "BUS_ERROR");
    jobs_expect_irq_status(32'h0001_0001, "BUS_ERROR");
    jobs_irq_clear(32'h0001_0001, 0, "BUS_ERROR");
    jobs_take_all(0);

    host.enable(0);
    host.push(0, 2, job);
    job.expect_idr = 1;
    job.allow[3] = 1;
    host.push(0, 3, queued);
    queued.expect_status = 4;
    queued.allow[3] = 1;
    jobs_wait_read(job, "abort");
    host.swrite(0, "GV_S_CMD", reg_const("GV_CMD_ABORT"));
    jobs_wait_records(0, 2, "abort");
    jobs_expect_status(0, 0, 0, 2, 0, 2, 3, "abort");
    jobs_expect_irq_status(32'h0000_0001, "abort");
    jobs_irq_clear(32'h0000_0001, 0, "abort");
    jobs_take_all(0);
    board.stop_drained(0);

    // clear against a new event of the same bit
    // Clears of the completion and error bits of stream 0 are written back to
    // back while a frame ends DONE or BUS_ERROR, with one of the bits enabled.
    // The bit must end set, or the line must have shown the event before a
    // clear took it.
    for (int trial = 0; trial < 8; trial++) begin
        int unsigned bit_mask = (trial % 2 == 1) ? 32'h0001_0000 : 32'h0000_0001;
        longint storm_end;
        label = $sformatf("clears against %s, trial %0d", trial % 2 == 1 ? "a bus error" : "a DONE record",
                          trial);
        host.enable(0);
        jobs_write_expect(-1, "GV_REG_IRQ_ENABLE", bit_mask, RESP_OKAY, label);
        if (trial % 2 == 1) host.error_next_source = RESP_SLVERR;
        host.push(0, 4 + trial, job);
        job.expect_idr = s.reference == null;
        if (trial % 2 == 1) job.expect_status = 2;
        jobs_wait_read(job, label);
        repeat (trial / 2) @(posedge clk);
        jobs_irq_high = 0;
        jobs_irq_watch = 1;
        storm_end = cycle + 5000;
        while (cycle < storm_end)
            jobs_write_expect(-1, "GV_REG_IRQ_STATUS", 32'h0001_0001, RESP_OKAY, label);
        repeat (20) @(posedge clk);
        jobs_irq_watch = 0;
        seen_high = jobs_irq_high;
        jobs_expect_status(0, -1, 0, 1, 0, 1, -1, label);
        jobs_read(-1, "GV_REG_IRQ_STATUS", value);
        check((value & bit_mask) != 0 || seen_high > 0,
              $sformatf("%s: IRQ_STATUS %h and irq never high, the event was lost to a clear", label,
                        value));
        if ((value & bit_mask) != 0) ended_set++;
        jobs_write_expect(-1, "GV_REG_IRQ_STATUS", 32'hffff_ffff, RESP_OKAY, label);
        jobs_take_all(0);
        if (trial % 2 == 1) board.stop_drained(0);
    end
    $display("e2e_jobs_irq: the bit was still set after %0d of 8 runs of clears", ended_set);

    jobs_start_service();
    finish_streams();
endtask

// STREAM STATES AND STOPS
task automatic jobs_expect_counters(int stream, int done, int overflow, int error, string label);
    int unsigned value[3];
    jobs_read(stream, "GV_S_CNT_DONE", value[0]);
    jobs_read(stream, "GV_S_CNT_OVERFLOW", value[1]);
    jobs_read(stream, "GV_S_CNT_ERROR", value[2]);
    check(value[0] == done && value[1] == overflow && value[2] == error,
          $sformatf("%s: stream %0d counters DONE %0d OVERFLOW %0d ERROR %0d, expected %0d %0d %0d",
                    label, stream, value[0], value[1], value[2], done, overflow, error));
endtask

// Pushes a job and the one behind it, and waits until the first is read.
task automatic jobs_push_pair(int stream, inout int frame, output gv_job job, output gv_job queued,
                              input string label);
    host.push(stream, frame++, job);
    host.push(stream, frame++, queued);
    jobs_wait_read(job, label);
endtask

task automatic test_e2e_jobs_states();
    gv_stream_cfg cfg = clip_cfg(0, 28, 64, 64);
    gv_stream_state s;
    gv_job job;
    gv_job queued;
    gv_job third;
    int unsigned value;
    int unsigned cmd;
    int frame = 0;
    int reads;
    int done;
    int result;
    int unsigned gen_before;
    gv_stream_cfg pending_cfg;
    bit [1:0] resp;

    jobs_exact_timing();
    jobs_start_service();
    s = board.state(0);

    // stopped, running
    jobs_expect_status(0, 0, 0, 0, 0, 0, 0, "before ENABLE");
    start_stream(0, cfg);
    jobs_expect_status(0, 1, 0, 0, 0, 0, 0, "enabled");

    // draining with two jobs queued, which stay queued while stopped
    push_frame(0, frame++, 1);
    jobs_push_pair(0, frame, job, queued, "draining");
    job.expect_idr = 0;
    queued.expect_idr = 0;
    host.push(0, frame++, third);
    third.expect_idr = 0;
    repeat (100) @(posedge clk);
    jobs_write_expect(0, "GV_S_ENABLE", 0, RESP_OKAY, "disable in flight");
    jobs_expect_status(0, 2, 1, -1, 2, -1, 0, "disable in flight");
    jobs_write_expect(0, "GV_S_JOB_PUSH", 1, RESP_SLVERR, "push while draining");
    while (s.done_frames < 2) @(posedge clk);
    repeat (200) @(posedge clk);
    jobs_expect_status(0, 0, 0, 2, 2, 0, 0, "drained with two jobs queued");
    reads = mem.read_bursts;
    repeat (3000) @(posedge clk);
    check(mem.read_bursts == reads && job_bytes_read(queued) == 0,
          $sformatf("%0d reads while stopped with jobs queued", mem.read_bursts - reads));
    jobs_expect_status(0, 0, 0, 2, 2, 0, 0, "stopped with two jobs queued");
    host.enable(0);
    jobs_wait_idle(0, "queued jobs after re-enabling");
    jobs_expect_counters(0, 4, 0, 0, "four frames");

    // aborting, with a second ABORT, an ENABLE and a push while it runs
    jobs_push_pair(0, frame, job, queued, "abort");
    job.allow[3] = 1;
    queued.allow[3] = 1;
    queued.allow[4] = 1;
    jobs_write_expect(0, "GV_S_CMD", reg_const("GV_CMD_ABORT"), RESP_OKAY, "abort in flight");
    jobs_read(0, "GV_S_STATUS", value);
    jobs_read(0, "GV_S_CMD", cmd);
    if (gv_regs_state(value) == 3) begin
        check((cmd & reg_const("GV_CMD_ABORT")) != 0, $sformatf("CMD %h while aborting", cmd));
        jobs_write_expect(0, "GV_S_CMD", reg_const("GV_CMD_ABORT"), RESP_OKAY, "ABORT during an abort");
        jobs_write(0, "GV_S_ENABLE", 1, resp);
        jobs_read(0, "GV_S_STATUS", value);
        check(gv_regs_state(value) != 3 || resp == RESP_SLVERR,
              $sformatf("ENABLE during an abort answered %0d", resp));
        check(resp == RESP_SLVERR || gv_regs_state(value) == 1,
              $sformatf("ENABLE after an abort answered OKAY, then %s", jobs_status_text(value)));
        if (resp == RESP_OKAY) host.enable(0, 0);
    end else begin
        check(0, $sformatf("abort in flight: %s, expected aborting", jobs_status_text(value)));
    end
    jobs_write_expect(0, "GV_S_JOB_PUSH", 1, RESP_SLVERR, "push during an abort");
    jobs_wait_idle(0, "abort");
    jobs_expect_status(0, 0, 0, 0, 0, 0, 3, "aborted");
    jobs_read(0, "GV_S_STATUS", value);
    check((value & reg_const("GV_STATUS_IDR_PENDING")) != 0, "IDR_PENDING clear after the abort");
    jobs_read(0, "GV_S_ENABLE", value);
    check(value == 0, $sformatf("ENABLE %h after the abort", value));
    jobs_read(0, "GV_S_CMD", value);
    check(value == 0, $sformatf("CMD %h after the abort", value));
    jobs_read(0, "GV_S_REF", value);
    check(value == 0, $sformatf("REF %h after the abort", value));
    board.stop_drained(0);
    done = s.done_frames;
    jobs_expect_counters(0, done, 0, jobs_count(0, 3), "after the abort");

    // STOP_CAUSE is kept while running again
    host.enable(0);
    jobs_expect_status(0, 1, 0, 0, 0, 0, 3, "enabled after the abort");
    push_frame(0, frame++, 1);
    push_frame(0, frame++, 0);
    jobs_wait_idle(0, "after the abort");
    jobs_expect_status(0, 1, 0, 0, 0, 0, 3, "running after the abort");

    // abort with no job
    jobs_write_expect(0, "GV_S_CMD", reg_const("GV_CMD_ABORT"), RESP_OKAY, "abort with no job");
    jobs_expect_status(0, 0, 0, 0, 0, 0, 3, "abort with no job");
    jobs_read(0, "GV_S_CMD", value);
    check(value == 0, $sformatf("CMD %h after an abort with no job", value));
    jobs_read(0, "GV_S_ENABLE", value);
    check(value == 0, $sformatf("ENABLE %h after an abort with no job", value));
    jobs_read(0, "GV_S_REF", value);
    check(value == 0, $sformatf("REF %h after an abort with no job", value));
    jobs_read(0, "GV_S_STATUS", value);
    check((value & reg_const("GV_STATUS_IDR_PENDING")) != 0, "IDR_PENDING clear after an abort with no job");
    jobs_write_expect(0, "GV_S_CPL_POP", 1, RESP_SLVERR, "pop after an abort with no job");
    board.stop_drained(0);
    jobs_expect_counters(0, s.done_frames, 0, jobs_count(0, 3), "after an abort with no job");

    // bus error, then an abort of the stopped stream
    host.enable(0);
    push_frame(0, frame++, 1);
    jobs_wait_idle(0, "IDR before the bus error");
    host.error_next_source = RESP_SLVERR;
    push_frame(0, frame++, 0, 2);
    jobs_wait_idle(0, "bus error");
    jobs_expect_status(0, 0, 0, 0, 0, 0, 2, "bus error");
    jobs_write_expect(0, "GV_S_CMD", reg_const("GV_CMD_ABORT"), RESP_OKAY, "abort of a stopped stream");
    jobs_expect_status(0, 0, 0, 0, 0, 0, 3, "abort of a stopped stream");
    board.stop_drained(0);

    // RESET during an abort ends as a reset, and ABORT and RESET during a reset do nothing
    host.enable(0);
    push_frame(0, frame++, 1);
    jobs_wait_idle(0, "IDR before the resets");
    jobs_wait_drained(0);
    jobs_push_pair(0, frame, job, queued, "reset during an abort");
    job.allow[3] = 1;
    queued.allow[3] = 1;
    queued.allow[4] = 1;
    jobs_read(0, "GV_S_CFG_STATUS", value);
    gen_before = gv_regs_cfg_gen(value);
    pending_cfg = cfg.copy();
    pending_cfg.dbf_alpha = 2;
    host.commit(0, pending_cfg, result, 0);
    jobs_write_expect(0, "GV_S_CMD", reg_const("GV_CMD_ABORT"), RESP_OKAY, "abort before a reset");
    jobs_write_expect(0, "GV_S_CMD", reg_const("GV_CMD_RESET"), RESP_OKAY, "reset during an abort");
    jobs_wait_idle(0, "reset during an abort");
    board.stream_reset(0);
    board.stop_drained(0);
    s.cfg = cfg.copy();
    jobs_expect_status(0, 0, 0, 0, 0, 0, 3, "reset during an abort");
    jobs_read(0, "GV_S_CFG_STATUS", value);
    check(gv_regs_cfg_gen(value) == gen_before && gv_regs_cfg_active_gen(value) == gen_before &&
          (value & (reg_const("GV_CFG_COMMIT_PENDING") | reg_const("GV_CFG_GEN_REJECTED"))) == 0,
          $sformatf("CFG_STATUS %h after a reset during an abort, GEN %0d before the dropped commit",
                    value, gen_before));
    jobs_expect_counters(0, 0, 0, 0, "reset during an abort");
    jobs_read(0, "GV_S_RING_WR_PTR", value);
    check(value == 0, $sformatf("RING_WR_PTR %0d after a reset during an abort", value));

    host.enable(0);
    push_frame(0, frame++, 1);
    jobs_wait_idle(0, "IDR after the reset");
    jobs_wait_drained(0);
    jobs_push_pair(0, frame, job, queued, "reset during a reset");
    job.allow[3] = 1;
    queued.allow[3] = 1;
    queued.allow[4] = 1;
    jobs_write_expect(0, "GV_S_CMD", reg_const("GV_CMD_RESET"), RESP_OKAY, "reset in flight");
    jobs_write_expect(0, "GV_S_CMD", reg_const("GV_CMD_RESET"), RESP_OKAY, "RESET during a reset");
    jobs_write_expect(0, "GV_S_CMD", reg_const("GV_CMD_ABORT"), RESP_OKAY, "ABORT during a reset");
    jobs_write(0, "GV_S_ENABLE", 1, resp);
    jobs_read(0, "GV_S_STATUS", value);
    check(gv_regs_state(value) != 3 || resp == RESP_SLVERR,
          $sformatf("ENABLE during a reset answered %0d", resp));
    if (resp == RESP_OKAY) host.enable(0, 0);
    jobs_wait_idle(0, "reset during a reset");
    board.stream_reset(0);
    board.stop_drained(0);
    jobs_expect_status(0, 0, 0, 0, 0, 0, 3, "reset during a reset");
    jobs_expect_counters(0, 0, 0, 0, "reset during a reset");
    check(jobs_count(0, 3) == 3, $sformatf("%0d frames ended ABORTED, expected one at each of the three stops",
                                           jobs_count(0, 3)));

    host.enable(0);
    push_frame(0, frame++, 1);
    push_frame(0, frame++, 0);
    finish_streams();
endtask

// FRAME TYPE
task automatic jobs_recommit(int stream, gv_stream_cfg cfg, int expect_result = 0);
    int result;
    jobs_wait_idle(stream, "before a commit");
    host.commit(stream, cfg, result, expect_result);
endtask

// A new ring applies only to a stopped stream that holds no job.
task automatic jobs_ring_change(int stream, gv_stream_cfg cfg, int size);
    int result;
    jobs_wait_idle(stream, "before a ring change");
    host.enable(stream, 0);
    jobs_wait_drained(stream);
    cfg.ring_base = 0;
    cfg.ring_size = size;
    host.commit(stream, cfg, result, 0);
    host.enable(stream);
endtask

task automatic jobs_push_types(int stream, inout int frame, input string types);
    for (int i = 0; i < types.len(); i++) push_frame(stream, frame++, types[i] == "I");
endtask

task automatic test_e2e_jobs_types();
    gv_stream_cfg cfg = clip_cfg(0, 28, 16, 16);
    gv_stream_cfg bad;
    int frame = 0;

    cfg.i_qp_offset = -3;
    cfg.idr_period = 3;
    jobs_start_service();
    start_stream(0, cfg);

    // IDR_PERIOD 3
    jobs_push_types(0, frame, "IPPIP");

    // a rejected job and a commit of the same configuration leave the count alone
    bad = cfg.copy();
    bad.width = 17;
    jobs_recommit(0, bad, 1);
    push_frame(0, frame++, -1, reg_const("GV_ST_CONFIG_ERROR"));
    jobs_recommit(0, cfg);
    jobs_push_types(0, frame, "PIP");

    // P frames dropped as OVERFLOW do not count. At QP 0 no P frame fits a ring of 64 bytes.
    cfg.qp = 0;
    jobs_ring_change(0, cfg, 64);
    push_frame(0, frame++, 0, 1);
    push_frame(0, frame++, 0, 1);
    cfg.qp = 28;
    jobs_ring_change(0, cfg, 256 * 1024);
    jobs_push_types(0, frame, "PIP");

    // FORCE_IDR starts the count again
    jobs_wait_idle(0, "before FORCE_IDR");
    host.swrite(0, "GV_S_CMD", reg_const("GV_CMD_FORCE_IDR"));
    jobs_push_types(0, frame, "IPPI");

    // a period committed after enough frames applies at the next dispatch
    cfg.idr_period = 0;
    jobs_recommit(0, cfg);
    jobs_push_types(0, frame, "PPPP");
    cfg.idr_period = 4;
    jobs_recommit(0, cfg);
    jobs_push_types(0, frame, "IP");
    cfg.idr_period = 1;
    jobs_recommit(0, cfg);
    jobs_push_types(0, frame, "II");
    cfg.idr_period = 0;
    jobs_recommit(0, cfg);
    jobs_push_types(0, frame, "P");

    // sequence-level fields, then fields of the slice and rate control
    cfg.level_idc = 31;
    jobs_recommit(0, cfg);
    jobs_push_types(0, frame, "IP");
    cfg.cqp_offset = 2;
    jobs_recommit(0, cfg);
    jobs_push_types(0, frame, "IP");
    cfg.qp = 31;
    cfg.dbf_alpha = 2;
    cfg.skip_threshold = 400;
    cfg.slice_max_bytes = 300;
    cfg.ep_reserve = 8;
    jobs_recommit(0, cfg);
    jobs_push_types(0, frame, "PP");
    finish_streams();
    check(jobs_count(0, 0) == 30, $sformatf("%0d frames DONE, expected 30", jobs_count(0, 0)));
endtask

// DISABLE AND STREAM RESET AGAINST A DISPATCH
// Writes of the stream from AW to the B handshake.
function automatic int jobs_writes_outstanding(int stream);
    int count = 0;
    gv_region region;
    foreach (mem.writes[i]) begin
        region = mem.find_region(mem.writes[i].addr, mem.writes[i].addr);
        if (region != null && region.stream == stream) count++;
    end
    foreach (mem.responses[i]) begin
        region = mem.find_region(mem.responses[i].addr, mem.responses[i].addr);
        if (region != null && region.stream == stream) count++;
    end
    if (mem.offered_response != null) begin
        region = mem.find_region(mem.offered_response.addr, mem.offered_response.addr);
        if (region != null && region.stream == stream) count++;
    end
    return count;
endfunction

// Frame A is in flight and B is queued behind it. The write lands d cycles
// after the B handshake that leaves A with its reconstruction and ring bytes
// written and nothing outstanding, which is close to A's completion and the
// pick of B. B is dispatched wholly or not at all, and a FORCE_IDR written
// while A was in flight goes to B either way.
task automatic test_e2e_jobs_dispatch();
    gv_stream_cfg cfg = clip_cfg(0, 28, 16, 16);
    gv_stream_state s;
    gv_job a;
    gv_job b;
    int unsigned value;
    int unsigned cmd;
    int frame = 0;
    int waited;
    int variant;
    int dispatched = 0;
    int held_back = 0;
    int early = 0;
    int aborted = 0;
    int cancelled = 0;
    longint unsigned ring_before;
    bit forced;
    bit b_queued;
    string label;

    // The ring holds every frame of the test, so the drain never writes a
    // pointer that could meet a stream reset.
    host.drain_delay_min = 100000000;
    host.drain_delay_max = 100000000;
    jobs_exact_timing();
    jobs_service_paused = 1;
    jobs_start_service();
    start_stream(0, cfg);
    s = board.state(0);

    for (int trial = 0; trial < 64; trial++) begin
        int d = trial / 4;
        variant = trial % 4;
        forced = variant == 1;
        label = $sformatf("trial %0d (%s at %0d cycles)", trial,
                          variant == 3 ? "RESET" : variant == 2 ? "disable and enable" :
                          forced ? "disable with FORCE_IDR" : "disable", d);

        host.enable(0);
        jobs_write_expect(-1, "GV_REG_IRQ_STATUS", 32'hffff_ffff, RESP_OKAY, label);
        ring_before = s.ring.bytes_written;
        host.push(0, frame++, a);
        a.expect_idr = s.reference == null;
        jobs_wait_read(a, label);
        if (forced) host.swrite(0, "GV_S_CMD", reg_const("GV_CMD_FORCE_IDR"));
        host.push(0, frame++, b);
        b.expect_idr = forced;
        if (variant == 3) begin
            a.allow[3] = 1;
            b.expect_status = 3;
            b.allow[4] = 1;
        end

        waited = 0;
        do begin
            @(negedge clk);
            waited++;
        end while (!(job_bytes_written(a) >= 384 && s.ring.bytes_written > ring_before &&
                     jobs_writes_outstanding(0) == 0) && waited < 20000);
        check(waited < 20000, $sformatf("%s: A never left its writes done", label));
        repeat (d) @(posedge clk);

        if (variant == 3) begin
            jobs_write_expect(0, "GV_S_CMD", reg_const("GV_CMD_RESET"), RESP_OKAY, label);
            jobs_collect(0, label);
            jobs_expect_status(0, 0, 0, 0, 0, 0, 3, label);
            jobs_expect_counters(0, 0, 0, 0, label);
            jobs_read(0, "GV_S_RING_WR_PTR", value);
            check(value == 0, $sformatf("%s: RING_WR_PTR %0d", label, value));
            board.stream_reset(0);
            board.stop_drained(0);
            if (jobs_count(0, 4) > cancelled) begin
                cancelled++;
                check(job_bytes_read(b) == 0 && job_bytes_written(b) == 0,
                      $sformatf("%s: B CANCELLED after memory accesses", label));
            end else begin
                aborted++;
                check(b.was_p, $sformatf("%s: B, dispatched after A ended DONE, was killed as no P frame",
                                         label));
            end
            continue;
        end

        jobs_write_expect(0, "GV_S_ENABLE", 0, RESP_OKAY, label);
        if (variant == 2) jobs_write_expect(0, "GV_S_ENABLE", 1, RESP_OKAY, label);
        jobs_read(0, "GV_S_STATUS", value);
        jobs_read(0, "GV_S_CMD", cmd);
        b_queued = gv_regs_jobs_queued(value) == 1;
        if ((value & reg_const("GV_STATUS_IN_FLIGHT")) != 0 && !b_queued) begin
            dispatched++;
            check(gv_regs_state(value) == (variant == 2 ? 1 : 2),
                  $sformatf("%s: B in flight with %s", label, jobs_status_text(value)));
            check((cmd & reg_const("GV_CMD_FORCE_IDR")) == 0,
                  $sformatf("%s: CMD %h with B in flight", label, cmd));
        end else if (b_queued) begin
            if ((value & reg_const("GV_STATUS_IN_FLIGHT")) != 0) early++;
            else held_back++;
            check(gv_regs_state(value) == (variant == 2 ? 1 : ((value & reg_const("GV_STATUS_IN_FLIGHT")) != 0 ? 2 : 0)),
                  $sformatf("%s: B queued with %s", label, jobs_status_text(value)));
            check(variant == 2 || ((cmd & reg_const("GV_CMD_FORCE_IDR")) != 0) == forced,
                  $sformatf("%s: CMD %h with B queued", label, cmd));
            if (variant != 2) begin
                jobs_wait_records(0, 1, label);
                repeat (300) @(posedge clk);
                jobs_expect_status(0, 0, 0, 2, 1, 1, -1, {label, ", stopped with B queued"});
                jobs_read(0, "GV_S_CMD", cmd);
                check(((cmd & reg_const("GV_CMD_FORCE_IDR")) != 0) == forced,
                      $sformatf("%s: CMD %h with the stream stopped and B queued", label, cmd));
                check(job_bytes_read(b) == 0, $sformatf("%s: B read while the stream is stopped", label));
            end
        end else begin
            check(0, $sformatf("%s: %s after the disable", label, jobs_status_text(value)));
        end
        jobs_write_expect(-1, "GV_REG_IRQ_STATUS", 32'hffff_ffff, RESP_OKAY, label);
        jobs_take_all(0);
        host.enable(0);
        jobs_service_paused = 0;
        jobs_wait_idle(0, label);
        jobs_service_paused = 1;
        jobs_read(0, "GV_S_CMD", cmd);
        check(cmd == 0, $sformatf("%s: CMD %h after B", label, cmd));
    end
    $display("e2e_jobs_dispatch: after the disables B was in flight %0d times, queued behind A %0d times and held back after A %0d times; at the resets B ended ABORTED %0d times and CANCELLED %0d times",
             dispatched, early, held_back, aborted, cancelled);
    check(held_back > 0 && dispatched > 0,
          "no disable fell between the end of A and the dispatch of B");
    jobs_service_paused = 0;
    host.enable(0);
    finish_streams();
endtask

// STATUS PRIORITY AND IDR PENDING
task automatic jobs_expect_idr_pending(int stream, bit pending, string label);
    int unsigned value;
    jobs_read(stream, "GV_S_STATUS", value);
    check(((value & reg_const("GV_STATUS_IDR_PENDING")) != 0) == pending,
          $sformatf("%s: stream %0d %s, IDR_PENDING expected %0d", label, stream,
                    jobs_status_text(value), pending));
endtask

task automatic test_e2e_jobs_records();
    gv_stream_cfg cfg = clip_cfg(0, 28, 64, 64);
    gv_stream_cfg tiny = clip_cfg(1, 28, 64, 64);
    gv_stream_cfg short_ring;
    gv_stream_cfg long_ring;
    gv_stream_cfg bad;
    gv_stream_state s;
    gv_job job;
    gv_job queued;
    int unsigned value;
    int errors_before;
    int result;
    int reference_tag;

    jobs_start_service();

    // BUS_ERROR over OVERFLOW: every frame of stream 1 is too large for its ring
    tiny.ring_size = 64;
    start_stream(1, tiny);
    errors_before = mem.error_responses;
    host.error_next_source = RESP_SLVERR;
    push_frame(1, 0, 1, 2);
    jobs_wait_idle(1, "read error in a full ring");
    check(mem.error_responses == errors_before + 1,
          $sformatf("%0d error responses for the read error", mem.error_responses - errors_before));
    jobs_expect_status(1, 0, 0, 0, 0, 0, 2, "read error in a full ring");
    jobs_expect_counters(1, 0, 0, 1, "read error in a full ring");
    board.stop_drained(1);

    host.enable(1);
    errors_before = mem.error_responses;
    host.error_next_recon = RESP_DECERR;
    push_frame(1, 1, 1, 2);
    jobs_wait_idle(1, "write error in a full ring");
    check(mem.error_responses > errors_before, "no error response for the write error");
    jobs_expect_status(1, 0, 0, 0, 0, 0, 2, "write error in a full ring");
    jobs_expect_counters(1, 0, 0, 2, "write error in a full ring");
    check(host.error_events.exists(1) && host.error_events[1] == 2,
          "two bus-error stops of stream 1 without two error events");
    board.stop_drained(1);

    host.enable(1);
    push_frame(1, 2, 1, 1);
    jobs_wait_idle(1, "full ring");
    jobs_expect_status(1, 1, 0, 0, 0, 0, 2, "full ring");
    jobs_expect_counters(1, 0, 1, 2, "full ring");

    // a requested IDR dropped as OVERFLOW leaves IDR pending, through a ring change
    start_stream(0, cfg);
    s = board.state(0);
    push_frame(0, 0, 1);
    push_frame(0, 1, 0);
    jobs_wait_idle(0, "IDR and P frame");
    jobs_expect_idr_pending(0, 0, "IDR and P frame");
    reference_tag = s.reference.tag;

    host.enable(0, 0);
    jobs_wait_drained(0);
    short_ring = cfg.copy();
    short_ring.ring_base = 0;
    short_ring.ring_size = 512;
    host.commit(0, short_ring, result, 0);
    host.enable(0);
    host.swrite(0, "GV_S_CMD", reg_const("GV_CMD_FORCE_IDR"));
    push_frame(0, 2, 1, 1);
    jobs_wait_idle(0, "requested IDR in a short_ring ring");
    jobs_expect_idr_pending(0, 1, "requested IDR dropped");
    jobs_read(0, "GV_S_REF", value);
    check(value == (reference_tag | reg_const("GV_REF_VALID")),
          $sformatf("REF %h after a dropped IDR, expected tag %0d", value, reference_tag));
    jobs_read(0, "GV_S_CMD", value);
    check(value == 0, $sformatf("CMD %h after the requested IDR", value));

    host.enable(0, 0);
    jobs_wait_drained(0);
    long_ring = cfg.copy();
    long_ring.ring_base = 0;
    host.commit(0, long_ring, result, 0);
    host.enable(0);
    push_frame(0, 3, 1);
    push_frame(0, 4, 0);
    jobs_wait_idle(0, "IDR after the dropped IDR");
    jobs_expect_idr_pending(0, 0, "IDR after the dropped IDR");

    // FORCE_IDR is not consumed by a rejected job
    bad = cfg.copy();
    bad.width = 17;
    host.swrite(0, "GV_S_CMD", reg_const("GV_CMD_FORCE_IDR"));
    host.commit(0, bad, result, 1);
    push_frame(0, 5, -1, reg_const("GV_ST_CONFIG_ERROR"));
    jobs_wait_idle(0, "rejected job after FORCE_IDR");
    jobs_read(0, "GV_S_CMD", value);
    check(value == reg_const("GV_CMD_FORCE_IDR"), $sformatf("CMD %h after a rejected job", value));
    host.commit(0, long_ring, result, 0);
    push_frame(0, 6, 1);
    jobs_wait_idle(0, "IDR requested before a rejected job");

    // a rejected job queued behind a frame at an abort
    host.push(0, 7, job);
    job.expect_idr = 0;
    job.allow[3] = 1;
    jobs_wait_read(job, "abort with a rejected job queued");
    host.commit(0, bad, result, 1);
    host.push(0, 8, queued);
    queued.expect_status = reg_const("GV_ST_CANCELLED");
    queued.allow[reg_const("GV_ST_CONFIG_ERROR")] = 1;
    host.swrite(0, "GV_S_CMD", reg_const("GV_CMD_ABORT"));
    jobs_wait_idle(0, "abort with a rejected job queued");
    $display("e2e_jobs_records: the rejected job queued at the abort ended %s",
             jobs_count(0, 4) > 0 ? "CANCELLED" : "CONFIG_ERROR");
    board.stop_drained(0);
    host.commit(0, long_ring, result, 0);
    host.enable(0);
    push_frame(0, 9, 1);
    finish_streams();
endtask
