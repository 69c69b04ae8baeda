`timescale 1ns / 1ps

module tb_top;
    import gv_tb_pkg::*;

    logic clk = 0;
    logic rst_n = 0;

    always #1.302 clk = !clk;

    // BUILD UNDER TEST
`ifdef GV_TB_INTRA
    localparam int BuildStreams = 16;
    localparam int BuildInter = 0;
    localparam string BuildName = "intra";
`elsif GV_TB_SINGLE
    localparam int BuildStreams = 1;
    localparam int BuildInter = 1;
    localparam string BuildName = "single";
`else
    localparam int BuildStreams = 16;
    localparam int BuildInter = 1;
    localparam string BuildName = "default";
`endif

    gv_axil_if axil (
        .clk   (clk),
        .rst_n (rst_n)
    );
    gv_axi_if axi (
        .clk   (clk),
        .rst_n (rst_n)
    );

`ifdef GV_NETLIST
    // The synthesized netlist has its parameters built in.
    gv_venc_top u_dut (
`else
    gv_venc_top #(
        .NUM_STREAMS  (BuildStreams),
        .INTER_ENABLE (BuildInter)
    ) u_dut (
`endif
        .clk            (clk),
        .rst_n          (rst_n),
        .s_axil_awvalid (axil.awvalid),
        .s_axil_awready (axil.awready),
        .s_axil_awaddr  (axil.awaddr),
        .s_axil_awprot  (axil.awprot),
        .s_axil_wvalid  (axil.wvalid),
        .s_axil_wready  (axil.wready),
        .s_axil_wdata   (axil.wdata),
        .s_axil_wstrb   (axil.wstrb),
        .s_axil_bvalid  (axil.bvalid),
        .s_axil_bready  (axil.bready),
        .s_axil_bresp   (axil.bresp),
        .s_axil_arvalid (axil.arvalid),
        .s_axil_arready (axil.arready),
        .s_axil_araddr  (axil.araddr),
        .s_axil_arprot  (axil.arprot),
        .s_axil_rvalid  (axil.rvalid),
        .s_axil_rready  (axil.rready),
        .s_axil_rdata   (axil.rdata),
        .s_axil_rresp   (axil.rresp),
        .m_axi_awvalid  (axi.awvalid),
        .m_axi_awready  (axi.awready),
        .m_axi_awid     (axi.awid),
        .m_axi_awaddr   (axi.awaddr),
        .m_axi_awlen    (axi.awlen),
        .m_axi_awsize   (axi.awsize),
        .m_axi_awburst  (axi.awburst),
        .m_axi_wvalid   (axi.wvalid),
        .m_axi_wready   (axi.wready),
        .m_axi_wdata    (axi.wdata),
        .m_axi_wstrb    (axi.wstrb),
        .m_axi_wlast    (axi.wlast),
        .m_axi_bvalid   (axi.bvalid),
        .m_axi_bready   (axi.bready),
        .m_axi_bid      (axi.bid),
        .m_axi_bresp    (axi.bresp),
        .m_axi_arvalid  (axi.arvalid),
        .m_axi_arready  (axi.arready),
        .m_axi_arid     (axi.arid),
        .m_axi_araddr   (axi.araddr),
        .m_axi_arlen    (axi.arlen),
        .m_axi_arsize   (axi.arsize),
        .m_axi_arburst  (axi.arburst),
        .m_axi_rvalid   (axi.rvalid),
        .m_axi_rready   (axi.rready),
        .m_axi_rid      (axi.rid),
        .m_axi_rdata    (axi.rdata),
        .m_axi_rresp    (axi.rresp),
        .m_axi_rlast    (axi.rlast),
        .irq            (axil.irq)
    );

    // CHECKERS AT POWER-ON
    // The reset is registered at the top and again in each unit, so for the
    // first two edges the units' checkers would see the random start state.
    // They are held off until the reset has reached every unit.
    initial begin
        $assertoff(0, u_dut);
        repeat (2) @(posedge clk);
        @(negedge clk);
        $asserton(0, u_dut);
    end

    // ENVIRONMENT
    gv_axil_master master;
    gv_axi_mem     mem;
    gv_scoreboard  board;
    gv_venc_host   host;
    gv_error_bound bound;

    string  test_name = "e2e_qcif";
    string  outdir = "build";
    string  profile_name = "throughput";
    int     seed = 1;
    int     max_cycles = 6000000;
    int     stall_cycles = 1500000;
    int     failures;
    longint cycle;
    longint last_progress;
    int     last_records;

    function automatic void check(bit condition, string text);
        if (!condition) begin
            failures++;
            $error("%s: %s", test_name, text);
        end
    endfunction

    // WATCHDOG
    // A test that stops completing frames, or runs past its cycle budget,
    // ends here as a failure.
    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (board != null && board.records != last_records) begin
            last_records <= board.records;
            last_progress <= cycle;
        end
        if (mem != null && (cycle >= max_cycles || cycle - last_progress >= stall_cycles))
            $display("%s", mem.write_state());
        if (cycle >= max_cycles) $fatal(1, "watchdog: %s ran %0d cycles", test_name, cycle);
        if (cycle - last_progress >= stall_cycles)
            $fatal(1, "watchdog: %s made no progress for %0d cycles (cycle %0d)", test_name,
                   stall_cycles, cycle);
    end

    // RESET FIGURES
    // Shortest rst_n pulse, and the cycle after rst_n rises, counted from 1,
    // from which each port may drive a valid or ready.
    localparam int ResetMinCycles = 3;
    localparam int ResetOpenCycles = 5;
    localparam int MasterOpenCycles = 5;

