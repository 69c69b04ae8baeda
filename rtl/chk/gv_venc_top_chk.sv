// Port gating around reset, and aborts against the stage that holds the killed frame
`include "gv_defs.vh"

module gv_venc_top_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      ports_open,
    input wire                      core_rst_n,
    input wire                      ctrl_rst_n,
    input wire                      rc_rst_n,
    input wire                      fetch_rst_n,
    input wire                      md_rst_n,
    input wire                      bsw_rst_n,
    input wire                      dbf_rst_n,
    input wire                      odma_rst_n,
    input wire                      arb_rst_n,
    input wire                      init_done,

    // PORT HANDSHAKES
    input wire                      s_axil_awready,
    input wire                      s_axil_wready,
    input wire                      s_axil_bvalid,
    input wire                      s_axil_arready,
    input wire                      s_axil_rvalid,
    input wire                      m_axi_awvalid,
    input wire                      m_axi_wvalid,
    input wire                      m_axi_bready,
    input wire                      m_axi_arvalid,
    input wire                      m_axi_rready,
    input wire                      irq,

    // HANDSHAKES SEEN BY THE UNITS
    input wire                      ctrl_awvalid,
    input wire                      ctrl_wvalid,
    input wire                      ctrl_arvalid,
    input wire                      ctrl_bready,
    input wire                      ctrl_rready,
    input wire                      fetch_arready,
    input wire                      fetch_rvalid,
    input wire                      arb_awready,
    input wire                      arb_wready,
    input wire                      arb_bvalid,

    input wire [`GV_NUM_SLOTS-1:0]  slot_kill,
    input wire [`GV_NUM_SLOTS-1:0]  fetch_busy,
    input wire [`GV_NUM_SLOTS-1:0]  ime_busy,
    input wire [`GV_NUM_SLOTS-1:0]  fme_busy,
    input wire [`GV_NUM_SLOTS-1:0]  md_busy,
    input wire [`GV_NUM_SLOTS-1:0]  bsw_busy,
    input wire [`GV_NUM_SLOTS-1:0]  dbf_busy,
    input wire [`GV_NUM_SLOTS-1:0]  odma_busy
);

    default clocking cb @(posedge clk); endclocking

    localparam OPEN_CYCLE = 5;    // first cycle after the pin rises in which the ports are open
    localparam UNIT_LAG   = 2;    // cycles from the pin to the reset of every unit

    // UNIT RESETS
    wire units_run  = ctrl_rst_n && rc_rst_n && fetch_rst_n && md_rst_n && bsw_rst_n && dbf_rst_n &&
                      odma_rst_n && arb_rst_n;
    wire units_rst  = !ctrl_rst_n && !rc_rst_n && !fetch_rst_n && !md_rst_n && !bsw_rst_n && !dbf_rst_n &&
                      !odma_rst_n && !arb_rst_n;

    // Taken at the edge as well, because disable iff reads values after it
    reg units_sampled_reg;

    always @(posedge clk) begin
        units_sampled_reg <= units_run;
    end

    default disable iff (!units_run || !units_sampled_reg);

    // CYCLES SINCE THE PIN ROSE
    // Kept here apart from the top's own count. The first cycle with the pin
    // high is cycle 1, and the count stops at OPEN_CYCLE.
    reg [3:0]          since_rise_reg;
    reg [UNIT_LAG-1:0] pin_history_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            since_rise_reg <= 4'd1;
        end else if (since_rise_reg != OPEN_CYCLE) begin
            since_rise_reg <= since_rise_reg + 4'd1;
        end
        pin_history_reg <= {pin_history_reg[UNIT_LAG-2:0], rst_n};
    end

    wire pin_lagged = pin_history_reg[UNIT_LAG-1];
    wire closed     = !rst_n || since_rise_reg != OPEN_CYCLE;

    // RESET OF THE UNITS
    // Every unit follows the pin two cycles late, for any width, and leaves
    // reset in cycle 3 after the pin rises.
    a_units_follow: assert property (disable iff (1'b0) pin_lagged ? units_run : units_rst);
    a_core_follow:  assert property (disable iff (1'b0) core_rst_n == pin_history_reg[0]);

    // PORT GATING
    // These hold in reset as well, so each one turns the default disable off.
    wire slave_out  = s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid;
    wire read_out   = m_axi_arvalid || m_axi_rready;
    wire write_out  = m_axi_awvalid || m_axi_wvalid || m_axi_bready;
    wire slave_in   = ctrl_awvalid || ctrl_wvalid || ctrl_arvalid || ctrl_bready || ctrl_rready;
    wire master_in  = fetch_arready || fetch_rvalid || arb_awready || arb_wready || arb_bvalid;

    a_open_cycle:      assert property (disable iff (1'b0) ports_open == !closed);
    a_slave_closed:    assert property (disable iff (1'b0) closed |-> !slave_out);
    a_master_closed:   assert property (disable iff (1'b0) closed |-> !read_out && !write_out);
    a_irq_closed:      assert property (disable iff (1'b0) closed |-> !irq);
    a_inputs_masked:   assert property (disable iff (1'b0) closed |-> !slave_in && !master_in);
    a_slave_reset:     assert property (disable iff (1'b0) !ctrl_rst_n |-> !slave_out);
    a_read_reset:      assert property (disable iff (1'b0) !fetch_rst_n |-> !read_out);
    a_write_reset:     assert property (disable iff (1'b0) !(arb_rst_n && dbf_rst_n && odma_rst_n) |-> !write_out);
    a_open_after_init: assert property (disable iff (1'b0) ports_open |-> units_run && init_done);

    // ABORT PER STAGE
    reg [`GV_NUM_SLOTS-1:0] kill_prev_reg;

    always @(posedge clk) begin
        if (!ctrl_rst_n) begin
            kill_prev_reg <= {`GV_NUM_SLOTS{1'b0}};
        end else begin
            kill_prev_reg <= slot_kill;
        end
    end

    wire [`GV_NUM_SLOTS-1:0] kill_start = slot_kill & ~kill_prev_reg;

    c_abort_fetch: cover property (|(kill_start & fetch_busy));
    c_abort_ime:   cover property (|(kill_start & ime_busy));
    c_abort_fme:   cover property (|(kill_start & fme_busy));
    c_abort_md:    cover property (|(kill_start & md_busy));
    c_abort_bsw:   cover property (|(kill_start & bsw_busy));
    c_abort_dbf:   cover property (|(kill_start & dbf_busy));
    c_abort_odma:  cover property (|(kill_start & odma_busy));

