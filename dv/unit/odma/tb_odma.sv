`include "gv_defs.vh"

module tb_odma;

    localparam NS       = 16;
    localparam WATCHDOG = 30000;
    localparam FRAMES   = 220;

    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1 clk = ~clk;

    // DUT PORTS
    reg  [`GV_NUM_SLOTS*`GV_D_W-1:0] desc_flat = '0;
    reg  [`GV_NUM_SLOTS-1:0]         slot_kill = '0;
    wire [`GV_NUM_SLOTS-1:0]         busy;
    reg                              bs_valid = 1'b0;
    wire                             bs_ready;
    reg  [127:0]                     bs_data = '0;
    reg  [4:0]                       bs_nbytes = '0;
    reg                              bs_last = 1'b0;
    reg  [`GV_SLOT_W-1:0]            bs_slot = '0;
    reg  [NS*`GV_ADDR_W-1:0]         ring_base_flat = '0;
    reg  [NS*32-1:0]                 ring_size_flat = '0;
    reg  [NS*32-1:0]                 ring_rd_ptr_flat = '0;
    wire [NS*32-1:0]                 ring_wr_ptr_flat;
    reg  [NS-1:0]                    ring_clear = '0;
    reg                              cpl_done_valid = 1'b0;
    reg  [`GV_STREAM_W-1:0]          cpl_done_stream = '0;
    wire                             m_awvalid;
    reg                              aw_ready_raw = 1'b0;
    reg                              m_awgrant = 1'b0;
    wire                             m_awready;
    wire [`GV_ADDR_W-1:0]            m_awaddr;
    wire [7:0]                       m_awlen;
    wire                             m_wvalid;
    reg                              m_wready = 1'b0;
    wire [127:0]                     m_wdata;
    wire [15:0]                      m_wstrb;
    wire                             m_wlast;
    reg                              m_bvalid = 1'b0;
    wire                             m_bready;
    reg  [1:0]                       m_bresp = '0;
    wire                             err_valid;
    wire [`GV_SLOT_W-1:0]            err_slot;
    wire                             done_valid;
    wire [`GV_SLOT_W-1:0]            done_slot;
    wire [3:0]                       done_status;
    wire [31:0]                      done_bytes;
    wire [31:0]                      done_offset;

    gv_odma #(
        .NUM_STREAMS (NS)
    ) dut (
        .clk              (clk),
        .rst_in_n         (rst_n),
        .desc_flat        (desc_flat),
        .slot_kill        (slot_kill),
        .busy             (busy),
        .bs_valid         (bs_valid),
        .bs_ready         (bs_ready),
        .bs_data          (bs_data),
        .bs_nbytes        (bs_nbytes),
        .bs_last          (bs_last),
        .bs_slot          (bs_slot),
        .ring_base_flat   (ring_base_flat),
        .ring_size_flat   (ring_size_flat),
        .ring_rd_ptr_flat (ring_rd_ptr_flat),
        .ring_wr_ptr_flat (ring_wr_ptr_flat),
        .ring_clear       (ring_clear),
        .cpl_done_valid   (cpl_done_valid),
        .cpl_done_stream  (cpl_done_stream),
        .m_awvalid        (m_awvalid),
        .m_awready        (m_awready),
        .m_awgrant        (m_awgrant),
        .m_awaddr         (m_awaddr),
        .m_awlen          (m_awlen),
        .m_wvalid         (m_wvalid),
        .m_wready         (m_wready),
        .m_wdata          (m_wdata),
        .m_wstrb          (m_wstrb),
        .m_wlast          (m_wlast),
        .m_bvalid         (m_bvalid),
        .m_bready         (m_bready),
        .m_bresp          (m_bresp),
        .err_valid        (err_valid),
        .err_slot         (err_slot),
        .done_valid       (done_valid),
        .done_slot        (done_slot),
        .done_status      (done_status),
        .done_bytes       (done_bytes),
        .done_offset      (done_offset)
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
    int count_done = 0;
    int count_overflow = 0;
    int count_bus_error = 0;
    int count_killed = 0;
    int count_bursts = 0;
    int count_wraps = 0;
    int count_split_4k = 0;
    int count_partial = 0;
    int count_late_kill = 0;
    int count_err_live = 0;
    int count_err_killed = 0;
    int count_withdrawn = 0;

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle - last_progress > WATCHDOG) begin
            $fatal(1, "tb_odma: no progress for %0d cycles", WATCHDOG);
        end
    end

    // RING CONFIGURATION (streams 0, 1, 5 and 9 are used)
    longint ring_base [0:NS-1];
    int     ring_size [0:NS-1];
    int     host_rd   [0:NS-1];
    int     model_wr  [0:NS-1];
    byte unsigned unread_q [0:NS-1][$];

    function automatic int ring_free(input int s, input int rd);
        int free;
        free = rd - model_wr[s] - 1;
        if (free < 0) begin
            free += ring_size[s];
        end
        return free;
    endfunction

    task automatic set_rd(input int s, input int value);
        host_rd[s] = value;
        ring_rd_ptr_flat[s*32 +: 32] = value;
    endtask

    // MEMORY: writes are staged per burst and land when the response is sent
    byte unsigned memory [longint];
    longint       stage_addr [$];
    byte unsigned stage_data [$];
    int           stage_count [$];
    bit           stage_error [$];
    int           stage_slot [$];
    int           b_slot = 0;
    int           aw_len_q [$];
    longint       aw_addr_q [$];
    int           w_beat = 0;
    int           b_due [$];
    bit           fail_next_frame = 1'b0;
    bit           inject_error = 1'b0;

    function automatic bit in_free_region(input longint addr);
        for (int s = 0; s < NS; s++) begin
            if (ring_size[s] != 0 && addr >= ring_base[s] && addr < ring_base[s] + ring_size[s]) begin
                int distance;
                distance = int'(addr - ring_base[s]) - model_wr[s];
                if (distance < 0) begin
                    distance += ring_size[s];
                end
                return distance < ring_free(s, host_rd[s]);
            end
        end
        return 1'b0;
    endfunction

    // WRITE ARBITER
    // The grant rises some cycles after AWVALID, as when the other client holds the bus, and an
    // address is accepted only while granted. A client may take an address back while the grant is low.
    int grant_pct = 70;

    // SLAVE
    // SLAVE_FREE sets AWREADY at random. SLAVE_AW_WITH_W raises AWREADY only in a cycle with both
    // AWVALID and WVALID high. SLAVE_W_FIRST takes every beat of a burst, WLAST included, before
    // its address.
    localparam SLAVE_FREE      = 0;
    localparam SLAVE_AW_WITH_W = 1;
    localparam SLAVE_W_FIRST   = 2;

    int  slave_mode = SLAVE_FREE;
    int  w_bursts = 0;                   // bursts whose last beat was taken
    int  aw_bursts = 0;                  // bursts whose address was taken
    reg  w_ahead = 1'b0;                 // a last beat has gone whose address has not
    int  count_w_first = 0;              // bursts whose last beat went before their address
    int  count_aw_with_w = 0;            // addresses taken in a cycle with WVALID high

    // W beats taken ahead of their address
    logic [127:0] early_data_q [$];
    logic [15:0]  early_strb_q [$];
    bit           early_last_q [$];

    assign m_awready = m_awgrant && ((slave_mode == SLAVE_AW_WITH_W) ? (m_awvalid && m_wvalid) :
                                     (slave_mode == SLAVE_W_FIRST)   ? (aw_ready_raw && w_ahead) :
                                                                       aw_ready_raw);

    // One beat against the burst at the head of the address queue
    task automatic take_beat(input logic [127:0] data, input logic [15:0] strb, input bit last);
        longint addr;
        addr = aw_addr_q[0] + 16 * w_beat;
        for (int k = 0; k < 16; k++) begin
            if (strb[k]) begin
                if (!in_free_region(addr + k)) begin
                    $error("tb_odma: write of %h outside the free ring space", addr + k);
                    errors++;
                end
                stage_addr.push_back(addr + k);
                stage_data.push_back(data[8*k +: 8]);
                stage_count[stage_count.size() - 1]++;
            end
        end
        if (strb != 16'hffff) begin
            count_partial++;
        end
        w_beat++;
        if (last != (w_beat == aw_len_q[0])) begin
            $error("tb_odma: wlast on beat %0d of %0d", w_beat, aw_len_q[0]);
            errors++;
        end
        if (w_beat == aw_len_q[0]) begin
            void'(aw_len_q.pop_front());
            void'(aw_addr_q.pop_front());
            w_beat = 0;
            b_due.push_back(cycle + $urandom_range(2, 60));
        end
    endtask


    always @(posedge clk) begin
        if (!rst_n || (m_awvalid && m_awready) || !m_awvalid) begin
            m_awgrant <= 1'b0;
        end else if ($urandom_range(0, 99) < grant_pct) begin
            m_awgrant <= 1'b1;
        end
    end

    always @(posedge clk) begin
        aw_ready_raw <= ($urandom_range(0, 2) != 0);
        m_wready     <= ($urandom_range(0, 3) != 0);
        if (!rst_n) begin
            aw_len_q.delete();
            aw_addr_q.delete();
            stage_addr.delete();
            stage_data.delete();
            stage_count.delete();
            stage_error.delete();
            stage_slot.delete();
            b_due.delete();
            early_data_q.delete();
            early_strb_q.delete();
            early_last_q.delete();
            w_beat = 0;
            w_bursts = 0;
            aw_bursts = 0;
            w_ahead <= 1'b0;
            m_bvalid <= 1'b0;
        end else begin
            if (m_awvalid && m_awready) begin
                longint addr;
                addr = m_awaddr;
                count_bursts++;
                if (m_awlen > 3 || addr[3:0] != 0 || (addr[5:4] + m_awlen) > 3) begin
                    $error("tb_odma: burst %h len %0d leaves its 64-byte block", addr, m_awlen);
                    errors++;
                end
                if ((addr >> 12) != ((addr + 16 * (m_awlen + 1) - 1) >> 12)) begin
                    $error("tb_odma: burst %h crosses 4 KB", addr);
                    errors++;
                end
                if (addr[11:0] == 12'd0) begin
                    count_split_4k++;
                end
                aw_len_q.push_back(m_awlen + 1);
                aw_addr_q.push_back(addr);
                stage_count.push_back(0);
                stage_error.push_back(inject_error);
                stage_slot.push_back(dut.frame_slot_reg);
                last_progress = cycle;
                aw_bursts++;
                if (m_wvalid) begin
                    count_aw_with_w++;
                end
                while (early_data_q.size() != 0) begin
                    take_beat(early_data_q.pop_front(), early_strb_q.pop_front(), early_last_q.pop_front());
                end
            end
            if (m_wvalid && m_wready) begin
                if (m_wlast) begin
                    w_bursts++;
                end
                if (aw_len_q.size() == 0) begin
                    if (!m_awvalid) begin
                        $error("tb_odma: W beat with no address presented or taken");
                        errors++;
                    end
                    early_data_q.push_back(m_wdata);
                    early_strb_q.push_back(m_wstrb);
                    early_last_q.push_back(m_wlast);
                    if (m_wlast) begin
                        count_w_first++;
                    end
                end else begin
                    take_beat(m_wdata, m_wstrb, m_wlast);
                end
            end
            w_ahead <= (w_bursts > aw_bursts);
            if (m_bvalid && m_bready) begin
                m_bvalid <= 1'b0;
            end
            if ((!m_bvalid || m_bready) && b_due.size() != 0 && b_due[0] <= cycle) begin
                int count;
                void'(b_due.pop_front());
                count = stage_count.pop_front();
                m_bresp <= stage_error.pop_front() ? ($urandom_range(0, 1) ? 2'b10 : 2'b11) : 2'b00;
                b_slot <= stage_slot.pop_front();
                for (int k = 0; k < count; k++) begin
                    longint a;
                    a = stage_addr.pop_front();
                    memory[a] = stage_data.pop_front();
                end
                m_bvalid <= 1'b1;
            end
        end
    end

    // ERROR REPORTS
    // Every SLVERR or DECERR response is reported in the next cycle with the slot of its burst,
    // whether the slot is live or killed.
    int err_due [$];

    always @(posedge clk) begin
        if (!rst_n) begin
            err_due.delete();
        end else begin
            if (err_valid) begin
                if (err_due.size() == 0) begin
                    $error("tb_odma: error report for slot %0d with no error response", err_slot);
                    errors++;
                end else begin
                    if (err_slot != err_due[0]) begin
                        $error("tb_odma: error report for slot %0d, response of slot %0d", err_slot, err_due[0]);
                        errors++;
                    end
                    void'(err_due.pop_front());
                end
                if (slot_kill[err_slot]) count_err_killed++;
                else count_err_live++;
            end else if (err_due.size() != 0) begin
                $error("tb_odma: no error report in the cycle after the response of slot %0d", err_due[0]);
                errors++;
                err_due.delete();
            end
            if (m_bvalid && m_bready && m_bresp[1]) begin
                err_due.push_back(b_slot);
            end
        end
    end

    // No address of a killed frame rises from the cycle after the kill is seen, and an address is
    // taken back only while the grant is low.
    bit awvalid_prev = 1'b0;
    bit awgrant_prev = 1'b0;
    bit aw_taken_prev = 1'b0;
    bit kill_prev = 1'b0;

    always @(posedge clk) begin
        if (rst_n) begin
            if (m_awvalid && !awvalid_prev && kill_prev) begin
                $error("tb_odma: address raised for killed slot %0d", dut.frame_slot_reg);
                errors++;
            end
            if (awvalid_prev && !m_awvalid && !aw_taken_prev) begin
                count_withdrawn++;
                if (awgrant_prev) begin
                    $error("tb_odma: granted address taken back");
                    errors++;
                end
            end
        end
        awvalid_prev  = m_awvalid;
        awgrant_prev  = m_awgrant;
        aw_taken_prev = m_awvalid && m_awready;
        kill_prev     = slot_kill[dut.frame_slot_reg];
    end

    bit host_active = 1'b1;

    // HOST: reads published bytes at random times and checks them
    always @(posedge clk) begin
        if (rst_n && host_active) begin
            for (int s = 0; s < NS; s++) begin
                if (ring_size[s] != 0 && unread_q[s].size() != 0 && $urandom_range(0, 9) == 0) begin
                    int take;
                    take = $urandom_range(1, unread_q[s].size() < 200 ? unread_q[s].size() : 200);
                    for (int k = 0; k < take; k++) begin
                        byte unsigned want;
                        longint a;
                        want = unread_q[s].pop_front();
                        a = ring_base[s] + host_rd[s];
                        if (!memory.exists(a) || memory[a] !== want) begin
                            $error("tb_odma: stream %0d offset %0d reads %02x, expected %02x", s, host_rd[s],
                                   memory.exists(a) ? memory[a] : 8'hxx, want);
                            errors++;
                        end
                        host_rd[s] = (host_rd[s] + 1 == ring_size[s]) ? 0 : host_rd[s] + 1;
                    end
                    ring_rd_ptr_flat[s*32 +: 32] <= host_rd[s];
                end
            end
        end
    end

    // FRAMES IN FLIGHT, BY SLOT
    typedef struct {
        int           stream;
        int           length;
        int           rd_at_first;
        bit           expect_error;
        bit           killed;
        bit           late_kill;
        byte unsigned bytes [$];
    } frame_t;

    frame_t frame_of [0:`GV_NUM_SLOTS-1];
    bit     in_flight [0:`GV_NUM_SLOTS-1];
    bit     stream_busy [0:NS-1];

    // KILL AT THE ERROR REPORT
    // The control unit registers the report, so the kill is seen one cycle after it.
    bit kill_on_error = 1'b0;
    bit err_seen = 1'b0;
    int err_seen_slot = 0;

    always @(posedge clk) begin
        err_seen      = rst_n && kill_on_error && err_valid;
        err_seen_slot = err_slot;
    end

    always @(negedge clk) begin
        if (err_seen && in_flight[err_seen_slot] && !slot_kill[err_seen_slot]) begin
            slot_kill[err_seen_slot] = 1'b1;
            frame_of[err_seen_slot].killed = 1'b1;
            count_killed++;
        end
        err_seen = 1'b0;
    end

    // COMPLETION, AS THE CONTROL UNIT DOES IT
    // A reported frame completes some cycles later. A DONE frame is either
    // committed (cpl_done pulse) or, for late_kill frames, killed first as by a
    // write error of deblocking, which makes it BUS_ERROR. A BUS_ERROR report
    // is followed by a kill of its slot as well.
    localparam [1:0] CPL_COMMIT = 2'd0;
    localparam [1:0] CPL_KILL   = 2'd1;
    localparam [1:0] CPL_QUIET  = 2'd2;

    typedef struct {
        int     slot;
        int     due;
        bit [1:0] kind;
    } cpl_t;

    cpl_t cpl_q [$];
    int   kill_hold = 0;
    int   kill_slot = 0;

    task automatic complete(input int slot);
        stream_busy[frame_of[slot].stream] = 1'b0;
        in_flight[slot] = 1'b0;
    endtask

    always @(negedge clk) begin
        cpl_done_valid = 1'b0;
        if (!rst_n) begin
            cpl_q.delete();
            kill_hold = 0;
        end else if (kill_hold != 0) begin
            kill_hold--;
            if (kill_hold == 0) begin
                slot_kill[kill_slot] = 1'b0;
                complete(kill_slot);
            end
        end else if (cpl_q.size() != 0 && cpl_q[0].due <= cycle) begin
            cpl_t c;
            frame_t f;
            int s;
            c = cpl_q.pop_front();
            f = frame_of[c.slot];
            s = f.stream;
            case (c.kind)
                CPL_COMMIT: begin
                    if (model_wr[s] + f.length >= ring_size[s]) begin
                        count_wraps++;
                    end
                    foreach (f.bytes[k]) begin
                        unread_q[s].push_back(f.bytes[k]);
                    end
                    model_wr[s] = (model_wr[s] + f.length) % ring_size[s];
                    cpl_done_valid = 1'b1;
                    cpl_done_stream = s;
                    count_done++;
                    complete(c.slot);
                end
                CPL_KILL: begin
                    slot_kill[c.slot] = 1'b1;
                    kill_slot = c.slot;
                    kill_hold = $urandom_range(1, 4);
                end
                default: begin
                    complete(c.slot);
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (rst_n && done_valid) begin
            frame_t f;
            int s;
            last_progress = cycle;
            f = frame_of[done_slot];
            s = f.stream;
            if (!in_flight[done_slot] || f.killed) begin
                $error("tb_odma: done for slot %0d with no live frame", done_slot);
                errors++;
            end
            if (done_offset != model_wr[s]) begin
                $error("tb_odma: stream %0d frame offset %0d, expected %0d", s, done_offset, model_wr[s]);
                errors++;
            end
            if (f.expect_error) begin
                if (done_status != `GV_ST_BUS_ERROR && done_status != `GV_ST_OVERFLOW) begin
                    $error("tb_odma: stream %0d status %0d after a bus error", s, done_status);
                    errors++;
                end
                if (done_status == `GV_ST_BUS_ERROR && done_bytes != 0) begin
                    $error("tb_odma: bus error with %0d bytes", done_bytes);
                    errors++;
                end
                count_bus_error += (done_status == `GV_ST_BUS_ERROR);
                cpl_q.push_back('{slot: done_slot, due: cycle + $urandom_range(1, 30),
                                  kind: (done_status == `GV_ST_BUS_ERROR) ? CPL_KILL : CPL_QUIET});
            end else if (done_status == `GV_ST_DONE) begin
                if (done_bytes != f.length) begin
                    $error("tb_odma: stream %0d done_bytes %0d, expected %0d", s, done_bytes, f.length);
                    errors++;
                end
                if (f.length > ring_free(s, host_rd[s])) begin
                    $error("tb_odma: stream %0d took %0d bytes with %0d free", s, f.length, ring_free(s, host_rd[s]));
                    errors++;
                end
                count_late_kill += f.late_kill;
                cpl_q.push_back('{slot: done_slot, due: cycle + $urandom_range(1, 40),
                                  kind: f.late_kill ? CPL_KILL : CPL_COMMIT});
            end else if (done_status == `GV_ST_OVERFLOW) begin
                if (done_bytes != 0) begin
                    $error("tb_odma: overflow with %0d bytes", done_bytes);
                    errors++;
                end
                // The frame starts after the stream's earlier frames have completed, so the
                // free space from the read pointer of its first beat is a lower bound.
                if (f.length <= ring_free(s, f.rd_at_first)) begin
                    $error("tb_odma: stream %0d overflow of %0d bytes with %0d free", s, f.length,
                           ring_free(s, f.rd_at_first));
                    errors++;
                end
                count_overflow++;
                cpl_q.push_back('{slot: done_slot, due: cycle + $urandom_range(1, 30), kind: CPL_QUIET});
            end else begin
                $error("tb_odma: unexpected status %0d", done_status);
                errors++;
            end
        end
    end

    // Published pointers move only at a DONE completion, and a frame killed
    // after its report leaves the pointer where it was
    always @(negedge clk) begin
        if (rst_n) begin
            #0;
            for (int s = 0; s < NS; s++) begin
                // the pointer moves at the edge after cpl_done_valid is shown
                if (cpl_done_valid && cpl_done_stream == s) begin
                    continue;
                end
                if (ring_wr_ptr_flat[s*32 +: 32] != model_wr[s] && !ring_clear[s]) begin
                    $error("tb_odma: stream %0d pointer %0d, model %0d", s, ring_wr_ptr_flat[s*32 +: 32], model_wr[s]);
                    errors++;
                end
            end
        end
    end

    // BITSTREAM SOURCE
    // Handshakes seen at the clock edge, read by the driving task at the falling edge
    bit bs_fire = 1'b0;

    always @(posedge clk) begin
        bs_fire = bs_valid && bs_ready;
        if (bs_fire) begin
            last_progress = cycle;
        end
    end

    task automatic send_frame(input int slot, input int s, input int length, input int kill_at,
                              input bit late_kill);
        frame_t f;
        int sent;
        f.stream = s;
        f.length = length;
        f.expect_error = fail_next_frame;
        f.killed = 1'b0;
        f.late_kill = late_kill;
        f.bytes.delete();
        for (int k = 0; k < length; k++) begin
            f.bytes.push_back(($urandom_range(0, 3) == 0) ? 8'h00 : $urandom_range(0, 255));
        end
        // the next frame of a stream is dispatched after the completion of the last
        while (in_flight[slot] || stream_busy[s]) begin
            @(negedge clk);
        end
        stream_busy[s] = 1'b1;
        desc_flat[slot*`GV_D_W + `GV_D_STREAM_LSB +: `GV_STREAM_W] = s;
        f.rd_at_first = host_rd[s];
        frame_of[slot] = f;
        in_flight[slot] = 1'b1;
        inject_error = fail_next_frame;
        sent = 0;
        while (1) begin
            int n;
            n = (length - sent > 16) ? 16 : length - sent;
            if (kill_at >= 0 && sent >= kill_at) begin
                // with errors planted, kill while a response is still owed, so that one comes after
                // and, where it comes, while an address waits for its grant
                if (inject_error) begin
                    for (int w = 0; w < 200 && b_due.size() == 0 && aw_len_q.size() == 0; w++) begin
                        @(negedge clk);
                    end
                    for (int w = 0; w < 100 && !(m_awvalid && !m_awgrant); w++) begin
                        @(negedge clk);
                    end
                end
                frame_of[slot].killed = 1'b1;
                slot_kill[slot] = 1'b1;
                count_killed++;
                @(negedge clk);

                // a beat of the killed slot still in the writer's output register
                bs_valid = 1'b1;
                bs_slot = slot;
                bs_nbytes = 16;
                bs_last = 1'b0;
                do begin
                    @(negedge clk);
                end while (!bs_fire);
                bs_valid = 1'b0;
                while (busy[slot] || b_due.size() != 0) begin
                    @(negedge clk);
                end
                if (b_due.size() != 0 || aw_len_q.size() != 0 || early_data_q.size() != 0) begin
                    $error("tb_odma: slot %0d idle with writes outstanding", slot);
                    errors++;
                end
                slot_kill[slot] = 1'b0;
                complete(slot);
                @(negedge clk);
                return;
            end
            while ($urandom_range(0, 2) == 0) begin
                @(negedge clk);
            end
            bs_valid = 1'b1;
            bs_slot = slot;
            bs_nbytes = n;
            bs_last = (sent + n == length);
            for (int k = 0; k < 16; k++) begin
                bs_data[8*k +: 8] = (k < n) ? f.bytes[sent + k] : $urandom_range(0, 255);
            end
            do begin
                @(negedge clk);
            end while (!bs_fire);
            bs_valid = 1'b0;
            sent += n;
            if (sent == length) begin
                break;
            end
        end

        // killed at its first error report, then drained
        if (kill_on_error) begin
            while (in_flight[slot] && !frame_of[slot].killed) begin
                @(negedge clk);
            end
            if (frame_of[slot].killed) begin
                while (busy[slot] || b_due.size() != 0) begin
                    @(negedge clk);
                end
                slot_kill[slot] = 1'b0;
                complete(slot);
                @(negedge clk);
            end
        end
    endtask

    task automatic wait_all();
        for (int k = 0; k < `GV_NUM_SLOTS; k++) begin
            while (in_flight[k]) begin
                @(negedge clk);
            end
        end
        while (busy != '0 || cpl_q.size() != 0 || kill_hold != 0) begin
            @(negedge clk);
        end
    endtask

    task automatic configure();
        int streams [4] = '{0, 1, 5, 9};
        longint bases [4] = '{64'h00_0000_0fc0, 64'h00_1234_5003, 64'h00_8000_0000, 64'hff_ffff_e000};
        int sizes [4] = '{3000, 1111, 700, 8192};
        for (int s = 0; s < NS; s++) begin
            ring_size[s] = 0;
            ring_base[s] = 0;
            host_rd[s] = 0;
            model_wr[s] = 0;
            stream_busy[s] = 1'b0;
            unread_q[s].delete();
        end
        for (int k = 0; k < 4; k++) begin
            ring_base[streams[k]] = bases[k];
            ring_size[streams[k]] = sizes[k];
            ring_base_flat[streams[k]*`GV_ADDR_W +: `GV_ADDR_W] = bases[k];
            ring_size_flat[streams[k]*32 +: 32] = sizes[k];
        end
        ring_rd_ptr_flat = '0;
    endtask

    int streams_used [4] = '{0, 1, 5, 9};

    initial begin
        configure();
        repeat (5) @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);

        for (int f = 0; f < FRAMES; f++) begin
            int s;
            int length;
            int kill_at;
            bit late_kill;
            s = streams_used[$urandom_range(0, 3)];
            length = (f % 9 == 4) ? $urandom_range(400, 1200) : $urandom_range(0, 260);
            if (length % 16 == 0 && $urandom_range(0, 1)) begin
                length++;
            end
            kill_at = -1;
            fail_next_frame = 1'b0;

            // slave order of address and data, ten frames each
            slave_mode = (f / 10) % 3;

            // killed after its report, before completion
            late_kill = (f % 11 == 7);

            // kill in mid-frame, alone in the pipeline so the drain can be checked
            if (f % 37 == 20 && length > 40) begin
                wait_all();
                kill_at = $urandom_range(16, length - 1);
            end

            // bus error on one frame, alone so the error is its own
            if (f % 41 == 30) begin
                wait_all();
                fail_next_frame = 1'b1;
                length = $urandom_range(20, 200);
            end

            // bus error on a live frame, killed at the error report as the control unit does
            if (f % 43 == 12) begin
                wait_all();
                fail_next_frame = 1'b1;
                kill_on_error = 1'b1;
                grant_pct = 20;
                length = $urandom_range(300, 650);
            end

            // bus error on a frame killed with responses owed, which must still be reported
            if (f % 37 == 6) begin
                wait_all();
                fail_next_frame = 1'b1;
                grant_pct = 20;
                length = $urandom_range(300, 650);
                kill_at = $urandom_range(64, length - 64);
            end

            // host stalls: the read pointer holds writes back
            host_active = !((f / 25) % 3 == 1);

            // pointer clear of an idle stream
            if (f == 150) begin
                wait_all();
                ring_clear[1] = 1'b1;
                @(negedge clk);
                ring_clear[1] = 1'b0;
                model_wr[1] = 0;
                set_rd(1, 0);
                unread_q[1].delete();
                @(negedge clk);
            end

            // reset in mid-traffic
            if (f == 180) begin
                fork
                    send_frame(f % `GV_NUM_SLOTS, s, 300, -1, 1'b0);
                    begin
                        repeat ($urandom_range(20, 120)) @(negedge clk);
                        rst_n = 1'b0;
                    end
                join_any
                disable fork;
                bs_valid = 1'b0;
                repeat (3) @(negedge clk);
                for (int k = 0; k < `GV_NUM_SLOTS; k++) begin
                    in_flight[k] = 1'b0;
                end
                slot_kill = '0;
                configure();
                inject_error = 1'b0;
                rst_n = 1'b1;
                @(negedge clk);
                if (busy != '0 || m_awvalid || m_wvalid || done_valid || ring_wr_ptr_flat != '0) begin
                    $error("tb_odma: state left after reset");
                    errors++;
                end
                continue;
            end

            send_frame(f % `GV_NUM_SLOTS, s, length, kill_at, late_kill);
            if (fail_next_frame) begin
                wait_all();
                inject_error = 1'b0;
                kill_on_error = 1'b0;
                grant_pct = 70;
            end
        end
        host_active = 1'b1;
        wait_all();
        repeat (2000) @(negedge clk);

        if (dut.u_gv_odma_chk.failures != 0) begin
            $error("tb_odma: %0d checker assertions failed", dut.u_gv_odma_chk.failures);
            errors++;
        end
        if (count_done < 50 || count_overflow < 3 || count_killed < 3 || count_bus_error < 3 ||
            count_wraps < 10 || count_split_4k < 3 || count_partial < 10 || count_late_kill < 5 ||
            count_err_live < 5 || count_err_killed < 3 || count_withdrawn < 1 || count_w_first < 50 ||
            count_aw_with_w < 50) begin
            $error("tb_odma: stimulus gap, %0d done, %0d overflow, %0d killed, %0d bus errors, %0d wraps, %0d late kills, %0d and %0d error reports on live and killed slots, %0d addresses taken back, %0d with a beat, %0d after their beats",
                   count_done, count_overflow, count_killed, count_bus_error, count_wraps, count_late_kill,
                   count_err_live, count_err_killed, count_withdrawn, count_aw_with_w, count_w_first);
            errors++;
        end
        $display("tb_odma: %0d done, %0d overflow, %0d bus error, %0d killed, %0d killed after report, %0d wraps, %0d bursts, %0d at 4 KB, %0d partial beats, %0d cycles",
                 count_done, count_overflow, count_bus_error, count_killed, count_late_kill, count_wraps, count_bursts,
                 count_split_4k, count_partial, cycle);
        $display("tb_odma: %0d error reports on live slots, %0d on killed slots, %0d addresses taken back",
                 count_err_live, count_err_killed, count_withdrawn);
        $display("tb_odma: %0d addresses taken with a beat, %0d bursts written before their address",
                 count_aw_with_w, count_w_first);
        if (errors == 0) begin
            $display("PASS tb_odma");
        end
        $finish;
    end

endmodule
