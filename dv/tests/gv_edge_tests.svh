// FRAME SLOTS REUSED AFTER ERRORS AND STOPS
// Five streams each walk ten outcomes while a stream whose every frame
// overflows a 64-byte ring and a stream that codes a P chain share the four
// frame slots with them, so the slot table is full most of the time and every
// slot is taken again by another stream right after a frame ends. Stream s
// takes outcomes EdgeOrder[5s] to EdgeOrder[5s + 9]. The order is a de Bruijn
// sequence of the five outcomes, so over the five streams every outcome is
// followed by every other one on one stream.
localparam int EdgeOrder[25] = '{0, 0, 1, 0, 2, 0, 3, 0, 4, 1, 1, 2, 1, 3, 1, 4, 2, 2, 3, 2, 4, 3, 3, 4, 4};
localparam int EdgeRounds = 10;
localparam int EdgeWalkers = 5;
localparam int EdgeOverflowStream = 5;
localparam int EdgeChainStream = 6;

typedef enum int {
    EDGE_CLEAN,
    EDGE_READ_ERROR,
    EDGE_WRITE_ERROR,
    EDGE_ABORT,
    EDGE_ERROR_ABORT
} edge_outcome_e;

int edge_walkers_done;
bit edge_strict;                 // an error and an abort of one frame must end BUS_ERROR
int edge_stop_causes[int];
int edge_error_aborts_raised;
int edge_error_aborts;
int edge_aborts_caught;

// Tags of stream s start at 1000 * (s + 1), so a record shown on the wrong page
// cannot carry the tag the scoreboard expects there.
function automatic void edge_number_tags(int streams);
    for (int s = 0; s < streams; s++) begin
        gv_stream_state state = board.state(s);
        state.next_tag = 1000 * (s + 1);
    end
endfunction

function automatic edge_outcome_e edge_outcome(int stream, int round);
    int index = (5 * stream + round) % 25;
    return edge_outcome_e'(EdgeOrder[index]);
endfunction

// The error range that the host planted for a job, found by its base.
function automatic gv_error_range edge_planted(bit [39:0] first, bit [39:0] last);
    foreach (mem.error_ranges[i])
        if (mem.error_ranges[i].base >= first && mem.error_ranges[i].base <= last)
            return mem.error_ranges[i];
    return null;
endfunction

// ERROR RESPONSES TAKEN AT THE PORT
// Every R beat and B response with an error that the encoder takes, with the
// address of its burst and the cycle.
bit [39:0] edge_error_addr[$];
longint    edge_error_cycle[$];

task automatic edge_watch_errors();
    forever begin
        @(negedge clk);
        if (axi.rvalid === 1'b1 && axi.rready === 1'b1 && axi.rresp[1] === 1'b1 &&
            mem.current_read != null) begin
            edge_error_addr.push_back(mem.current_read.addr);
            edge_error_cycle.push_back(cycle);
        end
        if (axi.bvalid === 1'b1 && axi.bready === 1'b1 && axi.bresp[1] === 1'b1 &&
            mem.offered_response != null) begin
            edge_error_addr.push_back(mem.offered_response.addr);
            edge_error_cycle.push_back(cycle);
        end
    end
endtask

