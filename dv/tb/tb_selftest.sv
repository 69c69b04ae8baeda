`timescale 1ns / 1ps

module tb_selftest;
    import gv_tb_pkg::*;
    import gv_tb_selftest_pkg::*;

    logic clk = 0;
    logic rst_n = 0;

    always #1.302 clk = !clk;

    gv_axil_if axil (
        .clk   (clk),
        .rst_n (rst_n)
    );
    gv_axi_if axi (
        .clk   (clk),
        .rst_n (rst_n)
    );

    gv_tb_axil_regs u_regs (.bus(axil));

    gv_tb_rule_master master;
    gv_tb_rule_mem    mem;
    gv_tb_axi_driver  driver;
    int              failures;
    int              max_cycles = 400000;

    function automatic void check(bit condition, string text);
        if (!condition) begin
            failures++;
            $error("selftest: %s", text);
        end
    endfunction

    // WATCHDOG
    initial begin
        void'($value$plusargs("max_cycles=%d", max_cycles));
        repeat (max_cycles) @(posedge clk);
        $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
    end

    // REGISTER SLAVE CHECKS
    bit [31:0] expected [16];

    task automatic check_registers();
        bit [31:0] data;
        bit [1:0]  resp;
        for (int n = 0; n < 300; n++) begin
            int index = gv_rng::range(0, 15);
            bit [15:0] addr = 16'h0100 + 16'(index * 4);
            if (gv_rng::percent(50)) begin
                bit [31:0] value = gv_rng::next();
                bit [3:0]  strb = 4'(gv_rng::range(1, 15));
                master.write(addr, value, resp, strb);
                check(resp == RESP_OKAY, $sformatf("write %h answered %0d", addr, resp));
                for (int b = 0; b < 4; b++)
                    if (strb[b]) expected[index][b*8+:8] = value[b*8+:8];
            end else begin
                master.read(addr, data, resp);
                check(resp == RESP_OKAY && data == expected[index],
                      $sformatf("read %h = %h resp %0d, expected %h", addr, data, resp,
                                expected[index]));
            end
            if (gv_rng::percent(10)) begin
                master.write(16'h2000 + 16'(gv_rng::range(0, 255) * 4), 32'hdead_beef, resp);
                check(resp == RESP_SLVERR, "unmapped write not answered SLVERR");
                master.read(16'h0000, data, resp);
                check(resp == RESP_SLVERR && data == 0, "unmapped read not answered SLVERR");
            end
        end
    endtask

    // A write presented in the first cycle after reset must go through.
    task automatic check_reset_access();
        bit [31:0] data;
        bit [1:0]  resp;
        master.bus.get();
        @(posedge clk);
        rst_n <= 0;
        repeat (5) @(posedge clk);
        rst_n <= 1;
        master.bus.put();
        master.write(16'h0104, 32'h5555_aaaa, resp, 4'hf, 0);
        check(resp == RESP_OKAY, "write in the first cycle after reset failed");
        for (int i = 0; i < 16; i++) expected[i] = 32'h1000_0000 + i;
        expected[1] = 32'h5555_aaaa;
        for (int i = 0; i < 16; i++) begin
            master.read(16'h0100 + 16'(i * 4), data, resp);
            check(resp == RESP_OKAY && data == expected[i],
                  $sformatf("after reset %h = %h, expected %h", 16'h0100 + 16'(i * 4), data,
                            expected[i]));
        end
    endtask

    // MEMORY MODEL CHECKS
    task automatic check_memory();
        gv_region rw = mem.add_region("rw", REGION_RECON, 40'h10_0000_0000, 65536, 0);
        gv_tb_axi_driver::read_t reads[$];
        bit [1:0] resp;
        for (int n = 0; n < 256; n++) begin
            driver.write_burst(2, rw.base + 40'(n * 256), 15, 16'hffff, resp);
            check(resp == RESP_OKAY, "write burst not OKAY");
        end
        for (int n = 0; n < 64; n++) begin
            int len = gv_rng::range(0, 15);
            bit [39:0] addr = rw.base + 40'(gv_rng::range(0, 15) * 4096 + gv_rng::range(0, 15 - len) * 256);
            addr = addr + 40'(gv_rng::range(0, 15 - len) * 16);
            driver.write_burst(4'(gv_rng::range(2, 3)), addr, len, 16'(gv_rng::range(1, 65535)), resp);
            check(resp == RESP_OKAY, "write burst not OKAY");
        end
        for (int n = 0; n < 200; n++) begin
            gv_tb_axi_driver::read_t r;
            r.id = 4'(gv_rng::range(0, 1));
            r.len = gv_rng::percent(70) ? 3 : gv_rng::range(0, 15);
            r.addr = rw.base + 40'(gv_rng::range(0, 15) * 4096 + gv_rng::range(0, 255 - r.len) * 16);
            r.expect_resp = RESP_OKAY;
            reads.push_back(r);
        end
        driver.read_bursts(reads, 16);
        check(mem.max_outstanding_reads == 16, $sformatf("peak outstanding reads %0d",
                                                           mem.max_outstanding_reads));
        check(mem.interleave_switches > 0, "read data of different IDs never interleaved");

        // error injection
        mem.add_error(rw.base + 40'h8000, 4096, RESP_SLVERR, 1, 0, -1);
        mem.add_error(rw.base + 40'h9000, 4096, RESP_DECERR, 0, 1, 1);
        reads.delete();
        begin
            gv_tb_axi_driver::read_t r;
            r.id = 0;
            r.len = 3;
            r.addr = rw.base + 40'h8040;
            r.expect_resp = RESP_SLVERR;
            reads.push_back(r);
        end
        driver.read_bursts(reads, 16);
        driver.write_burst(3, rw.base + 40'h9000, 3, 16'hffff, resp);
        check(resp == RESP_DECERR, $sformatf("injected write error answered %0d", resp));
        driver.write_burst(3, rw.base + 40'h9000, 3, 16'hffff, resp);
        check(resp == RESP_OKAY, "write error injected beyond its count");

        // EXOKAY still carries the data both ways
        mem.add_error(rw.base + 40'ha000, 4096, 2'b01, 1, 1, -1);
        driver.write_burst(3, rw.base + 40'ha040, 3, 16'hffff, resp);
        check(resp == 2'b01, $sformatf("EXOKAY write answered %0d", resp));
        reads.delete();
        begin
            gv_tb_axi_driver::read_t r;
            r.id = 1;
            r.len = 3;
            r.addr = rw.base + 40'ha040;
            r.expect_resp = 2'b01;
            reads.push_back(r);
        end
        driver.read_bursts(reads, 16);
    endtask

    // Each rule check must fire on a planted violation.
    task automatic expect_fault(string name, string keyword);
        bit found = 0;
        foreach (mem.quiet_faults[i])
            if (contains(mem.quiet_faults[i], keyword)) found = 1;
        check(found, $sformatf("check '%s' did not fire", name));
        if (found) $display("selftest: check '%s' fired", name);
        mem.quiet_faults.delete();
    endtask

    function automatic bit contains(string text, string keyword);
        for (int i = 0; i + keyword.len() <= text.len(); i++)
            if (text.substr(i, i + keyword.len() - 1) == keyword) return 1;
        return 0;
    endfunction

    // Every fault since the last call must carry the keyword, and one must.
    task automatic expect_only(string name, string keyword);
        bit found = 0;
        foreach (mem.quiet_faults[i])
            if (contains(mem.quiet_faults[i], keyword)) found = 1;
            else check(0, $sformatf("check '%s': another check fired: %s", name, mem.quiet_faults[i]));
        check(found, $sformatf("check '%s' did not fire", name));
        if (found) $display("selftest: check '%s' fired alone", name);
        mem.quiet_faults.delete();
    endtask

    task automatic expect_clean(string name);
        check(mem.quiet_faults.size() == 0, $sformatf("%s faulted: %p", name, mem.quiet_faults));
        mem.quiet_faults.delete();
    endtask

    // ID roles, write bursts that leave their buffer, strobes and write data
    // with no burst
    task automatic check_role_faults(gv_region source);
        gv_region recon = mem.add_region("recon", REGION_RECON, 40'h31_0000_0000, 4096, 0);
        gv_region ring = mem.add_region("ring_end", REGION_RING, 40'h32_0000_0800, 256, 0);
        gv_tb_axi_driver::read_t r;
        gv_tb_axi_driver::read_t reads[$];
        bit [1:0] resp;

        mem.check_roles = 1;
        r.id = 1;
        r.addr = source.base;
        r.len = 3;
        r.expect_resp = RESP_OKAY;
        reads = '{r};
        driver.read_bursts(reads, 16);
        expect_only("ARID 1 of a source plane", "a buffer of another ID");

        r.id = 0;
        reads = '{r};
        driver.read_bursts(reads, 16);
        expect_clean("ARID 0 of a source plane");

        driver.write_burst(3, recon.base, 0, 16'hffff, resp);
        expect_only("AWID 3 into a reconstruction", "a buffer of another ID");

        driver.write_burst(2, recon.base + 40'd64, 0, 16'h00ff, resp);
        expect_only("reconstruction beat without full strobes", "on a reconstruction");

        driver.write_burst(2, recon.base + 40'd192, 0, 16'h0000, resp);
        expect_clean("reconstruction beat with no strobe");
        mem.strict_recon_strobes = 1;
        driver.write_burst(2, recon.base + 40'd192, 0, 16'h0000, resp);
        mem.strict_recon_strobes = 0;
        expect_only("reconstruction beat with no strobe, strict", "on a reconstruction");

        driver.write_burst(3, ring.base + 40'd240, 1, 16'hffff, resp, 3'd4, 0, 16'h0000);
        expect_only("ring burst past the buffer end with its strobes off", "not lie inside one buffer");

        driver.write_burst(3, ring.base + 40'd4, 0, 16'hffff, resp);
        expect_only("strobe below the start address", "strobe below the start address");

        axi.awburst <= 2'b00;
        driver.write_burst(3, ring.base + 40'd64, 0, 16'hffff, resp);
        axi.awburst <= 2'b01;
        expect_only("FIXED burst", "burst type 0");

        driver.plant_extra_beat(3, ring.base + 40'd128, resp);
        repeat (2) @(posedge clk);
        mem.final_check();
        mem.beats.delete();
        expect_only("write beat beyond the last burst", "beyond the last burst");

        driver.write_burst(2, recon.base + 40'd128, 3, 16'hffff, resp);
        driver.write_burst(3, ring.base + 40'd192, 3, 16'h0ff0, resp, 3'd4, 0, 16'hffff);
        repeat (2) @(posedge clk);
        mem.final_check();
        expect_clean("legal reconstruction and ring writes");
        mem.check_roles = 0;
        foreach (driver.shadow[a])
            if (recon.contains(a, a) || ring.contains(a, a)) driver.shadow.delete(a);
    endtask

    task automatic check_faults();
        gv_region source = mem.add_region("source", REGION_SOURCE, 40'h20_0000_0000, 8192, 0);
        gv_region ring = mem.add_region("ring", REGION_RING, 40'h30_0000_0000, 4096, 0);
        gv_tb_axi_driver::read_t reads[$];
        gv_tb_axi_driver::read_t r;
        bit [1:0] resp;

        mem.add_plane(source, 100, 40, 128);
        mem.quiet_faults.delete();
        for (int a = 0; a < 8192; a++) mem.poke(source.base + 40'(a), 8'(a));
        mem.quiet = 1;
        r.id = 0;
        r.expect_resp = RESP_OKAY;

        r.addr = source.base + 40'h0fc0;
        r.len = 7;
        reads = '{r};
        driver.read_bursts(reads, 16);
        expect_fault("4 KB boundary", "4 KB boundary");

        r.addr = 40'h50_0000_0000;
        r.len = 3;
        reads = '{r};
        driver.read_bursts(reads, 16);
        expect_fault("outside every buffer", "outside every buffer");

        // read burst shape on the 100-byte rows
        mem.check_read_shape = 1;
        r.addr = source.base + 40'h0100;
        r.len = 2;
        reads = '{r};
        driver.read_bursts(reads, 16);
        expect_fault("short read inside the row", "expected 4 beats");

        r.addr = source.base + 40'h0110;
        r.len = 3;
        reads = '{r};
        driver.read_bursts(reads, 16);
        expect_fault("read not on a 64-byte address", "on a 64-byte address");

        r.addr = source.base + 40'(128 * 3 + 64);
        r.len = 1;
        reads = '{r};
        driver.read_bursts(reads, 16);
        expect_fault("right-edge read one beat short", "expected 3 beats");

        r.addr = source.base + 40'(128 * 5 + 64);
        r.len = 3;
        reads = '{r};
        driver.read_bursts(reads, 16);
        expect_fault("right-edge read of four beats", "expected 3 beats");

        r.addr = source.base + 40'(128 * 4 + 64);
        r.len = 2;
        reads = '{r};
        driver.read_bursts(reads, 16);
        check(mem.quiet_faults.size() == 0,
              $sformatf("legal right-edge read of three beats faulted: %p", mem.quiet_faults));
        mem.quiet_faults.delete();
        mem.check_read_shape = 0;

        r.addr = source.base + 40'(128 * 2 + 64);
        r.len = 3;
        reads = '{r};
        driver.read_bursts(reads, 16);
        expect_fault("source column at or right of WIDTH rounded up to 16", "byte 112 outside");

        r.addr = source.base + 40'(128 * 40);
        r.len = 0;
        reads = '{r};
        driver.read_bursts(reads, 16);
        expect_fault("source row at or below HEIGHT", "row 40 byte 0 outside");

        driver.write_burst(2, source.base, 0, 16'hffff, resp);
        for (int a = 0; a < 16; a++) driver.shadow.delete(source.base + 40'(a));
        expect_fault("write into a source plane", "read-only");

        driver.write_burst(3, ring.base, 1, 16'hffff, resp, 3'd4, 1);
        expect_fault("WLAST", "WLAST");

        driver.write_burst(2, ring.base, 0, 16'hffff, resp, 3'd3);
        expect_fault("burst size", "size 3");

        check_role_faults(source);

        ring.ring_guard = 1;
        ring.ring_rd = 100;
        ring.ring_wr = 300;
        driver.write_burst(3, ring.base + 40'd256, 0, 16'hffff, resp);
        expect_fault("write into unread ring data", "unread ring data");
        ring.ring_rd = 3000;
        ring.ring_wr = 64;
        driver.write_burst(3, ring.base + 40'd32, 0, 16'hffff, resp);
        expect_fault("write into unread ring data across the wrap", "offset 32");

        r.addr = ring.base;
        r.len = 0;
        reads = '{r};
        driver.read_bursts(reads, 16);
        expect_fault("read of a write-only ring", "write-only");

        source.active = 0;
        r.addr = source.base;
        reads = '{r};
        driver.read_bursts(reads, 16);
        expect_fault("read of a released buffer", "released buffer");

        begin
            gv_region blank = mem.add_region("blank", REGION_RECON, 40'h40_0000_0000, 4096, 0);
            r.addr = blank.base;
            reads = '{r};
            driver.read_bursts(reads, 16);
        end
        expect_fault("read of never written memory", "never written");

        mem.profile.read_latency_min = 300;
        mem.profile.read_latency_max = 300;
        reads.delete();
        for (int n = 0; n < 17; n++) begin
            r.addr = mem.regions[0].base + 40'(n * 64);
            r.len = 0;
            r.expect_resp = RESP_OKAY;
            reads.push_back(r);
        end
        driver.read_bursts(reads, 17);
        expect_fault("more than 16 reads outstanding", "17 reads outstanding");

        mem.quiet = 0;
        mem.errors = 0;
    endtask

    // PORT RULES
    // Each rule of the two interfaces must fire on a violation planted through
    // the behavioural master or slave, and no other rule may fire with it.
    // Where the agent at the other end checks the same thing, its own check
    // must fire too, and no other check of it.
    int unsigned baseline[string];
    int          planted_failures;

    function automatic void rule_counts(ref int unsigned counts[string]);
        counts.delete();
        foreach (axi.failures[rule]) counts[{"axi ", rule}] = axi.failures[rule];
        foreach (axil.failures[rule]) counts[{"axil ", rule}] = axil.failures[rule];
    endfunction

    function automatic int unsigned count_of(ref int unsigned counts[string], input string rule);
        return counts.exists(rule) ? counts[rule] : 0;
    endfunction

    task automatic begin_plant();
        rule_counts(baseline);
        axi.planting = 1;
        axil.planting = 1;
        mem.quiet = 1;
        master.quiet = 1;
    endtask

    task automatic end_plant(string what, string rule, string own_check = "");
        int unsigned after[string];
        int          mem_errors = mem.errors - mem.quiet_faults.size();
        int          master_errors = master.errors - master.quiet_faults.size();
        string       faults[$];
        bit          own_found = 0;

        repeat (3) @(posedge clk);
        axi.planting = 0;
        axil.planting = 0;
        rule_counts(after);
        check(count_of(after, rule) > count_of(baseline, rule),
              $sformatf("%s: rule %s did not fire", what, rule));
        foreach (after[name])
            if (name != rule && after[name] != count_of(baseline, name))
                check(0, $sformatf("%s: rule %s fired as well", what, name));
        planted_failures += count_of(after, rule) - count_of(baseline, rule);

        foreach (mem.quiet_faults[i]) faults.push_back(mem.quiet_faults[i]);
        foreach (master.quiet_faults[i]) faults.push_back(master.quiet_faults[i]);
        foreach (faults[i]) begin
            if (own_check != "" && contains(faults[i], own_check)) own_found = 1;
            else check(0, $sformatf("%s: agent check fired: %s", what, faults[i]));
        end
        if (own_check != "") check(own_found, $sformatf("%s: agent check '%s' did not fire", what,
                                                        own_check));
        mem.quiet_faults.delete();
        master.quiet_faults.delete();
        mem.quiet = 0;
        master.quiet = 0;
        mem.errors = mem_errors;
        master.errors = master_errors;
        $display("selftest: %s fired %s %0d times", what, rule,
                 count_of(after, rule) - count_of(baseline, rule));
    endtask

    // A reset of the minimum width, with the register master held idle
    task automatic pulse_reset();
        master.bus.get();
        @(posedge clk);
        rst_n <= 0;
        repeat (3) @(posedge clk);
        rst_n <= 1;
        master.bus.put();
    endtask

    task automatic plant_in_reset();
        begin_plant();
        fork
            pulse_reset();
            begin
                repeat (2) @(posedge clk);
                driver.plant_ready(1, 1);
            end
        join
        end_plant("BREADY in reset", "axi a_quiet_in_reset");

        // The first edge in reset counts, though the register master's own
        // check starts at the second.
        begin_plant();
        fork
            pulse_reset();
            begin
                @(posedge clk);
                u_regs.force_arready <= 1;
                @(posedge clk);
                u_regs.force_arready <= 0;
            end
        join
        end_plant("ARREADY at the first edge in reset", "axil a_quiet_in_reset");

        begin_plant();
        fork
            pulse_reset();
            begin
                repeat (2) @(posedge clk);
                u_regs.force_irq <= 1;
                @(posedge clk);
                u_regs.force_irq <= 0;
            end
        join
        end_plant("irq in reset", "axil a_irq_quiet");
    endtask

    // Cycles after reset are counted from 1 at the first edge that samples
    // rst_n high, and pulse_reset returns just before that edge.
    task automatic plant_before_open();
        begin_plant();
        pulse_reset();
        @(posedge clk);
        driver.plant_ready(0, 1);
        repeat (8) @(posedge clk);
        end_plant("RREADY in cycle 2", "axi a_quiet_until_open");

        begin_plant();
        pulse_reset();
        repeat (3) @(posedge clk);
        u_regs.force_arready <= 1;
        @(posedge clk);
        u_regs.force_arready <= 0;
        repeat (4) @(posedge clk);
        end_plant("ARREADY in cycle 4", "axil a_quiet_until_open");

        begin_plant();
        pulse_reset();
        @(posedge clk);
        u_regs.force_irq <= 1;
        @(posedge clk);
        u_regs.force_irq <= 0;
        repeat (6) @(posedge clk);
        end_plant("irq in cycle 2", "axil a_irq_quiet");
    endtask

    // The burst master changes or drops AR, AW or W while the memory model
    // holds its ready low, which the memory model's own check sees as well.
    task automatic plant_master_payload(gv_region region);
        string channels[3] = '{"AR", "AW", "W"};
        string checks[3] = '{"AR changed", "AW changed", "W changed"};
        string rules[3] = '{"axi a_ar_stable", "axi a_aw_stable", "axi a_w_stable"};
        int    stalls[3] = '{mem.profile.ar_stall_percent, mem.profile.aw_stall_percent,
                             mem.profile.w_stall_percent};

        mem.profile.ar_stall_percent = 100;
        mem.profile.aw_stall_percent = 100;
        mem.profile.w_stall_percent = 100;
        repeat (2) @(posedge clk);
        for (int c = 0; c < 3; c++)
            for (int drop = 0; drop < 2; drop++) begin
                string channel = channels[c];
                string own = checks[c];
                string rule = rules[c];
                begin_plant();
                driver.plant_payload(channel, drop, region.base + 40'(c * 256));
                end_plant($sformatf("%s %s before its ready", channel, drop ? "dropped" : "changed"),
                          rule, own);
            end
        mem.profile.ar_stall_percent = stalls[0];
        mem.profile.aw_stall_percent = stalls[1];
        mem.profile.w_stall_percent = stalls[2];
    endtask

    // The memory model drops or changes a read beat or a write response while
    // the burst master holds its ready low. The read lies outside the burst
    // master's written copy, so a changed beat is not a data fault.
    task automatic plant_slave_response(gv_region region);
        gv_tb_axi_driver::read_t reads[$];
        gv_tb_axi_driver::read_t r;
        bit [1:0] resp;

        r.id = 1;
        r.addr = region.base + 40'h400;
        r.len = 3;
        r.expect_resp = RESP_OKAY;
        for (int drop = 0; drop < 2; drop++) begin
            reads = '{r};
            begin_plant();
            mem.plant_r = drop ? 1 : 2;
            driver.rready_percent = 0;
            fork
                driver.read_bursts(reads, 16);
                begin
                    while (mem.plant_r != 0) @(posedge clk);
                    repeat (2) @(posedge clk);
                    driver.rready_percent = 100;
                end
            join
            driver.rready_percent = 80;
            end_plant($sformatf("R %s before RREADY", drop ? "dropped" : "changed"), "axi a_r_stable");
        end

        for (int drop = 0; drop < 2; drop++) begin
            begin_plant();
            mem.plant_b = drop ? 1 : 2;
            driver.hold_bready = 1;
            fork
                driver.write_burst(3, region.base + 40'h800, 0, 16'hffff, resp);
                begin
                    while (mem.plant_b != 0) @(posedge clk);
                    repeat (2) @(posedge clk);
                    driver.hold_bready = 0;
                end
            join
            end_plant($sformatf("B %s before BREADY", drop ? "dropped" : "changed"), "axi a_b_stable");
        end
    endtask

    // The register slave drops or changes B or R while the register master
    // waits three edges to take it, which the master's monitor sees as well.
    task automatic plant_register_response();
        bit [31:0] data;
        bit [1:0]  resp;

        master.response_delay_min = 3;
        master.response_delay_max = 3;
        for (int drop = 0; drop < 2; drop++) begin
            begin_plant();
            u_regs.plant_b = drop ? 1 : 2;
            master.write(16'h0104, 32'h0f0f_0f0f, resp);
            expected[1] = 32'h0f0f_0f0f;
            end_plant($sformatf("register B %s before BREADY", drop ? "dropped" : "changed"),
                      "axil a_b_stable", "B changed before BREADY");
            check(u_regs.plant_b == 0, "the register slave did not plant its B fault");

            begin_plant();
            u_regs.plant_r = drop ? 1 : 2;
            master.read(16'h0104, data, resp);
            end_plant($sformatf("register R %s before RREADY", drop ? "dropped" : "changed"),
                      "axil a_r_stable", "R changed before RREADY");
            check(u_regs.plant_r == 0, "the register slave did not plant its R fault");
        end
        master.response_delay_min = 0;
        master.response_delay_max = 4;
    endtask

    task automatic plant_register_request();
        string channels[3] = '{"AW", "W", "AR"};
        string rules[3] = '{"axil a_aw_stable", "axil a_w_stable", "axil a_ar_stable"};

        u_regs.stall <= 1;
        @(posedge clk);
        for (int c = 0; c < 3; c++)
            for (int drop = 0; drop < 2; drop++) begin
                string channel = channels[c];
                string rule = rules[c];
                begin_plant();
                master.plant_payload(channel, drop);
                end_plant($sformatf("register %s %s before its ready", channel,
                                    drop ? "dropped" : "changed"), rule);
            end
        u_regs.stall <= 0;
    endtask

    task automatic check_port_rules();
        gv_region region = mem.add_region("plant", REGION_RECON, 40'h70_0000_0000, 4096, 0);
        int unsigned total[string];
        int          fired = 0;

        for (int a = 0; a < 4096; a++) mem.poke(region.base + 40'(a), 8'(a * 7));
        plant_in_reset();
        plant_before_open();
        for (int i = 0; i < 16; i++) expected[i] = 32'h1000_0000 + i;
        plant_master_payload(region);
        plant_slave_response(region);
        plant_register_response();
        plant_register_request();

        rule_counts(total);
        foreach (total[name]) fired += total[name];
        check(fired == planted_failures,
              $sformatf("%0d port rule failures, %0d of them planted", fired, planted_failures));
    endtask

    // WRITE ORDERS
    // Bursts whose address and data go out with random delays between them,
    // under each write order of the memory. Every burst must complete and
    // read back, and each order must take its bursts as it says. Under
    // aw_with_w AWREADY must never be high in a cycle with WVALID low, also
    // while the master holds its data 100 edges behind the address. A burst
    // without WLAST must still meet the WLAST check under both fixed orders.
    int       awready_alone;
    bit [1:0] with_data_seen;

    // The task switches the order in the same time step as an edge, so a
    // cycle counts only when the order was aw_with_w two edges before and
    // still is, which covers the edge at which its readies were driven.
    always @(posedge clk) begin
        bit with_data;
        with_data = mem != null && mem.profile.write_order == WRITE_ORDER_WITH_DATA;
        if (rst_n && with_data && with_data_seen[1] && axi.awready === 1'b1 && axi.wvalid !== 1'b1)
            awready_alone++;
        with_data_seen = {with_data_seen[0], with_data};
    end

    // The order is switched with the burst master idle for two edges, because
    // the readies of the edge at which it changes still follow the old one.
    task automatic check_write_orders();
        gv_region region = mem.add_region("order", REGION_RECON, 40'h80_0000_0000, 65536, 0);
        gv_write_order_e orders[3] = '{WRITE_ORDER_WITH_DATA, WRITE_ORDER_DATA_FIRST,
                                       WRITE_ORDER_MIX};
        gv_tb_axi_driver::read_t reads[$];
        gv_tb_axi_driver::read_t r;
        bit [1:0] resp;
        int errors_before;
        int together_before;

        foreach (orders[o]) begin
            int earlier[3] = '{mem.address_first_bursts, mem.with_data_bursts, mem.data_first_bursts};
            int taken[3];
            string name = orders[o].name();

            mem.profile.write_order = orders[o];
            repeat (2) @(posedge clk);
            reads.delete();
            for (int n = 0; n < 60; n++) begin
                r.id = 1;
                r.len = gv_rng::range(0, 3);
                r.addr = region.base + 40'(o * 16384 + n * 256);
                r.expect_resp = RESP_OKAY;
                driver.write_burst_apart(4'(gv_rng::range(2, 3)), r.addr, r.len, gv_rng::range(0, 4),
                                         gv_rng::range(0, 4), resp);
                check(resp == RESP_OKAY, $sformatf("%s: write answered %0d", name, resp));
                reads.push_back(r);
            end
            driver.read_bursts(reads, 16);
            taken = '{mem.address_first_bursts - earlier[0], mem.with_data_bursts - earlier[1],
                      mem.data_first_bursts - earlier[2]};
            $display("selftest: %s took 60 bursts, %0d with the address first, %0d with the first beat, %0d with the data first",
                     name, taken[0], taken[1], taken[2]);
            case (orders[o])
                WRITE_ORDER_WITH_DATA: check(taken[1] == 60, $sformatf("%s: %0d of 60 addresses with the first beat", name, taken[1]));
                WRITE_ORDER_DATA_FIRST: check(taken[2] == 60, $sformatf("%s: %0d of 60 addresses after data", name, taken[2]));
                default: check(taken[0] > 0 && taken[1] > 0 && taken[2] > 0, $sformatf("%s: an order never occurred", name));
            endcase
        end

        // data 100 edges behind the address
        mem.profile.write_order = WRITE_ORDER_WITH_DATA;
        repeat (2) @(posedge clk);
        together_before = mem.with_data_bursts;
        fork
            driver.write_burst_apart(3, region.base + 40'hc000, 1, 0, 100, resp);
            begin
                repeat (90) @(posedge clk);
                check(axi.awvalid === 1'b1 && mem.aw_wait_cycles >= 80,
                      $sformatf("AWVALID %0d waiting %0d cycles", axi.awvalid, mem.aw_wait_cycles));
            end
        join
        check(resp == RESP_OKAY && mem.with_data_bursts == together_before + 1,
              "the address held ahead of its data was not taken with its first beat");

        // no WLAST
        errors_before = mem.errors;
        mem.quiet = 1;
        for (int o = 0; o < 2; o++) begin
            mem.profile.write_order = orders[o];
            repeat (2) @(posedge clk);
            driver.write_burst_apart(3, region.base + 40'hd000 + 40'(o * 256), 1, 0, 2, resp, 1);
            expect_only($sformatf("no WLAST under %s", orders[o].name()), "WLAST");
        end
        mem.quiet = 0;
        mem.errors = errors_before;
        mem.profile.write_order = WRITE_ORDER_FREE;
        check(awready_alone == 0, $sformatf("AWREADY high with WVALID low in %0d cycles of aw_with_w",
                                            awready_alone));
    endtask

    // SCOREBOARD PATH
    // Plays a finished stream through the scoreboard as if the encoder had
    // written it: the bytes sit in a ring so that the first frame wraps,
    // and the decoded frames sit in reconstruction buffers. The stream check
    // then decodes the output and compares it with the reconstruction.
    task automatic check_scoreboard(string fixture, string outdir);
        gv_scoreboard   board = new(mem, outdir);
        gv_stream_state state;
        int             sizes[$];
        int             total = 0;
        int             fd;
        int             value;
        int             ring_size;
        int             offset;
        int             width = 100;
        int             height = 60;
        int             rec_stride = 128;
        bit [39:0]      ring_base = 40'h60_0000_0000;

        fd = $fopen({fixture, "/sizes.txt"}, "r");
        if (fd == 0) $fatal(1, "no fixture in %s", fixture);
        while ($fscanf(fd, "%d", value) == 1) begin
            sizes.push_back(value);
            total += value;
        end
        $fclose(fd);
        check(sizes.size() == 3, $sformatf("%0d frame sizes in the fixture", sizes.size()));

        board.open();
        state = board.state(0);
        ring_size = ((total + 63) / 64) * 64 + 256;
        state.ring = mem.add_region("ring", REGION_RING, ring_base, ring_size, 0);
        state.ring.ring_guard = 1;
        offset = ring_size - 100;
        state.ring_wr = offset;
        state.ring_rd = offset;
        fd = $fopen({fixture, "/ring.bin"}, "rb");
        for (int i = 0; i < total; i++) mem.poke(ring_base + 40'((offset + i) % ring_size), 8'($fgetc(fd)));
        $fclose(fd);

        fd = $fopen({fixture, "/recon.nv12"}, "rb");
        foreach (sizes[n]) begin
            gv_job    job = new();
            gv_record record = new();
            job.stream = 0;
            job.tag = n;
            job.frame = n;
            job.width = width;
            job.height = height;
            job.rec_stride = rec_stride;
            job.rec_y = 40'h61_0000_0000 + 40'(n * 65536);
            job.rec_uv = job.rec_y + 40'h8000;
            job.regions.push_back(mem.add_region("rec_y", REGION_RECON, job.rec_y, rec_stride * 64, 0));
            job.regions.push_back(mem.add_region("rec_uv", REGION_RECON, job.rec_uv, rec_stride * 32, 0));
            for (int y = 0; y < 64; y++)
                for (int x = 0; x < 112; x++) mem.poke(job.rec_y + 40'(y * rec_stride + x), 8'($fgetc(fd)));
            for (int y = 0; y < 32; y++)
                for (int x = 0; x < 112; x++) mem.poke(job.rec_uv + 40'(y * rec_stride + x), 8'($fgetc(fd)));
            job.expect_idr = (n == 0);
            board.pushed(job);

            record.tag = n;
            record.status = 0;
            record.idr = (n == 0);
            record.p_frame = (n != 0);
            record.bytes = sizes[n];
            record.offset = offset;
            record.ref_released = (n != 0);
            record.ref_tag = n - 1;
            board.completed(0, record);
            offset = (offset + sizes[n]) % ring_size;
        end
        $fclose(fd);
        check(state.ring_wr == offset, "scoreboard ring position");
        check(state.reference != null && state.reference.tag == 2, "scoreboard reference");
        board.final_check();
        check(board.errors == 0, $sformatf("%0d scoreboard faults", board.errors));

        // ring room: a DONE frame that fills the ring up to the read pointer
        begin
            gv_record record = new();
            record.tag = 3;
            record.offset = state.ring_wr;
            state.ring_rd = (state.ring_wr + 200) % ring_size;
            record.bytes = 199;
            board.quiet = 1;
            board.check_ring_room(state, record);
            check(board.quiet_faults.size() == 0,
                  $sformatf("a frame that leaves one byte free faulted: %p", board.quiet_faults));
            record.bytes = 200;
            board.check_ring_room(state, record);
            check(board.quiet_faults.size() == 1 && contains(board.quiet_faults[0], "reach the read pointer"),
                  $sformatf("a frame up to the read pointer: %p", board.quiet_faults));
            if (board.quiet_faults.size() == 1) $display("selftest: check 'ring room' fired alone");
            board.quiet = 0;
            board.errors -= board.quiet_faults.size();
            board.quiet_faults.delete();
        end
    endtask

    initial begin : main
        int seed;
        seed = 1;
        void'($value$plusargs("seed=%d", seed));
        gv_rng::seed(seed);
        $display("tb_selftest: seed %0d", seed);
        master = new(axil);
        mem = new(axi, gv_mem_profile::make("throughput"));
        driver = new(axi);
        mem.check_read_shape = 0;
        mem.check_roles = 0;
        axil.check_ports = 1;
        axil.open_cycles = u_regs.open_cycles;
        axi.check_ports = 1;
        axi.open_cycles = 5;
        master.idle();
        driver.idle();
        fork
            mem.run();
            master.monitor();
        join_none
        repeat (10) @(posedge clk);
        rst_n <= 1;
        @(posedge clk);

        for (int i = 0; i < 16; i++) expected[i] = 32'h1000_0000 + i;
        check_registers();
        check_reset_access();
        check_registers();
        check_memory();
        check_faults();
        check_port_rules();
        check_registers();
        begin
            string fixture;
            string outdir;
            if (!$value$plusargs("fixture=%s", fixture) || !$value$plusargs("outdir=%s", outdir))
                $fatal(1, "the self-test needs +fixture and +outdir");
            check_scoreboard(fixture, outdir);
        end
        check_write_orders();

        repeat (20) @(posedge clk);
        check(master.errors == 0, $sformatf("%0d register bus faults", master.errors));
        check(mem.errors == 0, $sformatf("%0d memory faults", mem.errors));
        check(driver.errors == 0, $sformatf("%0d driver faults", driver.errors));
        if (failures == 0) $display("PASS tb_selftest");
        else $display("FAIL tb_selftest: %0d failures", failures);
        $finish;
    end
endmodule