`ifdef GV_MODEL
`ifndef GV_NETLIST
    // RATE-CONTROL REPORTS
    // Every macroblock report of mode decision is kept with the request rate
    // control gave for it, so that the model check compares each macroblock.
    wire [`GV_NUM_SLOTS*`GV_D_W-1:0] rc_desc = u_dut.u_rc.desc_flat;

    always @(posedge clk) begin
        if (rst_n && board != null) begin
            if (u_dut.u_rc.frame_start)
                board.model.rc_frame_start(rc_desc[u_dut.u_rc.frame_slot*`GV_D_W + `GV_D_STREAM_LSB +: 4],
                                           rc_desc[u_dut.u_rc.frame_slot*`GV_D_W + `GV_D_FRAME_NUM_LSB +: 16]);
            if (u_dut.u_rc.mb_bits_valid)
                board.model.rc_report(rc_desc[u_dut.u_rc.mb_bits_slot*`GV_D_W + `GV_D_STREAM_LSB +: 4],
                                      u_dut.u_rc.mb_bits, u_dut.u_rc.mb_bits_qp,
                                      u_dut.u_rc.mb_qp[u_dut.u_rc.mb_bits_slot*6 +: 6]);
        end
    end

`endif
`endif
    // RESET RULES AT THE PORTS
    // Outputs are checked from the second edge that samples reset low. At the
    // first one the registers have not seen reset yet (at power-on they hold
    // their random start values).
    // Each rule is reported once per reset.
    logic in_reset;
    bit   reported[3];

    always @(posedge clk) begin
        in_reset <= !rst_n;
        if (rst_n) reported = '{0, 0, 0};
        if (in_reset && !rst_n && !reported[0] && (axi.arvalid === 1'b1 || axi.awvalid === 1'b1 ||
                                                   axi.wvalid === 1'b1)) begin
            check(0, $sformatf("AXI master valid during reset (cycle %0d)", cycle));
            reported[0] = 1;
        end
        if (in_reset && !rst_n && !reported[1] && (axi.bready === 1'b1 || axi.rready === 1'b1)) begin
            check(0, $sformatf("AXI master BREADY or RREADY during reset (cycle %0d)", cycle));
            reported[1] = 1;
        end
        if (in_reset && !rst_n && !reported[2] && axil.irq === 1'b1) begin
            check(0, "irq during reset");
            reported[2] = 1;
        end
        if (rst_n && $isunknown({axi.arvalid, axi.awvalid, axi.wvalid, axi.bready, axi.rready,
                                 axil.awready, axil.wready, axil.arready, axil.bvalid,
                                 axil.rvalid, axil.irq}))
            check(0, "control output unknown out of reset");
    end

    // Reset of the whole block, taken with the register bus held idle so that
    // no access is cut in half.
    task automatic apply_reset(int cycles);
        host.service.get();
        master.bus.get();
        @(posedge clk);
        rst_n <= 0;
        repeat (cycles) @(posedge clk);
        board.reset_all();
        rst_n <= 1;
        master.bus.put();
        host.service.put();
    endtask

    `include "gv_top_tests.svh"

    initial begin : main
        string clip;
        void'($value$plusargs("test=%s", test_name));
        void'($value$plusargs("outdir=%s", outdir));
        void'($value$plusargs("seed=%d", seed));
        void'($value$plusargs("max_cycles=%d", max_cycles));
        void'($value$plusargs("stall_cycles=%d", stall_cycles));
        void'($value$plusargs("profile=%s", profile_name));
        gv_rng::seed(seed);

        master = new(axil);
        mem = new(axi, gv_mem_profile::make(profile_name));
        board = new(mem, outdir);
`ifdef GV_MODEL
        // one build with the model serves every test, and a test that does not ask for it leaves it out
        if ($test$plusargs("no_model")) board.model_compare = 0;
`endif
        host = new(master, mem, board);
        bound = new(axi, mem, board);
        board.inter_enable = BuildInter;
`ifdef GV_MODEL
        board.model.inter_enable = BuildInter;
`endif
        board.open();
        for (int s = 0; s < 16; s++) begin
            int value;
            if (!$value$plusargs($sformatf("clip%0d=%%s", s), clip)) continue;
            host.clip_path[s] = clip;
            void'($value$plusargs($sformatf("clip%0d_w=%%d", s), value));
            host.clip_width[s] = value;
            void'($value$plusargs($sformatf("clip%0d_h=%%d", s), value));
            host.clip_height[s] = value;
            void'($value$plusargs($sformatf("clip%0d_frames=%%d", s), value));
            host.clip_frames[s] = value;
        end
        $display("tb_top: test %s seed %0d memory profile %s build %s", test_name, seed,
                 mem.profile.name, BuildName);

        axil.check_ports = 1;
        axil.open_cycles = ResetOpenCycles;
        axi.check_ports = 1;
        axi.open_cycles = MasterOpenCycles;
        master.idle();
        fork
            mem.run();
            master.monitor();
            bound.run();
        join_none
        // A test with a short power-on pulse starts in the first cycle with rst_n high.
        repeat (power_on_pulse(test_name) > 0 ? power_on_pulse(test_name) : 16) @(posedge clk);
        rst_n <= 1;
        if (power_on_pulse(test_name) == 0) @(posedge clk);

        run_test(test_name);

        repeat (200) @(posedge clk);
        board.final_check();
        mem.final_check();
        check(mem.errors == 0, $sformatf("%0d memory model faults", mem.errors));
        check(master.errors == 0, $sformatf("%0d register bus faults", master.errors));
        check(host.errors == 0, $sformatf("%0d host faults", host.errors));
        check(board.errors == 0, $sformatf("%0d scoreboard faults", board.errors));
        bound.report();
        check(bound.errors == 0, $sformatf("%0d new addresses of a frame more than %0d cycles after its error response",
                                           bound.errors, bound.AddressCycles));
`ifdef GV_MODEL
        $display("tb_top: model compared %0d frames, %0d mismatched, largest MB %0d bits, most vectors in two MBs %0d",
                 board.model.frames, board.model.mismatched_frames, board.model.max_layer_bits,
                 board.model.max_mvs_pair);
        $display("tb_top: %0d macroblock QPs and rate-control requests compared with the model",
                 board.model.rc_checked_mbs);
        check(board.model.errors == 0, $sformatf("%0d model mismatches", board.model.errors));
`endif
        $display("tb_top: %0d records, %0d read bursts, %0d write bursts, peak %0d reads outstanding, %0d cycles",
                 board.records, mem.read_bursts, mem.write_bursts, mem.max_outstanding_reads, cycle);
        if (failures == 0) $display("PASS tb_top %s", test_name);
        else $display("FAIL tb_top %s: %0d failures", test_name, failures);
        $finish;
    end
endmodule
