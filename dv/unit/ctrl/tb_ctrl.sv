// Unit test of gv_ctrl against the register and job behaviour of the interface note
`include "gv_defs.vh"

module tb_ctrl;

`ifdef GV_TB_SINGLE
    localparam NS     = 1;
    localparam INTER  = 0;
`else
    localparam NS     = 16;
    localparam INTER  = 1;
`endif
    localparam SA     = (NS > 3) ? 3 : 0;
    localparam SB     = (NS > 2) ? 2 : 0;
    localparam [31:0] IRQ_BITS = ((64'd1 << NS) - 1) | (((64'd1 << NS) - 1) << 16);
    localparam NSL    = `GV_NUM_SLOTS;
    localparam WATCHDOG = 400000;
    localparam READ_IDLE  = 6;   // cycles from the AR handshake to RVALID, engine idle
    localparam WRITE_IDLE = 9;   // cycles from the AW and W handshake to BVALID, engine idle
    localparam PUSH_TO_RC = 4;   // cycles from BVALID of a push to its rate-control request, engine idle
    localparam READ_BOUND  = 37; // worst cycles from ARVALID to RVALID, host ready
    localparam WRITE_BOUND = 37; // worst cycles from AWVALID and WVALID to BVALID, host ready
    localparam RECORD_BOUND = 52;  // live cycles a stream waits for its next record stay below this, prompt units

    // REGISTER OFFSETS
    localparam [15:0] G_ID = 16'h000, G_CAPS = 16'h004, G_IRQ_STATUS = 16'h010, G_IRQ_ENABLE = 16'h014;
    localparam [7:0]  S_ENABLE = 8'h00, S_CMD = 8'h04, S_STATUS = 8'h08, S_PROGRESS = 8'h0C,
                      S_CFG_STATUS = 8'h10, S_CFG_SIZE = 8'h20, S_CFG_SEQ = 8'h24, S_CFG_DBF = 8'h28,
                      S_CFG_RC = 8'h2C, S_CFG_RC_LIMIT = 8'h30, S_CFG_TARGET = 8'h34,
                      S_CFG_BUCKET = 8'h38, S_CFG_FULLNESS = 8'h3C, S_CFG_SLICE = 8'h40,
                      S_CFG_SKIP = 8'h44, S_CFG_IDR_PERIOD = 8'h48, S_CFG_RING_LO = 8'h4C,
                      S_CFG_RING_HI = 8'h50, S_CFG_RING_SIZE = 8'h54, S_JOB_SRC_Y_LO = 8'h60,
                      S_JOB_SRC_Y_HI = 8'h64, S_JOB_SRC_UV_LO = 8'h68, S_JOB_SRC_UV_HI = 8'h6C,
                      S_JOB_SRC_STRIDE = 8'h70, S_JOB_REC_Y_LO = 8'h74, S_JOB_REC_Y_HI = 8'h78,
                      S_JOB_REC_UV_LO = 8'h7C, S_JOB_REC_UV_HI = 8'h80, S_JOB_TAG = 8'h84,
                      S_JOB_PUSH = 8'h88, S_CPL_HEAD = 8'h90, S_CPL_BYTES = 8'h94,
                      S_CPL_OFFSET = 8'h98, S_CPL_INFO = 8'h9C, S_CPL_REF_TAG = 8'hA0,
                      S_CPL_POP = 8'hA4, S_RING_RD = 8'hB0, S_RING_WR = 8'hB4, S_CNT_DONE = 8'hC0,
                      S_CNT_OVERFLOW = 8'hC4, S_CNT_ERROR = 8'hC8, S_CNT_BYTES = 8'hCC, S_REF = 8'hD0;

    localparam [1:0] OKAY = 2'b00, SLVERR = 2'b10;

    // CLOCK AND RESET
    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1 clk = !clk;

    // DUT PORTS
    reg                          s_axil_awvalid = 0;
    wire                         s_axil_awready;
    reg  [15:0]                  s_axil_awaddr = 0;
    reg                          s_axil_wvalid = 0;
    wire                         s_axil_wready;
    reg  [31:0]                  s_axil_wdata = 0;
    reg  [3:0]                   s_axil_wstrb = 0;
    wire                         s_axil_bvalid;
    reg                          s_axil_bready = 0;
    wire [1:0]                   s_axil_bresp;
    reg                          s_axil_arvalid = 0;
    wire                         s_axil_arready;
    reg  [15:0]                  s_axil_araddr = 0;
    wire                         s_axil_rvalid;
    reg                          s_axil_rready = 0;
    wire [31:0]                  s_axil_rdata;
    wire [1:0]                   s_axil_rresp;
    wire                         irq;
    wire [NSL*`GV_D_W-1:0]       desc_flat;
    wire [NSL-1:0]               slot_kill;
    reg  [NSL-1:0]               slot_busy;
    wire                         tok_valid;
    reg                          tok_ready = 0;
    wire [`GV_TOK_W-1:0]         tok_data;
    reg                          md_done_valid = 0;
    reg  [`GV_TOK_W-1:0]         md_done_tok = 0;
    wire                         rc_req_valid;
    wire [3:0]                   rc_req_stream;
    wire                         rc_req_intra;
    wire [127:0]                 rc_req_cfg;
    reg                          rc_rsp_valid = 0;
    reg  [5:0]                   rc_rsp_qp = 0;
    reg  [23:0]                  rc_rsp_target = 0;
    wire                         rc_upd_valid;
    wire [3:0]                   rc_upd_stream;
    wire [31:0]                  rc_upd_bits;
    wire                         rc_upd_intra;
    wire                         rc_clr_valid;
    wire [3:0]                   rc_clr_stream;
    wire                         rc_frame_start;
    wire [1:0]                   rc_frame_slot;
    reg                          fetch_err_valid = 0;
    reg  [1:0]                   fetch_err_slot = 0;
    reg                          dbf_err_valid = 0;
    reg  [1:0]                   dbf_err_slot = 0;
    reg                          odma_err_valid = 0;
    reg  [1:0]                   odma_err_slot = 0;
    reg                          bsw_done_valid = 0;
    reg  [1:0]                   bsw_done_slot = 0;
    reg  [31:0]                  bsw_done_bits = 0;
    reg  [7:0]                   bsw_done_oversize = 0;
    reg  [19:0]                  bsw_done_qp_sum = 0;
    reg                          odma_done_valid = 0;
    reg  [1:0]                   odma_done_slot = 0;
    reg  [3:0]                   odma_done_status = 0;
    reg  [31:0]                  odma_done_bytes = 0;
    reg  [31:0]                  odma_done_offset = 0;
    reg                          dbf_done_valid = 0;
    reg  [1:0]                   dbf_done_slot = 0;
    reg  [3:0]                   dbf_done_status = 0;
    wire [NS*40-1:0]             ring_base_flat;
    wire [NS*32-1:0]             ring_size_flat;
    wire [NS*32-1:0]             ring_rd_ptr_flat;
    reg  [NS*32-1:0]             ring_wr_ptr_flat = 0;
    wire [NS-1:0]                ring_clear;
    wire                         init_done;

    gv_ctrl #(
        .NUM_STREAMS  (NS),
        .INTER_ENABLE (INTER)
    ) dut (
        .clk               (clk),
        .rst_in_n          (rst_n),
        .init_done         (init_done),
        .s_axil_awvalid    (s_axil_awvalid),
        .s_axil_awready    (s_axil_awready),
        .s_axil_awaddr     (s_axil_awaddr),
        .s_axil_awprot     (3'd0),
        .s_axil_wvalid     (s_axil_wvalid),
        .s_axil_wready     (s_axil_wready),
        .s_axil_wdata      (s_axil_wdata),
        .s_axil_wstrb      (s_axil_wstrb),
        .s_axil_bvalid     (s_axil_bvalid),
        .s_axil_bready     (s_axil_bready),
        .s_axil_bresp      (s_axil_bresp),
        .s_axil_arvalid    (s_axil_arvalid),
        .s_axil_arready    (s_axil_arready),
        .s_axil_araddr     (s_axil_araddr),
        .s_axil_arprot     (3'd0),
        .s_axil_rvalid     (s_axil_rvalid),
        .s_axil_rready     (s_axil_rready),
        .s_axil_rdata      (s_axil_rdata),
        .s_axil_rresp      (s_axil_rresp),
        .irq               (irq),
        .desc_flat         (desc_flat),
        .slot_kill         (slot_kill),
        .slot_busy         (slot_busy),
        .tok_valid         (tok_valid),
        .tok_ready         (tok_ready),
        .tok_data          (tok_data),
        .md_done_valid     (md_done_valid),
        .md_done_tok       (md_done_tok),
        .rc_req_valid      (rc_req_valid),
        .rc_req_stream     (rc_req_stream),
        .rc_req_intra      (rc_req_intra),
        .rc_req_cfg        (rc_req_cfg),
        .rc_rsp_valid      (rc_rsp_valid),
        .rc_rsp_qp         (rc_rsp_qp),
        .rc_rsp_target     (rc_rsp_target),
        .rc_upd_valid      (rc_upd_valid),
        .rc_upd_stream     (rc_upd_stream),
        .rc_upd_bits       (rc_upd_bits),
        .rc_upd_intra      (rc_upd_intra),
        .rc_clr_valid      (rc_clr_valid),
        .rc_clr_stream     (rc_clr_stream),
        .rc_frame_start    (rc_frame_start),
        .rc_frame_slot     (rc_frame_slot),
        .fetch_err_valid   (fetch_err_valid),
        .fetch_err_slot    (fetch_err_slot),
        .dbf_err_valid     (dbf_err_valid),
        .dbf_err_slot      (dbf_err_slot),
        .odma_err_valid    (odma_err_valid),
        .odma_err_slot     (odma_err_slot),
        .bsw_done_valid    (bsw_done_valid),
        .bsw_done_slot     (bsw_done_slot),
        .bsw_done_bits     (bsw_done_bits),
        .bsw_done_oversize (bsw_done_oversize),
        .bsw_done_qp_sum   (bsw_done_qp_sum),
        .odma_done_valid   (odma_done_valid),
        .odma_done_slot    (odma_done_slot),
        .odma_done_status  (odma_done_status),
        .odma_done_bytes   (odma_done_bytes),
        .odma_done_offset  (odma_done_offset),
        .dbf_done_valid    (dbf_done_valid),
        .dbf_done_slot     (dbf_done_slot),
        .dbf_done_status   (dbf_done_status),
        .ring_base_flat    (ring_base_flat),
        .ring_size_flat    (ring_size_flat),
        .ring_rd_ptr_flat  (ring_rd_ptr_flat),
        .ring_wr_ptr_flat  (ring_wr_ptr_flat),
        .ring_clear        (ring_clear)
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

    // ERROR COUNT AND WATCHDOG
    int errors = 0;
    int cycle  = 0;

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG) begin
            $fatal(1, "watchdog: test hung at cycle %0d", cycle);
        end
    end

    // INIT DONE
    // init_done follows rst_n two cycles late, one cycle for the unit's reset
    // stage and one for the flag. It is checked in every cycle once the stage
    // has been filled from rst_n.
    logic [1:0] rst_history = 2'b00;

    always @(posedge clk) begin
        if (cycle >= 3 && init_done !== rst_history[1]) begin
            errors++;
            $error("init_done %b at cycle %0d, expected %b", init_done, cycle, rst_history[1]);
        end
        rst_history <= {rst_history[0], rst_n};
    end

    task automatic check(input bit cond, input string what);
        if (!cond) begin
            errors++;
            $error("%s", what);
        end
    endtask

    task automatic check_eq(input logic [63:0] got, input logic [63:0] exp, input string what);
        if (got !== exp) begin
            errors++;
            $error("%s: got 0x%0h, expected 0x%0h", what, got, exp);
        end
    endtask

    function automatic [15:0] sreg(input int s, input [7:0] off);
        sreg = 16'h1000 + 16'(s) * 16'h100 + {8'd0, off};
    endfunction

    // AXI4-LITE MASTER WITH RANDOM GAPS
    int bp_pct = 30;

    task automatic idle_random();
        while ($urandom_range(99) < bp_pct) @(posedge clk);
    endtask

    task automatic axil_write(input [15:0] addr, input [31:0] data, input [3:0] strb, output [1:0] resp);
        fork
            begin
                idle_random();
                s_axil_awvalid <= 1; s_axil_awaddr <= addr;
                do @(posedge clk); while (!s_axil_awready);
                s_axil_awvalid <= 0;
            end
            begin
                idle_random();
                s_axil_wvalid <= 1; s_axil_wdata <= data; s_axil_wstrb <= strb;
                do @(posedge clk); while (!s_axil_wready);
                s_axil_wvalid <= 0;
            end
        join
        idle_random();
        s_axil_bready <= 1;
        do @(posedge clk); while (!s_axil_bvalid);
        resp = s_axil_bresp;
        s_axil_bready <= 0;
    endtask

    task automatic axil_read(input [15:0] addr, output [31:0] data, output [1:0] resp);
        idle_random();
        s_axil_arvalid <= 1; s_axil_araddr <= addr;
        do @(posedge clk); while (!s_axil_arready);
        s_axil_arvalid <= 0;
        idle_random();
        s_axil_rready <= 1;
        do @(posedge clk); while (!s_axil_rvalid);
        data = s_axil_rdata;
        resp = s_axil_rresp;
        s_axil_rready <= 0;
    endtask

    // Cycles of the last BVALID rise and rate-control request
    int   b_rise_cycle = 0;
    int   rc_req_cycle = 0;
    logic bvalid_q = 1'b0;

    always @(posedge clk) begin
        bvalid_q <= s_axil_bvalid;
        if (s_axil_bvalid && !bvalid_q) b_rise_cycle <= cycle;
        if (rc_req_valid) rc_req_cycle <= cycle;
    end

    // Response latency with the engine idle, counted in cycles after the handshake cycle
    task automatic idle_latency();
        int n;
        s_axil_arvalid <= 1; s_axil_araddr <= G_ID; s_axil_rready <= 1;
        do @(posedge clk); while (!s_axil_arready);
        s_axil_arvalid <= 0;
        n = 0;
        do begin @(posedge clk); n++; end while (!s_axil_rvalid);
        s_axil_rready <= 0;
        check_eq(n, READ_IDLE, "read latency with the engine idle");
        @(posedge clk);
        s_axil_awvalid <= 1; s_axil_awaddr <= G_IRQ_ENABLE; s_axil_bready <= 1;
        s_axil_wvalid <= 1; s_axil_wdata <= 0; s_axil_wstrb <= 4'hF;
        do @(posedge clk); while (!(s_axil_awready && s_axil_wready));
        s_axil_awvalid <= 0;
        s_axil_wvalid  <= 0;
        n = 0;
        do begin @(posedge clk); n++; end while (!s_axil_bvalid);
        s_axil_bready <= 0;
        check_eq(n, WRITE_IDLE, "write latency with the engine idle");
        @(posedge clk);
    endtask

    task automatic wr(input [15:0] addr, input [31:0] data, input [1:0] exp_resp = OKAY);
        logic [1:0] resp;
        axil_write(addr, data, 4'hF, resp);
        check_eq(resp, exp_resp, $sformatf("write 0x%04h resp", addr));
    endtask

    task automatic rd(input [15:0] addr, output [31:0] data, input [1:0] exp_resp = OKAY);
        logic [1:0] resp;
        axil_read(addr, data, resp);
        check_eq(resp, exp_resp, $sformatf("read 0x%04h resp", addr));
    endtask

    task automatic rd_check(input [15:0] addr, input [31:0] exp, input [31:0] mask = 32'hFFFF_FFFF);
        logic [31:0] data;
        rd(addr, data);
        check_eq(data & mask, exp & mask, $sformatf("read 0x%04h", addr));
    endtask

    // RATE-CONTROL RESPONDER
    // The QP returned is the request's QP field plus 1 for I frames, so the descriptor shows it came from here.
    // With rc_timed set it answers when the rate control would: nine cycles after the request, or eight
    // cycles after the end of an update that started up to seven cycles before it.
    bit rc_timed = 0;
    int rc_max = 6;               // longest untimed answer
    int rc_upd_cycle = -100;

    always @(posedge clk) begin
        if (rc_upd_valid) rc_upd_cycle <= cycle;
    end

    function automatic int rc_delay();
        int start;
        if (!rc_timed) return $urandom_range(1, rc_max);
        start = (rc_upd_cycle + 8 > cycle + 1) ? rc_upd_cycle + 8 : cycle + 1;
        return start + 7 - cycle;
    endfunction

    always @(posedge clk) begin
        if (rst_n && rc_req_valid) begin
            fork
                begin
                    automatic logic [127:0] cfg = rc_req_cfg;
                    automatic logic         intra = rc_req_intra;
                    repeat (rc_delay()) @(posedge clk);
                    rc_rsp_valid  <= 1;
                    rc_rsp_qp     <= cfg[5:0] + (intra ? 6'd1 : 6'd0);
                    rc_rsp_target <= cfg[55:32];
                    @(posedge clk);
                    rc_rsp_valid <= 0;
                end
            join_none
        end
    end

    // PIPELINE MODEL
    bit verbose = 0;
    int tok_ready_pct = 70;
    bit auto_complete = 1;
    logic [3:0] plan_status [NSL];        // odma status to report per slot
    bit         busy_force [NSL];
    bit         frame_busy [NSL];
    int         tok_next_n [NSL];
    int         cur_tok_slot = -1;
    int         dispatch_count [NS];
    logic [`GV_D_W-1:0] desc_by_tag [int];
    int         tokens_seen [NSL];
    int         done_bytes [NSL];

    always @(posedge clk) begin
        tok_ready <= ($urandom_range(99) < tok_ready_pct);
    end

    always @(*) begin
        for (int k = 0; k < NSL; k++) slot_busy[k] = busy_force[k] | frame_busy[k];
    end

    function automatic [`GV_D_W-1:0] desc_of(input int slot);
        desc_of = desc_flat[slot*`GV_D_W +: `GV_D_W];
    endfunction

    // Dispatch and tokens: raster order, flags, one frame after another
    // Dispatch is handled here, ahead of the token, because the first token can come in the cycle of
    // rc_frame_start. In a separate process it could be counted first and then cleared, by simulator order.
    always @(posedge clk) begin
        if (rst_n && rc_frame_start) begin
            automatic int slot = rc_frame_slot;
            automatic logic [`GV_D_W-1:0] d = desc_of(slot);
            automatic int s = d[`GV_D_STREAM_LSB +: 4];
            dispatch_count[s]++;
            if (verbose) $display("%0t dispatch s%0d slot %0d gen %0d w %0d idr %0d", $time, s, slot,
                                  d[`GV_D_GEN_LSB +: 8], d[`GV_D_WIDTH_LSB +: 11], d[`GV_D_IDR]);
            desc_by_tag[int'((d[`GV_D_SRC_Y_LSB +: 40] - 40'h01_0000_0000) >> 20)] = d;
            tokens_seen[slot] = 0;
            frame_busy[slot] <= 1;
        end

        if (rst_n && tok_valid && tok_ready) begin
            automatic int slot = tok_data[`GV_TOK_SLOT_LSB +: 2];
            automatic logic [`GV_D_W-1:0] d = desc_of(slot);
            automatic int wmb = d[`GV_D_WMB_LSB +: 7];
            automatic int nmb = d[`GV_D_NMB_LSB +: 14];
            automatic int n = tok_next_n[slot];
            automatic int x = n % wmb;
            automatic int y = n / wmb;
            if (verbose) $display("%0t token slot %0d n %0d of %0d", $time, slot, n, nmb);
            if (slot_kill[slot]) begin
                // a killed frame may stop at any token
            end else begin
                if (cur_tok_slot != -1 && cur_tok_slot != slot) begin
                    check(0, $sformatf("token of slot %0d while slot %0d unfinished", slot, cur_tok_slot));
                end
                check_eq(tok_data[`GV_TOK_MBX_LSB +: 7], x, "token mb_x");
                check_eq(tok_data[`GV_TOK_MBY_LSB +: 7], y, "token mb_y");
                check_eq(tok_data[`GV_TOK_MBN_LSB +: 14], n, "token mb index");
                check_eq(tok_data[`GV_TOK_ROW_FIRST], x == 0, "token row first");
                check_eq(tok_data[`GV_TOK_ROW_LAST], x == wmb - 1, "token row last");
                check_eq(tok_data[`GV_TOK_FRM_FIRST], n == 0, "token frame first");
                check_eq(tok_data[`GV_TOK_FRM_LAST], n == nmb - 1, "token frame last");
                tok_next_n[slot] = (n == nmb - 1) ? 0 : n + 1;
                tokens_seen[slot]++;
                cur_tok_slot = (n == nmb - 1) ? -1 : slot;
                if (n == nmb - 1 && auto_complete) begin
                    finish_frame(slot, d);
                end
            end
        end
        if (rst_n && cur_tok_slot != -1 && slot_kill[cur_tok_slot]) begin
            cur_tok_slot = -1;
        end
        for (int k = 0; k < NSL; k++) begin
            if (slot_kill[k]) tok_next_n[k] = 0;
        end
    end

    // One done pulse of each unit, in random order and at random times
    bit               hold_done = 0;   // reports held back, then given together
    int               report_max = 40; // latest report, in cycles after the last token
    int               due [3][NSL];
    logic [`GV_D_W-1:0] due_desc [NSL];

    initial begin
        for (int u = 0; u < 3; u++) for (int k = 0; k < NSL; k++) due[u][k] = -1;
    end

    task automatic finish_frame(input int slot, input logic [`GV_D_W-1:0] d);
        due_desc[slot] = d;
        done_bytes[slot] = $urandom_range(100, 5000);
        for (int u = 0; u < 3; u++) due[u][slot] = cycle + $urandom_range((report_max < 2) ? report_max : 2, report_max);
        if (verbose) $display("%0t finishing slot %0d", $time, slot);
    endtask

    always @(posedge clk) begin
        bsw_done_valid  <= 0;
        odma_done_valid <= 0;
        dbf_done_valid  <= 0;
        for (int k = 0; k < NSL; k++) begin
            if (slot_kill[k]) begin
                for (int u = 0; u < 3; u++) due[u][k] = -1;
            end
        end
        for (int u = 0; u < 3; u++) begin
            automatic bit fired = 0;
            for (int k = 0; k < NSL; k++) begin
                if (!fired && due[u][k] >= 0 && due[u][k] <= cycle && !slot_kill[k] && !hold_done) begin
                    automatic int nmb = due_desc[k][`GV_D_NMB_LSB +: 14];
                    automatic int qp = due_desc[k][`GV_D_QP_LSB +: 6];
                    fired = 1;
                    due[u][k] = -1;
                    if (u == 0) begin
                        bsw_done_valid <= 1; bsw_done_slot <= k; bsw_done_bits <= done_bytes[k] * 8;
                        bsw_done_oversize <= 8'(k + 1); bsw_done_qp_sum <= 20'(qp * nmb + nmb - 1);
                    end else if (u == 1) begin
                        odma_done_valid <= 1; odma_done_slot <= k; odma_done_status <= plan_status[k];
                        odma_done_bytes <= (plan_status[k] == `GV_ST_DONE) ? done_bytes[k] : 0;
                        odma_done_offset <= 32'h40 * k;
                    end else begin
                        dbf_done_valid <= 1; dbf_done_slot <= k; dbf_done_status <= `GV_ST_DONE;
                    end
                    if (due[0][k] < 0 && due[1][k] < 0 && due[2][k] < 0) begin
                        plan_status[k] = `GV_ST_DONE;
                        frame_busy[k] <= 0;
                    end
                end
            end
        end
    end

    // STREAM CONFIGURATION HELPERS
    task automatic configure(input int s, input int width, input int height, input int qp,
                             input logic [39:0] ring_base = 40'h10_0000_0000, input int ring_size = 32'h8000,
                             input int exp_result = 0);
        logic [31:0] data;
        wr(sreg(s, S_CFG_SIZE), {5'd0, 11'(height), 5'd0, 11'(width)});
        wr(sreg(s, S_CFG_SEQ), 32'd30);
        wr(sreg(s, S_CFG_DBF), 32'd0);
        wr(sreg(s, S_CFG_RC), {8'd51, 8'd0, 2'd0, 6'(qp), 8'd0});
        wr(sreg(s, S_CFG_RC_LIMIT), 32'd0);
        wr(sreg(s, S_CFG_TARGET), 32'd10000);
        wr(sreg(s, S_CFG_BUCKET), 32'd50000);
        wr(sreg(s, S_CFG_FULLNESS), 32'd25000);
        wr(sreg(s, S_CFG_RING_LO), ring_base[31:0] + 32'(s) * 32'h10000);
        wr(sreg(s, S_CFG_RING_HI), {24'd0, ring_base[39:32]});
        wr(sreg(s, S_CFG_RING_SIZE), ring_size);
        wr(sreg(s, S_CMD), 32'h1);
        rd(sreg(s, S_CFG_STATUS), data);
        check_eq(data[19:16], exp_result, $sformatf("stream %0d commit result", s));
    endtask

    int tag_next = 16'h100;

    function automatic logic [39:0] src_y_of(input int tag);
        src_y_of = 40'h01_0000_0000 + 40'(tag) * 40'h10_0000;
    endfunction

    function automatic logic [39:0] rec_y_of(input int tag);
        rec_y_of = 40'h02_0000_0000 + 40'(tag) * 40'h10_0000;
    endfunction

    task automatic push(input int s, input int tag, input [1:0] exp_resp = OKAY);
        logic [39:0] sy = src_y_of(tag);
        logic [39:0] ry = rec_y_of(tag);
        wr(sreg(s, S_JOB_SRC_Y_LO), sy[31:0]);
        wr(sreg(s, S_JOB_SRC_Y_HI), {24'd0, sy[39:32]});
        wr(sreg(s, S_JOB_SRC_UV_LO), sy[31:0] + 32'h8_0000);
        wr(sreg(s, S_JOB_SRC_UV_HI), {24'd0, sy[39:32]});
        wr(sreg(s, S_JOB_SRC_STRIDE), 32'd128);
        wr(sreg(s, S_JOB_REC_Y_LO), ry[31:0]);
        wr(sreg(s, S_JOB_REC_Y_HI), {24'd0, ry[39:32]});
        wr(sreg(s, S_JOB_REC_UV_LO), ry[31:0] + 32'h8_0000);
        wr(sreg(s, S_JOB_REC_UV_HI), {24'd0, ry[39:32]});
        wr(sreg(s, S_JOB_TAG), tag);
        wr(sreg(s, S_JOB_PUSH), 32'd0, exp_resp);
    endtask

    task automatic wait_record(input int s, output logic [31:0] head);
        int guard = 0;
        do begin
            rd(sreg(s, S_CPL_HEAD), head);
            guard++;
            if (guard > 2000) $fatal(1, "no record on stream %0d", s);
        end while (!head[22]);
    endtask

    // Pop one record and compare its fields; -1 skips a field
    task automatic expect_record(input int s, input int tag, input int status, input int gen,
                                 input int idr = -1, input int pframe = -1, input int ref_rel = -1,
                                 input int ref_tag = -1, input int own_rel = -1, input int avg_qp = -1);
        logic [31:0] head, info, data;
        wait_record(s, head);
        check_eq(head[15:0], tag, $sformatf("s%0d record tag", s));
        check_eq(head[19:16], status, $sformatf("s%0d record %0h status", s, tag));
        check_eq(head[31:24], gen, $sformatf("s%0d record %0h generation", s, tag));
        if (idr >= 0) check_eq(head[21], idr, $sformatf("s%0d record %0h IDR", s, tag));
        if (pframe >= 0) check_eq(head[20], pframe, $sformatf("s%0d record %0h P", s, tag));
        rd(sreg(s, S_CPL_INFO), info);
        if (ref_rel >= 0) check_eq(info[17], ref_rel, $sformatf("s%0d record %0h ref released", s, tag));
        if (own_rel >= 0) check_eq(info[16], own_rel, $sformatf("s%0d record %0h own released", s, tag));
        if (avg_qp >= 0) check_eq(info[5:0], avg_qp, $sformatf("s%0d record %0h average QP", s, tag));
        if (ref_tag >= 0) begin
            rd(sreg(s, S_CPL_REF_TAG), data);
            check_eq(data[15:0], ref_tag, $sformatf("s%0d record %0h ref tag", s, tag));
        end
        if (status != `GV_ST_DONE) begin
            rd(sreg(s, S_CPL_BYTES), data);
            check_eq(data, 0, "bytes of a frame not DONE");
            check_eq(info[5:0], 0, "average QP of a frame not DONE");
        end
        wr(sreg(s, S_CPL_POP), 32'd0);
    endtask

    task automatic wait_cycles(input int n);
        repeat (n) @(posedge clk);
    endtask

    // TESTS
    logic [31:0] data;
    logic [1:0]  resp;
    int          gen [NS];

    // Reset values of one stream page
    task automatic check_reset_page(input int s);
        rd_check(sreg(s, S_ENABLE), 0);
        rd_check(sreg(s, S_CMD), 0);
        rd_check(sreg(s, S_STATUS), 32'h8);
        rd_check(sreg(s, S_PROGRESS), 0);
        rd_check(sreg(s, S_CFG_STATUS), 32'h0020_0000);
        for (int off = 'h20; off <= 'h54; off += 4) rd_check(sreg(s, off), 0);
        for (int off = 'h60; off <= 'h88; off += 4) rd_check(sreg(s, off), 0);
        for (int off = 'h90; off <= 'hA4; off += 4) rd_check(sreg(s, off), 0);
        rd_check(sreg(s, S_RING_RD), 0);
        rd_check(sreg(s, S_RING_WR), 0);
        for (int off = 'hC0; off <= 'hD0; off += 4) rd_check(sreg(s, off), 0);
    endtask

    // Writable fields of every storage register
    task automatic check_readback(input int s);
        logic [7:0]  offs [15] = '{S_CFG_SIZE, S_CFG_SEQ, S_CFG_DBF, S_CFG_RC, S_CFG_RC_LIMIT, S_CFG_TARGET,
                                   S_CFG_BUCKET, S_CFG_FULLNESS, S_CFG_SLICE, S_CFG_SKIP, S_CFG_IDR_PERIOD,
                                   S_CFG_RING_LO, S_CFG_RING_HI, S_CFG_RING_SIZE, S_JOB_SRC_Y_LO};
        logic [31:0] masks [15] = '{32'h07FF_07FF, 32'h0000_1FFF, 32'h0000_0FF3, 32'h3F3F_3F03, 32'h0000_073F,
                                   32'h00FF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h00FF_FFFF, 32'h0000_FFFF,
                                   32'h0000_FFFF, 32'hFFFF_FFFF, 32'h0000_00FF, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
        logic [7:0]  job_offs [10] = '{S_JOB_SRC_Y_LO, S_JOB_SRC_Y_HI, S_JOB_SRC_UV_LO, S_JOB_SRC_UV_HI,
                                      S_JOB_SRC_STRIDE, S_JOB_REC_Y_LO, S_JOB_REC_Y_HI, S_JOB_REC_UV_LO,
                                      S_JOB_REC_UV_HI, S_JOB_TAG};
        logic [31:0] job_masks [10] = '{32'hFFFF_FFFF, 32'hFF, 32'hFFFF_FFFF, 32'hFF, 32'hFFFF,
                                       32'hFFFF_FFFF, 32'hFF, 32'hFFFF_FFFF, 32'hFF, 32'hFFFF};
        logic [31:0] v, old;
        for (int i = 0; i < 15; i++) begin
            v = $urandom();
            wr(sreg(s, offs[i]), v);
            rd_check(sreg(s, offs[i]), v & masks[i]);
            // a write with two byte lanes keeps the other two
            old = v & masks[i];
            v = $urandom();
            axil_write(sreg(s, offs[i]), v, 4'b0101, resp);
            check_eq(resp, OKAY, "strobed write");
            rd_check(sreg(s, offs[i]), ((old & 32'hFF00_FF00) | (v & 32'h00FF_00FF)) & masks[i]);
            wr(sreg(s, offs[i]), 0);
        end
        for (int i = 0; i < 10; i++) begin
            v = $urandom();
            wr(sreg(s, job_offs[i]), v);
            rd_check(sreg(s, job_offs[i]), v & job_masks[i]);
            wr(sreg(s, job_offs[i]), 0);
        end
        wr(G_IRQ_ENABLE, 32'hFFFF_FFFF);
        rd_check(G_IRQ_ENABLE, IRQ_BITS);
        wr(G_IRQ_ENABLE, 32'h0);
        rd_check(G_IRQ_ENABLE, 32'h0);
    endtask

    initial begin
        verbose = $test$plusargs("verbose");
        for (int k = 0; k < NSL; k++) begin
            plan_status[k] = `GV_ST_DONE;
            busy_force[k] <= 0;
            frame_busy[k] <= 0;
            tok_next_n[k] = 0;
            tokens_seen[k] = 0;
        end
        for (int s = 0; s < NS; s++) begin
            dispatch_count[s] = 0;
            gen[s] = 0;
        end

        // ---- access in the first cycle after reset
        if (verbose) $display("%0t section: access in the first cycle after reset", $time);
        s_axil_arvalid <= 1;
        s_axil_araddr  <= G_ID;
        s_axil_awvalid <= 1;
        s_axil_awaddr  <= G_IRQ_ENABLE;
        s_axil_wvalid  <= 1;
        s_axil_wdata   <= 32'h0000_0003;
        s_axil_wstrb   <= 4'hF;
        // The unit registers its reset, so it enters and leaves reset one cycle
        // after the testbench's rst_n.
        @(posedge clk);
        repeat (5) begin
            @(negedge clk);
            check(!s_axil_arready && !s_axil_awready && !s_axil_wready, "ready during reset");
        end
        @(posedge clk);
        rst_n <= 1;
        @(posedge clk);
        @(negedge clk);
        check(s_axil_arready && s_axil_awready && s_axil_wready, "ready in the first cycle after reset");
        @(posedge clk);
        s_axil_arvalid <= 0;
        s_axil_awvalid <= 0;
        s_axil_wvalid  <= 0;
        s_axil_rready  <= 1;
        s_axil_bready  <= 1;
        fork
            begin
                do @(posedge clk); while (!s_axil_rvalid);
                check_eq(s_axil_rdata, 32'h4756_0100, "ID in the first cycle after reset");
                check_eq(s_axil_rresp, OKAY, "ID response");
                s_axil_rready <= 0;
            end
            begin
                do @(posedge clk); while (!s_axil_bvalid);
                check_eq(s_axil_bresp, OKAY, "write in the first cycle after reset");
                s_axil_bready <= 0;
            end
        join
        rd_check(G_IRQ_ENABLE, 32'h3 & IRQ_BITS);
        wr(G_IRQ_ENABLE, 0);

        // ---- reset values
        if (verbose) $display("%0t section: reset values", $time);
        rd_check(G_ID, 32'h4756_0100);
        rd_check(G_CAPS, {5'd0, 3'd4, 5'd0, 3'd4, 7'd0, 1'(INTER), 3'd0, 5'(NS)});
        rd_check(G_IRQ_STATUS, 0);
        check_reset_page(0);
        check_reset_page(NS - 1);
        check(!irq, "irq after reset");
        idle_latency();

        // ---- read back every writable field
        if (verbose) $display("%0t section: read back every writable field", $time);
        check_readback(SA);

        // ---- SLVERR on unmapped addresses and read-only registers
        if (verbose) $display("%0t section: SLVERR on unmapped addresses and read-only registers", $time);
        rd(16'h0008, data, SLVERR);
        rd(16'h0100, data, SLVERR);
        rd(16'h0FFC, data, SLVERR);
        rd(16'h2000, data, SLVERR);
        rd(16'hF000, data, SLVERR);
        rd(sreg(SB, 8'h14), data, SLVERR);
        rd(sreg(SB, 8'h58), data, SLVERR);
        rd(sreg(SB, 8'hFC), data, SLVERR);
        check_eq(data, 0, "SLVERR read data");
        wr(16'h0008, 1, SLVERR);
        wr(16'h2000, 1, SLVERR);
        wr(G_ID, 1, SLVERR);
        wr(G_CAPS, 1, SLVERR);
        wr(sreg(SB, S_STATUS), 1, SLVERR);
        wr(sreg(SB, S_CPL_HEAD), 1, SLVERR);
        wr(sreg(SB, S_CNT_DONE), 1, SLVERR);
        wr(sreg(SB, 8'hE0), 1, SLVERR);
        rd(sreg(NS, S_ENABLE), data, SLVERR);
        wr(sreg(NS, S_ENABLE), 1, SLVERR);
        rd_check(sreg(SB, S_JOB_PUSH), 0);
        rd_check(sreg(SB, S_CPL_POP), 0);

        // ---- push on a disabled stream, pop with no record
        if (verbose) $display("%0t section: push on a disabled stream, pop with no record", $time);
        push(0, 16'h1, SLVERR);
        wr(sreg(0, S_CPL_POP), 0, SLVERR);
        rd_check(sreg(0, S_STATUS), 32'h8);

        // ---- one stream: IDR then P, records, pop
        if (verbose) $display("%0t section: one stream: IDR then P, records, pop", $time);
        configure(0, 48, 32, 20);
        gen[0] = 1;
        rd_check(sreg(0, S_CFG_STATUS), 32'h0010_0001);
        wr(sreg(0, S_CFG_SIZE), 32'h0020_0040, SLVERR);        // shadow locked
        wr(sreg(0, S_CMD), 32'h1, SLVERR);                     // second commit
        wr(sreg(0, S_ENABLE), 1);
        push(0, 16'h10);
        begin
            automatic int pushed;
            @(negedge clk);
            pushed = b_rise_cycle;
            wait (rc_req_cycle > pushed);
            check_eq(rc_req_cycle - pushed, PUSH_TO_RC, "cycles from a push to its QP request");
        end
        expect_record(0, 16'h10, `GV_ST_DONE, 1, 1, 0, 0, -1, 0, 21);
        begin
            automatic logic [`GV_D_W-1:0] d = desc_by_tag[16'h10];
            check_eq(dispatch_count[0], 1, "one dispatch");
            check_eq(d[`GV_D_STREAM_LSB +: 4], 0, "desc stream");
            check_eq(d[`GV_D_IDR], 1, "desc IDR");
            check_eq(d[`GV_D_PFRAME], 0, "desc P");
            check_eq(d[`GV_D_FRAME_NUM_LSB +: 16], 0, "desc frame_num");
            check_eq(d[`GV_D_QP_LSB +: 6], 21, "desc QP from rate control");
            check_eq(d[`GV_D_WIDTH_LSB +: 11], 48, "desc width");
            check_eq(d[`GV_D_HEIGHT_LSB +: 11], 32, "desc height");
            check_eq(d[`GV_D_WMB_LSB +: 7], 3, "desc WMB");
            check_eq(d[`GV_D_HMB_LSB +: 7], 2, "desc HMB");
            check_eq(d[`GV_D_NMB_LSB +: 14], 6, "desc NMB");
            check_eq(d[`GV_D_SRC_Y_LSB +: 40], src_y_of(16'h10), "desc source");
            check_eq(d[`GV_D_SRC_STR_LSB +: 16], 128, "desc source stride");
            check_eq(d[`GV_D_REC_Y_LSB +: 40], rec_y_of(16'h10), "desc reconstruction");
            check_eq(d[`GV_D_REC_STR_LSB +: 16], 64, "desc reconstruction stride");
            check_eq(d[`GV_D_LEVEL_LSB +: 8], 30, "desc level");
            check_eq(d[`GV_D_TARGET_LSB +: 24], 10000, "desc target");
            check_eq(d[`GV_D_GEN_LSB +: 8], 1, "desc generation");
        end
        rd_check(sreg(0, S_CFG_STATUS), 32'h0000_0101);
        rd_check(sreg(0, S_REF), {15'd0, 1'b1, 16'h10});
        rd_check(sreg(0, S_CNT_DONE), 1);
        push(0, 16'h11);
        expect_record(0, 16'h11, `GV_ST_DONE, 1, 0, INTER, 1, 16'h10, 0, INTER ? 20 : 21);
        begin
            automatic logic [`GV_D_W-1:0] d = desc_by_tag[16'h11];
            check_eq(d[`GV_D_PFRAME], INTER, "second frame P unless intra only");
            check_eq(d[`GV_D_IDR], 0, "second frame not IDR");
            check_eq(d[`GV_D_FRAME_NUM_LSB +: 16], 1, "second frame_num");
            check_eq(d[`GV_D_IDR_ID_LSB +: 16], 1, "idr_pic_id after one IDR");
            check_eq(d[`GV_D_QP_LSB +: 6], INTER ? 20 : 21, "second frame QP");
            check_eq(d[`GV_D_REF_Y_LSB +: 40], rec_y_of(16'h10), "reference is the last DONE reconstruction");
        end
        rd_check(sreg(0, S_CNT_DONE), 2);

        // ---- force IDR and the interrupt
        if (verbose) $display("%0t section: force IDR and the interrupt", $time);
        wr(G_IRQ_ENABLE, 32'h1);
        wr(sreg(0, S_CMD), 32'h2);
        rd_check(sreg(0, S_CMD), 32'h2);
        push(0, 16'h12);
        expect_record(0, 16'h12, `GV_ST_DONE, 1, 1, 0);
        rd_check(G_IRQ_STATUS, 32'h1, 32'h1);
        check(irq, "irq with an enabled completion event");
        wr(G_IRQ_STATUS, 32'h1);
        wait_cycles(2);
        rd_check(G_IRQ_STATUS, 32'h0, 32'h1);
        check(!irq, "irq after clearing");
        wr(G_IRQ_ENABLE, 32'h0);

        // ---- overflow keeps the state: the next frame is P with the same frame_num
        if (verbose) $display("%0t section: overflow keeps the state: the next frame is P with the same frame_num", $time);
        push(0, 16'h13);
        wait_cycles(1);
        plan_status[0] = `GV_ST_OVERFLOW; plan_status[1] = `GV_ST_OVERFLOW;
        plan_status[2] = `GV_ST_OVERFLOW; plan_status[3] = `GV_ST_OVERFLOW;
        expect_record(0, 16'h13, `GV_ST_OVERFLOW, 1, 0, INTER, 0, -1, 1);
        for (int k = 0; k < NSL; k++) plan_status[k] = `GV_ST_DONE;
        push(0, 16'h14);
        expect_record(0, 16'h14, `GV_ST_DONE, 1, 0, INTER, 1, 16'h12, 0);
        check_eq(desc_by_tag[16'h14][`GV_D_FRAME_NUM_LSB +: 16], 1, "frame_num after an overflow");
        rd_check(sreg(0, S_CNT_OVERFLOW), 1);

        // ---- full queue: hold the pipeline so jobs stay queued
        if (verbose) $display("%0t section: full queue: hold the pipeline so jobs stay queued", $time);
        tok_ready_pct = 0;
        push(0, 16'h20);
        push(0, 16'h21);
        push(0, 16'h22);
        push(0, 16'h23);
        push(0, 16'h24, SLVERR);
        rd_check(sreg(0, S_STATUS), 32'h0000_0345, 32'h0000_777F);

        // ---- resize commit with three jobs queued keeps the old size for them
        if (verbose) $display("%0t section: resize commit with three jobs queued keeps the old size for them", $time);
        configure(0, 64, 48, 22, 40'h10_0000_0000, 32'h8000, 0);
        gen[0] = 2;
        tok_ready_pct = 70;
        expect_record(0, 16'h20, `GV_ST_DONE, 1);
        push(0, 16'h25);
        expect_record(0, 16'h21, `GV_ST_DONE, 1);
        expect_record(0, 16'h22, `GV_ST_DONE, 1);
        expect_record(0, 16'h23, `GV_ST_DONE, 1);
        expect_record(0, 16'h25, `GV_ST_DONE, 2, 1, 0);
        for (int t = 16'h20; t <= 16'h23; t++) begin
            check_eq(desc_by_tag[t][`GV_D_WIDTH_LSB +: 11], 48, "queued job keeps old width");
            check_eq(desc_by_tag[t][`GV_D_HEIGHT_LSB +: 11], 32, "queued job keeps old height");
            check_eq(desc_by_tag[t][`GV_D_NMB_LSB +: 14], 6, "queued job keeps old MB count");
            check_eq(desc_by_tag[t][`GV_D_GEN_LSB +: 8], 1, "queued job keeps old generation");
            check_eq(desc_by_tag[t][`GV_D_IDR], 0, "queued job stays P");
        end
        check_eq(desc_by_tag[16'h25][`GV_D_WIDTH_LSB +: 11], 64, "new job takes new width");
        check_eq(desc_by_tag[16'h25][`GV_D_HEIGHT_LSB +: 11], 48, "new job takes new height");
        check_eq(desc_by_tag[16'h25][`GV_D_NMB_LSB +: 14], 12, "new MB count");
        check_eq(desc_by_tag[16'h25][`GV_D_GEN_LSB +: 8], 2, "new generation");
        check_eq(desc_by_tag[16'h25][`GV_D_QP_LSB +: 6], 23, "new QP on the IDR");
        rd_check(sreg(0, S_CFG_STATUS), 32'h0000_0202);

        // ---- rejected commit: CONFIG_ERROR jobs, then a corrected commit
        if (verbose) $display("%0t section: rejected commit: CONFIG_ERROR jobs, then a corrected commit", $time);
        wr(G_IRQ_ENABLE, 32'h0001_0000);
        wr(sreg(0, S_CFG_SIZE), {5'd0, 11'd32, 5'd0, 11'd17});
        wr(sreg(0, S_CMD), 32'h1);
        rd_check(sreg(0, S_CFG_STATUS), 32'h0021_0203);
        check(irq, "irq on a rejected commit");
        wr(G_IRQ_STATUS, 32'hFFFF_FFFF);
        wr(G_IRQ_ENABLE, 32'h0);
        begin
            automatic int count_before = dispatch_count[0];
            push(0, 16'h30);
            push(0, 16'h31);
            expect_record(0, 16'h30, `GV_ST_CONFIG_ERROR, 3, 0, 0, 0, -1, 1);
            expect_record(0, 16'h31, `GV_ST_CONFIG_ERROR, 3, 0, 0, 0, -1, 1);
            check_eq(dispatch_count[0], count_before, "CONFIG_ERROR jobs are never dispatched");
        end
        wr(sreg(0, S_CFG_SIZE), {5'd0, 11'd32, 5'd0, 11'd32});
        wr(sreg(0, S_CMD), 32'h1);
        rd_check(sreg(0, S_CFG_STATUS), 32'h0010_0204);
        push(0, 16'h32);
        expect_record(0, 16'h32, `GV_ST_DONE, 4, 1, 0);
        check_eq(desc_by_tag[16'h32][`GV_D_WIDTH_LSB +: 11], 32, "corrected width");

        // ---- other rejections
        if (verbose) $display("%0t section: other rejections", $time);
        wr(sreg(0, S_CFG_SEQ), 32'd33);
        wr(sreg(0, S_CMD), 32'h1);
        rd_check(sreg(0, S_CFG_STATUS), 32'h0002_0000, 32'h000F_0000);
        wr(sreg(0, S_CFG_SEQ), 32'd30);
        wr(sreg(0, S_CFG_RING_SIZE), 32'h4000);
        wr(sreg(0, S_CMD), 32'h1);
        rd_check(sreg(0, S_CFG_STATUS), 32'h0009_0000, 32'h000F_0000);
        wr(sreg(0, S_CFG_RING_SIZE), 32'h8000);
        wr(sreg(0, S_CMD), 32'h1);
        rd_check(sreg(0, S_CFG_STATUS), 32'h0010_0000, 32'h001F_0000);
        gen[0] = 7;
        push(0, 16'h33);
        expect_record(0, 16'h33, `GV_ST_DONE, 7);

        // ---- ring read pointer bounds
        if (verbose) $display("%0t section: ring read pointer bounds", $time);
        wr(sreg(0, S_RING_RD), 32'h7FFF);
        rd_check(sreg(0, S_RING_RD), 32'h7FFF);
        wr(sreg(0, S_RING_RD), 32'h8000, SLVERR);
        rd_check(sreg(0, S_RING_RD), 32'h7FFF);
        check_eq(ring_rd_ptr_flat[31:0], 32'h7FFF, "ring read pointer port");
        check_eq(ring_base_flat[39:0], 40'h10_0000_0000, "ring base port");
        check_eq(ring_size_flat[31:0], 32'h8000, "ring size port");

        // ---- abort with busy held, then released
        if (verbose) $display("%0t section: abort with busy held, then released", $time);
        auto_complete = 0;
        push(0, 16'h40);
        push(0, 16'h41);
        push(0, 16'h42);
        wait (dut.u_slots.slot_used_reg != 0);
        wait_cycles(10);
        begin
            automatic int slot = -1;
            int held_cycles;
            for (int k = 0; k < NSL; k++) if (dut.u_slots.slot_used_reg[k]) slot = k;
            check(slot >= 0, "a frame in flight before the abort");
            busy_force[slot] <= 1;
            wr(sreg(0, S_CMD), 32'h4);
            rd_check(sreg(0, S_STATUS), 32'h3, 32'h3);
            check(slot_kill[slot], "kill raised by the abort");
            held_cycles = cycle;
            wait_cycles(200);
            rd_check(sreg(0, S_CPL_HEAD), 0, 32'h0040_0000);
            push(0, 16'h49, SLVERR);                      // push against an abort
            wr(sreg(0, S_ENABLE), 1, SLVERR);             // enable during an abort
            wr(sreg(0, S_CMD), 32'h4);                    // abort during an abort
            rd_check(sreg(0, S_CMD), 32'h4);
            check(slot_kill[slot], "kill held during the abort");
            busy_force[slot] <= 0;
            frame_busy[slot] <= 0;
            expect_record(0, 16'h40, `GV_ST_ABORTED, 7, -1, -1, 1, 16'h33, 1);
            check(cycle - held_cycles > 200, "abort waited for busy");
            check(!slot_kill[slot], "kill dropped after completion");
        end
        expect_record(0, 16'h41, `GV_ST_CANCELLED, 7, 0, 0, 0, -1, 1);
        expect_record(0, 16'h42, `GV_ST_CANCELLED, 7, 0, 0, 0, -1, 1);
        rd_check(sreg(0, S_STATUS), {12'd0, 4'd3, 16'h0008});
        rd_check(sreg(0, S_ENABLE), 0);
        rd_check(sreg(0, S_REF), 0);
        push(0, 16'h43, SLVERR);
        auto_complete = 1;
        wr(sreg(0, S_ENABLE), 1);
        push(0, 16'h44);
        expect_record(0, 16'h44, `GV_ST_DONE, 7, 1, 0, 0);

        // ---- bus error from the fetch unit stops the stream
        if (verbose) $display("%0t section: bus error from the fetch unit stops the stream", $time);
        wr(G_IRQ_ENABLE, 32'h0001_0000);
        auto_complete = 0;
        push(0, 16'h50);
        push(0, 16'h51);
        wait (dut.u_slots.slot_used_reg != 0);
        wait_cycles(3);
        begin
            automatic int slot = -1;
            for (int k = 0; k < NSL; k++) if (dut.u_slots.slot_used_reg[k]) slot = k;
            @(posedge clk);
            fetch_err_valid <= 1; fetch_err_slot <= slot;
            @(posedge clk);
            fetch_err_valid <= 0;
            frame_busy[slot] <= 0;
        end
        expect_record(0, 16'h50, `GV_ST_BUS_ERROR, 7, -1, -1, 1, 16'h44, 1);
        expect_record(0, 16'h51, `GV_ST_CANCELLED, 7);
        rd_check(sreg(0, S_STATUS), {12'd0, 4'd2, 16'h0008});
        check(irq, "irq on a bus error");
        wr(G_IRQ_STATUS, 32'hFFFF_FFFF);
        wr(G_IRQ_ENABLE, 32'h0);
        auto_complete = 1;

        // ---- stream reset clears counters, ring pointers and rate-control state
        if (verbose) $display("%0t section: stream reset clears counters, ring pointers and rate-control state", $time);
        rd_check(sreg(0, S_CNT_ERROR), 2);
        fork
            begin
                wr(sreg(0, S_CMD), 32'h8);
            end
            begin
                automatic bit seen_ring = 0;
                automatic bit seen_clr = 0;
                repeat (60) begin
                    @(posedge clk);
                    if (ring_clear[0]) seen_ring = 1;
                    if (rc_clr_valid && rc_clr_stream == 0) seen_clr = 1;
                end
                check(seen_ring, "ring_clear on stream reset");
                check(seen_clr, "rc_clr on stream reset");
            end
        join
        wait_cycles(5);
        rd_check(sreg(0, S_CNT_DONE), 0);
        rd_check(sreg(0, S_CNT_ERROR), 0);
        rd_check(sreg(0, S_CNT_OVERFLOW), 0);
        rd_check(sreg(0, S_RING_RD), 0);
        rd_check(sreg(0, S_CFG_STATUS), 32'h0000_0707);

        // ---- several streams at once, a scoreboard of tags and generations
        if (verbose) $display("%0t section: several streams at once, a scoreboard of tags and generations", $time);
        begin
            automatic int streams [$] = (NS > 9) ? '{0, 5, 6, 9} : '{0};
            automatic int exp_tag [NS][$];
            foreach (streams[i]) begin
                if (streams[i] != 0) configure(streams[i], 16 + 16 * i, 48 - 16 * (i % 2), 29 + i);
                wr(sreg(streams[i], S_ENABLE), 1);
            end
            for (int round = 0; round < 6; round++) begin
                foreach (streams[i]) begin
                    automatic int s = streams[i];
                    automatic int t = 16'h1000 + s * 16'h100 + round;
                    push(s, t);
                    exp_tag[s].push_back(t);
                end
                if (round % 2 == 1) begin
                    foreach (streams[i]) begin
                        automatic int s = streams[i];
                        while (exp_tag[s].size() > 0) begin
                            automatic int t = exp_tag[s].pop_front();
                            expect_record(s, t, `GV_ST_DONE, (s == 0) ? 7 : 1);
                            check_eq(desc_by_tag[t][`GV_D_STREAM_LSB +: 4], s, "descriptor stream");
                            check_eq(desc_by_tag[t][`GV_D_PFRAME], (t & 16'hFF) != 0 && INTER, "frame type in the sequence");
                            check_eq(desc_by_tag[t][`GV_D_FRAME_NUM_LSB +: 16], (t & 16'hFF), "frame_num in the sequence");
                        end
                    end
                end
            end
        end

        // ---- IDR period and a force IDR written while a frame is in flight
        if (verbose) $display("%0t section: IDR period and a force IDR written while a frame is in flight", $time);
        begin
            automatic int pattern [7] = '{1, 0, 0, 1, 0, 0, 1};
            wr(sreg(0, S_CFG_IDR_PERIOD), 3);
            wr(sreg(0, S_CMD), 32'h1);
            rd_check(sreg(0, S_CFG_STATUS), 32'h0010_0000, 32'h001F_0000);
            for (int i = 0; i < 7; i++) begin
                push(0, 16'h60 + i);
                expect_record(0, 16'h60 + i, `GV_ST_DONE, 8, pattern[i], INTER && !pattern[i]);
            end
            wr(sreg(0, S_CFG_IDR_PERIOD), 0);
            wr(sreg(0, S_CMD), 32'h1);
            tok_ready_pct = 0;
            push(0, 16'h70);
            wait (desc_by_tag.exists(16'h70));
            wr(sreg(0, S_CMD), 32'h2);
            push(0, 16'h71);
            tok_ready_pct = 70;
            expect_record(0, 16'h70, `GV_ST_DONE, 9, 0);
            expect_record(0, 16'h71, `GV_ST_DONE, 9, 1);
            rd_check(sreg(0, S_CMD), 32'h0);
        end

        // ---- a new ring on a stopped stream clears both pointers when applied
        if (verbose) $display("%0t section: a new ring on a stopped stream clears both pointers when applied", $time);
        wr(sreg(0, S_RING_RD), 32'h100);
        wr(sreg(0, S_ENABLE), 0);
        wr(sreg(0, S_CFG_RING_LO), 32'h0040_0000);
        wr(sreg(0, S_CFG_RING_SIZE), 32'h1_0000);
        wr(sreg(0, S_CMD), 32'h1);
        rd_check(sreg(0, S_CFG_STATUS), 32'h0010_0000, 32'h001F_0000);
        check_eq(ring_base_flat[39:0], 40'h10_0000_0000, "old ring until applied");
        wr(sreg(0, S_ENABLE), 1);
        fork
            push(0, 16'h80);
            begin
                automatic bit seen = 0;
                repeat (400) begin
                    @(posedge clk);
                    if (ring_clear[0]) seen = 1;
                end
                check(seen, "ring_clear when a new ring is applied");
            end
        join
        expect_record(0, 16'h80, `GV_ST_DONE, 10);
        rd_check(sreg(0, S_RING_RD), 0);
        check_eq(ring_base_flat[39:0], 40'h10_0040_0000, "new ring base");
        check_eq(ring_size_flat[31:0], 32'h1_0000, "new ring size");

        // ---- a job pushed while a commit is pending keeps that commit after the next one
        if (verbose) $display("%0t section: a job pushed while a commit is pending keeps that commit after the next one", $time);
        auto_complete = 0;
        push(0, 16'h8F);
        begin
            automatic int slot = -1;
            wait (desc_by_tag.exists(16'h8F));
            for (int k = 0; k < NSL; k++) if (dut.u_slots.slot_used_reg[k]) slot = k;
            check(slot >= 0, "a frame in flight before the first commit");
            wr(sreg(0, S_CFG_SIZE), {5'd0, 11'd48, 5'd0, 11'd64});
            wr(sreg(0, S_CMD), 32'h1);
            rd_check(sreg(0, S_CFG_STATUS), 32'h0010_0A0B);
            push(0, 16'h90);
            push(0, 16'h91);
            check(!desc_by_tag.exists(16'h90), "both jobs queued behind the frame in flight");
            if (slot >= 0) begin
                while (tokens_seen[slot] < desc_of(slot)[`GV_D_NMB_LSB +: 14]) @(posedge clk);
                finish_frame(slot, desc_of(slot));
            end

            wait (desc_by_tag.exists(16'h90));
            rd_check(sreg(0, S_CFG_STATUS), 32'h0000_0B0B);
            wr(sreg(0, S_CFG_SIZE), {5'd0, 11'd48, 5'd0, 11'd80});
            wr(sreg(0, S_CMD), 32'h1);
            rd_check(sreg(0, S_CFG_STATUS), 32'h0010_0B0C);
            wr(sreg(0, S_CFG_SIZE), {5'd0, 11'd32, 5'd0, 11'd32}, SLVERR);
            check(!desc_by_tag.exists(16'h91), "second job still queued at the second commit");
            push(0, 16'h92);
            slot = -1;
            for (int k = 0; k < NSL; k++) if (dut.u_slots.slot_used_reg[k]) slot = k;
            check(slot >= 0, "first job in flight at the second commit");
            if (slot >= 0) begin
                while (tokens_seen[slot] < desc_of(slot)[`GV_D_NMB_LSB +: 14]) @(posedge clk);
                finish_frame(slot, desc_of(slot));
            end
            auto_complete = 1;
        end
        expect_record(0, 16'h8F, `GV_ST_DONE, 10);
        expect_record(0, 16'h90, `GV_ST_DONE, 11);
        expect_record(0, 16'h91, `GV_ST_DONE, 11);
        expect_record(0, 16'h92, `GV_ST_DONE, 12);
        for (int t = 16'h90; t <= 16'h91; t++) begin
            check_eq(desc_by_tag[t][`GV_D_WIDTH_LSB +: 11], 64, "job of the first commit keeps its width");
            check_eq(desc_by_tag[t][`GV_D_NMB_LSB +: 14], 12, "job of the first commit keeps its MB count");
            check_eq(desc_by_tag[t][`GV_D_REC_STR_LSB +: 16], 64, "job of the first commit keeps its stride");
            check_eq(desc_by_tag[t][`GV_D_GEN_LSB +: 8], 11, "job of the first commit keeps its generation");
        end
        check_eq(desc_by_tag[16'h92][`GV_D_WIDTH_LSB +: 11], 80, "job of the second commit takes its width");
        check_eq(desc_by_tag[16'h92][`GV_D_NMB_LSB +: 14], 15, "job of the second commit takes its MB count");
        check_eq(desc_by_tag[16'h92][`GV_D_REC_STR_LSB +: 16], 128, "job of the second commit takes its stride");
        check_eq(desc_by_tag[16'h92][`GV_D_GEN_LSB +: 8], 12, "job of the second commit takes its generation");
        rd_check(sreg(0, S_CFG_STATUS), 32'h0000_0C0C);

        // ---- a commit whose first job was cancelled is applied by the next job
        if (verbose) $display("%0t section: a commit whose first job was cancelled is applied by the next job", $time);
        tok_ready_pct = 0;
        push(0, 16'h93);
        wait (desc_by_tag.exists(16'h93));
        wr(sreg(0, S_CFG_SIZE), {5'd0, 11'd48, 5'd0, 11'd96});
        wr(sreg(0, S_CMD), 32'h1);
        push(0, 16'h94);
        begin
            automatic int slot = -1;
            for (int k = 0; k < NSL; k++) if (dut.u_slots.slot_used_reg[k]) slot = k;
            check(slot >= 0, "a frame in flight before the abort");
            wr(sreg(0, S_CMD), 32'h4);
            tok_ready_pct = 70;
            wait_cycles(5);
            if (slot >= 0) frame_busy[slot] <= 0;
        end
        expect_record(0, 16'h93, `GV_ST_ABORTED, 12);
        expect_record(0, 16'h94, `GV_ST_CANCELLED, 13);
        rd_check(sreg(0, S_CFG_STATUS), 32'h0010_0C0D);
        wr(sreg(0, S_ENABLE), 1);
        push(0, 16'h95);
        expect_record(0, 16'h95, `GV_ST_DONE, 13, 1);
        check_eq(desc_by_tag[16'h95][`GV_D_WIDTH_LSB +: 11], 96, "next job applies the pending commit");
        check_eq(desc_by_tag[16'h95][`GV_D_GEN_LSB +: 8], 13, "next job carries the pending generation");
        rd_check(sreg(0, S_CFG_STATUS), 32'h0000_0D0D);

        // ---- stream reset with a frame in flight, queued jobs and a pending commit
        if (verbose) $display("%0t section: stream reset with a frame in flight, queued jobs and a pending commit", $time);
        begin
            automatic logic [31:0] old_target;
            automatic int          slot = -1;
            automatic bit          seen_ring = 0;
            automatic bit          seen_clr = 0;
            rd(sreg(0, S_CFG_TARGET), old_target);
            wr(sreg(0, S_RING_RD), 32'h40);
            rd(sreg(0, S_CNT_DONE), data);
            check(data != 0, "frames counted before the reset");
            rd(sreg(0, S_CNT_BYTES), data);
            check(data != 0, "bytes counted before the reset");
            tok_ready_pct = 0;
            push(0, 16'hA0);
            wait (desc_by_tag.exists(16'hA0));
            push(0, 16'hA1);
            wr(sreg(0, S_CFG_TARGET), 32'd7777);
            wr(sreg(0, S_CMD), 32'h1);
            rd_check(sreg(0, S_CFG_STATUS), 32'h0010_0D0E);
            push(0, 16'hA2);
            rd_check(sreg(0, S_STATUS), 32'h0000_0235, 32'h0000_0FF7);
            for (int k = 0; k < NSL; k++) if (dut.u_slots.slot_used_reg[k]) slot = k;
            check(slot >= 0, "a frame in flight before the reset");
            fork
                begin
                    repeat (400) begin
                        @(posedge clk);
                        if (ring_clear[0]) seen_ring = 1;
                        if (rc_clr_valid && rc_clr_stream == 0) seen_clr = 1;
                    end
                end
                begin
                    wr(sreg(0, S_CMD), 32'h8);
                    rd_check(sreg(0, S_CMD), 32'hD);
                    check(slot_kill[slot], "kill raised by the reset");
                    tok_ready_pct = 70;
                    wait_cycles(5);
                    if (slot >= 0) frame_busy[slot] <= 0;
                end
            join
            check(seen_ring, "ring_clear on a reset with a frame in flight");
            check(seen_clr, "rc_clr on a reset with a frame in flight");
            expect_record(0, 16'hA0, `GV_ST_ABORTED, 13, -1, -1, -1, -1, 1);
            expect_record(0, 16'hA1, `GV_ST_CANCELLED, 13);
            expect_record(0, 16'hA2, `GV_ST_CANCELLED, 14);
            rd_check(sreg(0, S_CMD), 0);
            rd_check(sreg(0, S_ENABLE), 0);
            rd_check(sreg(0, S_STATUS), {12'd0, 4'd3, 16'h0008});
            rd_check(sreg(0, S_REF), 0);
            rd_check(sreg(0, S_CNT_DONE), 0);
            rd_check(sreg(0, S_CNT_OVERFLOW), 0);
            rd_check(sreg(0, S_CNT_ERROR), 0);
            rd_check(sreg(0, S_CNT_BYTES), 0);
            rd_check(sreg(0, S_RING_RD), 0);
            rd_check(sreg(0, S_CFG_STATUS), 32'h0000_0D0D);
            rd_check(sreg(0, S_CFG_TARGET), 32'd7777);
            wr(sreg(0, S_CFG_TARGET), old_target);
            wr(sreg(0, S_ENABLE), 1);
            push(0, 16'hA3);
            expect_record(0, 16'hA3, `GV_ST_DONE, 13, 1, 0);
            check_eq(desc_by_tag[16'hA3][`GV_D_TARGET_LSB +: 24], old_target[23:0],
                     "the active configuration survives a reset that drops a pending commit");
            check_eq(desc_by_tag[16'hA3][`GV_D_GEN_LSB +: 8], 13, "generation after the reset");
        end

        // ---- reset in the middle of register traffic
        if (verbose) $display("%0t section: reset in the middle of register traffic", $time);
        wr(sreg(SA, S_JOB_TAG), 32'h1234);
        fork
            begin
                s_axil_awvalid <= 1; s_axil_awaddr <= sreg(SA, S_JOB_TAG);
                s_axil_arvalid <= 1; s_axil_araddr <= sreg(SA, S_JOB_TAG);
                @(posedge clk);
                s_axil_awvalid <= 0;
                s_axil_arvalid <= 0;
            end
        join
        rst_n <= 0;
        @(posedge clk);
        repeat (4) begin
            @(negedge clk);
            check(!s_axil_awready && !s_axil_wready && !s_axil_arready, "ready low in reset");
            check(!s_axil_bvalid && !s_axil_rvalid, "no response in reset");
        end
        s_axil_arvalid <= 1;
        s_axil_araddr  <= sreg(0, S_CFG_STATUS);
        @(posedge clk);
        rst_n <= 1;
        @(posedge clk);
        @(negedge clk);
        check(s_axil_arready, "read accepted in the first cycle after a reset in traffic");
        check(!s_axil_bvalid, "no response for a write split by reset");
        @(posedge clk);
        s_axil_arvalid <= 0;
        s_axil_rready  <= 1;
        do @(posedge clk); while (!s_axil_rvalid);
        check_eq(s_axil_rdata, 32'h0020_0000, "CFG_STATUS read in the first cycle after reset");
        s_axil_rready <= 0;
        wait_cycles(20);
        check(!s_axil_bvalid && !s_axil_rvalid, "no response owed after reset");
        rd_check(sreg(SA, S_JOB_TAG), 0);
        check_reset_page(0);
        rd_check(G_IRQ_STATUS, 0);

        // ---- push without a commit after reset
        if (verbose) $display("%0t section: push without a commit after reset", $time);
        begin
            automatic int dispatches = dispatch_count[0];
            wr(sreg(0, S_ENABLE), 1);
            push(0, 16'h77);
            expect_record(0, 16'h77, `GV_ST_CONFIG_ERROR, 0, 0, 0, 0, 0, 1);
            check_eq(dispatch_count[0], dispatches, "a job pushed without a commit is never dispatched");
            wr(sreg(0, S_ENABLE), 0);
            rd_check(sreg(0, S_STATUS), 32'h8);
        end

        qp_range_cases();

        // ---- register latency with every stream busy
        if (verbose) $display("%0t section: register latency with every stream busy", $time);
        latency_under_load();

        // ---- error reports of the units on live and killed slots
        if (verbose) $display("%0t section: error reports of the units on live and killed slots", $time);
        error_report_cases();

        // ---- record bound with ENABLE toggles between reads and pushes
        if (verbose) $display("%0t section: record bound with ENABLE toggles between reads and pushes", $time);
        record_bound_case();

        if (errors == 0) begin
            $display("PASS tb_ctrl");
        end else begin
            $display("FAIL tb_ctrl: %0d errors", errors);
        end
        $finish;
    end

    // ERROR REPORTS OF THE UNITS
    // A report of any unit kills a live slot in the next cycle and makes the frame's record BUS_ERROR,
    // also when it meets an abort or a stream reset that is draining the frame. The stop then ends with
    // STOP_CAUSE BUS_ERROR and one error event.
    int err_events = 0;

    task automatic pulse_error(input int unit, input int slot, input bit live);
        @(posedge clk);
        check(slot_kill[slot] == !live, $sformatf("slot %0d kill before the report of unit %0d", slot, unit));
        case (unit)
            0: begin fetch_err_valid <= 1; fetch_err_slot <= slot; end
            1: begin dbf_err_valid <= 1; dbf_err_slot <= slot; end
            default: begin odma_err_valid <= 1; odma_err_slot <= slot; end
        endcase
        @(posedge clk);
        fetch_err_valid <= 0;
        dbf_err_valid   <= 0;
        odma_err_valid  <= 0;
        @(negedge clk);
        check(slot_kill[slot], $sformatf("slot %0d kill in the cycle after the report of unit %0d", slot, unit));
    endtask

    // A frame in flight with its drain held by busy, and a second job queued
    task automatic start_held_frame(input int tag, output int slot);
        auto_complete = 0;
        push(0, tag);
        push(0, tag + 1);
        wait (dut.u_slots.slot_used_reg != 0);
        wait_cycles(5);
        slot = -1;
        for (int k = 0; k < NSL; k++) if (dut.u_slots.slot_used_reg[k]) slot = k;
        check(slot >= 0, "a frame in flight");
        busy_force[slot] <= 1;
    endtask

    task automatic end_held_frame(input int slot);
        wait_cycles(50);
        rd_check(sreg(0, S_CPL_HEAD), 0, 32'h0040_0000);
        busy_force[slot] <= 0;
        frame_busy[slot] <= 0;
        auto_complete = 1;
    endtask

    task automatic error_report_cases();
        logic [31:0] data;
        int g;
        int slot;
        int events;
        int events0 = err_events;
        int tag = 16'hE00;

        wr(sreg(0, S_CMD), 32'h8);
        do rd(sreg(0, S_CMD), data); while (data[3]);
        configure(0, 32, 32, 30);
        rd(sreg(0, S_CFG_STATUS), data);
        g = data[7:0];
        wr(G_IRQ_ENABLE, 32'h0001_0000);
        wr(G_IRQ_STATUS, 32'hFFFF_FFFF);

        // live slot, each unit in turn
        for (int unit = 0; unit < 3; unit++) begin
            wr(sreg(0, S_ENABLE), 1);
            push(0, tag);
            expect_record(0, tag, `GV_ST_DONE, g);
            events = err_events;
            start_held_frame(tag + 1, slot);
            pulse_error(unit, slot, 1);
            rd_check(sreg(0, S_STATUS), 32'h1, 32'h3);
            end_held_frame(slot);
            expect_record(0, tag + 1, `GV_ST_BUS_ERROR, g, -1, -1, 1, tag, 1);
            expect_record(0, tag + 2, `GV_ST_CANCELLED, g);
            rd_check(sreg(0, S_STATUS), {12'd0, 4'd2, 16'h0008});
            check_eq(err_events - events, 1, $sformatf("error events of a bus-error stop, unit %0d", unit));
            check(irq, "irq on a bus-error stop");
            wr(G_IRQ_STATUS, 32'hFFFF_FFFF);
            tag += 3;
        end

        // killed slot: the report meets an abort draining the frame, and an abort written during the
        // bus-error stop has no effect
        for (int unit = 0; unit < 3; unit++) begin
            wr(sreg(0, S_ENABLE), 1);
            push(0, tag);
            expect_record(0, tag, `GV_ST_DONE, g);
            events = err_events;
            start_held_frame(tag + 1, slot);
            wr(sreg(0, S_CMD), 32'h4);
            rd_check(sreg(0, S_STATUS), 32'h3, 32'h3);
            pulse_error(unit, slot, 0);
            wr(sreg(0, S_CMD), 32'h4);
            end_held_frame(slot);
            expect_record(0, tag + 1, `GV_ST_BUS_ERROR, g, -1, -1, 1, tag, 1);
            expect_record(0, tag + 2, `GV_ST_CANCELLED, g);
            rd_check(sreg(0, S_STATUS), {12'd0, 4'd2, 16'h0008});
            check_eq(err_events - events, 1, $sformatf("error events of an abort met by a bus error, unit %0d", unit));
            wr(G_IRQ_STATUS, 32'hFFFF_FFFF);
            tag += 3;
        end

        // a stream reset written during a bus-error stop, and a report that meets a stream reset: both
        // end as a reset, with the counters cleared and STOP_CAUSE BUS_ERROR
        for (int order = 0; order < 2; order++) begin
            wr(sreg(0, S_ENABLE), 1);
            push(0, tag);
            expect_record(0, tag, `GV_ST_DONE, g);
            events = err_events;
            start_held_frame(tag + 1, slot);
            if (order == 0) begin
                pulse_error(1, slot, 1);
                wr(sreg(0, S_CMD), 32'h8);
            end else begin
                wr(sreg(0, S_CMD), 32'h8);
                pulse_error(2, slot, 0);
            end
            wr(sreg(0, S_CMD), 32'h4);
            rd_check(sreg(0, S_CMD), 32'hC);
            end_held_frame(slot);
            expect_record(0, tag + 1, `GV_ST_BUS_ERROR, g, -1, -1, 1, tag, 1);
            expect_record(0, tag + 2, `GV_ST_CANCELLED, g);
            rd_check(sreg(0, S_STATUS), {12'd0, 4'd2, 16'h0008});
            rd_check(sreg(0, S_CNT_DONE), 0);
            rd_check(sreg(0, S_CNT_ERROR), 0);
            rd_check(sreg(0, S_RING_RD), 0);
            check_eq(err_events - events, 1, $sformatf("error events of a reset met by a bus error, order %0d", order));
            wr(G_IRQ_STATUS, 32'hFFFF_FFFF);
            tag += 3;
        end

        // an abort of the stopped stream kills no frame and ends ABORTED
        wr(sreg(0, S_CMD), 32'h4);
        rd_check(sreg(0, S_STATUS), {12'd0, 4'd3, 16'h0008});
        wr(G_IRQ_ENABLE, 32'h0);
        wr(G_IRQ_STATUS, 32'hFFFF_FFFF);
        check_eq(err_events - events0, 8, "error events of the eight bus-error stops");
        $display("error reports: %0d error events over eight bus-error stops", err_events - events0);
    endtask

    // REGISTER LATENCY UNDER LOAD
    // Every stream keeps four one-macroblock jobs queued while the host reads STATUS and pops records back
    // to back, with no gaps and responses taken at once. Every fourth stream has a rejected commit, so its
    // jobs are rejected at dispatch, and they pile up while all slots are busy. The units' reports are
    // held back from time to time until every slot has finished, so that four completions come back to
    // back, and the host writes IRQ_ENABLE between its other writes. The monitor measures each access
    // from its first VALID cycle, or for a write from the later of AWVALID and WVALID, to the rise of its
    // response.
    localparam LOAD_JOBS = 12;           // jobs per stream

    bit lat_on = 0;
    int rd_lat_max = 0;
    int wr_lat_max = 0;
    int lat_reads = 0;
    int lat_writes = 0;

    int   ar_start = -1;
    int   aw_start = -1;
    int   w_start = -1;
    logic rvalid_q = 1'b0;

    always @(posedge clk) begin
        rvalid_q <= s_axil_rvalid;
        if (!lat_on || !rst_n) begin
            ar_start = -1;
            aw_start = -1;
            w_start  = -1;
        end else begin
            if (s_axil_arvalid && ar_start < 0) ar_start = cycle;
            if (s_axil_awvalid && aw_start < 0) aw_start = cycle;
            if (s_axil_wvalid && w_start < 0) w_start = cycle;
            if (s_axil_rvalid && !rvalid_q && ar_start >= 0) begin
                if (cycle - ar_start > rd_lat_max) rd_lat_max = cycle - ar_start;
                lat_reads++;
                ar_start = -1;
            end
            if (s_axil_bvalid && !bvalid_q && aw_start >= 0 && w_start >= 0) begin
                automatic int first = (aw_start > w_start) ? aw_start : w_start;
                if (cycle - first > wr_lat_max) wr_lat_max = cycle - first;
                lat_writes++;
                aw_start = -1;
                w_start  = -1;
            end
        end
    end

    semaphore wr_lock = new(1);

    task automatic locked_wr(input [15:0] addr, input [31:0] data, input [1:0] exp_resp = OKAY);
        wr_lock.get();
        wr(addr, data, exp_resp);
        wr_lock.put();
    endtask

    // The staging addresses keep their values across pushes, so a job of the load needs only its tag
    task automatic locked_push(input int s, input int tag);
        locked_wr(sreg(s, S_JOB_TAG), tag);
        locked_wr(sreg(s, S_JOB_PUSH), 32'd0);
    endtask

    task automatic latency_under_load();
        logic [31:0] data;
        int pushed [NS];
        int popped [NS];
        int tags [NS][$];
        int old_bp = bp_pct;
        int start_cycle;
        bit load_done = 0;
        int bursts = 0;

        // every stream from a stream reset, with its old records popped
        for (int s = 0; s < NS; s++) begin
            wr(sreg(s, S_CMD), 32'h8);
            do rd(sreg(s, S_CMD), data); while (data[3]);
            rd(sreg(s, S_STATUS), data);
            repeat (data[14:12]) wr(sreg(s, S_CPL_POP), 32'd0);
            rd_check(sreg(s, S_STATUS), 32'h8, 32'hFFFF);
            if (s % 4 == 3) configure(s, 16, 16, 60, 40'h10_0000_0000, 32'h8000, 3);
            else configure(s, 16, 16, 26 + s % 8);
            push(s, 16'h4000 + s * 16'h100, SLVERR);   // staging set, job refused while disabled
            wr(sreg(s, S_ENABLE), 1);
            pushed[s] = 0;
            popped[s] = 0;
        end

        bp_pct = 0;
        rc_timed = 1;
        tok_ready_pct = 100;
        lat_on = 1;
        start_cycle = cycle;
        fork
            // pusher: keeps every queue full
            begin
                int left = NS * LOAD_JOBS;
                while (left > 0) begin
                    automatic bit any = 0;
                    for (int s = 0; s < NS; s++) begin
                        if (pushed[s] < LOAD_JOBS && pushed[s] - popped[s] < 4) begin
                            automatic int t = 16'h4000 + s * 16'h100 + pushed[s];
                            tags[s].push_back(t);
                            locked_push(s, t);
                            pushed[s]++;
                            left--;
                            any = 1;
                        end
                    end
                    if (!any) @(posedge clk);
                end
            end
            // held reports, given together once every slot has finished
            begin
                while (!load_done) begin
                    automatic int held_slots = 0;
                    hold_done = 1;
                    for (int waited = 0; waited < 400 && held_slots < NSL && !load_done; waited++) begin
                        @(posedge clk);
                        held_slots = 0;
                        for (int k = 0; k < NSL; k++) held_slots += (due[0][k] >= 0 && due[1][k] >= 0 && due[2][k] >= 0);
                    end
                    if (held_slots == NSL) bursts++;
                    hold_done = 0;
                    wait_cycles(100);
                end
            end
            // host: IRQ_ENABLE writes between the others, yielding the lock a cycle after each
            begin
                while (!load_done) begin
                    locked_wr(G_IRQ_ENABLE, 32'd0);
                    @(posedge clk);
                end
            end
            // host: STATUS reads and pops, back to back
            begin
                int left = NS * LOAD_JOBS;
                while (left > 0) begin
                    for (int s = 0; s < NS; s++) begin
                        rd(sreg(s, S_STATUS), data);
                        if (data[14:12] != 0) begin
                            rd(sreg(s, S_CPL_HEAD), data);
                            check_eq(data[22], 1, $sformatf("s%0d record valid under load", s));
                            check_eq(data[19:16], (s % 4 == 3) ? `GV_ST_CONFIG_ERROR : `GV_ST_DONE,
                                     $sformatf("s%0d record status under load", s));
                            check_eq(data[15:0], tags[s].pop_front(), $sformatf("s%0d record tag under load", s));
                            locked_wr(sreg(s, S_CPL_POP), 32'd0);
                            popped[s]++;
                            left--;
                        end
                    end
                end
                load_done = 1;
            end
        join
        lat_on = 0;
        rc_timed = 0;
        bp_pct = old_bp;
        tok_ready_pct = 70;

        $display("register latency with %0d streams busy: worst read %0d cycles over %0d reads (bound %0d), worst write %0d cycles over %0d writes (bound %0d), %0d jobs in %0d cycles",
                 NS, rd_lat_max, lat_reads, READ_BOUND, wr_lat_max, lat_writes, WRITE_BOUND, NS * LOAD_JOBS,
                 cycle - start_cycle);
        $display("register latency load: %0d bursts of %0d completions", bursts, NSL);
        check(lat_reads > 0 && lat_writes > 0, "latency monitor saw the accesses");
        // one stream holds one frame at a time, so the single-stream build has no burst
        if (NS >= NSL) check(bursts > 0, "completions came back to back");
        check(rd_lat_max <= READ_BOUND, $sformatf("read latency %0d over the bound", rd_lat_max));
        check(wr_lat_max <= WRITE_BOUND, $sformatf("write latency %0d over the bound", wr_lat_max));
        for (int s = 0; s < NS; s++) begin
            check_eq(popped[s], LOAD_JOBS, $sformatf("s%0d records under load", s));
            wr(sreg(s, S_ENABLE), 0);
        end
    endtask

    // RECORD BOUND UNDER REGISTER TRAFFIC
    // Stream 0 keeps its one-macroblock configuration from the latency load. One host thread writes
    // back to back, turning ENABLE off and on before every push, while a second reads STATUS and
    // CPL_HEAD back to back and pops each record. The units answer about as promptly as the interface
    // note's record bound assumes (tokens taken at once, reports a cycle after the last token, the QP
    // answer a cycle after the request). The monitor counts the live cycles (stream enabled, stopping
    // or with a frame in flight) since the stream's last record while it holds an accepted job without
    // a record, and every count must stay below the bound.
    localparam BOUND_JOBS = 40;

    bit rb_on = 0;
    int rb_unrecorded = 0;
    int rb_wait = 0;
    int rb_wait_max = 0;
    int rb_accepted = 0;
    int rb_records = 0;

    logic [15:0] rb_awaddr = 0;

    wire       rb_cpl      = dut.g_stream[0].u_stream.cpl_en;
    wire       rb_reject   = dut.g_stream[0].u_stream.disp_reject;
    wire       rb_finalize = dut.g_stream[0].u_stream.finalize;
    wire [2:0] rb_queued   = dut.g_stream[0].u_stream.queued;
    wire       rb_live     = dut.g_stream[0].u_stream.enable_reg || dut.g_stream[0].u_stream.stopping_reg ||
                             dut.g_stream[0].u_stream.flight;

    always @(posedge clk) begin
        automatic int recs = int'(rb_cpl) + int'(rb_reject) + (rb_finalize ? int'(rb_queued) : 0);
        automatic bit accept;
        if (s_axil_awvalid && s_axil_awready) rb_awaddr <= s_axil_awaddr;
        accept = s_axil_bvalid && !bvalid_q && (s_axil_bresp == OKAY) && (rb_awaddr == sreg(0, S_JOB_PUSH));
        if (!rb_on) begin
            rb_unrecorded = 0;
            rb_wait       = 0;
        end else begin
            if (recs != 0 || rb_unrecorded == 0) begin
                rb_wait = 0;
            end else if (rb_live) begin
                rb_wait++;
            end
            if (rb_wait > rb_wait_max) rb_wait_max = rb_wait;
            rb_unrecorded += int'(accept) - recs;
            rb_accepted   += int'(accept);
            rb_records    += recs;
        end
    end

    task automatic record_bound_case();
        logic [31:0] data;
        logic [1:0]  resp;
        int old_bp = bp_pct;
        int popped = 0;
        int tags [$];
        int pushes = 0;
        bit writer_done = 0;

        wr(sreg(0, S_ENABLE), 1);
        rd(sreg(0, S_STATUS), data);
        check_eq(data[14:12], 0, "no record held before the record bound case");
        bp_pct = 0;
        rc_max = 1;
        report_max = 1;
        tok_ready_pct = 100;
        rb_on = 1;
        fork
            // writer: ENABLE off and on, then a push, back to back
            begin
                while (pushes < BOUND_JOBS) begin
                    locked_wr(sreg(0, S_ENABLE), 32'd0);
                    locked_wr(sreg(0, S_ENABLE), 32'd1);
                    wr_lock.get();
                    wr(sreg(0, S_JOB_TAG), 16'h5000 + pushes);
                    axil_write(sreg(0, S_JOB_PUSH), 32'd0, 4'hF, resp);
                    if (resp == OKAY) begin
                        tags.push_back(16'h5000 + pushes);
                        pushes++;
                    end
                    wr_lock.put();
                end
                writer_done = 1;
            end
            // reader: STATUS and CPL_HEAD back to back, popping each record
            begin
                while (!writer_done || popped < pushes) begin
                    rd(sreg(0, S_STATUS), data);
                    rd(sreg(0, S_CPL_HEAD), data);
                    if (data[22]) begin
                        check_eq(data[15:0], tags.pop_front(), "record tag under ENABLE toggles");
                        check_eq(data[19:16], `GV_ST_DONE, "record status under ENABLE toggles");
                        locked_wr(sreg(0, S_CPL_POP), 32'd0);
                        popped++;
                    end
                end
            end
        join
        rb_on = 0;
        bp_pct = old_bp;
        rc_max = 6;
        report_max = 40;
        tok_ready_pct = 70;

        $display("record bound with ENABLE toggles: %0d jobs accepted, %0d records, longest wait %0d live cycles (bound %0d)",
                 rb_accepted, rb_records, rb_wait_max, RECORD_BOUND);
        check_eq(rb_accepted, BOUND_JOBS, "jobs accepted under ENABLE toggles");
        check_eq(rb_records, BOUND_JOBS, "records of the accepted jobs");
        check_eq(popped, BOUND_JOBS, "records popped under ENABLE toggles");
        check(rb_wait_max < RECORD_BOUND, $sformatf("record wait of %0d live cycles", rb_wait_max));
        wr(sreg(0, S_ENABLE), 0);
    endtask

    // QP RANGE CHECK OF THE COMMIT
    // Stream 0 starts from reset. Every other shadow field is legal, so a failed commit can only be the QP
    // check (RESULT 3).
    task automatic qp_range_commit(input int qp, input int qp_min, input int qp_max, input bit legal,
                                   inout int generation);
        logic [31:0] data;
        wr(sreg(0, S_CFG_RC), {2'd0, 6'(qp_max), 2'd0, 6'(qp_min), 2'd0, 6'(qp), 8'd0});
        wr(sreg(0, S_CMD), 32'h1);
        generation = (generation + 1) % 256;
        rd(sreg(0, S_CFG_STATUS), data);
        check_eq(data[7:0], generation, $sformatf("QP %0d range %0d..%0d: GEN", qp, qp_min, qp_max));
        check_eq(data[19:16], legal ? 0 : 3, $sformatf("QP %0d range %0d..%0d: RESULT", qp, qp_min, qp_max));
        check_eq(data[20], legal, $sformatf("QP %0d range %0d..%0d: COMMIT_PENDING", qp, qp_min, qp_max));
        check_eq(data[21], !legal, $sformatf("QP %0d range %0d..%0d: GEN_REJECTED", qp, qp_min, qp_max));
    endtask

    task automatic qp_range_cases();
        logic [31:0] data;
        int generation;
        rd(sreg(0, S_CFG_STATUS), data);
        generation = data[7:0];
        wr(sreg(0, S_CFG_SIZE), {5'd0, 11'd32, 5'd0, 11'd32});
        wr(sreg(0, S_CFG_SEQ), 32'd30);
        wr(sreg(0, S_CFG_DBF), 32'd0);
        wr(sreg(0, S_CFG_RC_LIMIT), 32'd0);
        wr(sreg(0, S_CFG_TARGET), 32'd10000);
        wr(sreg(0, S_CFG_BUCKET), 32'd50000);
        wr(sreg(0, S_CFG_FULLNESS), 32'd25000);
        wr(sreg(0, S_CFG_RING_LO), 32'h0);
        wr(sreg(0, S_CFG_RING_HI), 32'h10);
        wr(sreg(0, S_CFG_RING_SIZE), 32'h8000);

        qp_range_commit(52, 0, 51, 0, generation);
        qp_range_commit(63, 20, 40, 0, generation);
        qp_range_commit(30, 52, 52, 0, generation);
        qp_range_commit(30, 0, 52, 0, generation);
        qp_range_commit(30, 0, 63, 0, generation);
        qp_range_commit(30, 41, 40, 0, generation);
        qp_range_commit(30, 51, 0, 0, generation);

        // QP outside QP_MIN..QP_MAX is legal: the frame law clips it
        qp_range_commit(10, 20, 40, 1, generation);
    endtask

    // ERROR EVENTS OF STREAM 0
    always @(posedge clk) begin
        if (rst_n && dut.st_evt_err[0]) err_events++;
    end

endmodule
