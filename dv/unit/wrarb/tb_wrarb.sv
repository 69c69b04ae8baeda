`include "gv_defs.vh"

module tb_wrarb;

    localparam BURSTS   = 400;       // per client and per phase
    localparam WATCHDOG = 20000;

    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1 clk = ~clk;

    // CLIENT SIDE
    reg  [1:0]                   awvalid = '0;
    wire [1:0]                   awready;
    wire [1:0]                   awgrant;
    reg  [`GV_ADDR_W-1:0]        awaddr [0:1];
    reg  [7:0]                   awlen  [0:1];
    reg  [1:0]                   wvalid = '0;
    wire [1:0]                   wready;
    reg  [`GV_AXI_DATA_W-1:0]    wdata  [0:1];
    reg  [`GV_AXI_STRB_W-1:0]    wstrb  [0:1];
    reg  [1:0]                   wlast = '0;
    wire [1:0]                   bvalid;
    reg  [1:0]                   bready = '0;
    wire [1:0]                   bresp  [0:1];

    // MASTER SIDE
    wire                         m_awvalid;
    wire                         m_awready;
    wire [`GV_AXI_ID_W-1:0]      m_awid;
    wire [`GV_ADDR_W-1:0]        m_awaddr;
    wire [7:0]                   m_awlen;
    wire [2:0]                   m_awsize;
    wire [1:0]                   m_awburst;
    wire                         m_wvalid;
    reg                          m_wready = 1'b0;
    wire [`GV_AXI_DATA_W-1:0]    m_wdata;
    wire [`GV_AXI_STRB_W-1:0]    m_wstrb;
    wire                         m_wlast;
    reg                          m_bvalid = 1'b0;
    wire                         m_bready;
    reg  [`GV_AXI_ID_W-1:0]      m_bid = '0;
    reg  [1:0]                   m_bresp = '0;

    gv_axi_wr_arb dut (
        .clk           (clk),
        .rst_in_n      (rst_n),
        .c0_awvalid    (awvalid[0]),
        .c0_awready    (awready[0]),
        .c0_awgrant    (awgrant[0]),
        .c0_awaddr     (awaddr[0]),
        .c0_awlen      (awlen[0]),
        .c0_wvalid     (wvalid[0]),
        .c0_wready     (wready[0]),
        .c0_wdata      (wdata[0]),
        .c0_wstrb      (wstrb[0]),
        .c0_wlast      (wlast[0]),
        .c0_bvalid     (bvalid[0]),
        .c0_bready     (bready[0]),
        .c0_bresp      (bresp[0]),
        .c1_awvalid    (awvalid[1]),
        .c1_awready    (awready[1]),
        .c1_awgrant    (awgrant[1]),
        .c1_awaddr     (awaddr[1]),
        .c1_awlen      (awlen[1]),
        .c1_wvalid     (wvalid[1]),
        .c1_wready     (wready[1]),
        .c1_wdata      (wdata[1]),
        .c1_wstrb      (wstrb[1]),
        .c1_wlast      (wlast[1]),
        .c1_bvalid     (bvalid[1]),
        .c1_bready     (bready[1]),
        .c1_bresp      (bresp[1]),
        .m_axi_awvalid (m_awvalid),
        .m_axi_awready (m_awready),
        .m_axi_awid    (m_awid),
        .m_axi_awaddr  (m_awaddr),
        .m_axi_awlen   (m_awlen),
        .m_axi_awsize  (m_awsize),
        .m_axi_awburst (m_awburst),
        .m_axi_wvalid  (m_wvalid),
        .m_axi_wready  (m_wready),
        .m_axi_wdata   (m_wdata),
        .m_axi_wstrb   (m_wstrb),
        .m_axi_wlast   (m_wlast),
        .m_axi_bvalid  (m_bvalid),
        .m_axi_bready  (m_bready),
        .m_axi_bid     (m_bid),
        .m_axi_bresp   (m_bresp)
    );

    // CHECKERS AT POWER-ON
    // The unit registers its reset, so at the first edge its checkers would
    // see the random start state. They are held off until the reset reaches it.
    initial begin
        $assertoff(0, dut);
        @(posedge clk);
        @(negedge clk);
        $asserton(0, dut);
    end

    int errors = 0;
    int cycle = 0;
    int last_progress = 0;
    int grants [0:1];
    int b_seen [0:1];

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle - last_progress > WATCHDOG) begin
            $fatal(1, "tb_wrarb: no progress for %0d cycles", WATCHDOG);
        end
    end

    // SCOREBOARD QUEUES
    // A burst is {client, beats, address}; its beats and strobes follow in data_q.
    typedef struct {
        int                        client;
        int                        beats;
        logic [`GV_ADDR_W-1:0]     addr;
    } burst_t;

    burst_t                       sent_q [0:1][$];
    logic [`GV_AXI_DATA_W-1:0]    data_q [0:1][$];
    logic [`GV_AXI_STRB_W-1:0]    strb_q [0:1][$];
    logic [1:0]                   resp_q [0:1][$];
    int                           issued [0:1];

    // Handshakes and grants seen at the clock edge, read by the client tasks at the falling edge
    bit aw_fire [0:1];
    bit w_fire  [0:1];
    bit granted [0:1];

    always @(posedge clk) begin
        for (int c = 0; c < 2; c++) begin
            aw_fire[c] = awvalid[c] && awready[c];
            w_fire[c]  = wvalid[c] && wready[c];
            granted[c] = awgrant[c];
        end
    end

    // GRANTS
    // AWVALID is high only for the granted client, and an address taken back after the arbiter
    // chose it never reaches the port.
    int withdrawn [0:1];
    int picked_back = 0;

    always @(posedge clk) begin
        if (rst_n) begin
            if (awgrant[0] && awgrant[1]) begin
                $error("tb_wrarb: both clients granted");
                errors++;
            end
            if (m_awvalid && !awgrant[(m_awid == `GV_AWID_DBF) ? 0 : 1]) begin
                $error("tb_wrarb: AWVALID for client %0d without its grant", m_awid);
                errors++;
            end
            if ((awgrant[0] && !awvalid[0]) || (awgrant[1] && !awvalid[1])) begin
                picked_back++;
            end
        end
    end

    // CLIENTS
    // A client offers its beats once its grant is high or its address is taken, without waiting
    // for AWREADY. With early_data it offers them from the start, before the grant, which the
    // arbiter must not pass on. With may_withdraw the client takes an address back at random while
    // the grant it saw at the last edge was low, as a unit does for a killed frame, and so offers
    // no beat before the grant.
    task automatic run_client(input int c, input int count, input bit may_withdraw);
        for (int k = 0; k < count; k++) begin
            burst_t burst;
            int beats;
            int sent;
            bit early_data;
            bit aw_done;
            bit gone;
            repeat ($urandom_range(0, 6)) @(negedge clk);
            if (!rst_n) begin
                return;
            end
            beats = $urandom_range(1, 4);
            burst.client = c;
            burst.beats = beats;
            burst.addr = {$urandom, $urandom} & {{(`GV_ADDR_W-6){1'b1}}, 6'd0};
            sent_q[c].push_back(burst);
            awvalid[c] = 1'b1;
            awaddr[c] = burst.addr;
            awlen[c] = beats - 1;
            early_data = !may_withdraw && ($urandom_range(0, 1) == 0);
            aw_done = 1'b0;
            gone = 1'b0;
            sent = 0;
            while (!gone && !(aw_done && sent == beats)) begin
                if (!wvalid[c] && sent < beats && (early_data || granted[c] || aw_done) &&
                    $urandom_range(0, 3) != 0) begin
                    logic [`GV_AXI_DATA_W-1:0] data;
                    logic [`GV_AXI_STRB_W-1:0] strb;
                    data = {$urandom, $urandom, $urandom, c[3:0], k[11:0], sent[15:0]};
                    strb = $urandom;
                    data_q[c].push_back(data);
                    strb_q[c].push_back(strb);
                    wvalid[c] = 1'b1;
                    wdata[c] = data;
                    wstrb[c] = strb;
                    wlast[c] = (sent == beats - 1);
                end
                @(negedge clk);
                if (!rst_n) begin
                    return;
                end
                if (aw_fire[c]) begin
                    aw_done = 1'b1;
                    awvalid[c] = 1'b0;
                end
                if (w_fire[c]) begin
                    sent++;
                    wvalid[c] = 1'b0;
                end
                if (may_withdraw && !aw_done && !granted[c] && sent == 0 && !wvalid[c] &&
                    $urandom_range(0, 5) == 0) begin
                    gone = 1'b1;
                end
            end
            awvalid[c] = 1'b0;
            if (gone) begin
                void'(sent_q[c].pop_back());
                withdrawn[c]++;
                continue;
            end
            issued[c]++;
        end
    endtask

    // Responses must reach the client in its own issue order
    always @(posedge clk) begin
        for (int c = 0; c < 2; c++) begin
            bready[c] <= ($urandom_range(0, 3) != 0);
            if (rst_n && bvalid[c] && bready[c]) begin
                if (resp_q[c].size() == 0) begin
                    $error("tb_wrarb: client %0d response without a burst", c);
                    errors++;
                end else begin
                    logic [1:0] want;
                    want = resp_q[c].pop_front();
                    if (bresp[c] !== want) begin
                        $error("tb_wrarb: client %0d bresp %0d, expected %0d", c, bresp[c], want);
                        errors++;
                    end
                end
                b_seen[c]++;
                last_progress = cycle;
            end
        end
    end

    // SLAVE
    // SLAVE_FREE sets AWREADY at random. SLAVE_AW_WITH_W raises AWREADY only in a cycle with both
    // AWVALID and WVALID high. SLAVE_W_FIRST takes every beat of a burst, WLAST included, before
    // its address.
    localparam SLAVE_FREE      = 0;
    localparam SLAVE_AW_WITH_W = 1;
    localparam SLAVE_W_FIRST   = 2;

    int          slave_mode = SLAVE_FREE;
    reg          awready_random = 1'b0;
    burst_t      aw_q [$];
    int          beat_count = 0;
    int          pend_id [$];
    int          pend_due [$];
    logic [1:0]  pend_resp [$];
    int          w_bursts = 0;          // bursts whose last beat was taken
    int          aw_bursts = 0;         // bursts whose address was taken
    reg          w_ahead = 1'b0;        // a last beat has gone whose address has not
    int          w_before_aw = 0;       // bursts whose last beat went before their address
    int          aw_with_w = 0;         // addresses taken in a cycle with WVALID high

    // W beats taken ahead of their address, with the number of beats in each
    logic [`GV_AXI_DATA_W-1:0] early_data_q [$];
    logic [`GV_AXI_STRB_W-1:0] early_strb_q [$];
    bit                        early_last_q [$];

    assign m_awready = (slave_mode == SLAVE_AW_WITH_W) ? (m_awvalid && m_wvalid) :
                       (slave_mode == SLAVE_W_FIRST)   ? (awready_random && w_ahead) :
                                                         awready_random;

    // One beat against the burst at the head of the address queue
    task automatic check_beat(input logic [`GV_AXI_DATA_W-1:0] wdata_seen, input logic [`GV_AXI_STRB_W-1:0] wstrb_seen,
                              input bit wlast_seen);
        int c;
        logic [`GV_AXI_DATA_W-1:0] data;
        logic [`GV_AXI_STRB_W-1:0] strb;
        c = aw_q[0].client;
        data = data_q[c].pop_front();
        strb = strb_q[c].pop_front();
        if (wdata_seen !== data || wstrb_seen !== strb) begin
            $error("tb_wrarb: client %0d beat data differs", c);
            errors++;
        end
        beat_count++;
        if (wlast_seen != (beat_count == aw_q[0].beats)) begin
            $error("tb_wrarb: wlast %0d on beat %0d of %0d", wlast_seen, beat_count, aw_q[0].beats);
            errors++;
        end
        if (beat_count == aw_q[0].beats) begin
            logic [1:0] resp;
            resp = ($urandom_range(0, 9) == 0) ? 2'b10 : 2'b00;
            resp_q[c].push_back(resp);
            pend_id.push_back(c);
            pend_due.push_back(cycle + $urandom_range(1, 40));
            pend_resp.push_back(resp);
            void'(aw_q.pop_front());
            beat_count = 0;
        end
    endtask

    always @(posedge clk) begin
        awready_random <= ($urandom_range(0, 2) != 0);
        m_wready  <= ($urandom_range(0, 3) != 0);
        if (!rst_n) begin
            aw_q.delete();
            pend_id.delete();
            pend_due.delete();
            pend_resp.delete();
            early_data_q.delete();
            early_strb_q.delete();
            early_last_q.delete();
            beat_count = 0;
            w_bursts = 0;
            aw_bursts = 0;
            w_ahead <= 1'b0;
            m_bvalid <= 1'b0;
        end else begin
            // A beat goes only with its address presented or taken, and never into the next burst
            if (m_wvalid && aw_q.size() == 0 && (!m_awvalid || early_last_q.size() != 0 &&
                                                 early_last_q[early_last_q.size() - 1])) begin
                $error("tb_wrarb: W beat outside the burst of the address presented");
                errors++;
            end
            if (m_wvalid && m_wready) begin
                if (m_wlast) begin
                    w_bursts++;
                end
                if (aw_q.size() == 0) begin
                    early_data_q.push_back(m_wdata);
                    early_strb_q.push_back(m_wstrb);
                    early_last_q.push_back(m_wlast);
                    if (m_wlast) begin
                        w_before_aw++;
                    end
                end else begin
                    check_beat(m_wdata, m_wstrb, m_wlast);
                end
            end
            if (m_awvalid && m_awready) begin
                burst_t burst;
                int c;
                aw_bursts++;
                if (m_wvalid) begin
                    aw_with_w++;
                end
                c = (m_awid == `GV_AWID_DBF) ? 0 : ((m_awid == `GV_AWID_ODMA) ? 1 : -1);
                if (c < 0 || m_awsize != 3'b100 || m_awburst != 2'b01) begin
                    $error("tb_wrarb: bad AW id %0d size %0d burst %0d", m_awid, m_awsize, m_awburst);
                    errors++;
                    c = 0;
                end
                if (sent_q[c].size() == 0) begin
                    $error("tb_wrarb: AW that client %0d never sent", c);
                    errors++;
                end else begin
                    burst = sent_q[c].pop_front();
                    if (burst.addr !== m_awaddr || burst.beats - 1 != m_awlen) begin
                        $error("tb_wrarb: client %0d AW %h/%0d, expected %h/%0d", c, m_awaddr, m_awlen,
                               burst.addr, burst.beats - 1);
                        errors++;
                    end
                    aw_q.push_back(burst);
                    while (early_data_q.size() != 0) begin
                        check_beat(early_data_q.pop_front(), early_strb_q.pop_front(), early_last_q.pop_front());
                    end
                end
                grants[c]++;
                last_progress = cycle;
            end
            w_ahead <= (w_bursts > aw_bursts);

            // Responses of one ID in order, the two IDs in any order
            if (m_bvalid && m_bready) begin
                m_bvalid <= 1'b0;
            end
            if (!m_bvalid || m_bready) begin
                int pick;
                pick = -1;
                for (int k = 0; k < pend_id.size(); k++) begin
                    bit first_of_id;
                    first_of_id = 1'b1;
                    for (int j = 0; j < k; j++) begin
                        if (pend_id[j] == pend_id[k]) begin
                            first_of_id = 1'b0;
                        end
                    end
                    if (pick < 0 && first_of_id && pend_due[k] <= cycle && $urandom_range(0, 1)) begin
                        pick = k;
                    end
                end
                if (pick >= 0) begin
                    int c;
                    c = pend_id[pick];
                    m_bvalid <= 1'b1;
                    m_bid <= (c == 0) ? `GV_AWID_DBF : `GV_AWID_ODMA;
                    m_bresp <= pend_resp[pick];
                    pend_id.delete(pick);
                    pend_due.delete(pick);
                    pend_resp.delete(pick);
                end
            end
        end
    end

    task automatic drain();
        int guard;
        guard = 0;
        while ((resp_q[0].size() != 0 || resp_q[1].size() != 0 || awvalid != 0) && guard < 10000) begin
            @(negedge clk);
            guard++;
        end
    endtask

    int first_aw;
    int first_with_w;
    int first_w_first;

    initial begin
        grants[0] = 0;
        grants[1] = 0;
        withdrawn[0] = 0;
        withdrawn[1] = 0;
        b_seen[0] = 0;
        b_seen[1] = 0;
        issued[0] = 0;
        issued[1] = 0;
        repeat (4) @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);

        // Phase one, then a reset in mid-traffic, then phase two
        fork
            run_client(0, BURSTS, 1'b0);
            run_client(1, BURSTS, 1'b0);
            begin
                repeat (3000) @(negedge clk);
                rst_n = 1'b0;
            end
        join
        awvalid = '0;
        wvalid = '0;
        repeat (3) @(negedge clk);
        for (int c = 0; c < 2; c++) begin
            sent_q[c].delete();
            data_q[c].delete();
            strb_q[c].delete();
            resp_q[c].delete();
        end
        rst_n = 1'b1;
        @(negedge clk);
        if (m_awvalid || m_wvalid || m_bready === 1'bx) begin
            $error("tb_wrarb: outputs active after reset");
            errors++;
        end
        fork
            run_client(0, BURSTS, 1'b0);
            run_client(1, BURSTS, 1'b0);
        join
        drain();

        // Phase three: addresses taken back
        fork
            run_client(0, BURSTS / 2, 1'b1);
            run_client(1, BURSTS / 2, 1'b1);
        join
        drain();
        repeat (50) @(negedge clk);

        // Phase four: a slave that takes an address only with a beat
        slave_mode = SLAVE_AW_WITH_W;
        $display("tb_wrarb: addresses only with a beat from cycle %0d", cycle);
        first_aw = aw_bursts;
        first_with_w = aw_with_w;
        fork
            run_client(0, BURSTS / 2, 1'b0);
            run_client(1, BURSTS / 2, 1'b1);
        join
        drain();
        repeat (50) @(negedge clk);
        if (aw_with_w - first_with_w != aw_bursts - first_aw || aw_bursts - first_aw < BURSTS / 2) begin
            $error("tb_wrarb: %0d of %0d addresses taken with a beat", aw_with_w - first_with_w, aw_bursts - first_aw);
            errors++;
        end

        // Phase five: a slave that takes all beats of a burst before its address
        slave_mode = SLAVE_W_FIRST;
        $display("tb_wrarb: beats before their address from cycle %0d", cycle);
        first_aw = aw_bursts;
        first_w_first = w_before_aw;
        fork
            run_client(0, BURSTS / 2, 1'b1);
            run_client(1, BURSTS / 2, 1'b0);
        join
        drain();
        repeat (50) @(negedge clk);
        if (w_before_aw - first_w_first != aw_bursts - first_aw || aw_bursts - first_aw < BURSTS / 2) begin
            $error("tb_wrarb: %0d of %0d bursts written before their address", w_before_aw - first_w_first,
                   aw_bursts - first_aw);
            errors++;
        end
        slave_mode = SLAVE_FREE;

        for (int c = 0; c < 2; c++) begin
            if (sent_q[c].size() != 0 || data_q[c].size() != 0 || resp_q[c].size() != 0) begin
                $error("tb_wrarb: client %0d left %0d bursts, %0d beats, %0d responses", c,
                       sent_q[c].size(), data_q[c].size(), resp_q[c].size());
                errors++;
            end
        end
        if (grants[0] < BURSTS || grants[1] < BURSTS) begin
            $error("tb_wrarb: grants %0d and %0d", grants[0], grants[1]);
            errors++;
        end
        if (withdrawn[0] < 10 || withdrawn[1] < 10 || picked_back < 5) begin
            $error("tb_wrarb: %0d and %0d addresses taken back, %0d after the arbiter chose them", withdrawn[0],
                   withdrawn[1], picked_back);
            errors++;
        end
        if (dut.u_gv_axi_wr_arb_chk.contended < 50) begin
            $error("tb_wrarb: only %0d contended grants", dut.u_gv_axi_wr_arb_chk.contended);
            errors++;
        end
        if (dut.u_gv_axi_wr_arb_chk.failures != 0) begin
            $error("tb_wrarb: %0d checker assertions failed", dut.u_gv_axi_wr_arb_chk.failures);
            errors++;
        end
        $display("tb_wrarb: grants %0d and %0d, %0d contended, responses %0d and %0d, %0d cycles",
                 grants[0], grants[1], dut.u_gv_axi_wr_arb_chk.contended, b_seen[0], b_seen[1], cycle);
        $display("tb_wrarb: %0d and %0d addresses taken back, %0d after the arbiter chose them", withdrawn[0],
                 withdrawn[1], picked_back);
        $display("tb_wrarb: %0d addresses taken with a beat, %0d bursts written before their address", aw_with_w,
                 w_before_aw);
        if (errors == 0) begin
            $display("PASS tb_wrarb");
        end
        $finish;
    end

endmodule
