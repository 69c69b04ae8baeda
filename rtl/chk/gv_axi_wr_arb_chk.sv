// Burst framing and response routing checks bound into gv_axi_wr_arb
`include "gv_defs.vh"

module gv_axi_wr_arb_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      m_axi_awvalid,
    input wire                      m_axi_awready,
    input wire [`GV_AXI_ID_W-1:0]   m_axi_awid,
    input wire [`GV_ADDR_W-1:0]     m_axi_awaddr,
    input wire [7:0]                m_axi_awlen,
    input wire                      m_axi_wvalid,
    input wire                      m_axi_wready,
    input wire [`GV_AXI_DATA_W-1:0] m_axi_wdata,
    input wire [`GV_AXI_STRB_W-1:0] m_axi_wstrb,
    input wire                      m_axi_wlast,
    input wire                      m_axi_bvalid,
    input wire                      m_axi_bready,
    input wire [`GV_AXI_ID_W-1:0]   m_axi_bid,
    input wire                      c0_awvalid,
    input wire                      c1_awvalid,
    input wire                      arbitrate,
    input wire                      grant,
    input wire                      last_grant
);

    default clocking cb @(posedge clk); endclocking

    // RESET AS THE UNIT TOOK IT
    // disable iff reads rst_n after the edge, when a one-cycle reset has
    // already ended. The copy taken at the edge turns that edge off as well.
    reg rst_sampled_reg;

    always @(posedge clk) begin
        rst_sampled_reg <= rst_n;
    end

    default disable iff (!rst_n || !rst_sampled_reg);

    int failures = 0;     // read by the unit testbench

    // BEATS OF THE GRANTED BURST
    reg        burst_open;
    reg [8:0]  beats_left;
    reg [15:0] outstanding_dbf;
    reg [15:0] outstanding_odma;

    wire aw_fire = m_axi_awvalid && m_axi_awready;
    wire w_fire  = m_axi_wvalid && m_axi_wready;
    wire b_fire  = m_axi_bvalid && m_axi_bready;

    always @(posedge clk) begin
        if (!rst_n) begin
            burst_open       <= 1'b0;
            beats_left       <= 9'd0;
            outstanding_dbf  <= 16'd0;
            outstanding_odma <= 16'd0;
        end else begin
            if (aw_fire) begin
                burst_open <= 1'b1;
                beats_left <= {1'b0, m_axi_awlen} + 9'd1;
            end else if (w_fire) begin
                beats_left <= beats_left - 9'd1;
                if (m_axi_wlast) begin
                    burst_open <= 1'b0;
                end
            end
            outstanding_dbf <= outstanding_dbf + ((aw_fire && m_axi_awid == `GV_AWID_DBF) ? 16'd1 : 16'd0)
                                               - ((b_fire && m_axi_bid == `GV_AWID_DBF) ? 16'd1 : 16'd0);
            outstanding_odma <= outstanding_odma + ((aw_fire && m_axi_awid == `GV_AWID_ODMA) ? 16'd1 : 16'd0)
                                                 - ((b_fire && m_axi_bid == `GV_AWID_ODMA) ? 16'd1 : 16'd0);
        end
    end

    a_w_in_burst: assert property (m_axi_wvalid |-> burst_open && !aw_fire)
        else begin failures++; $error("%m"); end
    a_wlast_last: assert property (w_fire |-> m_axi_wlast == (beats_left == 9'd1))
        else begin failures++; $error("%m"); end
    a_no_aw_open: assert property (aw_fire |-> !burst_open)
        else begin failures++; $error("%m"); end

    // ROUND ROBIN
    int contended = 0;    // read by the unit testbench

    always @(posedge clk) begin
        if (rst_n && arbitrate && c0_awvalid && c1_awvalid) begin
            contended <= contended + 1;
        end
    end

    a_round_robin: assert property (arbitrate && c0_awvalid && c1_awvalid |=> grant != $past(last_grant))
        else begin failures++; $error("%m"); end

    // RESPONSES
    a_b_known:    assert property (m_axi_bvalid |-> (m_axi_bid == `GV_AWID_DBF && outstanding_dbf != 16'd0) ||
                                                    (m_axi_bid == `GV_AWID_ODMA && outstanding_odma != 16'd0))
        else begin failures++; $error("%m"); end

    // HANDSHAKES
    a_aw_stable:  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awid) &&
                                   $stable(m_axi_awaddr) && $stable(m_axi_awlen))
        else begin failures++; $error("%m"); end
    a_w_stable:   assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) &&
                                   $stable(m_axi_wstrb) && $stable(m_axi_wlast))
        else begin failures++; $error("%m"); end

endmodule

bind gv_axi_wr_arb gv_axi_wr_arb_chk u_gv_axi_wr_arb_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bid     (m_axi_bid),
    .c0_awvalid    (c0_awvalid),
    .c1_awvalid    (c1_awvalid),
    .arbitrate     (state_reg == 2'd0),
    .grant         (grant_reg),
    .last_grant    (last_reg)
);
