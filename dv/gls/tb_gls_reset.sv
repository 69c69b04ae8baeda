`timescale 1ns / 1ps
`include "gv_defs.vh"

// The synthesized netlist starts from unknown values and is reset with a
// pulse of GV_TB_POWER_ON_CYCLES, then again in mid-run with pulses of one,
// two and three cycles. Every control output must be low from the first cycle
// of each reset, a register read presented in the first cycle after each
// reset must be taken exactly when the ports open, and the control outputs
// must then stay known
module tb_gls_reset;

`ifndef GV_TB_POWER_ON_CYCLES
`define GV_TB_POWER_ON_CYCLES 1
`endif
    localparam POWER_ON_CYCLES = `GV_TB_POWER_ON_CYCLES;
    localparam OPEN_CYCLE      = 5;    // first cycle with rst_n high in which the ports take a transfer
    localparam WATCH_CYCLES = 2000;
    localparam [31:0] ID_VALUE = 32'h4756_0100;   // GV_ID_VALUE of the register header

    // BUILD
`ifdef GV_TB_INTRA
    localparam int BuildStreams = 16;
    localparam int BuildInter   = 0;
`elsif GV_TB_SINGLE
    localparam int BuildStreams = 1;
    localparam int BuildInter   = 1;
`else
    localparam int BuildStreams = 16;
    localparam int BuildInter   = 1;
`endif

    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1.302 clk = !clk;

    wire                       s_axil_awready;
    wire                       s_axil_wready;
    wire                       s_axil_bvalid;
    wire [1:0]                 s_axil_bresp;
    wire                       s_axil_arready;
    wire                       s_axil_rvalid;
    wire [31:0]                s_axil_rdata;
    wire [1:0]                 s_axil_rresp;
    wire                       m_axi_awvalid;
    wire [`GV_AXI_ID_W-1:0]    m_axi_awid;
    wire [`GV_ADDR_W-1:0]      m_axi_awaddr;
    wire [7:0]                 m_axi_awlen;
    wire [2:0]                 m_axi_awsize;
    wire [1:0]                 m_axi_awburst;
    wire                       m_axi_wvalid;
    wire [`GV_AXI_DATA_W-1:0]  m_axi_wdata;
    wire [`GV_AXI_STRB_W-1:0]  m_axi_wstrb;
    wire                       m_axi_wlast;
    wire                       m_axi_bready;
    wire                       m_axi_arvalid;
    wire [`GV_AXI_ID_W-1:0]    m_axi_arid;
    wire [`GV_ADDR_W-1:0]      m_axi_araddr;
    wire [7:0]                 m_axi_arlen;
    wire [2:0]                 m_axi_arsize;
    wire [1:0]                 m_axi_arburst;
    wire                       m_axi_rready;
    wire                       irq;
    reg                        arvalid = 1'b0;
    reg [`GV_AXIL_ADDR_W-1:0]  araddr = {`GV_AXIL_ADDR_W{1'b0}};

    gv_venc_top u_dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .s_axil_awvalid (1'b0),
        .s_axil_awready (s_axil_awready),
        .s_axil_awaddr  ({`GV_AXIL_ADDR_W{1'b0}}),
        .s_axil_awprot  (3'd0),
        .s_axil_wvalid  (1'b0),
        .s_axil_wready  (s_axil_wready),
        .s_axil_wdata   (32'd0),
        .s_axil_wstrb   (4'd0),
        .s_axil_bvalid  (s_axil_bvalid),
        .s_axil_bready  (1'b1),
        .s_axil_bresp   (s_axil_bresp),
        .s_axil_arvalid (arvalid),
        .s_axil_arready (s_axil_arready),
        .s_axil_araddr  (araddr),
        .s_axil_arprot  (3'd0),
        .s_axil_rvalid  (s_axil_rvalid),
        .s_axil_rready  (1'b1),
        .s_axil_rdata   (s_axil_rdata),
        .s_axil_rresp   (s_axil_rresp),
        .m_axi_awvalid  (m_axi_awvalid),
        .m_axi_awready  (1'b0),
        .m_axi_awid     (m_axi_awid),
        .m_axi_awaddr   (m_axi_awaddr),
        .m_axi_awlen    (m_axi_awlen),
        .m_axi_awsize   (m_axi_awsize),
        .m_axi_awburst  (m_axi_awburst),
        .m_axi_wvalid   (m_axi_wvalid),
        .m_axi_wready   (1'b0),
        .m_axi_wdata    (m_axi_wdata),
        .m_axi_wstrb    (m_axi_wstrb),
        .m_axi_wlast    (m_axi_wlast),
        .m_axi_bvalid   (1'b0),
        .m_axi_bready   (m_axi_bready),
        .m_axi_bid      ({`GV_AXI_ID_W{1'b0}}),
        .m_axi_bresp    (2'd0),
        .m_axi_arvalid  (m_axi_arvalid),
        .m_axi_arready  (1'b0),
        .m_axi_arid     (m_axi_arid),
        .m_axi_araddr   (m_axi_araddr),
        .m_axi_arlen    (m_axi_arlen),
        .m_axi_arsize   (m_axi_arsize),
        .m_axi_arburst  (m_axi_arburst),
        .m_axi_rvalid   (1'b0),
        .m_axi_rready   (m_axi_rready),
        .m_axi_rid      ({`GV_AXI_ID_W{1'b0}}),
        .m_axi_rdata    ({`GV_AXI_DATA_W{1'b0}}),
        .m_axi_rresp    (2'd0),
        .m_axi_rlast    (1'b0),
        .irq            (irq)
    );

    // CONTROL OUTPUTS
    wire [11:0] control = {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                           m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready,
                           irq, 1'b0};

    int bad_cycles;
    reg [31:0] read_data;

    task automatic fault(input string what);
        bad_cycles++;
        if (bad_cycles <= 10) $error("%s", what);
    endtask

    // RESET PULSE
    // rst_n falls and rises just after a rising edge, and every output is
    // checked at the falling edge of each cycle in between.
    task automatic reset_pulse(input string name, input int width);
        @(posedge clk);
        #0.5 rst_n = 1'b0;
        for (int cycle = 1; cycle <= width; cycle++) begin
            @(negedge clk);
            if (control !== 12'd0) begin
                fault($sformatf("%s, cycle %0d of reset: control outputs %b", name, cycle, control));
            end
            if (cycle < width) @(posedge clk);
        end
        @(posedge clk);
        #0.5 rst_n = 1'b1;
    endtask

    // MID-RUN RESET WITH A READ PRESENTED THROUGHOUT
    task automatic mid_run_reset(input string name, input int width);
        @(negedge clk);
        araddr  = `GV_AXIL_ADDR_W'h000;
        arvalid = 1'b1;
        reset_pulse(name, width);
        first_cycle_read(name);
        watch({"after the ", name, " reset"});
    endtask

    // READ IN THE FIRST CYCLE AFTER RESET
    // The read is presented with rst_n rising. Its address must be taken in
    // the cycle the ports open, and nothing else may be driven before then.
    task automatic first_cycle_read(input string name);
        int cycle;
        araddr  = `GV_AXIL_ADDR_W'h000;
        arvalid = 1'b1;
        cycle = 1;
        @(negedge clk);
        while (s_axil_arready !== 1'b1 && cycle < OPEN_CYCLE + 100) begin
            if (control !== 12'd0) begin
                fault($sformatf("%s, cycle %0d after reset: control outputs %b before the ports open", name,
                                cycle, control));
            end
            @(negedge clk);
            cycle++;
        end
        if (cycle != OPEN_CYCLE) begin
            fault($sformatf("%s: read taken in cycle %0d after reset, expected %0d", name, cycle, OPEN_CYCLE));
        end
        @(posedge clk);
        #0.5 arvalid = 1'b0;
        cycle = 0;
        @(negedge clk);
        while (s_axil_rvalid !== 1'b1 && cycle < 100) begin
            @(negedge clk);
            cycle++;
        end
        if (s_axil_rvalid !== 1'b1 || s_axil_rdata !== ID_VALUE) begin
            fault($sformatf("%s: ID read in the first cycle after reset returned %h", name, s_axil_rdata));
        end
        @(posedge clk);
    endtask

    // IDLE WATCH
    task automatic watch(input string name);
        for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
            @(negedge clk);
            if ($isunknown(control)) begin
                fault($sformatf("%s, cycle %0d: control outputs %b", name, cycle, control));
            end
            if (m_axi_awvalid === 1'b1 || m_axi_wvalid === 1'b1 || m_axi_arvalid === 1'b1
                || s_axil_bvalid === 1'b1 || s_axil_rvalid === 1'b1 || irq === 1'b1) begin
                fault($sformatf("%s, cycle %0d: a request or interrupt without any access", name, cycle));
            end
        end
    endtask

    // REGISTER READ
    task automatic read_register(input [`GV_AXIL_ADDR_W-1:0] address, output [31:0] data);
        int wait_cycles;
        @(negedge clk);
        araddr  = address;
        arvalid = 1'b1;
        wait_cycles = 0;
        do begin
            @(posedge clk);
            wait_cycles++;
        end while (s_axil_arready !== 1'b1 && wait_cycles < 100);
        @(negedge clk);
        arvalid = 1'b0;
        wait_cycles = 0;
        while (s_axil_rvalid !== 1'b1 && wait_cycles < 100) begin
            @(negedge clk);
            wait_cycles++;
        end
        data = (s_axil_rvalid === 1'b1) ? s_axil_rdata : 32'hxxxx_xxxx;
        @(posedge clk);
    endtask

    initial begin
        bad_cycles = 0;

        // FROM UNKNOWN VALUES
        for (int cycle = 1; cycle <= POWER_ON_CYCLES; cycle++) begin
            @(negedge clk);
            if (control !== 12'd0) fault($sformatf("power-on, cycle %0d of reset: control outputs %b", cycle, control));
        end
        @(posedge clk);
        #0.5 rst_n = 1'b1;
        first_cycle_read("power-on");
        watch("after power-on");
        read_register(`GV_AXIL_ADDR_W'h004, read_data);
        if ($isunknown(read_data) || read_data[4:0] != BuildStreams || read_data[8] != BuildInter) begin
            fault($sformatf("CAPS register read %h, expected %0d streams and inter path %0d", read_data,
                            BuildStreams, BuildInter));
        end

        // IN MID-RUN
        mid_run_reset("one-cycle mid-run", 1);
        mid_run_reset("two-cycle mid-run", 2);
        mid_run_reset("three-cycle mid-run", 3);

        // A SECOND PULSE IN THE CYCLE THE PORTS WOULD OPEN
        // The count restarts, so the ports open in cycle 5 after the second pulse.
        reset_pulse("first of two", 1);
        for (int cycle = 1; cycle < OPEN_CYCLE - 1; cycle++) begin
            @(negedge clk);
            if (control !== 12'd0) begin
                fault($sformatf("first of two, cycle %0d after reset: control outputs %b", cycle, control));
            end
        end
        mid_run_reset("second of two", 1);

        if (bad_cycles == 0) begin
            $display("PASS tb_gls_reset: outputs low through a %0d-cycle reset at power-on and 1, 2, 3 and 1 + 1-cycle resets in mid-run, first-cycle reads taken in cycle %0d, control outputs known for %0d cycles after each",
                     POWER_ON_CYCLES, OPEN_CYCLE, WATCH_CYCLES);
        end else begin
            $display("FAIL tb_gls_reset: %0d faults", bad_cycles);
        end
        $finish;
    end

endmodule
