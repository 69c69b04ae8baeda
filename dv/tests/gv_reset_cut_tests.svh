// RESETS THAT CUT A MASTER ACCESS

localparam int CutWaitCycles = 50000;    // longest wait for the held access
localparam int CutDelayMax = 4000;       // random start of the hold into the next frames

// port watch, restarted at every cut
bit     cut_watch_on;
bit     cut_pushed;          // the first push after the cut has started
int     cut_aw_presented;
int     cut_ar_taken;
int     cut_bursts_written;

// Valids and readies of both ports and irq that are not low at this edge
function automatic string cut_open_signals();
    string names = "";
    if (axi.awvalid !== 1'b0) names = {names, " AWVALID"};
    if (axi.wvalid !== 1'b0) names = {names, " WVALID"};
    if (axi.arvalid !== 1'b0) names = {names, " ARVALID"};
    if (axi.bready !== 1'b0) names = {names, " BREADY"};
    if (axi.rready !== 1'b0) names = {names, " RREADY"};
    if (axil.awready !== 1'b0) names = {names, " s_axil_awready"};
    if (axil.wready !== 1'b0) names = {names, " s_axil_wready"};
    if (axil.arready !== 1'b0) names = {names, " s_axil_arready"};
    if (axil.bvalid !== 1'b0) names = {names, " s_axil_bvalid"};
    if (axil.rvalid !== 1'b0) names = {names, " s_axil_rvalid"};
    if (axil.irq !== 1'b0) names = {names, " irq"};
    return names;
endfunction

// After a cut every stream is disabled and holds no job, so the master must
// not drive a valid before the next push. A W beat before the first new
// address is presented, or a response before the first new burst or read,
// would belong to the cut access. A beat may be taken before its address,
// because the master offers it with the address. Each cut reports its first
// fault only.
task automatic cut_watch();
    forever begin
        string fault = "";
        bit master_valid;
        @(posedge clk);
        if (!cut_watch_on || rst_n !== 1'b1) continue;
        master_valid = axi.awvalid !== 1'b0 || axi.wvalid !== 1'b0 || axi.arvalid !== 1'b0;
        if (master_valid && !cut_pushed)
            fault = $sformatf("master valid with no job pushed since the cut (AW %b, W %b, AR %b)",
                              axi.awvalid, axi.wvalid, axi.arvalid);
        if (axi.awvalid === 1'b1) cut_aw_presented++;
        if (axi.arvalid === 1'b1 && axi.arready === 1'b1) cut_ar_taken++;
        if (axi.wvalid === 1'b1 && axi.wready === 1'b1) begin
            if (cut_aw_presented == 0) fault = "W beat taken before any AW presented since the cut";
            if (axi.wlast === 1'b1) cut_bursts_written++;
        end
        if (axi.bvalid === 1'b1 && cut_bursts_written == 0)
            fault = "write response offered before any burst since the cut";
        if (axi.rvalid === 1'b1 && cut_ar_taken == 0)
            fault = "read data offered before any read since the cut";
        if (fault != "") begin
            check(0, $sformatf("cycle %0d: %s", cycle, fault));
            cut_watch_on = 0;
        end
    end
endtask

// The access of the channel waits for its ready. For W the burst has taken
// the beats the hold asks for and owes more.
function automatic bit cut_waiting(int channel);
    case (channel)
        0: return axi.awvalid === 1'b1 && axi.awready === 1'b0;
        1: return axi.wvalid === 1'b1 && axi.wready === 1'b0 &&
                  mem.mid_burst(mem.hold_wready_beat);
        default: return axi.arvalid === 1'b1 && axi.arready === 1'b0;
    endcase
endfunction

function automatic string cut_access_text(int channel);
    case (channel)
        0: return $sformatf("AW id %0d addr %h len %0d", axi.awid, axi.awaddr, axi.awlen);
        1: return $sformatf("write id %0d addr %h at beat %0d of %0d", mem.writes[0].id,
                            mem.writes[0].addr, mem.writes[0].beat, mem.writes[0].len + 1);
        default: return $sformatf("AR id %0d addr %h len %0d", axi.arid, axi.araddr, axi.arlen);
    endcase
endfunction

// Commits both streams, enables them and pushes count frames on each.
task automatic cut_encode(gv_stream_cfg cfg[2], inout int frame, input int count);
    int result;
    for (int s = 0; s < 2; s++) begin
        host.commit(s, cfg[s], result, 0);
        host.enable(s);
    end
    cut_pushed = 1;
    for (int f = 0; f < count; f++)
        for (int s = 0; s < 2; s++) push_frame(s, frame + f, f == 0);
    frame += count;
endtask

// The memory model holds the channel's ready low until the master has an
// access waiting for it at an edge, and rst_n then falls for width cycles.
// A W burst is held after as many beats as the pulse is wide. An ID read
// presented in the first cycle after the pulse must be taken in the cycle the
// ports open, and every valid and ready of both ports must stay low until
// then. reached is 0 if no access came to wait within CutWaitCycles.
task automatic cut_access(int channel, int width, string label, output bit reached);
    string ready_names[3] = '{"AWREADY", "WREADY", "ARREADY"};
    bit [15:0] id_addr = 16'(reg_const("GV_REG_ID"));
    bit [31:0] data;
    bit [1:0] resp;
    string access;
    longint cut_cycle;
    int waited = 0;
    int held = 0;
    int accepted = 0;

    host.epoch++;
    host.service.get();
    master.bus.get();
    case (channel)
        0: mem.hold_awready = 1;
        1: mem.hold_wready_beat = width;
        default: mem.hold_arready = 1;
    endcase
    while (held < 2 && waited < CutWaitCycles) begin
        @(negedge clk);
        waited++;
        held = cut_waiting(channel) ? held + 1 : 0;
    end
    reached = held == 2;
    if (!reached) begin
        mem.release_holds();
        master.bus.put();
        host.service.put();
        check(0, $sformatf("%s: no access waited for %s within %0d cycles", label,
                           ready_names[channel], CutWaitCycles));
        return;
    end

    // pulse
    access = cut_access_text(channel);
    cut_cycle = cycle;
    cut_watch_on = 0;
    rst_n <= 0;
    mem.release_holds();
    for (int low = 1; low <= width; low++) begin
        @(posedge clk);
        if (cut_open_signals() != "")
            check(0, $sformatf("%s: edge %0d with rst_n low:%s", label, low, cut_open_signals()));
    end
    board.reset_all();
    rst_n <= 1;
    cut_pushed = 0;
    cut_aw_presented = 0;
    cut_ar_taken = 0;
    cut_bursts_written = 0;
    cut_watch_on = 1;

    // ID read from cycle 1
    fork
        master.read_held(id_addr, data, resp, 0);
        while (accepted < 5000) begin
            @(posedge clk);
            accepted++;
            if (accepted < ResetOpenCycles && cut_open_signals() != "")
                check(0, $sformatf("%s: cycle %0d after the pulse:%s", label, accepted,
                                   cut_open_signals()));
            if (axil.arvalid === 1'b1 && axil.arready === 1'b1) break;
        end
    join
    check(resp == RESP_OKAY && !master.cut_by_reset && data == reg_const("GV_ID_VALUE"),
          $sformatf("%s: ID read from cycle 1 answered %0d with %h", label, resp, data));
    check(accepted == ResetOpenCycles,
          $sformatf("%s: ID read from cycle 1 taken in cycle %0d, expected %0d", label, accepted,
                    ResetOpenCycles));
    master.bus.put();
    host.service.put();
    $display("%s: %0d-cycle pulse at cycle %0d cut %s waiting for %s, ID read taken in cycle %0d",
             label, width, cut_cycle, access, ready_names[channel], accepted);
endtask

// Reset values of the registers the test uses, read once the ports are open.
task automatic cut_check_registers(string label);
    int unsigned value;
    host.read_reg(reg_const("GV_REG_IRQ_ENABLE"), value, RESP_OKAY, "IRQ_ENABLE");
    check(value == 0, $sformatf("%s: IRQ_ENABLE %h after the pulse", label, value));
    host.read_reg(reg_const("GV_REG_IRQ_STATUS"), value, RESP_OKAY, "IRQ_STATUS");
    check(value == 0, $sformatf("%s: IRQ_STATUS %h after the pulse", label, value));
    for (int s = 0; s < 2; s++) begin
        host.sread(s, "GV_S_STATUS", value);
        check(value == reg_const("GV_STATUS_IDR_PENDING"),
              $sformatf("%s: stream %0d STATUS %h after the pulse", label, s, value));
        host.sread(s, "GV_S_CFG_STATUS", value);
        check(value == reg_const("GV_CFG_GEN_REJECTED"),
              $sformatf("%s: stream %0d CFG_STATUS %h after the pulse", label, s, value));
        host.sread(s, "GV_S_RING_WR_PTR", value);
        check(value == 0, $sformatf("%s: stream %0d RING_WR_PTR %h after the pulse", label, s,
                                    value));
    end
endtask

// Two 64x48 streams encode an IDR and a P frame, and with two more frames of
// each in flight a pulse of 1, 2 or 3 cycles cuts an access waiting for
// AWREADY, for WREADY in the middle of a burst, or for ARREADY. The hold
// starts at a random cycle of those frames. Each of the nine cases runs
// under the throughput and the harsh memory profile, and the frames after
// every pulse are compared with the model.
task automatic test_e2e_reset_cut();
    string profiles[2] = '{"throughput", "harsh"};
    string channels[3] = '{"aw", "w", "ar"};
    gv_stream_cfg cfg[2];
    int frame = 0;
    int reached = 0;
    int cases = 0;

    cfg[0] = clip_cfg(0, 28, 64, 48);
    cfg[1] = clip_cfg(1, 30, 64, 48);
    start_services();
    fork
        cut_watch();
    join_none

    foreach (profiles[p]) begin
        mem.profile = gv_mem_profile::make(profiles[p]);
        for (int channel = 0; channel < 3; channel++)
            for (int width = 1; width <= 3; width++) begin
                string label = $sformatf("cut %s %s %0d", profiles[p], channels[channel], width);
                bit hit;
                cut_encode(cfg, frame, 4);
                while (board.state(0).done_since_reset < 2 || board.state(1).done_since_reset < 2)
                    @(posedge clk);
                repeat (gv_rng::range(0, CutDelayMax)) @(posedge clk);
                cut_access(channel, width, label, hit);
                cases++;
                if (!hit) continue;
                reached++;
                cut_check_registers(label);
                host.enable_irq(32'hffff_ffff);
            end
    end

    // frames after the last pulse
    cut_encode(cfg, frame, 2);
    finish_streams();
    for (int s = 0; s < 2; s++)
        check(board.state(s).done_since_reset == 2,
              $sformatf("stream %0d: %0d frames DONE after the last pulse, expected 2", s,
                        board.state(s).done_since_reset));
    check(cases == 18 && reached == cases,
          $sformatf("%0d of %0d cut cases reached, expected 18", reached, cases));
    $display("%s: %0d of %0d cut cases reached", test_name, reached, cases);
endtask
