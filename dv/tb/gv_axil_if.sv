`timescale 1ns / 1ps

interface gv_axil_if (
    input logic clk,
    input logic rst_n
);
    logic        awvalid;
    logic        awready;
    logic [15:0] awaddr;
    logic [2:0]  awprot;
    logic        wvalid;
    logic        wready;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
    logic        bvalid;
    logic        bready;
    logic [1:0]  bresp;
    logic        arvalid;
    logic        arready;
    logic [15:0] araddr;
    logic [2:0]  arprot;
    logic        rvalid;
    logic        rready;
    logic [31:0] rdata;
    logic [1:0]  rresp;
    logic        irq;

    // PORT RULES
    // Off unless the testbench sets check_ports. Failures are counted per rule,
    // and planting works as in gv_axi_if.
    bit          check_ports;
    bit          planting;
    int unsigned open_cycles;     // cycle after rst_n rises, from 1, in which the port may open
    int unsigned since_reset;
    int unsigned failures[string];

    function automatic void rule_failed(string rule, string text);
        failures[rule] = failures.exists(rule) ? failures[rule] + 1 : 1;
        if (planting) $display("axil port rule %s fired on a planted violation: %s", rule, text);
        else $error("%s", text);
    endfunction

    always @(posedge clk)
        if (!rst_n) since_reset <= 0;
        else if (since_reset != '1) since_reset <= since_reset + 1;

    wire slave_active = awready || wready || arready || bvalid || rvalid;

    a_quiet_in_reset: assert property (@(posedge clk) check_ports && !rst_n |-> !slave_active)
        else rule_failed("a_quiet_in_reset", "AXI-Lite ready or response while rst_n is low");
    a_quiet_until_open: assert property (@(posedge clk)
        check_ports && rst_n && since_reset + 1 < open_cycles |-> !slave_active)
        else rule_failed("a_quiet_until_open", $sformatf(
            "AXI-Lite ready or response in cycle %0d after reset", $sampled(since_reset) + 1));

    a_irq_quiet: assert property (@(posedge clk)
        check_ports && (!rst_n || since_reset + 1 < open_cycles) |-> !irq)
        else rule_failed("a_irq_quiet", "irq while rst_n is low or before the ports open");

    // Handshake stability, on sampled values only. A reset pulse of one cycle
    // would otherwise open an attempt at the edge that samples it.
    a_aw_stable: assert property (@(posedge clk)
        check_ports && rst_n && awvalid && !awready |=>
        !rst_n || (awvalid && $stable(awaddr)))
        else rule_failed("a_aw_stable", "AW dropped or changed before AWREADY");
    a_w_stable: assert property (@(posedge clk)
        check_ports && rst_n && wvalid && !wready |=>
        !rst_n || (wvalid && $stable({wdata, wstrb})))
        else rule_failed("a_w_stable", "W dropped or changed before WREADY");
    a_ar_stable: assert property (@(posedge clk)
        check_ports && rst_n && arvalid && !arready |=>
        !rst_n || (arvalid && $stable(araddr)))
        else rule_failed("a_ar_stable", "AR dropped or changed before ARREADY");
    a_b_stable: assert property (@(posedge clk)
        check_ports && rst_n && bvalid && !bready |=>
        !rst_n || (bvalid && $stable(bresp)))
        else rule_failed("a_b_stable", "B dropped or changed before BREADY");
    a_r_stable: assert property (@(posedge clk)
        check_ports && rst_n && rvalid && !rready |=>
        !rst_n || (rvalid && $stable({rdata, rresp})))
        else rule_failed("a_r_stable", "R dropped or changed before RREADY");
endinterface
