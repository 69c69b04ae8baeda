// BUS ERRORS AGAINST ABORTS AND RESETS
// Every SLVERR or DECERR response to a read or write of a frame ends that
// frame BUS_ERROR, whatever else stops it. A stop whose frame ends BUS_ERROR
// leaves STOP_CAUSE BUS_ERROR and raises the error event once, an abort
// written during a bus-error stop changes nothing, and a stream reset written
// during one still clears what a reset clears (interface note, sections Bus
// error, Reset and Requests that meet). The error bound checker of the
// testbench watches every run for new addresses of a frame after its error.
localparam int ErrStreams = 4;          // streams 0 to 3 take the errors
localparam int ErrCleanStreams = 2;     // streams 4 and 5 code P chains beside them
localparam int ErrEpisodes = 14;        // per error stream
localparam int ErrBlockResets = 4;

typedef enum int {ERR_SOURCE, ERR_REFERENCE, ERR_RECON, ERR_RING} err_kind_e;
typedef enum int {ERR_NO_STOP, ERR_ABORT, ERR_RESET} err_stop_e;

// One error of one frame and the stop that meets it. A held error response
// is released a given number of cycles after the stop write is taken, or
// the stop is written that many cycles after the response when the offset is
// negative. An unheld one meets a stop written at a random time after the
// frame's first source read.
class gv_err_episode;
    rand err_kind_e kind;
    rand bit        decerr;
    rand err_stop_e stop;
    rand bit        held;
    rand int        timing;     // 0 response first, 1 within 3 cycles after the stop, 2 while draining
    rand int        magnitude;
    rand int        early;
    rand int        behind;     // jobs pushed behind the frame
    rand int        place;      // row of the error, per mille of the plane
    rand bit        chroma;
    rand int        ring_block; // 64-byte block of the frame's ring bytes
    bit             last_write; // the error goes on the frame's last write response
    int             last_id = -1; // of this ID, when the frame has one outstanding
    bit             commit;     // a commit is left pending under a stream reset

    constraint c_kind {
        kind dist {ERR_SOURCE := 3, ERR_REFERENCE := 2, ERR_RECON := 3, ERR_RING := 2};
        stop dist {ERR_NO_STOP := 2, ERR_ABORT := 4, ERR_RESET := 3};
        held dist {1 := 3, 0 := 1};
        timing dist {0 := 3, 1 := 2, 2 := 3};
    }
    constraint c_values {
        magnitude inside {[0:299]};
        early inside {[0:2500]};
        behind inside {[0:2]};
        place inside {[0:999]};
        ring_block inside {[0:2]};
        ring_block > 0 -> behind == 0;
    }

    function int offset();
        case (timing)
            0: return -(1 + magnitude % 40);
            1: return magnitude % 4;
            default: return 4 + magnitude;
        endcase
    endfunction
endclass

// SHARED STATE
int            err_stop_causes[string];
int            err_tally[string];
int            err_offsets[int];         // error response minus stop write, held episodes
int            err_cnt_error[int];       // BUS_ERROR and ABORTED records since the last reset
int            err_clean_pushed[int];
int            err_clean_dropped[int];
bit            err_pause;
bit            err_finished;
std::semaphore err_lock[int];

function automatic void err_count(string name);
    err_tally[name] = err_tally.exists(name) ? err_tally[name] + 1 : 1;
endfunction

function automatic void err_count_cause(string name);
    err_stop_causes[name] = err_stop_causes.exists(name) ? err_stop_causes[name] + 1 : 1;
endfunction

function automatic int err_events(int stream);
    return host.error_events.exists(stream) ? host.error_events[stream] : 0;
endfunction

// Writes ABORT or RESET. Gives the cycle in which the write was taken (the
// later of its AW and W handshakes, in the memory model's numbering), the
// cycle of its response, and the stream's reads and writes still outstanding
// in the memory model then.
task automatic err_write_stop(int stream, bit reset, output longint taken, output longint answered,
                              output int outstanding);
    bit [15:0] addr = 16'(host.sreg(stream, "GV_S_CMD"));
    longint aw = -1;
    longint w_last = -1;
    longint w = -1;
    gv_stream_state s = board.state(stream);
    // no pointer of the old ring may be written after a reset
    if (reset) s.consumed.delete();
    fork
        host.swrite(stream, "GV_S_CMD", reg_const(reset ? "GV_CMD_RESET" : "GV_CMD_ABORT"));
        while (aw < 0 || w < 0) begin
            @(negedge clk);
            if (axil.wvalid === 1'b1 && axil.wready === 1'b1) w_last = mem.cycle + 1;
            if (aw < 0 && axil.awvalid === 1'b1 && axil.awready === 1'b1 && axil.awaddr == addr)
                aw = mem.cycle + 1;
            // writes are one at a time, so a W within a few cycles of the AW is its own
            if (aw >= 0 && w < 0 && w_last >= aw - 4) w = w_last;
        end
    join
    taken = (aw > w) ? aw : w;
    answered = mem.cycle;
    outstanding = mem.outstanding_of(stream);
