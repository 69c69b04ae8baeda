// RESET TESTS

// Every stream page must read its reset values.
task automatic check_reset_values(int stream);
    int unsigned value;
    string names[$] = '{"GV_S_ENABLE", "GV_S_PROGRESS", "GV_S_RING_WR_PTR", "GV_S_CNT_DONE",
                         "GV_S_CNT_ERROR", "GV_S_CNT_BYTES", "GV_S_REF", "GV_S_CPL_HEAD",
                         "GV_S_CMD"};
    host.sread(stream, "GV_S_STATUS", value);
    check(value == reg_const("GV_STATUS_IDR_PENDING"),
          $sformatf("stream %0d STATUS %h after reset", stream, value));
    host.sread(stream, "GV_S_CFG_STATUS", value);
    check(value == reg_const("GV_CFG_GEN_REJECTED"),
          $sformatf("stream %0d CFG_STATUS %h after reset", stream, value));
    foreach (names[i]) begin
        string name = names[i];
        host.sread(stream, name, value);
        check(value == 0, $sformatf("stream %0d %s = %h after reset", stream, name, value));
    end
endtask

// Enables the stream and pushes one job under the generation left by reset.
// The job must complete CONFIG_ERROR, and the test checks that it made no
// memory access.
task automatic push_uncommitted(int stream, int frame);
    gv_stream_state s = board.state(stream);
    gv_job job;
    if (s.cfg == null) s.cfg = clip_cfg(stream, 28, 32, 32);
    host.enable(stream);
    host.push(stream, frame, job, RESP_OKAY, 32, 32);
    job.expect_status = reg_const("GV_ST_CONFIG_ERROR");
    check(job.gen == 0, $sformatf("stream %0d pushed under GEN %0d after reset", stream, job.gen));
endtask

// One job on every stream before the first COMMIT after reset.
task automatic push_all_uncommitted(int streams, int frame, string when);
    int config_error = reg_const("GV_ST_CONFIG_ERROR");
    int reads = mem.read_bursts;
    int writes = mem.write_bursts;
    int earlier[int];
    for (int s = 0; s < streams; s++) begin
        gv_stream_state state = board.state(s);
        earlier[s] = state.status_count.exists(config_error) ? state.status_count[config_error] : 0;
        push_uncommitted(s, frame);
    end
    for (int s = 0; s < streams; s++) host.wait_idle(s);
    check(mem.read_bursts == reads && mem.write_bursts == writes,
          $sformatf("%s: jobs without a COMMIT made %0d reads and %0d writes", when,
                    mem.read_bursts - reads, mem.write_bursts - writes));
    for (int s = 0; s < streams; s++) begin
        gv_stream_state state = board.state(s);
        int count = state.status_count.exists(config_error) ? state.status_count[config_error] : 0;
        check(count == earlier[s] + 1, $sformatf("%s: stream %0d has %0d new CONFIG_ERROR records",
                                                when, s, count - earlier[s]));
        host.enable(s, 0);
    end
endtask

task automatic commit_and_enable(int stream, gv_stream_cfg cfg);
    int result;
    host.commit(stream, cfg, result, 0);
    host.enable(stream);
endtask

