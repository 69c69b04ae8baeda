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
    input wire                      grant_wvalid,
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
    // The beats of a burst may go before its address is taken, so a burst ends when both its
    // address and its last beat have been taken, in either order.
    reg                     aw_taken_reg;
    reg                     w_finished_reg;
    reg [7:0]               len_reg;
    reg [`GV_AXI_ID_W-1:0]  id_reg;
    reg [8:0]               beat_reg;
    reg                     beat_grant_reg;
    reg [15:0]              outstanding_dbf;
    reg [15:0]              outstanding_odma;

    wire aw_fire = m_axi_awvalid && m_axi_awready;
    wire w_fire  = m_axi_wvalid && m_axi_wready;
    wire b_fire  = m_axi_bvalid && m_axi_bready;

    wire                    aw_taken_next   = aw_taken_reg || aw_fire;
    wire                    w_finished_next = w_finished_reg || (w_fire && m_axi_wlast);
    wire [7:0]              burst_len       = aw_taken_reg ? len_reg : m_axi_awlen;
    wire [`GV_AXI_ID_W-1:0] burst_id        = aw_taken_reg ? id_reg : m_axi_awid;
    wire [`GV_AXI_ID_W-1:0] grant_id        = grant ? `GV_AWID_ODMA : `GV_AWID_DBF;

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_taken_reg     <= 1'b0;
            w_finished_reg   <= 1'b0;
            beat_reg         <= 9'd0;
            outstanding_dbf  <= 16'd0;
            outstanding_odma <= 16'd0;
        end else begin
            if (aw_taken_next && w_finished_next) begin
                aw_taken_reg   <= 1'b0;
                w_finished_reg <= 1'b0;
            end else begin
                aw_taken_reg   <= aw_taken_next;
                w_finished_reg <= w_finished_next;
            end
            if (aw_fire) begin
                len_reg <= m_axi_awlen;
                id_reg  <= m_axi_awid;
            end
            if (w_fire) begin
                beat_reg       <= m_axi_wlast ? 9'd0 : beat_reg + 9'd1;
                beat_grant_reg <= grant;
            end
            outstanding_dbf <= outstanding_dbf + ((aw_fire && m_axi_awid == `GV_AWID_DBF) ? 16'd1 : 16'd0)
                                               - ((b_fire && m_axi_bid == `GV_AWID_DBF) ? 16'd1 : 16'd0);
            outstanding_odma <= outstanding_odma + ((aw_fire && m_axi_awid == `GV_AWID_ODMA) ? 16'd1 : 16'd0)
                                                 - ((b_fire && m_axi_bid == `GV_AWID_ODMA) ? 16'd1 : 16'd0);
        end
    end

    a_w_in_burst: assert property (m_axi_wvalid |-> !w_finished_reg && (aw_taken_reg || m_axi_awvalid))
        else begin failures++; $error("%m"); end
    a_w_client:   assert property (m_axi_wvalid |-> burst_id == grant_id)
        else begin failures++; $error("%m"); end
    a_w_whole:    assert property (m_axi_wvalid && beat_reg != 9'd0 |-> grant == beat_grant_reg)
        else begin failures++; $error("%m"); end
    a_wlast_last: assert property (w_fire |-> m_axi_wlast == (beat_reg == {1'b0, burst_len}))
        else begin failures++; $error("%m"); end
    a_no_aw_open: assert property (aw_fire |-> !aw_taken_reg)
        else begin failures++; $error("%m"); end

    // W does not wait for AWREADY
    a_w_not_held: assert property (m_axi_awvalid && grant_wvalid && !w_finished_reg |-> m_axi_wvalid)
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
    .grant_wvalid  (grant_wvalid),
    .arbitrate     (state_reg == ST_IDLE),
    .grant         (grant_reg),
    .last_grant    (last_reg)
);