endtask

// An error response of the stream that is due and first of its ID, so that
// only the test holds it back
function automatic bit err_held_due(int stream);
    foreach (mem.reads[i])
        if (mem.reads[i].stream == stream && mem.reads[i].resp[1] && mem.reads[i].due <= mem.cycle &&
            mem.oldest_of_id(i, mem.reads[i].id))
            return 1;
    foreach (mem.responses[i])
        if (mem.responses[i].stream == stream && mem.responses[i].resp[1] &&
            mem.responses[i].due <= mem.cycle) begin
            bit first = 1;
            for (int j = 0; j < i; j++) if (mem.responses[j].id == mem.responses[i].id) first = 0;
            if (first) return 1;
        end
    return 0;
endfunction

// Waits until every job has its record, within a limit.
task automatic err_wait_records(gv_job jobs[$], string label, int limit = 100000);
    int waited = 0;
    bit all;
    do begin
        all = 1;
        foreach (jobs[i]) if (jobs[i].status < 0) all = 0;
        if (!all) @(posedge clk);
        waited++;
    end while (!all && waited < limit);
    check(all, $sformatf("%s: a job has no record after %0d cycles", label, limit));
endtask

// Waits for the stream to leave the aborting state.
task automatic err_wait_stopped(int stream, output int unsigned value);
    int waited = 0;
    do begin
        host.sread(stream, "GV_S_STATUS", value);
        waited++;
        if (gv_regs_state(value) == 3) repeat (20) @(posedge clk);
    end while (gv_regs_state(value) == 3 && waited < 500);
endtask

// Registers that a stream reset or a block reset clears
task automatic err_expect_cleared(int stream, string label);
    string names[6] = '{"GV_S_CNT_DONE", "GV_S_CNT_OVERFLOW", "GV_S_CNT_ERROR", "GV_S_CNT_BYTES",
                        "GV_S_RING_WR_PTR", "GV_S_RING_RD_PTR"};
    int unsigned value;
    foreach (names[i]) begin
        string name = names[i];
        host.sread(stream, name, value);
        check(value == 0, $sformatf("%s: stream %0d %s %0d after the reset", label, stream, name, value));
    end
endtask

