`timescale 1ns / 1ps

interface gv_axi_if (
    input logic clk,
    input logic rst_n
);
    logic         awvalid;
    logic         awready;
    logic [3:0]   awid;
    logic [39:0]  awaddr;
    logic [7:0]   awlen;
    logic [2:0]   awsize;
    logic [1:0]   awburst;
    logic         wvalid;
    logic         wready;
    logic [127:0] wdata;
    logic [15:0]  wstrb;
    logic         wlast;
    logic         bvalid;
    logic         bready;
    logic [3:0]   bid;
    logic [1:0]   bresp;
    logic         arvalid;
    logic         arready;
    logic [3:0]   arid;
    logic [39:0]  araddr;
    logic [7:0]   arlen;
    logic [2:0]   arsize;
    logic [1:0]   arburst;
    logic         rvalid;
    logic         rready;
    logic [3:0]   rid;
    logic [127:0] rdata;
    logic [1:0]   rresp;
    logic         rlast;

    // PORT RULES
    // Off unless the testbench sets check_ports. Every failure is counted
    // under its rule's name. While planting is set, the self-test is driving
    // a violation on purpose, so a failure is counted and logged but does not
    // stop the run, and the self-test checks the counts instead.
    bit          check_ports;
    bit          planting;
    int unsigned open_cycles;     // edges after rst_n rises with the master still quiet
    int unsigned since_reset;
    int unsigned failures[string];

    function automatic void rule_failed(string rule, string text);
        failures[rule] = failures.exists(rule) ? failures[rule] + 1 : 1;
        if (planting) $display("axi port rule %s fired on a planted violation: %s", rule, text);
        else $error("%s", text);
    endfunction

    always @(posedge clk)
        if (!rst_n) since_reset <= 0;
        else if (since_reset != '1) since_reset <= since_reset + 1;

    wire master_active = awvalid || wvalid || arvalid || bready || rready;

    a_quiet_in_reset: assert property (@(posedge clk) check_ports && !rst_n |-> !master_active)
        else rule_failed("a_quiet_in_reset", "AXI master valid or ready while rst_n is low");
    a_quiet_until_open: assert property (@(posedge clk)
        check_ports && rst_n && since_reset + 1 < open_cycles |-> !master_active)
        else rule_failed("a_quiet_until_open", $sformatf(
            "AXI master valid or ready in cycle %0d after reset", $sampled(since_reset) + 1));

    // Handshake stability, on sampled values only. A reset pulse of one cycle
    // would otherwise open an attempt at the edge that samples it.
    a_ar_stable: assert property (@(posedge clk)
        check_ports && rst_n && arvalid && !arready |=>
        !rst_n || (arvalid && $stable({arid, araddr, arlen, arsize, arburst})))
        else rule_failed("a_ar_stable", "AR dropped or changed before ARREADY");
    a_aw_stable: assert property (@(posedge clk)
        check_ports && rst_n && awvalid && !awready |=>
        !rst_n || (awvalid && $stable({awid, awaddr, awlen, awsize, awburst})))
        else rule_failed("a_aw_stable", "AW dropped or changed before AWREADY");
    a_w_stable: assert property (@(posedge clk)
        check_ports && rst_n && wvalid && !wready |=>
        !rst_n || (wvalid && $stable({wdata, wstrb, wlast})))
        else rule_failed("a_w_stable", "W dropped or changed before WREADY");
    a_r_stable: assert property (@(posedge clk)
        check_ports && rst_n && rvalid && !rready |=>
        !rst_n || (rvalid && $stable({rid, rdata, rresp, rlast})))
        else rule_failed("a_r_stable", "R dropped or changed before RREADY");
    a_b_stable: assert property (@(posedge clk)
        check_ports && rst_n && bvalid && !bready |=>
        !rst_n || (bvalid && $stable({bid, bresp})))
        else rule_failed("a_b_stable", "B dropped or changed before BREADY");
endinterface