// Cycle of the first error response taken inside the range, or -1.
function automatic longint edge_error_taken(gv_error_range range);
    foreach (edge_error_addr[i])
        if (edge_error_addr[i] >= range.base && edge_error_addr[i] < range.base + 40'(range.size))
            return edge_error_cycle[i];
    return -1;
endfunction

function automatic int edge_error_events(int stream);
    return host.error_events.exists(stream) ? host.error_events[stream] : 0;
endfunction

// The error event of a bus-error stop may be read a little after the record.
task automatic edge_wait_error_event(int stream, int seen, string label);
    int waited = 0;
    while (edge_error_events(stream) == seen && waited < 3000) begin
        @(posedge clk);
        waited++;
    end
    check(edge_error_events(stream) == seen + 1,
          $sformatf("stream %0d %s: %0d error events, expected one", stream, label,
                    edge_error_events(stream) - seen));
endtask

task automatic edge_restart(int stream, int cause, string label);
    expect_stop(stream, cause, label);
    board.stop_drained(stream);
    host.enable(stream);
endtask

// One outcome on one stream, ending with the stream enabled and every job
// of it completed.
task automatic edge_step(int stream, int round, inout int frame);
    edge_outcome_e outcome = edge_outcome(stream, round);
    string label = $sformatf("round %0d %s", round, outcome.name());
    gv_job job;
    gv_job behind;
    gv_error_range planted;
    int unsigned value;
    int events = edge_error_events(stream);
    int waited;

    case (outcome)
        EDGE_CLEAN: begin
            host.push(stream, frame++, job);
            jobs_wait_idle(stream, label, 200000);
        end

        // a job pushed behind the error may meet the stop and be refused
        EDGE_READ_ERROR: begin
            host.error_next_source = RESP_SLVERR;
            host.push(stream, frame++, job);
            job.expect_status = 2;
            host.push(stream, frame++, behind, RESP_OKAY, -1, -1, 1);
            behind.expect_status = 4;
            jobs_wait_idle(stream, label, 200000);
            edge_wait_error_event(stream, events, label);
            edge_restart(stream, 2, label);
        end

        EDGE_WRITE_ERROR: begin
            host.error_next_recon = RESP_DECERR;
            host.push(stream, frame++, job);
            job.expect_status = 2;
            jobs_wait_idle(stream, label, 200000);
            edge_wait_error_event(stream, events, label);
            edge_restart(stream, 2, label);
        end

        // The frame may finish before the abort lands, and the job behind
        // it may then be dispatched as well.
        EDGE_ABORT: begin
            host.push(stream, frame++, job);
            job.allow[0] = 1;
            job.allow[3] = 1;
            host.push(stream, frame++, behind);
            behind.allow[0] = 1;
            behind.allow[3] = 1;
            behind.allow[4] = 1;
            jobs_wait_read(job, label, 200000);
            repeat (gv_rng::range(0, 300)) @(posedge clk);
            host.swrite(stream, "GV_S_CMD", reg_const("GV_CMD_ABORT"));
            jobs_wait_idle(stream, label, 200000);
            if (status_count(stream, 3) > 0) edge_aborts_caught++;
            edge_restart(stream, 3, label);
        end

        // The abort is written once the erroneous access has been issued,
        // up to 150 cycles later, so it lands before or after the error
        // response. The frame drains only after that response, so it always
        // gets it and must end BUS_ERROR (interface note, Requests that meet).
        // Only the strict run holds the frame to that.
        EDGE_ERROR_ABORT: begin
            longint issued;
            longint aborted;
            longint taken;
            int errors = status_count(stream, 2);
            if (round % 2 == 0) host.error_next_source = RESP_SLVERR;
            else host.error_next_recon = RESP_DECERR;
            host.push(stream, frame++, job);
            job.expect_status = 2;
            job.allow[3] = 1;
            planted = (round % 2 == 0) ?
                      edge_planted(job.src_y, job.src_y + 40'(job.src_stride * job.height)) :
                      edge_planted(job.rec_y, job.rec_y);
            check(planted != null, $sformatf("stream %0d %s: no error planted", stream, label));
            host.push(stream, frame++, behind, RESP_OKAY, -1, -1, 1);
            behind.expect_status = 4;
            waited = 0;
            while (planted != null && planted.remaining != 0 && waited < 200000) begin
                @(posedge clk);
                waited++;
            end
            check(planted != null && planted.remaining == 0,
                  $sformatf("stream %0d %s: the erroneous access was not issued", stream, label));
            issued = cycle;
            repeat (gv_rng::range(0, 150)) @(posedge clk);
            host.swrite(stream, "GV_S_CMD", reg_const("GV_CMD_ABORT"));
            aborted = cycle;
            jobs_wait_idle(stream, label, 200000);
            repeat (200) @(posedge clk);
            taken = (planted != null) ? edge_error_taken(planted) : -1;
            $display("e2e_edge_slots: stream %0d %s on a %s, issued at %0d, abort answered at %0d, error response taken at %0d, frame ended %s",
                     stream, label, (round % 2 == 0) ? "source read" : "reconstruction write", issued,
                     aborted, taken, status_count(stream, 2) > errors ? "BUS_ERROR" : "ABORTED");
            check(taken >= 0, $sformatf("stream %0d %s: no error response taken", stream, label));
            check(!edge_strict || status_count(stream, 2) == errors + 1,
                  $sformatf("stream %0d %s: the frame took an error response at cycle %0d and did not end BUS_ERROR",
                            stream, label, taken));
            edge_error_aborts++;
            if (edge_error_events(stream) > events) edge_error_aborts_raised++;
            host.sread(stream, "GV_S_STATUS", value);
            check(gv_regs_state(value) == 0 && gv_regs_stop_cause(value) inside {2, 3},
                  $sformatf("stream %0d %s: STATUS %h", stream, label, value));
            edge_stop_causes[gv_regs_stop_cause(value)] =
                edge_stop_causes.exists(gv_regs_stop_cause(value)) ?
                edge_stop_causes[gv_regs_stop_cause(value)] + 1 : 1;
            edge_restart(stream, gv_regs_stop_cause(value), label);
        end
    endcase
endtask

task automatic edge_walk(int stream);
    int frame = 0;
    for (int round = 0; round < EdgeRounds; round++) edge_step(stream, round, frame);
endtask

task automatic test_e2e_edge_slots(bit strict);
    int sizes[EdgeWalkers][2] = '{'{32, 32}, '{48, 32}, '{32, 48}, '{16, 16}, '{64, 32}};
    gv_stream_cfg overflow = clip_cfg(EdgeOverflowStream, 24, 32, 32);
    int frame;
    int unsigned value;

    edge_strict = strict;
    edge_number_tags(7);
    jobs_start_service();
    fork
        edge_watch_errors();
    join_none
    for (int s = 0; s < EdgeWalkers; s++) start_stream(s, clip_cfg(s, 28, sizes[s][0], sizes[s][1]));
    overflow.ring_size = 64;
    start_stream(EdgeOverflowStream, overflow);
    start_stream(EdgeChainStream, clip_cfg(EdgeChainStream, 30, 48, 48));

    edge_walkers_done = 0;
    for (int s = 0; s < EdgeWalkers; s++)
        fork
            automatic int stream = s;
            begin
                edge_walk(stream);
                edge_walkers_done++;
            end
        join_none

    // The other two streams keep jobs queued until the walks end.
    frame = 0;
    while (edge_walkers_done < EdgeWalkers) begin
        if (board.state(EdgeOverflowStream).pending.size() < 2) begin
            gv_job job;
            host.push(EdgeOverflowStream, frame, job);
            job.expect_status = 1;
        end
        if (board.state(EdgeChainStream).pending.size() < 2) push_frame(EdgeChainStream, frame, frame == 0);
        frame++;
        repeat (200) @(posedge clk);
    end
    wait_streams();
    finish_streams();

    for (int s = 0; s < EdgeWalkers; s++) begin
        host.sread(s, "GV_S_CNT_ERROR", value);
        check(value == status_count(s, 2) + status_count(s, 3),
              $sformatf("stream %0d: CNT_ERROR %0d, expected %0d", s, value,
                        status_count(s, 2) + status_count(s, 3)));
    end
    host.sread(EdgeOverflowStream, "GV_S_CNT_OVERFLOW", value);
    check(value == status_count(EdgeOverflowStream, 1) && value > 0,
          $sformatf("CNT_OVERFLOW %0d, expected %0d", value, status_count(EdgeOverflowStream, 1)));
    check(status_count(EdgeChainStream, 0) == board.state(EdgeChainStream).records,
          "the chain stream ended a frame other than DONE");
    check(edge_aborts_caught > 0, "no abort caught a frame in flight");
    $display("e2e_edge_slots: %0d DONE chain frames, %0d OVERFLOW, %0d error aborts (stop cause BUS_ERROR %0d, ABORTED %0d, error event raised %0d)",
             status_count(EdgeChainStream, 0), status_count(EdgeOverflowStream, 1), edge_error_aborts,
             edge_stop_causes.exists(2) ? edge_stop_causes[2] : 0,
             edge_stop_causes.exists(3) ? edge_stop_causes[3] : 0, edge_error_aborts_raised);
endtask

// MACROBLOCK QP AT ITS LIMITS
// Each stream drives the rate control against one end of its QP range, with
// a budget of a few bits or one of 2^24 - 1 bits a frame. The run lists every
// stream with its DQP_MAX in mb_qp.txt, and the test runner then decodes the
// streams and holds every macroblock QP to the job's range and step limit.
function automatic gv_stream_cfg edge_rc_cfg(int stream, int qp, int qp_min, int qp_max, int dqp_max,
                                             bit tiny, bit cbr = 1, bit mb_rc = 1);
    gv_stream_cfg cfg = clip_cfg(stream, qp, 64, 48);
    cfg.cbr = cbr;
    cfg.mb_rc = mb_rc;
    cfg.qp_min = qp_min;
    cfg.qp_max = qp_max;
    cfg.dqp_max = dqp_max;
    cfg.target_bits = tiny ? 64 : 24'hff_ffff;
    cfg.bucket_bits = tiny ? 64 : 32'hffff_ffff;
    cfg.fullness_bits = tiny ? 64 : 0;
    return cfg;
endfunction

task automatic test_e2e_edge_qp();
    gv_stream_cfg cfgs[$];
    bit moves[$];
    int fd;

    cfgs.push_back(edge_rc_cfg(0, 20, 0, 51, 7, 1));        moves.push_back(1);
    cfgs.push_back(edge_rc_cfg(1, 30, 0, 51, 7, 0));        moves.push_back(1);
    cfgs.push_back(edge_rc_cfg(2, 40, 45, 51, 1, 1));       moves.push_back(1);
    cfgs.push_back(edge_rc_cfg(3, 10, 0, 6, 1, 0));         moves.push_back(1);
    cfgs.push_back(edge_rc_cfg(4, 26, 0, 51, 0, 1));        moves.push_back(0);
    cfgs.push_back(edge_rc_cfg(5, 51, 0, 10, 7, 1, 0, 1));  moves.push_back(0);
    cfgs.push_back(edge_rc_cfg(6, 0, 0, 51, 7, 0, 1, 0));   moves.push_back(0);
    cfgs.push_back(edge_rc_cfg(7, 51, 0, 51, 1, 0));        moves.push_back(1);
    cfgs[5].i_qp_offset = 31;
    cfgs[6].i_qp_offset = -32;

    fd = $fopen({board.outdir, "/mb_qp.txt"}, "w");
    if (fd == 0) $fatal(1, "cannot write %s/mb_qp.txt", board.outdir);
    foreach (cfgs[s]) $fwrite(fd, "%0d %0d %0d\n", s, cfgs[s].dqp_max, moves[s]);
    $fclose(fd);

    start_services();
    foreach (cfgs[s]) start_stream(s, cfgs[s]);
    for (int f = 0; f < 4; f++)
        foreach (cfgs[s]) push_frame(s, f, f == 0);
    finish_streams();
    foreach (cfgs[s]) expect_done(s, 4);

    // constant QP 51 with I_QP_OFFSET 31 stays at 51, outside QP_MIN..QP_MAX
    check(board.state(5).qp_seen.size() == 1 && board.state(5).qp_seen.exists(51),
          "AVG_QP left 51 at constant QP 51 with QP_MAX 10");
    foreach (cfgs[s]) begin
        gv_stream_state state = board.state(s);
        if (cfgs[s].cbr)
            foreach (state.qp_seen[qp])
                check(qp >= cfgs[s].qp_min && qp <= cfgs[s].qp_max,
                      $sformatf("stream %0d: AVG_QP %0d outside QP_MIN..QP_MAX", s, qp));
    end
endtask

// COMMIT CHECKS OF THE QP FIELDS
// Rejected cases on stream 0, each reporting RESULT 3 even where a later
// check fails as well. Accepted cases at the limits each take a stream of
// their own, and one IDR of each must come out at the frame QP that the rate
// control gives for its first frame, clip3(QP_MIN, QP_MAX, QP + I_QP_OFFSET)
// with CBR and clip3(0, 51, QP + I_QP_OFFSET) without.
int edge_expect_qp[int];

task automatic edge_commit(int stream, gv_stream_cfg cfg, int expected, string label);
    int result;
    int unsigned value;
    host.commit(stream, cfg, result, expected);
    host.sread(stream, "GV_S_CFG_STATUS", value);
    if (expected == 0)
        check((value & reg_const("GV_CFG_COMMIT_PENDING")) != 0 &&
              (value & reg_const("GV_CFG_GEN_REJECTED")) == 0,
              $sformatf("%s: CFG_STATUS %h after an accepted commit", label, value));
    else
        check((value & reg_const("GV_CFG_COMMIT_PENDING")) == 0 &&
              (value & reg_const("GV_CFG_GEN_REJECTED")) != 0,
              $sformatf("%s: CFG_STATUS %h after a rejected commit", label, value));
    $display("e2e_edge_qp_commit: stream %0d %s, RESULT %0d", stream, label, result);
endtask

task automatic edge_qp_accept(int stream, gv_stream_cfg cfg, string label, int expect_qp);
    gv_job job;
    edge_commit(stream, cfg, 0, label);
    host.enable(stream);
    fork
        host.drain(stream);
    join_none
    host.push(stream, 0, job);
    job.expect_idr = 1;
    edge_expect_qp[stream] = expect_qp;
endtask

task automatic test_e2e_edge_qp_commit();
    gv_stream_cfg base = clip_cfg(0, 28, 16, 16);
    gv_stream_cfg rate;
    gv_stream_cfg cfg;
    gv_job job;
    int result;
    int unsigned value;
    int events;

    start_services();
    rate = base.copy();
    rate.cbr = 1;
    rate.mb_rc = 1;
    rate.target_bits = 2000;
    rate.bucket_bits = 16000;
    rate.fullness_bits = 8000;

    // rejected
    cfg = base.copy(); cfg.qp_min = 52;                        edge_commit(0, cfg, 3, "QP_MIN 52");
    cfg = base.copy(); cfg.qp = 63; cfg.qp_min = 63; cfg.qp_max = 63;
    edge_commit(0, cfg, 3, "QP, QP_MIN and QP_MAX 63");
    cfg = rate.copy(); cfg.qp_max = 52;                        edge_commit(0, cfg, 3, "CBR, QP_MAX 52");
    cfg = rate.copy(); cfg.qp_min = 52; cfg.qp_max = 52;       edge_commit(0, cfg, 3, "CBR, QP_MIN and QP_MAX 52");
    cfg = rate.copy(); cfg.qp_min = 51; cfg.qp_max = 50;       edge_commit(0, cfg, 3, "CBR, QP_MIN 51 above QP_MAX 50");
    cfg = base.copy(); cfg.qp_min = 1; cfg.qp_max = 0;         edge_commit(0, cfg, 3, "constant QP, QP_MIN 1 above QP_MAX 0");
    cfg = rate.copy(); cfg.qp = 52; cfg.target_bits = 0;       edge_commit(0, cfg, 3, "CBR, QP 52 and TARGET 0");
    cfg = base.copy(); cfg.qp = 52; cfg.cqp_offset = 13;       edge_commit(0, cfg, 3, "QP 52 and CQP_OFFSET 13");
    cfg = base.copy(); cfg.qp_max = 52; cfg.ring_size = 96;    edge_commit(0, cfg, 3, "QP_MAX 52 and ring size 96");
    check(host.error_events.exists(0), "no error event for the rejected commits");

    // a job under the last rejection, then the stream takes a commit at the limits
    host.enable(0);
    host.push(0, 0, job, RESP_OKAY, 16, 16);
    job.expect_status = 5;
    host.wait_idle(0);
    host.sread(0, "GV_S_CFG_STATUS", value);
    check((value & reg_const("GV_CFG_GEN_REJECTED")) != 0, $sformatf("CFG_STATUS %h", value));
    cfg = rate.copy(); cfg.qp = 0; cfg.qp_min = 51; cfg.qp_max = 51; cfg.dqp_max = 7;
    events = host.error_events.exists(0) ? host.error_events[0] : 0;

    // the first ring is applied only on a disabled stream
    host.enable(0, 0);
    edge_qp_accept(0, cfg, "CBR, QP 0 under QP_MIN and QP_MAX 51", 51);

    // accepted
    cfg = rate.copy(); cfg.qp = 51; cfg.qp_min = 0; cfg.qp_max = 51; cfg.i_qp_offset = 31;
    edge_qp_accept(1, cfg, "CBR, QP 51 with I_QP_OFFSET 31", 51);
    cfg = base.copy(); cfg.qp = 51; cfg.qp_min = 0; cfg.qp_max = 0;
    edge_qp_accept(2, cfg, "constant QP 51 above QP_MAX 0", 51);
    cfg = rate.copy(); cfg.qp = 28; cfg.qp_min = 0; cfg.qp_max = 0; cfg.dqp_max = 0; cfg.i_qp_offset = -32;
    edge_qp_accept(3, cfg, "CBR, QP_MIN and QP_MAX 0, DQP_MAX 0, I_QP_OFFSET -32", 0);
    cfg = rate.copy(); cfg.qp = 0; cfg.qp_min = 50; cfg.qp_max = 51; cfg.i_qp_offset = -32;
    edge_qp_accept(4, cfg, "CBR, QP_MIN 50 and QP_MAX 51, I_QP_OFFSET -32", 50);
    cfg = base.copy(); cfg.qp = 0; cfg.qp_min = 51; cfg.qp_max = 51; cfg.i_qp_offset = 31;
    edge_qp_accept(5, cfg, "constant QP 0 under QP_MIN 51, I_QP_OFFSET 31", 31);
    cfg = base.copy(); cfg.qp = 51; cfg.qp_min = 51; cfg.qp_max = 51; cfg.i_qp_offset = -32;
    edge_qp_accept(6, cfg, "constant QP 51, I_QP_OFFSET -32", 19);

    finish_streams();
    check((host.error_events.exists(0) ? host.error_events[0] : 0) == events,
          "an accepted commit raised the error event");
    for (int s = 1; s <= 6; s++)
        check(!host.error_events.exists(s), $sformatf("stream %0d: error event", s));
    foreach (edge_expect_qp[s]) begin
        expect_done(s, 1);
        check(board.state(s).qp_seen.size() == 1 && board.state(s).qp_seen.exists(edge_expect_qp[s]),
              $sformatf("stream %0d: AVG_QP is not %0d", s, edge_expect_qp[s]));
    end
endtask

// A BUS ERROR AND AN ABORT OF ONE FRAME
// The abort is written a set number of cycles after the encoder has taken the
// error response of a source read or of a reconstruction write, so the
// bus-error stop has begun before the abort arrives. The frame must end
// BUS_ERROR and raise the error event at every delay. A delay of -1 writes no
// abort. The error kills the frame, so from 100 cycles after its response
// nothing more of the frame may be read or written (its source, its
// reconstruction and the stream's ring).
function automatic longint unsigned edge_bytes_written(gv_job job);
    return job_bytes_written(job) + board.state(job.stream).ring.bytes_written;
endfunction

task automatic test_e2e_edge_error_abort();
    int delays[$] = '{-1, 0, 10, 40, 100, 300, 1500};
    gv_job job;
    gv_error_range planted;
    int unsigned value;
    int frame = 0;
    int failed = 0;

    start_services();
    fork
        edge_watch_errors();
    join_none
    start_stream(0, clip_cfg(0, 28, 32, 64));
    push_frame(0, frame++, 1);
    host.wait_idle(0);

    for (int kind = 0; kind < 2; kind++)
        foreach (delays[d]) begin
            longint taken = -1;
            longint aborted = -1;
            longint unsigned read_at_kill;
            longint unsigned written_at_kill;
            int errors = status_count(0, 2);
            int events = edge_error_events(0);
            int waited = 0;
            string label = $sformatf("%s error, abort %0d cycles after its response",
                                     kind == 0 ? "read" : "write", delays[d]);

            if (kind == 0) host.error_next_source = RESP_SLVERR;
            else host.error_next_recon = RESP_DECERR;
            host.push(0, frame++, job);
            job.expect_status = 2;
            job.allow[3] = 1;
            planted = (kind == 0) ? edge_planted(job.src_y, job.src_y + 40'(job.src_stride * job.height)) :
                                    edge_planted(job.rec_y, job.rec_y);
            while (planted != null && taken < 0 && waited < 40000) begin
                @(posedge clk);
                waited++;
                taken = edge_error_taken(planted);
            end
            check(taken >= 0, $sformatf("%s: no error response taken", label));
            fork
                begin
                    repeat (100) @(posedge clk);
                    read_at_kill = job_bytes_read(job);
                    written_at_kill = edge_bytes_written(job);
                end
                if (delays[d] >= 0) begin
                    repeat (delays[d]) @(posedge clk);
                    host.swrite(0, "GV_S_CMD", reg_const("GV_CMD_ABORT"));
                    aborted = cycle;
                end
            join
            host.wait_idle(0);
            repeat (200) @(posedge clk);
            host.sread(0, "GV_S_STATUS", value);
            $display("e2e_edge_error_abort: %s: error response at cycle %0d, abort answered at %0d, record %s, STOP_CAUSE %0d, %0d error events, %0d bytes read and %0d written from 100 cycles after the error",
                     label, taken, aborted, status_count(0, 2) > errors ? "BUS_ERROR" : "ABORTED",
                     gv_regs_stop_cause(value), edge_error_events(0) - events,
                     job_bytes_read(job) - read_at_kill, edge_bytes_written(job) - written_at_kill);
            if (status_count(0, 2) != errors + 1) failed++;
            check(status_count(0, 2) == errors + 1,
                  $sformatf("%s: the frame took an error response and did not end BUS_ERROR", label));
            check(edge_error_events(0) == events + 1,
                  $sformatf("%s: %0d error events, expected one", label, edge_error_events(0) - events));
            check(job_bytes_read(job) == read_at_kill && edge_bytes_written(job) == written_at_kill,
                  $sformatf("%s: %0d bytes read and %0d written from 100 cycles after the error", label,
                            job_bytes_read(job) - read_at_kill, edge_bytes_written(job) - written_at_kill));
            check(gv_regs_state(value) == 0, $sformatf("%s: STATUS %h", label, value));
            board.stop_drained(0);
            host.enable(0);
        end

    push_frame(0, frame++, 1);
    finish_streams();
    $display("e2e_edge_error_abort: %0d of %0d frames did not end BUS_ERROR", failed, 2 * delays.size());
endtask

// ONE SLOT HANDED FROM STREAM TO STREAM
// With ARREADY held low, a frame of one macroblock is dispatched first and
// three frames of eight macroblocks after it, so the four frame slots are
// held, and a frame of a fourth stream is pushed and must wait. The first
// frame then ends OVERFLOW, BUS_ERROR, ABORTED by an abort or ABORTED by a
// stream reset, and the waiting frame can only take the slot it frees: when
// it is dispatched, STATUS of each long stream still reads IN_FLIGHT, and
// each of them holds one job only. The frame that took the slot then ends
// DONE or in one of the four ways. Every pair of endings is run, and the
// long frames run on as P frames compared with the model.
localparam int EdgeLongStreams = 3;
localparam int EdgeReset = 4;          // ending by CMD.RESET, recorded ABORTED
localparam int EdgePairs = 20;

function automatic string edge_ending_name(int ending);
    return (ending == EdgeReset) ? "RESET" : status_name(ending);
endfunction

// Stream of each role: the frame that frees the slot, or the one that takes
// it, with a 64-byte ring for OVERFLOW.
function automatic int edge_role_stream(bit second, int ending);
    if (ending == 1) return second ? 6 : 5;
    return second ? 4 : 0;
endfunction

function automatic bit edge_in_flight(int unsigned status);
    return (status & reg_const("GV_STATUS_IN_FLIGHT")) != 0;
endfunction

task automatic edge_wait_dispatch(int stream, string label);
    int unsigned value;
    int waited = 0;
    do begin
        host.sread(stream, "GV_S_STATUS", value);
        waited++;
    end while (!edge_in_flight(value) && board.state(stream).pending.size() > 0 && waited < 20000);
    check(edge_in_flight(value) || board.state(stream).pending.size() == 0,
          $sformatf("%s: stream %0d not dispatched", label, stream));
endtask

task automatic edge_push_short(int stream, int ending, inout int frame, output gv_job job);
    if (ending == 2) host.error_next_source = RESP_SLVERR;
    host.push(stream, frame++, job);
    job.expect_status = (ending == 0) ? -1 : (ending == EdgeReset) ? 3 : ending;
endtask

task automatic edge_stop_short(int stream, int ending);
    if (ending == 3) host.swrite(stream, "GV_S_CMD", reg_const("GV_CMD_ABORT"));
    if (ending == EdgeReset) host.swrite(stream, "GV_S_CMD", reg_const("GV_CMD_RESET"));
endtask

task automatic edge_restart_short(int stream, int ending, string label);
    if (ending >= 2) begin
        jobs_wait_idle(stream, label, 200000);
        if (ending == EdgeReset) board.stream_reset(stream);
        edge_restart(stream, ending == 2 ? 2 : 3, label);
    end
endtask

task automatic test_e2e_edge_handover();
    gv_job long_jobs[EdgeLongStreams];
    gv_job first;
    gv_job second;
    gv_stream_cfg tiny;
    int frames[7] = '{default: 0};
    int handovers = 0;

    jobs_start_service();
    edge_number_tags(7);
    for (int s = 1; s <= EdgeLongStreams; s++) start_stream(s, clip_cfg(s, 28, 64, 32));
    start_stream(0, clip_cfg(0, 28, 16, 16));
    start_stream(4, clip_cfg(4, 28, 16, 16));
    for (int s = 5; s <= 6; s++) begin
        tiny = clip_cfg(s, 24, 16, 16);
        tiny.ring_size = 64;
        start_stream(s, tiny);
    end

    for (int ending_first = 1; ending_first <= EdgeReset; ending_first++)
        for (int ending_second = 0; ending_second <= EdgeReset; ending_second++) begin
            int stream_first = edge_role_stream(0, ending_first);
            int stream_second = edge_role_stream(1, ending_second);
            string label = $sformatf("%s then %s", edge_ending_name(ending_first),
                                     edge_ending_name(ending_second));
            int unsigned value;
            bit held = 1;

            // no ring pointer write of the host may meet a stream reset
            jobs_wait_drained(stream_first);
            jobs_wait_drained(stream_second);

            // four frames dispatched and one waiting
            mem.hold_arready = 1;
            edge_push_short(stream_first, ending_first, frames[stream_first], first);
            edge_wait_dispatch(stream_first, label);
            for (int s = 1; s <= EdgeLongStreams; s++) begin
                host.push(s, frames[s]++, long_jobs[s - 1]);
                edge_wait_dispatch(s, label);
            end
            edge_push_short(stream_second, ending_second, frames[stream_second], second);
            repeat (300) @(posedge clk);
            host.sread(stream_second, "GV_S_STATUS", value);
            check(!edge_in_flight(value) && gv_regs_jobs_queued(value) == 1,
                  $sformatf("%s: stream %0d STATUS %h with every slot held", label, stream_second, value));
            host.sread(stream_first, "GV_S_STATUS", value);
            check(edge_in_flight(value), $sformatf("%s: stream %0d STATUS %h before its frame ends", label,
                                                   stream_first, value));

            // the first frame ends, and the waiting one takes its slot
            edge_stop_short(stream_first, ending_first);
            mem.hold_arready = 0;
            edge_wait_dispatch(stream_second, label);
            for (int s = 1; s <= EdgeLongStreams; s++) begin
                host.sread(s, "GV_S_STATUS", value);
                if (!edge_in_flight(value)) held = 0;
            end
            check(held, $sformatf("%s: a long frame ended before stream %0d was dispatched", label,
                                  stream_second));
            if (held) handovers++;
            edge_stop_short(stream_second, ending_second);

            edge_restart_short(stream_first, ending_first, label);
            edge_restart_short(stream_second, ending_second, label);
            wait_streams();
            $display("e2e_edge_handover: %s, stream %0d to stream %0d", label, stream_first, stream_second);
        end

    for (int s = 1; s <= EdgeLongStreams; s++) push_frame(s, frames[s]++);
    finish_streams();
    check(handovers == EdgePairs, $sformatf("%0d of %0d handovers shown", handovers, EdgePairs));
    for (int s = 1; s <= EdgeLongStreams; s++)
        check(status_count(s, 0) == EdgePairs + 1,
              $sformatf("stream %0d: %0d frames DONE, expected %0d", s, status_count(s, 0), EdgePairs + 1));
endtask