// Plants the episode's error on the job about to be pushed, or on the
// reference or ring for a job that reads or writes them. Returns the range.
function automatic gv_error_range err_plant(int stream, gv_err_episode ep);
    gv_stream_state s = board.state(stream);
    bit [1:0] resp = ep.decerr ? RESP_DECERR : RESP_SLVERR;
    int rows;
    case (ep.kind)
        ERR_SOURCE, ERR_RECON: begin
            host.error_next_plane[stream] = (ep.kind == ERR_SOURCE ? 0 : 2) + int'(ep.chroma);
            rows = (ep.kind == ERR_SOURCE) ? s.cfg.height : 16 * s.cfg.height_mbs();
            if (ep.chroma) rows = rows / 2;
            host.error_next_row[stream] = ep.place * rows / 1000;
            host.error_next_resp[stream] = resp;
            return null;
        end
        ERR_REFERENCE: begin
            gv_job ref_job = s.reference;
            int hmb = (ref_job.height + 15) / 16;
            bit [39:0] base = ep.chroma ? ref_job.rec_uv : ref_job.rec_y;
            rows = ep.chroma ? 8 * hmb : 16 * hmb;
            return mem.plant_error(base + 40'(ref_job.rec_stride * (ep.place * rows / 1000)),
                                   ref_job.rec_stride, resp, 1, 0, 1, 1);
        end
        default: begin
            int offset = int'((longint'(s.ring_wr / 64 * 64) + 64 * ep.ring_block) % s.ring.size);
            return mem.plant_error(s.ring.base + 40'(offset), 64, resp, 0, 1, 1, 3);
        end
    endcase
endfunction

// LAST WRITE RESPONSE OF A FRAME
// Every write response of the stream is held. Once the stream has presented
// no address for a while and every write burst has its data, all but the
// newest held response are released, since the frame may be waiting for them.
// When the stream is quiet again with one response held, that one is the
// frame's last, and it is answered with the error.
localparam int ErrQuietCycles = 1500;

function automatic int err_held_writes(int stream, ref gv_write_response held[$]);
    held.delete();
    foreach (mem.responses[i])
        if (mem.responses[i].stream == stream && mem.responses[i].held) held.push_back(mem.responses[i]);
    return held.size();
endfunction

function automatic bit err_bursts_open(int stream);
    foreach (mem.writes[i]) if (mem.writes[i].stream == stream) return 1;
    return 0;
endfunction

// Holds every write response of the stream until only the frame's last one
// is left. The caller has set mem.hold_writes for the stream before the
// frame's first write, and releases the response it gets back.
task automatic park_last_write(int stream, output gv_write_response last, input int keep_id = -1,
                               input int limit = 400000);
    gv_write_response held[$];
    int waited = 0;
    int keep;
    longint released = mem.cycle;
    last = null;
    while (waited < limit) begin
        @(posedge clk);
        waited++;
        if (!bound.last_address.exists(stream) || mem.cycle - bound.last_address[stream] < ErrQuietCycles ||
            mem.cycle - released < ErrQuietCycles || err_bursts_open(stream) ||
            err_held_writes(stream, held) == 0)
            continue;
        // the newest response, or the newest of the ID asked for, stays held
        keep = held.size() - 1;
        for (int i = 0; i < held.size(); i++) if (held[i].id == keep_id) keep = i;
        if (held.size() > 1) begin
            for (int i = 0; i < held.size(); i++) if (i != keep) held[i].held = 0;
            released = mem.cycle;
            continue;
        end
        last = held[0];
        break;
    end
    check(last != null, $sformatf("stream %0d: no last write response found in %0d cycles", stream, limit));
    mem.hold_writes[stream] = 0;
    foreach (mem.responses[i])
        if (mem.responses[i].stream == stream && mem.responses[i] != last) mem.responses[i].held = 0;
endtask

// With hold set the response stays held, for the caller to release.
task automatic err_last_write(int stream, int keep_id, bit [1:0] resp, bit hold,
                              output gv_error_range planted, output gv_write_response last);
    park_last_write(stream, last, keep_id);
    planted = new();
    if (last == null) return;
    last.resp = resp;
    last.held = hold;
    planted.base = last.addr;
    planted.size = 16;
    $display("[%0d] e2e_error: stream %0d, the last write response (id %0d at %h) answered %0d",
             mem.cycle, stream, last.id, last.addr, last.resp);
    err_count($sformatf("last write response, id %0d", last.id));
endtask

// ONE EPISODE ON ONE STREAM
task automatic err_episode(int stream, int index, gv_err_episode ep, inout int frame);
    gv_stream_state s = board.state(stream);
    string label = $sformatf("stream %0d episode %0d (%s %s, %s%s)", stream, index, ep.kind.name(),
                             ep.decerr ? "DECERR" : "SLVERR", ep.stop.name(),
                             ep.held ? $sformatf(" held, offset %0d", ep.offset()) : " unheld");
    gv_job jobs[$];
    gv_job job;
    gv_error_range planted;
    longint start;
    longint stop_taken = -1;
    longint stop_answered = -1;
    longint error_cycle;
    int outstanding = -1;
    int events;
    int unsigned value;
    int waited;
    int statuses[int];
    bit any_bus;
    bit all_before;
    int cause;
    int expected_cause;
    int ring_wr;
    int unsigned gen_before;
    gv_stream_cfg kept_cfg;
    gv_write_response last;
    err_stop_e stop = ep.stop;

    // a reference error needs a P frame
    if (ep.kind == ERR_REFERENCE && (s.reference == null || s.expect_idr)) begin
        host.push(stream, frame++, job);
        jobs_wait_idle(stream, {label, ", P frame setup"}, 200000);
    end
    jobs_wait_drained(stream);
    if (s.reference == null && ep.kind == ERR_REFERENCE) ep.kind = ERR_SOURCE;

    events = err_events(stream);
    ring_wr = s.ring_wr;
    start = mem.cycle;
    if (ep.last_write) mem.hold_writes[stream] = 1;
    else planted = err_plant(stream, ep);
    if (ep.held && !ep.last_write) mem.hold_errors[stream] = 1;
    host.push(stream, frame++, job);
    if (planted == null && !ep.last_write) planted = host.last_planted[stream];
    job.allow[2] = 1;
    job.allow[3] = 1;
    jobs.push_back(job);
    for (int b = 0; b < ep.behind; b++) begin
        gv_job queued;
        host.push(stream, frame++, queued, RESP_OKAY, -1, -1, 1);
        if (queued.refused) continue;
        queued.allow[3] = 1;
        queued.allow[4] = 1;
        jobs.push_back(queued);
    end
    if (ep.last_write)
        err_last_write(stream, ep.last_id, ep.decerr ? RESP_DECERR : RESP_SLVERR, ep.held, planted, last);
    $display("[%0d] e2e_error: %s, error at %h, %0d jobs", mem.cycle, label, planted.base, jobs.size());
    if (ep.commit) begin
        gv_stream_cfg next = s.cfg.copy();
        int result;
        kept_cfg = s.cfg.copy();
        next.dbf_alpha = (next.dbf_alpha == 3) ? 2 : 3;
        host.sread(stream, "GV_S_CFG_STATUS", value);
        gen_before = gv_regs_cfg_gen(value);
        host.commit(stream, next, result, 0);
    end

    // the stop, placed against the error response
    if (ep.last_write && ep.held) begin
        if (last == null || ep.stop == ERR_NO_STOP) begin
            if (last != null) last.held = 0;
        end else
            fork
                err_write_stop(stream, ep.stop == ERR_RESET, stop_taken, stop_answered, outstanding);
                begin
                    bit seen = 0;
                    while (!seen) begin
                        @(negedge clk);
                        seen = axil.awvalid === 1'b1 && axil.awready === 1'b1 &&
                               axil.awaddr == 16'(host.sreg(stream, "GV_S_CMD"));
                    end
                    repeat (ep.offset()) @(posedge clk);
                    last.held = 0;
                end
            join
    end else if (ep.held) begin
        waited = 0;
        while (planted.remaining != 0 && job.status < 0 && waited < 200000) begin
            @(posedge clk);
            waited++;
        end
        // the held response must be due, so that releasing it gives it at once
        waited = 0;
        while (planted.remaining == 0 && !err_held_due(stream) && waited < 5000) begin
            @(posedge clk);
            waited++;
        end
        if (planted.remaining != 0 || ep.stop == ERR_NO_STOP) begin
            mem.hold_errors[stream] = 0;
        end else if (ep.offset() >= 0) begin
            fork
                err_write_stop(stream, ep.stop == ERR_RESET, stop_taken, stop_answered, outstanding);
                begin
                    bit seen = 0;
                    while (!seen) begin
                        @(negedge clk);
                        seen = axil.awvalid === 1'b1 && axil.awready === 1'b1 &&
                               axil.awaddr == 16'(host.sreg(stream, "GV_S_CMD"));
                    end
                    repeat (ep.offset()) @(posedge clk);
                    mem.hold_errors[stream] = 0;
                end
            join
        end else begin
            mem.hold_errors[stream] = 0;
            waited = 0;
            while (bound.taken_in(planted.base, planted.size, start) < 0 && waited < 20000) begin
                @(posedge clk);
                waited++;
            end
            // the rest of the frame's responses wait, so that the stop is still draining
            mem.hold_all[stream] = 1;
            repeat (-ep.offset() - 1) @(posedge clk);
            err_write_stop(stream, ep.stop == ERR_RESET, stop_taken, stop_answered, outstanding);
            repeat (gv_rng::range(0, 40)) @(posedge clk);
            mem.hold_all[stream] = 0;
        end
    end else if (ep.stop != ERR_NO_STOP) begin
        jobs_wait_read(job, label, 100000);
        // after the last write response, the stop follows its error
        waited = 0;
        while (ep.last_write && bound.taken_in(planted.base, planted.size, start) < 0 && waited < 20000) begin
            @(posedge clk);
            waited++;
        end
        repeat (ep.early) @(posedge clk);
        err_write_stop(stream, ep.stop == ERR_RESET, stop_taken, stop_answered, outstanding);
    end

    err_wait_records(jobs, label);
    mem.hold_errors[stream] = 0;
    mem.hold_all[stream] = 0;
    if (stop_taken < 0) stop = ERR_NO_STOP;

    // OUTCOME
    error_cycle = bound.taken_in(planted.base, planted.size, start);
    foreach (jobs[i]) statuses[jobs[i].status] = statuses.exists(jobs[i].status) ? statuses[jobs[i].status] + 1 : 1;
    any_bus = statuses.exists(2);
    if (error_cycle >= 0)
        check(job.status == 2, $sformatf("%s: the frame took an error response at cycle %0d and ended %s",
                                         label, error_cycle, status_name(job.status)));
    else if (stop == ERR_NO_STOP)
        check(job.status == 0, $sformatf("%s: no error taken and no stop, and the frame ended %s", label,
                                         status_name(job.status)));
    else
        check(job.status inside {0, 3}, $sformatf("%s: no error taken, and the frame ended %s", label,
                                                  status_name(job.status)));
    for (int i = 1; i < jobs.size(); i++) begin
        if (job.status inside {2, 3})
            check(jobs[i].status == 4, $sformatf("%s: job %0d behind a killed frame ended %s", label,
                                                 jobs[i].tag, status_name(jobs[i].status)));
        else if (stop == ERR_NO_STOP)
            check(jobs[i].status == 0, $sformatf("%s: job %0d ended %s", label, jobs[i].tag,
                                                 status_name(jobs[i].status)));
        else
            check(jobs[i].status inside {0, 3, 4}, $sformatf("%s: job %0d ended %s", label, jobs[i].tag,
                                                             status_name(jobs[i].status)));
    end
    $display("[%0d] e2e_error: %s: error response at %0d, stop taken at %0d and answered at %0d with %0d outstanding, frame %s",
             mem.cycle, label, error_cycle, stop_taken, stop_answered, outstanding, status_name(job.status));
    if (ep.held && stop_taken >= 0 && error_cycle >= 0) begin
        int offset = int'(error_cycle - stop_taken);
        err_offsets[offset] = err_offsets.exists(offset) ? err_offsets[offset] + 1 : 1;
    end

    // one error event for a bus-error stop, none otherwise
    waited = 0;
    while (any_bus && err_events(stream) == events && waited < 3000) begin
        @(posedge clk);
        waited++;
    end
    repeat (300) @(posedge clk);
    check(err_events(stream) - events == int'(any_bus),
          $sformatf("%s: %0d error events, expected %0d", label, err_events(stream) - events, int'(any_bus)));

    if (!any_bus && stop == ERR_NO_STOP) begin
        host.sread(stream, "GV_S_STATUS", value);
        check(gv_regs_state(value) == 1, $sformatf("%s: STATUS %h without a stop", label, value));
        err_count("no error, no stop");
        planted.remaining = 0;
        return;
    end

    // STOP_CAUSE. The stop write takes effect by its response. An error
    // response after that meets the stop while it drains, and a transaction of
    // the frame still outstanding then means that the bus-error stop, if it had
    // begun, had not ended, so both give BUS_ERROR. An abort or reset taken
    // after a bus-error stop has ended stops a stopped stream, which gives
    // ABORTED, and the test expects that when every record of the episode was
    // taken before the write. Where the ports cannot tell, either is accepted.
    all_before = stop_taken >= 0;
    foreach (jobs[i]) if (jobs[i].record_cycle >= stop_taken) all_before = 0;
    if (!any_bus) expected_cause = 3;
    else if (stop == ERR_NO_STOP || error_cycle < 0 || error_cycle > stop_answered || outstanding > 0)
        expected_cause = 2;
    else if (all_before) expected_cause = 3;
    else expected_cause = -1;
    err_wait_stopped(stream, value);
    cause = gv_regs_stop_cause(value);
    check(gv_regs_state(value) == 0 && gv_regs_jobs_held(value) == 0 &&
          (expected_cause < 0 ? cause inside {2, 3} : cause == expected_cause),
          $sformatf("%s: STATUS %h, expected stopped with cause %0d (error response at %0d, stop taken at %0d and answered at %0d with %0d outstanding)",
                    label, value, expected_cause, error_cycle, stop_taken, stop_answered, outstanding));
    err_count_cause($sformatf("%s %s", stop.name(), expected_cause < 0 ? "either" :
                              status_name(expected_cause)));
    err_count($sformatf("%s %s", status_name(job.status), stop.name()));
    host.sread(stream, "GV_S_REF", value);
    check((value & reg_const("GV_REF_VALID")) == 0, $sformatf("%s: REF %h after the stop", label, value));
    err_cnt_error[stream] += (statuses.exists(2) ? statuses[2] : 0) + (statuses.exists(3) ? statuses[3] : 0);

    if (stop == ERR_RESET) begin
        err_expect_cleared(stream, label);
        board.stream_reset(stream);
        err_cnt_error[stream] = 0;
        if (ep.commit) begin
            host.sread(stream, "GV_S_CFG_STATUS", value);
            check(gv_regs_cfg_gen(value) == gen_before && gv_regs_cfg_active_gen(value) == gen_before &&
                  (value & (reg_const("GV_CFG_COMMIT_PENDING") | reg_const("GV_CFG_GEN_REJECTED"))) == 0,
                  $sformatf("%s: CFG_STATUS %h after the reset, generation before the dropped commit %0d",
                            label, value, gen_before));
            s.cfg = kept_cfg;
        end
    end else begin
        host.sread(stream, "GV_S_RING_WR_PTR", value);
        check(value == ring_wr, $sformatf("%s: RING_WR_PTR %0d after the stop, expected %0d", label, value,
                                          ring_wr));
        host.sread(stream, "GV_S_CNT_ERROR", value);
        check(value == err_cnt_error[stream], $sformatf("%s: CNT_ERROR %0d, expected %0d", label, value,
                                                        err_cnt_error[stream]));
    end
    host.sread(stream, "GV_S_CMD", value);
    check(value == 0, $sformatf("%s: CMD %h once the stop has drained", label, value));
    planted.remaining = 0;
    board.stop_drained(stream);
    s.expect_idr = 1;
    host.enable(stream);
endtask

task automatic err_walk(int stream);
    gv_err_episode ep = new();
    int frame = 0;
    ep.srandom(32'(gv_rng::next()));
    for (int i = 0; i < ErrEpisodes; i++) begin
        if (!ep.randomize()) $fatal(1, "e2e_error: no episode satisfies the constraints");
        err_episode(stream, i, ep, frame);
    end
    // the stream codes on, from an IDR after a stop, compared with the model
    push_frame(stream, frame++);
    push_frame(stream, frame++);
    jobs_wait_idle(stream, "last frames", 200000);
endtask

task automatic err_clean_pusher(int stream);
    int frame = 0;
    while (!err_finished) begin
        @(posedge clk);
        if (err_pause || board.state(stream).pending.size() >= 2) continue;
        err_lock[stream].get();
        if (!err_pause && !err_finished) begin
            gv_job job;
            host.push(stream, frame++, job);
            err_clean_pushed[stream]++;
        end
        err_lock[stream].put();
        repeat (gv_rng::range(0, 400)) @(posedge clk);
    end
endtask

// BLOCK RESET AGAINST AN ERROR RESPONSE
// The error response is held on stream 0 while the other streams code. It
// is taken a given number of cycles before the reset, or the reset comes
// first and drops it. Afterwards every register reads its reset value, the
// master stays quiet until the next push, and every stream starts again from
// an IDR compared with the model.
task automatic err_block_reset(int index, inout int frame);
    int offset = (index % 2 == 0) ? -(1 + gv_rng::range(0, 30)) : gv_rng::range(0, 20);
    string label = (offset < 0) ? $sformatf("block reset %0d, %0d cycles after the error response", index, -offset) :
                                  $sformatf("block reset %0d, before the error response", index);
    gv_job job;
    gv_error_range planted;
    int bursts;
    int unsigned value;
    int waited = 0;
    int result;

    err_pause = 1;
    for (int s = ErrStreams; s < ErrStreams + ErrCleanStreams; s++) err_lock[s].get();
    host.error_next_plane[0] = index % 4;
    host.error_next_row[0] = gv_rng::range(0, 7);
    host.error_next_resp[0] = (index % 3 == 0) ? RESP_DECERR : RESP_SLVERR;
    mem.hold_errors[0] = 1;
    host.push(0, frame++, job);
    planted = host.last_planted[0];
    for (int a = 0; a < 5; a++) job.allow[a] = 1;
    while (planted.remaining != 0 && waited < 200000) begin
        @(posedge clk);
        waited++;
    end
    check(planted.remaining == 0, $sformatf("%s: the erroneous access was not issued", label));
    waited = 0;
    while (!err_held_due(0) && waited < 5000) begin
        @(posedge clk);
        waited++;
    end
    if (offset < 0) begin
        mem.hold_errors[0] = 0;
        while (bound.taken_in(planted.base, planted.size) < 0) @(posedge clk);
        repeat (-offset - 1) @(posedge clk);
    end
    for (int s = ErrStreams; s < ErrStreams + ErrCleanStreams; s++)
        err_clean_dropped[s] += board.state(s).pending.size();
    host.epoch++;
    apply_reset(1 + index % 3);
    mem.hold_errors.delete();
    mem.hold_all.delete();
    planted.remaining = 0;
    bursts = mem.read_bursts + mem.write_bursts;

    host.read_reg(reg_const("GV_REG_IRQ_STATUS"), value, RESP_OKAY, "IRQ_STATUS");
    check(value == 0, $sformatf("%s: IRQ_STATUS %h", label, value));
    for (int s = 0; s < ErrStreams + ErrCleanStreams; s++) begin
        host.sread(s, "GV_S_STATUS", value);
        check(value == reg_const("GV_STATUS_IDR_PENDING"), $sformatf("%s: stream %0d STATUS %h", label, s, value));
        host.sread(s, "GV_S_REF", value);
        check(value == 0, $sformatf("%s: stream %0d REF %h", label, s, value));
        host.sread(s, "GV_S_CPL_HEAD", value);
        check((value & reg_const("GV_CPL_VALID")) == 0, $sformatf("%s: stream %0d CPL_HEAD %h", label, s, value));
        err_expect_cleared(s, label);
        err_cnt_error[s] = 0;
    end
    check(mem.read_bursts + mem.write_bursts == bursts,
          $sformatf("%s: %0d bursts with no job", label, mem.read_bursts + mem.write_bursts - bursts));
    host.enable_irq(32'hffff_ffff);
    for (int s = 0; s < ErrStreams + ErrCleanStreams; s++) begin
        host.commit(s, board.state(s).cfg, result, 0);
        host.enable(s);
    end
    err_count(offset < 0 ? "block reset after the error" : "block reset before the error");
    $display("[%0d] e2e_error: %s", mem.cycle, label);
    err_pause = 0;
    for (int s = ErrStreams; s < ErrStreams + ErrCleanStreams; s++) err_lock[s].put();
    push_frame(0, frame++, 1);
    push_frame(0, frame++, 0);
    jobs_wait_idle(0, label, 200000);
endtask

task automatic test_e2e_error_random();
    int sizes[ErrStreams + ErrCleanStreams][2] = '{'{16, 16}, '{32, 16}, '{16, 32}, '{32, 32}, '{48, 32}, '{32, 32}};
    int walkers = 0;
    int frame = 1000;
    gv_stream_cfg cfg;

    start_services();
    for (int s = 0; s < ErrStreams + ErrCleanStreams; s++) begin
        err_lock[s] = new(1);
        err_cnt_error[s] = 0;
        err_clean_pushed[s] = 0;
        err_clean_dropped[s] = 0;
        cfg = clip_cfg(s, 24 + 3 * s, sizes[s][0], sizes[s][1]);
        // a stream reset clears the rate control, which the model comparison of the next frames shows
        if (s == ErrStreams - 1) begin
            cfg.cbr = 1;
            cfg.target_bits = 1500;
            cfg.bucket_bits = 12000;
            cfg.fullness_bits = 6000;
            cfg.qp_min = 18;
            cfg.qp_max = 44;
            cfg.i_qp_offset = -2;
        end
        start_stream(s, cfg);
    end
    for (int s = ErrStreams; s < ErrStreams + ErrCleanStreams; s++)
        fork
            automatic int stream = s;
            err_clean_pusher(stream);
        join_none
    for (int s = 0; s < ErrStreams; s++)
        fork
            automatic int stream = s;
            begin
                err_walk(stream);
                walkers++;
            end
        join_none
    while (walkers < ErrStreams) @(posedge clk);

    for (int i = 0; i < ErrBlockResets; i++) err_block_reset(i, frame);
    err_finished = 1;
    finish_streams();

    for (int s = 0; s < ErrStreams; s++) begin
        int unsigned value;
        host.sread(s, "GV_S_CNT_ERROR", value);
        check(value == err_cnt_error[s], $sformatf("stream %0d: CNT_ERROR %0d, expected %0d", s, value,
                                                   err_cnt_error[s]));
    end
    for (int s = ErrStreams; s < ErrStreams + ErrCleanStreams; s++) begin
        check(err_events(s) == 0, $sformatf("stream %0d: %0d error events", s, err_events(s)));
        check(status_count(s, 0) == err_clean_pushed[s] - err_clean_dropped[s] &&
              board.state(s).records == status_count(s, 0),
              $sformatf("stream %0d: %0d DONE of %0d records, %0d pushed and %0d dropped by block resets", s,
                        status_count(s, 0), board.state(s).records, err_clean_pushed[s], err_clean_dropped[s]));
    end
    check(mem.writes.size() == 0, $sformatf("%0d write bursts without their data", mem.writes.size()));
    check(bound.windows > 0, "no error response was taken");
    err_report();
endtask

// DIRECTED CASES
// Stream 0 takes the episodes one after another while stream 1 codes P
// frames beside it, which must all end DONE and match the model.
function automatic gv_err_episode err_make(err_kind_e kind, bit decerr, err_stop_e stop, bit held,
                                           int timing = 0, int magnitude = 0, int behind = 1,
                                           int place = 500, bit chroma = 0, int ring_block = 0);
    gv_err_episode ep = new();
    ep.kind = kind;
    ep.decerr = decerr;
    ep.stop = stop;
    ep.held = held;
    ep.timing = timing;
    ep.magnitude = magnitude;
    ep.behind = behind;
    ep.place = place;
    ep.chroma = chroma;
    ep.ring_block = ring_block;
    ep.early = 0;
    return ep;
endfunction

task automatic err_directed(gv_err_episode episodes[$], int width, int height, int qp = 28);
    int frame = 0;
    start_services();
    err_lock[1] = new(1);
    err_clean_pushed[1] = 0;
    err_clean_dropped[1] = 0;
    err_cnt_error[0] = 0;
    start_stream(0, clip_cfg(0, qp, width, height));
    start_stream(1, clip_cfg(1, 30, 16, 16));
    fork
        err_clean_pusher(1);
    join_none
    push_frame(0, frame++);
    jobs_wait_idle(0, "first frame", 200000);
    foreach (episodes[i]) err_episode(0, i, episodes[i], frame);
    push_frame(0, frame++);
    push_frame(0, frame++);
    jobs_wait_idle(0, "last frames", 200000);
    err_finished = 1;
    finish_streams();
    check(err_events(1) == 0, $sformatf("stream 1: %0d error events", err_events(1)));
    check(status_count(1, 0) == err_clean_pushed[1] && board.state(1).records == err_clean_pushed[1],
          $sformatf("stream 1: %0d DONE of %0d records, %0d pushed", status_count(1, 0),
                    board.state(1).records, err_clean_pushed[1]));
    check(mem.writes.size() == 0, $sformatf("%0d write bursts without their data", mem.writes.size()));
    err_report();
endtask

function automatic void err_report();
    string text = "";
    foreach (err_tally[name]) text = {text, $sformatf(", %s %0d", name, err_tally[name])};
    $display("%s: outcomes%s", test_name, text);
    text = "";
    foreach (err_stop_causes[name]) text = {text, $sformatf(", %s %0d", name, err_stop_causes[name])};
    $display("%s: expected stop causes%s", test_name, text);
    text = "";
    foreach (err_offsets[offset]) text = {text, $sformatf(" %0d:%0d", offset, err_offsets[offset])};
    $display("%s: error response minus stop write (cycles:count)%s", test_name, text);
endfunction

// The error on the frame's last write response, a reconstruction write or a
// ring write, with no stop, with an abort or a stream reset after it, on IDR
// and P frames, and with the abort or reset written first.
task automatic test_e2e_error_last_write();
    gv_err_episode episodes[$];
    err_stop_e stops[3] = '{ERR_NO_STOP, ERR_ABORT, ERR_RESET};
    for (int i = 0; i < 12; i++) begin
        gv_err_episode ep = err_make(ERR_RECON, i % 2, stops[i % 3], 0, 0, 0, 0);
        ep.last_write = 1;
        ep.last_id = (i % 4 < 2) ? 2 : 3;
        // a P frame first, so that the frame with the error reads a reference
        if (i >= 6) ep.kind = ERR_REFERENCE;
        episodes.push_back(ep);
    end
    // the stop written first, and the last response given 0 to 3 or 24 cycles later
    for (int i = 0; i < 8; i++) begin
        gv_err_episode ep = err_make(ERR_RECON, i % 2, (i % 4 < 2) ? ERR_ABORT : ERR_RESET, 1,
                                     (i < 4) ? 1 : 2, (i < 4) ? i : 20, 0);
        ep.last_write = 1;
        ep.last_id = (i % 2 == 0) ? 2 : 3;
        episodes.push_back(ep);
    end
    err_directed(episodes, 32, 32);
endtask

// Errors on output DMA writes (AWID 3): in the middle of the frame's bytes
// with no stop, on its first ring write with an abort after the response,
// and with the abort written before the response.
task automatic test_e2e_error_ring();
    gv_err_episode episodes[$];
    episodes.push_back(err_make(ERR_RING, 0, ERR_NO_STOP, 0, 0, 0, 0, 500, 0, 1));
    episodes.push_back(err_make(ERR_RING, 1, ERR_ABORT, 1, 0, 4, 2, 500, 0, 0));
    episodes.push_back(err_make(ERR_RING, 0, ERR_ABORT, 1, 2, 20, 0, 500, 0, 1));
    episodes.push_back(err_make(ERR_RING, 1, ERR_RESET, 1, 1, 1, 1, 500, 0, 0));
    episodes.push_back(err_make(ERR_RING, 1, ERR_NO_STOP, 0, 0, 0, 2, 500, 0, 0));
    err_directed(episodes, 64, 48, 22);
    check(err_tally.exists("BUS_ERROR ERR_NO_STOP") && err_tally["BUS_ERROR ERR_NO_STOP"] == 2 &&
          err_tally.exists("BUS_ERROR ERR_ABORT") && err_tally["BUS_ERROR ERR_ABORT"] == 2 &&
          err_tally.exists("BUS_ERROR ERR_RESET"),
          "not every ring error ended its frame BUS_ERROR");
endtask

// The error response comes after a stream reset was written: 0 to 3 cycles
// after it and while the reset drains, on a source read, a reference read
// and a reconstruction write, with a job queued and a commit pending. Then
// the reset is written during the bus-error stop, which must still end as a
// reset.
task automatic test_e2e_error_reset();
    gv_err_episode episodes[$];
    err_kind_e kinds[3] = '{ERR_SOURCE, ERR_REFERENCE, ERR_RECON};
    int magnitudes[4] = '{0, 2, 30, 250};
    foreach (kinds[k])
        foreach (magnitudes[m]) begin
            gv_err_episode ep = err_make(kinds[k], m % 2, ERR_RESET, 1, m < 2 ? 1 : 2, magnitudes[m], 1,
                                         200 + 200 * m, k == 1);
            ep.commit = 1;
            episodes.push_back(ep);
        end
    // the reset written 1, 4 and 21 cycles after the error response, during the bus-error stop
    foreach (kinds[k])
        for (int m = 0; m < 3; m++) begin
            gv_err_episode ep = err_make(kinds[k], m % 2, ERR_RESET, 1, 0, (m == 0) ? 0 : (m == 1) ? 3 : 20, 1,
                                         300 + 200 * m, k == 2);
            ep.commit = 1;
            episodes.push_back(ep);
        end
    err_directed(episodes, 32, 32);
endtask

// An ABORT written in the cycle after the error response is taken, and 2 to
// 5 cycles after it, on a source read and on a reconstruction write. The
// register master presents the write with no skew, so that the write is
// taken in the cycle after the call when the slave is ready.
task automatic test_e2e_error_abort_next();
    gv_err_episode episodes[$];
    err_kind_e kinds[2] = '{ERR_SOURCE, ERR_RECON};
    foreach (kinds[k])
        for (int m = 0; m < 5; m++)
            episodes.push_back(err_make(kinds[k], m % 2, ERR_ABORT, 1, 0, m, 1, 300 + 100 * m));
    jobs_exact_timing();
    err_directed(episodes, 32, 16);
    check(err_offsets.exists(-1), "no abort was taken in the cycle after the error response");
endtask
