// Burst order, data timing, take-back and round-robin proof harness around gv_axi_wr_arb
`include "gv_defs.vh"

module gv_axi_wr_arb_fv #(
    parameter STALL_BOUND = 5,     // cycles of a presented burst without a handshake
    parameter SLAVE_WAIT  = 2,     // cycles a due handshake waits for READY
    parameter CLIENT_WAIT = 2      // cycles a granted client leaves WVALID low
) (
    input wire                      clk,
    input wire                      rst_in_n,
    input wire                      c0_awvalid,
    input wire [`GV_ADDR_W-1:0]     c0_awaddr,
    input wire [7:0]                c0_awlen,
    input wire                      c0_wvalid,
    input wire [`GV_AXI_DATA_W-1:0] c0_wdata,
    input wire [`GV_AXI_STRB_W-1:0] c0_wstrb,
    input wire                      c0_wlast,
    input wire                      c0_bready,
    input wire                      c1_awvalid,
    input wire [`GV_ADDR_W-1:0]     c1_awaddr,
    input wire [7:0]                c1_awlen,
    input wire                      c1_wvalid,
    input wire [`GV_AXI_DATA_W-1:0] c1_wdata,
    input wire [`GV_AXI_STRB_W-1:0] c1_wstrb,
    input wire                      c1_wlast,
    input wire                      c1_bready,
    input wire                      m_axi_awready,
    input wire                      m_axi_wready,
    input wire                      m_axi_bvalid,
    input wire [`GV_AXI_ID_W-1:0]   m_axi_bid,
    input wire [1:0]                m_axi_bresp
);

    // The unit registers its reset, so the harness follows the registered copy
    reg rst_n = 1'b0;

    always @(posedge clk) begin
        rst_n <= rst_in_n;
    end

    integer k;
    genvar  g;

    // DUT
    wire                      c0_awready;
    wire                      c0_awgrant;
    wire                      c0_wready;
    wire                      c0_bvalid;
    wire [1:0]                c0_bresp;
    wire                      c1_awready;
    wire                      c1_awgrant;
    wire                      c1_wready;
    wire                      c1_bvalid;
    wire [1:0]                c1_bresp;
    wire                      m_axi_awvalid;
    wire [`GV_AXI_ID_W-1:0]   m_axi_awid;
    wire [`GV_ADDR_W-1:0]     m_axi_awaddr;
    wire [7:0]                m_axi_awlen;
    wire [2:0]                m_axi_awsize;
    wire [1:0]                m_axi_awburst;
    wire                      m_axi_wvalid;
    wire [`GV_AXI_DATA_W-1:0] m_axi_wdata;
    wire [`GV_AXI_STRB_W-1:0] m_axi_wstrb;
    wire                      m_axi_wlast;
    wire                      m_axi_bready;

    gv_axi_wr_arb u_dut (
        .clk           (clk),
        .rst_in_n      (rst_in_n),
        .c0_awvalid    (c0_awvalid),
        .c0_awready    (c0_awready),
        .c0_awgrant    (c0_awgrant),
        .c0_awaddr     (c0_awaddr),
        .c0_awlen      (c0_awlen),
        .c0_wvalid     (c0_wvalid),
        .c0_wready     (c0_wready),
        .c0_wdata      (c0_wdata),
        .c0_wstrb      (c0_wstrb),
        .c0_wlast      (c0_wlast),
        .c0_bvalid     (c0_bvalid),
        .c0_bready     (c0_bready),
        .c0_bresp      (c0_bresp),
        .c1_awvalid    (c1_awvalid),
        .c1_awready    (c1_awready),
        .c1_awgrant    (c1_awgrant),
        .c1_awaddr     (c1_awaddr),
        .c1_awlen      (c1_awlen),
        .c1_wvalid     (c1_wvalid),
        .c1_wready     (c1_wready),
        .c1_wdata      (c1_wdata),
        .c1_wstrb      (c1_wstrb),
        .c1_wlast      (c1_wlast),
        .c1_bvalid     (c1_bvalid),
        .c1_bready     (c1_bready),
        .c1_bresp      (c1_bresp),
        .m_axi_awvalid (m_axi_awvalid),
        .m_axi_awready (m_axi_awready),
        .m_axi_awid    (m_axi_awid),
        .m_axi_awaddr  (m_axi_awaddr),
        .m_axi_awlen   (m_axi_awlen),
        .m_axi_awsize  (m_axi_awsize),
        .m_axi_awburst (m_axi_awburst),
        .m_axi_wvalid  (m_axi_wvalid),
        .m_axi_wready  (m_axi_wready),
        .m_axi_wdata   (m_axi_wdata),
        .m_axi_wstrb   (m_axi_wstrb),
        .m_axi_wlast   (m_axi_wlast),
        .m_axi_bvalid  (m_axi_bvalid),
        .m_axi_bready  (m_axi_bready),
        .m_axi_bid     (m_axi_bid),
        .m_axi_bresp   (m_axi_bresp)
    );

    // CYCLE ZERO IS RESET
    reg first_reg = 1'b1;

    always @(posedge clk) begin
        first_reg <= 1'b0;
    end

    // The rules bind the inputs of the proofs only. A testbench drives them between edges, where
    // a rule read as they change would fail for a moment.