endmodule

bind gv_venc_top gv_venc_top_chk u_gv_venc_top_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ports_open     (ports_open),
    .core_rst_n     (core_rst_n),
    .ctrl_rst_n     (u_ctrl.rst_n),
    .rc_rst_n       (u_rc.rst_n),
    .fetch_rst_n    (u_fetch.rst_n),
    .md_rst_n       (u_md.rst_n),
    .bsw_rst_n      (u_bsw.rst_n),
    .dbf_rst_n      (u_dbf.rst_n),
    .odma_rst_n     (u_odma.rst_n),
    .arb_rst_n      (u_wr_arb.rst_n),
    .init_done      (init_done),
    .s_axil_awready (s_axil_awready),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rvalid  (s_axil_rvalid),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_rready   (m_axi_rready),
    .irq            (irq),
    .ctrl_awvalid   (ctrl_awvalid),
    .ctrl_wvalid    (ctrl_wvalid),
    .ctrl_arvalid   (ctrl_arvalid),
    .ctrl_bready    (ctrl_bready),
    .ctrl_rready    (ctrl_rready),
    .fetch_arready  (fetch_arready),
    .fetch_rvalid   (fetch_rvalid),
    .arb_awready    (arb_awready),
    .arb_wready     (arb_wready),
    .arb_bvalid     (arb_bvalid),
    .slot_kill      (slot_kill),
    .fetch_busy     (fetch_busy),
    .ime_busy       (ime_busy),
    .fme_busy       (fme_busy),
    .md_busy        (md_busy),
    .bsw_busy       (bsw_busy),
    .dbf_busy       (dbf_busy),
    .odma_busy      (odma_busy)
);