// PUSH WITHOUT A COMMIT
// The first pass runs on the random start state, the second after a block
// reset that lands while a frame is encoded, when every configuration word
// of stream 0 holds a real configuration.
task automatic test_e2e_push_uncommitted();
    gv_stream_cfg cfg = clip_cfg(0, 28, 64, 48);
    int unsigned caps;
    int unsigned value;
    int streams;
    int done_before;

    host.read_reg(reg_const("GV_REG_CAPS"), caps, RESP_OKAY, "CAPS");
    streams = gv_regs_caps_streams(caps);
    for (int s = 1; s < streams; s++) begin
        host.clip_path[s] = host.clip_path[0];
        host.clip_width[s] = host.clip_width[0];
        host.clip_height[s] = host.clip_height[0];
        host.clip_frames[s] = host.clip_frames[0];
    end
    start_services();
    for (int s = 0; s < streams; s++) check_reset_values(s);
    push_all_uncommitted(streams, 0, "after power-on");

    // real frames, the second one in flight at the reset
    commit_and_enable(0, cfg);
    for (int f = 1; f < 4; f++) push_frame(0, f, f == 1);
    while (board.state(0).done_frames < 1) @(posedge clk);
    do begin
        @(posedge clk);
        host.sread(0, "GV_S_PROGRESS", value);
    end while ((value & 32'h3fff) < 4);
    done_before = board.state(0).done_frames;
    host.epoch++;
    apply_reset(ResetMinCycles);

    for (int s = 0; s < streams; s++) check_reset_values(s);
    host.enable_irq(32'hffff_ffff);
    push_all_uncommitted(streams, 4, "after a block reset");

    commit_and_enable(0, cfg);
    for (int f = 5; f < 7; f++) push_frame(0, f, f == 5);
    finish_streams();
    check(board.state(0).done_frames == done_before + 2,
          $sformatf("%0d frames DONE after the reset, expected 2",
                    board.state(0).done_frames - done_before));
endtask

// RESET WITH ACCESSES PENDING ON BOTH PORTS
// The reset lands while the memory model holds reads and writes of the
// encoder and while one register access is in one of these states:
//   0: a write accepted, its response owed,
//   1: a write response offered and held by BREADY low,
//   2: a read accepted, its data owed,
//   3: a write response held as in 1, while the encoder has a write burst
//      open (its address waiting for AWREADY, or its data beats owed).
// The pulse is width cycles long. A register access is presented in the
// first cycle after it, and the cycle in which the slave accepts it is
// returned, counted from 1.
task automatic reset_with_access_pending(int kind, output int accepted_after,
                                         input int width = ResetMinCycles);
    bit [15:0] skip_addr = 16'(host.sreg(2, "GV_S_CFG_SKIP"));
    bit [15:0] irq_addr = 16'(reg_const("GV_REG_IRQ_ENABLE"));
    bit [15:0] id_addr = 16'(reg_const("GV_REG_ID"));
    bit [31:0] data;
    bit [1:0] resp;
    bit fired = 0;
    bit burst_open = 0;
    int attempts = 0;
    int idle = 0;
    int saved_delay = master.response_delay_max;

    host.epoch++;
    host.service.get();
    master.bus.get();
    while (!fired && attempts < 400 && idle < 20000) begin
        bit access_done = 0;
        attempts++;
        while (!(mem.reads.size() > 0 && mem.writes.size() + mem.responses.size() > 0) &&
               idle < 20000) begin
            @(posedge clk);
            idle++;
        end
        if (kind == 1 || kind == 3) master.response_delay_max = 400;
        fork
            begin
                case (kind)
                    0: master.write_held(skip_addr, 32'h0000_0155, resp, 4'hf, 0);
                    1, 3: master.write_held(skip_addr, 32'h0000_0255, resp);
                    default: master.read_held(id_addr, data, resp, 0);
                endcase
                access_done = 1;
            end
            begin
                bit aw_seen = 0;
                bit w_seen = 0;
                bit hit = 0;
                while (!access_done && !hit) begin
                    @(negedge clk);
                    if (access_done) break;
                    aw_seen |= axil.awvalid && axil.awready;
                    w_seen |= axil.wvalid && axil.wready;
                    case (kind)
                        0: hit = aw_seen && w_seen;
                        1: hit = axil.bvalid && !axil.bready;
                        2: hit = axil.arvalid && axil.arready;
                        default: hit = axil.bvalid && !axil.bready &&
                                      (mem.writes.size() > 0 || (axi.awvalid && !axi.awready));
                    endcase
                    hit &= mem.reads.size() > 0 && mem.writes.size() + mem.responses.size() > 0;
                end
                // The pin falls at this falling edge, so the reset is taken at the next
                // rising edge with the accesses just seen still pending.
                if (hit) begin
                    burst_open = mem.writes.size() > 0 || (axi.awvalid && !axi.awready);
                    rst_n <= 0;
                    fired = 1;
                    repeat (width) @(posedge clk);
                    board.reset_all();
                    rst_n <= 1;
                end
            end
        join
        master.response_delay_max = saved_delay;
    end

    // The join can end inside the master's thread at the edge that takes a
    // one-cycle reset, before the memory model has taken that edge in its own
    // thread. Its reset figures are read at the falling edge after it.
    @(negedge clk);
    check(fired, $sformatf("reset case %0d: no reset landed on a pending access in %0d attempts",
                           kind, attempts));
    check(master.cut_by_reset, $sformatf("reset case %0d: the pending access was not abandoned",
                                         kind));
    $display("%s: case %0d reset %0d cycles low, %0d reads and %0d writes pending, %0d owing data, write burst open %0d",
             test_name, kind, width, mem.reset_reads, mem.reset_writes, mem.reset_write_data,
             burst_open);
    check(mem.reset_reads > 0 && mem.reset_writes > 0,
          $sformatf("reset case %0d: %0d reads and %0d writes pending at the reset", kind,
                    mem.reset_reads, mem.reset_writes));
    if (kind == 3) check(burst_open, "reset case 3: no write burst open at the reset");

    // first cycle after reset
    accepted_after = 0;
    fork
        case (kind)
            0: master.write_held(irq_addr, 32'hffff_ffff, resp, 4'hf, 0);
            1, 3: master.read_held(id_addr, data, resp, 0);
            default: master.write_held(skip_addr, 32'h0000_0355, resp, 4'hf, 0);
        endcase
        while (accepted_after < 5000) begin
            @(posedge clk);
            accepted_after++;
            if ((axil.awvalid && axil.awready) || (axil.arvalid && axil.arready)) break;
        end
    join
    check(resp == RESP_OKAY && !master.cut_by_reset,
          $sformatf("reset case %0d: access in the first cycle after reset answered %0d", kind,
                    resp));
    if (kind == 1 || kind == 3)
        check(data == reg_const("GV_ID_VALUE"), $sformatf("ID %h in the first cycle after reset",
                                                          data));
    master.bus.put();
    host.service.put();

    if (kind == 0) begin
        int unsigned value;
        host.read_reg(irq_addr, value, RESP_OKAY, "IRQ_ENABLE");
        check(value == 32'hffff_ffff, $sformatf("IRQ_ENABLE %h after a write in the first cycle",
                                                value));
    end
    if (kind == 2) begin
        int unsigned value;
        host.read_reg(skip_addr, value, RESP_OKAY, "CFG_SKIP");
        check(value == 32'h0000_0355, $sformatf("CFG_SKIP %h after a write in the first cycle",
                                                value));
    end
    $display("%s: case %0d access accepted in cycle %0d after reset", test_name, kind,
             accepted_after);
endtask

// A second pulse comes a few cycles after the first one ends, up to the
// cycle in which the ports open, so the read presented after the first
// pulse still waits for ARREADY or for its data. It must be abandoned, and
// a read presented after the second pulse must wait for the ports to open
// again. Both pulses are width cycles long.
task automatic reset_while_closed(int gap, int width = ResetMinCycles);
    bit [15:0] id_addr = 16'(reg_const("GV_REG_ID"));
    bit [31:0] data;
    bit [1:0] resp;
    int accepted_after = 0;

    host.epoch++;
    host.service.get();
    master.bus.get();
    @(posedge clk);
    rst_n <= 0;
    repeat (width) @(posedge clk);
    rst_n <= 1;
    fork
        master.read_held(id_addr, data, resp, 0);
        begin
            repeat (gap) @(posedge clk);
            rst_n <= 0;
            repeat (width) @(posedge clk);
            board.reset_all();
            rst_n <= 1;
        end
    join
    check(master.cut_by_reset,
          $sformatf("read cut by a second reset %0d cycles after the first was not abandoned", gap));

    fork
        master.read_held(id_addr, data, resp, 0);
        while (accepted_after < 5000) begin
            @(posedge clk);
            accepted_after++;
            if (axil.arvalid && axil.arready) break;
        end
    join
    check(resp == RESP_OKAY && data == reg_const("GV_ID_VALUE") && accepted_after >= ResetOpenCycles,
          $sformatf("ID read after two resets %0d cycles apart: %h resp %0d, accepted in cycle %0d",
                    gap, data, resp, accepted_after));
    $display("%s: second reset %0d cycles after the first, read accepted in cycle %0d", test_name,
             gap, accepted_after);
    master.bus.put();
    host.service.put();
endtask

// Two streams encode while four resets of the minimum width land on
// pending accesses. Frames pushed after each reset are compared with the
// model. The rings hold every frame of the test, so the host never writes a
// read pointer that could meet a reset.
task automatic test_e2e_reset_pending();
    gv_stream_cfg cfg[2];
    int frame = 0;
    int accepted_after;

    cfg[0] = clip_cfg(0, 28, 64, 48);
    cfg[1] = clip_cfg(1, 30, 64, 48);
    start_services();
    for (int round = 0; round < 5; round++) begin
        int done_before = board.state(0).done_frames;
        if (round > 0) host.enable_irq(32'hffff_ffff);
        for (int s = 0; s < 2; s++) commit_and_enable(s, cfg[s]);
        for (int f = 0; f < 3; f++) begin
            push_frame(0, frame + f, f == 0);
            push_frame(1, frame + f, f == 0);
        end
        frame += 3;
        if (round == 4) break;
        while (board.state(0).done_frames == done_before) @(posedge clk);
        reset_with_access_pending(round, accepted_after);
        check(accepted_after >= ResetOpenCycles,
              $sformatf("reset case %0d: register access accepted in cycle %0d after reset, before cycle %0d",
                        round, accepted_after, ResetOpenCycles));
        for (int s = 0; s < 3; s++) check_reset_values(s);
        if (round == 3)
            for (int gap = 1; gap <= ResetOpenCycles; gap++) reset_while_closed(gap);
    end
    finish_streams();
    check(master.abandoned == 4 + ResetOpenCycles,
          $sformatf("%0d register accesses abandoned, expected %0d", master.abandoned,
                    4 + ResetOpenCycles));
endtask

// SHORT RESET PULSES
// Power-on pulse of a test, in cycles with rst_n low, or 0 for the usual
// 16 cycles.
function automatic int power_on_pulse(string name);
    case (name)
        "e2e_reset_pulse1": return 1;
        "e2e_reset_pulse2": return 2;
        default: return 0;
    endcase
endfunction

task automatic check_global_reset_values(bit irq_enable_written);
    int unsigned value;
    host.read_reg(reg_const("GV_REG_ID"), value, RESP_OKAY, "ID");
    check(value == reg_const("GV_ID_VALUE"), $sformatf("ID %h after reset", value));
    host.read_reg(reg_const("GV_REG_CAPS"), value, RESP_OKAY, "CAPS");
    check(gv_regs_caps_streams(value) == BuildStreams &&
          ((value & reg_const("GV_CAPS_INTER_ENABLE")) != 0) == BuildInter &&
          gv_regs_caps_job_slots(value) == 4 && gv_regs_caps_frame_slots(value) == 4,
          $sformatf("CAPS %h after reset", value));
    host.read_reg(reg_const("GV_REG_IRQ_STATUS"), value, RESP_OKAY, "IRQ_STATUS");
    check(value == 0, $sformatf("IRQ_STATUS %h after reset", value));
    if (irq_enable_written) return;
    host.read_reg(reg_const("GV_REG_IRQ_ENABLE"), value, RESP_OKAY, "IRQ_ENABLE");
    check(value == 0, $sformatf("IRQ_ENABLE %h after reset", value));
endtask

// Every register of a stream page against its reset value. CFG_SKIP is left
// out where the access in the first cycle after the reset wrote it.
task automatic check_page_reset_values(int stream, bit cfg_skip_written = 0);
    int unsigned value;
    string names[$] = '{"GV_S_ENABLE", "GV_S_CMD", "GV_S_PROGRESS", "GV_S_CFG_SIZE", "GV_S_CFG_SEQ",
                         "GV_S_CFG_DBF", "GV_S_CFG_RC", "GV_S_CFG_RC_LIMIT", "GV_S_CFG_TARGET",
                         "GV_S_CFG_BUCKET", "GV_S_CFG_FULLNESS", "GV_S_CFG_SLICE", "GV_S_CFG_SKIP",
                         "GV_S_CFG_IDR_PERIOD", "GV_S_CFG_RING_BASE_LO", "GV_S_CFG_RING_BASE_HI",
                         "GV_S_CFG_RING_SIZE", "GV_S_JOB_SRC_Y_LO", "GV_S_JOB_SRC_Y_HI",
                         "GV_S_JOB_SRC_UV_LO", "GV_S_JOB_SRC_UV_HI", "GV_S_JOB_SRC_STRIDE",
                         "GV_S_JOB_REC_Y_LO", "GV_S_JOB_REC_Y_HI", "GV_S_JOB_REC_UV_LO",
                         "GV_S_JOB_REC_UV_HI", "GV_S_JOB_TAG", "GV_S_JOB_PUSH", "GV_S_CPL_HEAD",
                         "GV_S_CPL_BYTES", "GV_S_CPL_OFFSET", "GV_S_CPL_INFO", "GV_S_CPL_REF_TAG",
                         "GV_S_CPL_POP", "GV_S_RING_RD_PTR", "GV_S_RING_WR_PTR", "GV_S_CNT_DONE",
                         "GV_S_CNT_OVERFLOW", "GV_S_CNT_ERROR", "GV_S_CNT_BYTES", "GV_S_REF"};
    host.sread(stream, "GV_S_STATUS", value);
    check(value == reg_const("GV_STATUS_IDR_PENDING"),
          $sformatf("stream %0d STATUS %h after reset", stream, value));
    host.sread(stream, "GV_S_CFG_STATUS", value);
    check(value == reg_const("GV_CFG_GEN_REJECTED"),
          $sformatf("stream %0d CFG_STATUS %h after reset", stream, value));
    foreach (names[i]) begin
        string name = names[i];
        if (cfg_skip_written && name == "GV_S_CFG_SKIP") continue;
        host.sread(stream, name, value);
        check(value == 0, $sformatf("stream %0d %s = %h after reset", stream, name, value));
    end
endtask

// The power-on pulse is width cycles long, and the test starts in the first
// cycle with rst_n high. An ID read presented there must be taken in the
// cycle the ports open. Two streams then encode while four pulses of the
// same width land on pending accesses as in e2e_reset_pending, each followed
// by an access in its first cycle and the reset values of every register,
// and five pairs of pulses cut an ID read before the ports open.
task automatic test_e2e_reset_pulse(int width);
    bit [15:0] id_addr = 16'(reg_const("GV_REG_ID"));
    bit [31:0] data;
    bit [1:0] resp;
    int unsigned caps;
    int streams;
    int accepted_after = 0;
    int frame = 0;
    gv_stream_cfg cfg[2];

    check(power_on_pulse(test_name) == width,
          $sformatf("power-on pulse of %0d cycles, expected %0d", power_on_pulse(test_name), width));

    // power-on
    fork
        master.read(id_addr, data, resp, 0);
        while (accepted_after < 5000) begin
            @(posedge clk);
            accepted_after++;
            if (axil.arvalid && axil.arready) break;
        end
    join
    check(resp == RESP_OKAY && data == reg_const("GV_ID_VALUE"),
          $sformatf("ID read in cycle 1 after power-on: %h resp %0d", data, resp));
    check(accepted_after == ResetOpenCycles,
          $sformatf("ID read in cycle 1 after power-on taken in cycle %0d, expected %0d",
                    accepted_after, ResetOpenCycles));
    $display("%s: power-on pulse %0d cycles, ID read taken in cycle %0d", test_name, width,
             accepted_after);

    check_global_reset_values(0);
    host.read_reg(reg_const("GV_REG_CAPS"), caps, RESP_OKAY, "CAPS");
    streams = gv_regs_caps_streams(caps);
    for (int s = 0; s < streams; s++) check_page_reset_values(s);

    // mid-traffic pulses
    cfg[0] = clip_cfg(0, 28, 64, 48);
    cfg[1] = clip_cfg(1, 30, 64, 48);
    start_services();
    for (int round = 0; round < 5; round++) begin
        int done_before = board.state(0).done_frames;
        if (round > 0) host.enable_irq(32'hffff_ffff);
        for (int s = 0; s < 2; s++) commit_and_enable(s, cfg[s]);
        for (int f = 0; f < 3; f++) begin
            push_frame(0, frame + f, f == 0);
            push_frame(1, frame + f, f == 0);
        end
        frame += 3;
        if (round == 4) break;
        while (board.state(0).done_frames == done_before) @(posedge clk);
        reset_with_access_pending(round, accepted_after, width);
        check(accepted_after == ResetOpenCycles,
              $sformatf("reset case %0d: access in cycle 1 after a %0d-cycle pulse taken in cycle %0d, expected %0d",
                        round, width, accepted_after, ResetOpenCycles));
        check_global_reset_values(round == 0);
        for (int s = 0; s < streams; s++) check_page_reset_values(s, round == 2 && s == 2);
        if (round == 3)
            for (int gap = 1; gap <= ResetOpenCycles; gap++) reset_while_closed(gap, width);
    end
    finish_streams();
    check(master.abandoned == 4 + ResetOpenCycles,
          $sformatf("%0d register accesses abandoned, expected %0d", master.abandoned,
                    4 + ResetOpenCycles));
    for (int s = 0; s < 2; s++)
        check(board.state(s).done_since_reset == 3,
              $sformatf("stream %0d: %0d frames DONE after the last reset, expected 3", s,
                        board.state(s).done_since_reset));
endtask