`ifdef SYNTHESIS
    always @(*) begin
        if (first_reg) begin
            assume (!rst_in_n);
        end else begin
            assume (rst_in_n);
        end
    end
`endif

    // CLIENTS BY NUMBER
    // Client 0 is the deblocking writeback and client 1 the output DMA.
    wire [1:0]                     aw_valid = {c1_awvalid, c0_awvalid};
    wire [1:0]                     aw_ready = {c1_awready, c0_awready};
    wire [1:0]                     aw_grant = {c1_awgrant, c0_awgrant};
    wire [1:0]                     w_valid  = {c1_wvalid, c0_wvalid};
    wire [1:0]                     w_ready  = {c1_wready, c0_wready};
    wire [1:0]                     w_last   = {c1_wlast, c0_wlast};
    wire [1:0][`GV_ADDR_W-1:0]     aw_addr;
    wire [1:0][7:0]                aw_len;
    wire [1:0][`GV_AXI_DATA_W-1:0] w_data;
    wire [1:0][`GV_AXI_STRB_W-1:0] w_strb;
    wire [1:0][`GV_AXI_ID_W-1:0]   client_id;

    assign aw_addr[0]   = c0_awaddr;
    assign aw_addr[1]   = c1_awaddr;
    assign aw_len[0]    = c0_awlen;
    assign aw_len[1]    = c1_awlen;
    assign w_data[0]    = c0_wdata;
    assign w_data[1]    = c1_wdata;
    assign w_strb[0]    = c0_wstrb;
    assign w_strb[1]    = c1_wstrb;
    assign client_id[0] = `GV_AWID_DBF;
    assign client_id[1] = `GV_AWID_ODMA;

    // CLIENT BURSTS
    // A burst of a client starts when its grant is seen with its request up, and ends when the
    // address and the last beat have both been taken.
    reg  [1:0]      granted_reg;
    reg  [1:0]      taken_reg;
    reg  [1:0]      sent_reg;       // last beat taken
    reg  [1:0][7:0] beat_reg;
    reg  [1:0][7:0] len_reg;
    wire [1:0]      granted_now;
    wire [1:0]      taken_now;
    wire [1:0]      w_take;
    wire [1:0]      client_done;
    wire [1:0][7:0] len_now;

    generate
        for (g = 0; g < 2; g = g + 1) begin : g_client
            assign granted_now[g] = granted_reg[g] || (aw_grant[g] && aw_valid[g]);
            assign taken_now[g]   = taken_reg[g] || aw_ready[g];
            assign w_take[g]      = w_valid[g] && w_ready[g];
            assign client_done[g] = taken_now[g] && (sent_reg[g] || (w_take[g] && w_last[g]));
            assign len_now[g]     = granted_reg[g] ? len_reg[g] : aw_len[g];
        end
    endgenerate

    always @(posedge clk) begin
        for (k = 0; k < 2; k = k + 1) begin
            if (!rst_n || client_done[k]) begin
                granted_reg[k] <= 1'b0;
                taken_reg[k]   <= 1'b0;
                sent_reg[k]    <= 1'b0;
                beat_reg[k]    <= 8'd0;
            end else begin
                if (aw_grant[k] && aw_valid[k] && !granted_reg[k]) begin
                    granted_reg[k] <= 1'b1;
                    len_reg[k]     <= aw_len[k];
                end
                if (aw_ready[k]) begin
                    taken_reg[k] <= 1'b1;
                end
                if (w_take[k]) begin
                    beat_reg[k] <= beat_reg[k] + 8'd1;
                    if (w_last[k]) begin
                        sent_reg[k] <= 1'b1;
                    end
                end
            end
        end
    end

    // MASTER BURST
    // The burst on the master port opens when its address is first presented and closes when the
    // address and the last beat have both been taken.
    reg                     m_open_reg;
    reg                     m_aw_done_reg;
    reg                     m_w_done_reg;
    reg  [7:0]              m_beat_reg;
    reg  [`GV_AXI_ID_W-1:0] m_id_reg;
    reg  [7:0]              m_len_reg;

    wire                     aw_fire   = m_axi_awvalid && m_axi_awready;
    wire                     w_fire    = m_axi_wvalid && m_axi_wready;
    wire                     b_fire    = m_axi_bvalid && m_axi_bready;
    wire                     m_live    = m_open_reg || m_axi_awvalid;
    wire [`GV_AXI_ID_W-1:0]  cur_id    = m_open_reg ? m_id_reg : m_axi_awid;
    wire [7:0]               cur_len   = m_open_reg ? m_len_reg : m_axi_awlen;
    wire                     m_done    = m_live && (m_aw_done_reg || aw_fire) &&
                                         (m_w_done_reg || (w_fire && m_axi_wlast));
    wire                     src       = (cur_id == `GV_AWID_ODMA);
    wire                     aw_src    = (m_axi_awid == `GV_AWID_ODMA);
    wire                     new_burst = m_axi_awvalid && !m_open_reg;

    always @(posedge clk) begin
        if (!rst_n || m_done) begin
            m_open_reg    <= 1'b0;
            m_aw_done_reg <= 1'b0;
            m_w_done_reg  <= 1'b0;
            m_beat_reg    <= 8'd0;
        end else if (m_live) begin
            m_open_reg <= 1'b1;
            if (!m_open_reg) begin
                m_id_reg  <= m_axi_awid;
                m_len_reg <= m_axi_awlen;
            end
            if (aw_fire) begin
                m_aw_done_reg <= 1'b1;
            end
            if (w_fire) begin
                m_beat_reg <= m_beat_reg + 8'd1;
                if (m_axi_wlast) begin
                    m_w_done_reg <= 1'b1;
                end
            end
        end
    end

    // RESPONSES OWED PER ID
    // Saturates at three, after which a response is allowed more freely than the bus would.
    reg [1:0][1:0] owed_reg;

    always @(posedge clk) begin
        for (k = 0; k < 2; k = k + 1) begin
            if (!rst_n) begin
                owed_reg[k] <= 2'd0;
            end else if (m_done && (src == k[0]) && !(b_fire && (m_axi_bid == client_id[k]))) begin
                owed_reg[k] <= (owed_reg[k] == 2'd3) ? 2'd3 : owed_reg[k] + 2'd1;
            end else if (!(m_done && (src == k[0])) && b_fire && (m_axi_bid == client_id[k]) &&
                         (owed_reg[k] != 2'd3)) begin
                owed_reg[k] <= owed_reg[k] - 2'd1;
            end
        end
    end

    // PREVIOUS CYCLE
    reg [1:0]                     aw_hold_q;
    reg [1:0]                     w_hold_q;
    reg [1:0]                     keep_q;
    reg [1:0][`GV_ADDR_W-1:0]     aw_addr_q;
    reg [1:0][7:0]                aw_len_q;
    reg [1:0][`GV_AXI_DATA_W-1:0] w_data_q;
    reg [1:0][`GV_AXI_STRB_W-1:0] w_strb_q;
    reg                           b_hold_q;
    reg [`GV_AXI_ID_W-1:0]        bid_q;
    reg [1:0]                     bresp_q;
    reg                           m_aw_hold_q;
    reg [`GV_AXI_ID_W-1:0]        m_awid_q;
    reg [`GV_ADDR_W-1:0]          m_awaddr_q;
    reg [7:0]                     m_awlen_q;
    reg [2:0]                     m_awsize_q;
    reg [1:0]                     m_awburst_q;
    reg                           m_w_hold_q;
    reg [`GV_AXI_DATA_W-1:0]      m_wdata_q;
    reg [`GV_AXI_STRB_W-1:0]      m_wstrb_q;
    reg                           m_wlast_q;

    always @(posedge clk) begin
        for (k = 0; k < 2; k = k + 1) begin
            aw_hold_q[k] <= rst_n && granted_now[k] && !taken_now[k];
            w_hold_q[k]  <= rst_n && w_valid[k] && !w_ready[k];
            keep_q[k]    <= rst_n && aw_valid[k] && !aw_ready[k];
            aw_addr_q[k] <= aw_addr[k];
            aw_len_q[k]  <= aw_len[k];
            w_data_q[k]  <= w_data[k];
            w_strb_q[k]  <= w_strb[k];
        end
        b_hold_q    <= rst_n && m_axi_bvalid && !m_axi_bready;
        bid_q       <= m_axi_bid;
        bresp_q     <= m_axi_bresp;
        m_aw_hold_q <= rst_n && m_axi_awvalid && !m_axi_awready;
        m_awid_q    <= m_axi_awid;
        m_awaddr_q  <= m_axi_awaddr;
        m_awlen_q   <= m_axi_awlen;
        m_awsize_q  <= m_axi_awsize;
        m_awburst_q <= m_axi_awburst;
        m_w_hold_q  <= rst_n && m_axi_wvalid && !m_axi_wready;
        m_wdata_q   <= m_axi_wdata;
        m_wstrb_q   <= m_axi_wstrb;
        m_wlast_q   <= m_axi_wlast;
    end

    // CLIENT RULES
    // A client may take its request back while its grant is low. Once granted with the request up,
    // it holds the address until taken, and it offers the beats of that burst only.
`ifdef SYNTHESIS
    always @(*) begin
        if (rst_n) begin
            for (k = 0; k < 2; k = k + 1) begin
                if (aw_hold_q[k]) begin
                    assume (aw_valid[k] && (aw_addr[k] == aw_addr_q[k]) && (aw_len[k] == aw_len_q[k]));
                end
                if (w_valid[k]) begin
                    assume (granted_now[k] && !sent_reg[k] && (w_last[k] == (beat_reg[k] == len_now[k])));
                end
                if (w_hold_q[k]) begin
                    assume (w_valid[k] && (w_data[k] == w_data_q[k]) && (w_strb[k] == w_strb_q[k]));
                end
            end
        end
    end
`endif

    // SLAVE RULES
    // Responses come only for bursts whose address and last beat were taken, and hold until taken.
`ifdef SYNTHESIS
    always @(*) begin
        if (rst_n) begin
            if (m_axi_bvalid) begin
                assume (((m_axi_bid == `GV_AWID_DBF) && (owed_reg[0] != 2'd0)) ||
                        ((m_axi_bid == `GV_AWID_ODMA) && (owed_reg[1] != 2'd0)));
            end
            if (b_hold_q) begin
                assume (m_axi_bvalid && (m_axi_bid == bid_q) && (m_axi_bresp == bresp_q));
            end
        end
    end
`endif

`ifdef CHECK_PROGRESS
    // SLAVE THAT WAITS FOR DATA, CLIENTS THAT KEEP THEIR REQUESTS
    // The slave takes an address only with or after the first beat of its burst. Taken literally
    // (AWREADY only with WVALID), a burst whose beats all went ahead of the address would never
    // finish, which is the slave's doing and not the arbiter's.
    reg  [7:0]      aw_wait_reg;
    reg  [7:0]      w_wait_reg;
    reg  [1:0][7:0] gap_reg;
    wire            first_taken = (m_beat_reg != 8'd0) || m_w_done_reg;
    wire            aw_due      = m_axi_awvalid && (m_axi_wvalid || first_taken);
    wire [1:0]      owes_beat   = granted_now & ~sent_reg;

    always @(posedge clk) begin
        aw_wait_reg <= (rst_n && aw_due && !m_axi_awready) ? aw_wait_reg + 8'd1 : 8'd0;
        w_wait_reg  <= (rst_n && m_axi_wvalid && !m_axi_wready) ? w_wait_reg + 8'd1 : 8'd0;
        for (k = 0; k < 2; k = k + 1) begin
            gap_reg[k] <= (rst_n && owes_beat[k] && !w_valid[k]) ? gap_reg[k] + 8'd1 : 8'd0;
        end
    end

`ifdef SYNTHESIS
    always @(*) begin
        if (rst_n) begin
            assume (!m_axi_awready || m_axi_wvalid || first_taken);
            assume (!aw_due || m_axi_awready || (aw_wait_reg < SLAVE_WAIT));
            assume (!m_axi_wvalid || m_axi_wready || (w_wait_reg < SLAVE_WAIT));
            for (k = 0; k < 2; k = k + 1) begin
                if (keep_q[k]) begin
                    assume (aw_valid[k]);
                end
                assume (!owes_beat[k] || w_valid[k] || (gap_reg[k] < CLIENT_WAIT));
            end
        end
    end
`endif

    // CYCLES WITHOUT A HANDSHAKE
    // A burst has awlen+2 handshakes, so one that sees a handshake within every STALL_BOUND cycles
    // completes within STALL_BOUND * (awlen + 2) cycles of its address being presented.
    reg [7:0] stall_reg;

    always @(posedge clk) begin
        if (rst_n && m_live && !aw_fire && !w_fire) begin
            stall_reg <= (stall_reg == 8'hFF) ? 8'hFF : stall_reg + 8'd1;
        end else begin
            stall_reg <= 8'd0;
        end
    end
`endif

    // LAST BURST AND REQUESTS SINCE
    // A client that kept its request up from the end of the last burst must win the next one over
    // the client that had the last.
    reg                     prev_valid_reg;
    reg [`GV_AXI_ID_W-1:0]  prev_id_reg;
    reg [1:0]               kept_reg;       // request up in every cycle since the last burst ended
    wire                    other = (prev_id_reg == `GV_AWID_DBF);

    always @(posedge clk) begin
        if (!rst_n) begin
            prev_valid_reg <= 1'b0;
            kept_reg       <= 2'b00;
        end else if (m_done) begin
            prev_valid_reg <= 1'b1;
            prev_id_reg    <= cur_id;
            kept_reg       <= aw_valid;
        end else begin
            kept_reg <= kept_reg & aw_valid;
        end
    end

`ifndef FV_COVER
`ifdef SYNTHESIS
    // PROPERTIES
    always @(posedge clk) begin
        if (rst_n) begin
`ifdef CHECK_ORDER
            // addresses on the master port
            a_aw_id:      assert (!m_axi_awvalid || (m_axi_awid == `GV_AWID_DBF) || (m_axi_awid == `GV_AWID_ODMA));
            a_aw_source:  assert (!m_axi_awvalid || (aw_valid[aw_src] && !taken_reg[aw_src] &&
                                                     (m_axi_awaddr == aw_addr[aw_src]) &&
                                                     (m_axi_awlen == aw_len[aw_src])));
            a_aw_ready0:  assert (c0_awready == (aw_fire && !aw_src));
            a_aw_ready1:  assert (c1_awready == (aw_fire && aw_src));
            a_aw_next:    assert (!m_axi_awvalid || !m_aw_done_reg);
            a_aw_same:    assert (!m_axi_awvalid || !m_open_reg ||
                                  ((m_axi_awid == m_id_reg) && (m_axi_awlen == m_len_reg)));

            // grants of whole bursts
            a_grant_one:  assert (!(granted_now[0] && granted_now[1]));
            a_grant_new0: assert (!(c0_awgrant && c0_awvalid && taken_reg[0]));
            a_grant_new1: assert (!(c1_awgrant && c1_awvalid && taken_reg[1]));

            // beats on the master port
            a_w_owner:    assert (!m_axi_wvalid || (m_live && !m_w_done_reg));
            a_w_last:     assert (!m_axi_wvalid || (m_axi_wlast == (m_beat_reg == cur_len)));
            a_w_source:   assert (!w_fire || (w_valid[src] && w_ready[src] && (m_axi_wdata == w_data[src]) &&
                                              (m_axi_wstrb == w_strb[src]) && (m_axi_wlast == w_last[src]) &&
                                              (beat_reg[src] == m_beat_reg)));
            a_w_taken0:   assert (!w_take[0] || (w_fire && !src));
            a_w_taken1:   assert (!w_take[1] || (w_fire && src));
`endif
`ifdef CHECK_PROMPT
            a_w_prompt:   assert (!(m_live && !m_w_done_reg && w_valid[src] && granted_now[src]) || m_axi_wvalid);
`endif
`ifdef CHECK_HOLD
            a_aw_hold:    assert (!m_aw_hold_q ||
                                  (m_axi_awvalid && (m_axi_awid == m_awid_q) && (m_axi_awaddr == m_awaddr_q) &&
                                   (m_axi_awlen == m_awlen_q) && (m_axi_awsize == m_awsize_q) &&
                                   (m_axi_awburst == m_awburst_q)));
            a_w_hold:     assert (!m_w_hold_q ||
                                  (m_axi_wvalid && (m_axi_wdata == m_wdata_q) && (m_axi_wstrb == m_wstrb_q) &&
                                   (m_axi_wlast == m_wlast_q)));
            a_aw_granted: assert (!m_axi_awvalid || granted_now[aw_src]);
            a_w_granted:  assert (!m_axi_wvalid || (m_live && granted_now[src]));
`endif
`ifdef CHECK_PROGRESS
            a_progress:   assert (stall_reg < STALL_BOUND);
`endif
`ifdef CHECK_ROTATE
            a_rotate:     assert (!(new_burst && prev_valid_reg && (m_axi_awid == prev_id_reg) &&
                                    kept_reg[other] && aw_valid[other]));
`endif
        end
    end
`else
    // SIMULATION FORMS
    default clocking cb @(posedge clk); endclocking
    default disable iff (!rst_n);

`ifdef CHECK_ORDER
    a_aw_id:      assert property (m_axi_awvalid |-> m_axi_awid inside {`GV_AWID_DBF, `GV_AWID_ODMA});
    a_aw_source:  assert property (m_axi_awvalid |-> aw_valid[aw_src] && !taken_reg[aw_src] &&
                                                     m_axi_awaddr == aw_addr[aw_src] && m_axi_awlen == aw_len[aw_src]);
    a_aw_ready0:  assert property (c0_awready == (aw_fire && !aw_src));
    a_aw_ready1:  assert property (c1_awready == (aw_fire && aw_src));
    a_aw_next:    assert property (m_axi_awvalid |-> !m_aw_done_reg);
    a_aw_same:    assert property (m_axi_awvalid && m_open_reg |-> m_axi_awid == m_id_reg && m_axi_awlen == m_len_reg);
    a_grant_one:  assert property (!(granted_now[0] && granted_now[1]));
    a_grant_new0: assert property (c0_awgrant && c0_awvalid |-> !taken_reg[0]);
    a_grant_new1: assert property (c1_awgrant && c1_awvalid |-> !taken_reg[1]);
    a_w_owner:    assert property (m_axi_wvalid |-> m_live && !m_w_done_reg);
    a_w_last:     assert property (m_axi_wvalid |-> m_axi_wlast == (m_beat_reg == cur_len));
    a_w_source:   assert property (w_fire |-> w_valid[src] && w_ready[src] && m_axi_wdata == w_data[src] &&
                                              m_axi_wstrb == w_strb[src] && m_axi_wlast == w_last[src] &&
                                              beat_reg[src] == m_beat_reg);
    a_w_taken0:   assert property (w_take[0] |-> w_fire && !src);
    a_w_taken1:   assert property (w_take[1] |-> w_fire && src);
`endif
`ifdef CHECK_PROMPT
    a_w_prompt:   assert property (m_live && !m_w_done_reg && w_valid[src] && granted_now[src] |-> m_axi_wvalid);
`endif
`ifdef CHECK_HOLD
    a_aw_hold:    assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awid) &&
                                   $stable(m_axi_awaddr) && $stable(m_axi_awlen) && $stable(m_axi_awsize) &&
                                   $stable(m_axi_awburst));
    a_w_hold:     assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) &&
                                   $stable(m_axi_wstrb) && $stable(m_axi_wlast));
    a_aw_granted: assert property (m_axi_awvalid |-> granted_now[aw_src]);
    a_w_granted:  assert property (m_axi_wvalid |-> m_live && granted_now[src]);
`endif
`ifdef CHECK_PROGRESS
    a_progress:   assert property (stall_reg < STALL_BOUND);
`endif
`ifdef CHECK_ROTATE
    a_rotate:     assert property (new_burst && prev_valid_reg && kept_reg[other] && aw_valid[other] |->
                                   m_axi_awid != prev_id_reg);
`endif
`endif
`endif

`ifdef FV_COVER
    // REACHABILITY
    always @(posedge clk) begin
        if (rst_n) begin
            c_w_ahead:    cover (aw_fire && m_w_done_reg && (m_len_reg != 8'd0));
            c_aw_with_w:  cover (aw_fire && w_fire && (m_beat_reg == 8'd0) && !m_axi_wlast);
            c_take_back:  cover (keep_q[0] && !c0_awvalid && !granted_reg[0] && m_live && src);
        end
    end
`endif

endmodule
