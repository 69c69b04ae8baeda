// Unit test of gv_rc against a model of the rate-control arithmetic in the algorithms note
`include "gv_defs.vh"

module tb_rc;

    localparam NS       = 16;
    localparam NSL      = `GV_NUM_SLOTS;
    localparam WATCHDOG = 200000;

    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1 clk = !clk;

    // DUT PORTS
    reg  [NSL*`GV_D_W-1:0] desc_flat = 0;
    reg                    req_valid = 0;
    reg  [3:0]             req_stream = 0;
    reg                    req_intra = 0;
    reg  [127:0]           req_cfg = 0;
    wire                   rsp_valid;
    wire [5:0]             rsp_qp;
    wire [23:0]            rsp_target;
    reg                    upd_valid = 0;
    reg  [3:0]             upd_stream = 0;
    reg  [1:0]             upd_slot = 0;
    reg  [31:0]            upd_bits = 0;
    reg                    upd_intra = 0;
    reg                    clr_valid = 0;
    reg  [3:0]             clr_stream = 0;
    reg                    frame_start = 0;
    reg  [1:0]             frame_slot = 0;
    reg                    mb_bits_valid = 0;
    reg  [1:0]             mb_bits_slot = 0;
    reg  [12:0]            mb_bits = 0;
    wire [NSL*6-1:0]       mb_qp;

    gv_rc #(
        .NUM_STREAMS (NS)
    ) dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .desc_flat     (desc_flat),
        .slot_kill     ({NSL{1'b0}}),
        .req_valid     (req_valid),
        .req_stream    (req_stream),
        .req_intra     (req_intra),
        .req_cfg       (req_cfg),
        .rsp_valid     (rsp_valid),
        .rsp_qp        (rsp_qp),
        .rsp_target    (rsp_target),
        .upd_valid     (upd_valid),
        .upd_stream    (upd_stream),
        .upd_slot      (upd_slot),
        .upd_bits      (upd_bits),
        .upd_intra     (upd_intra),
        .clr_valid     (clr_valid),
        .clr_stream    (clr_stream),
        .frame_start   (frame_start),
        .frame_slot    (frame_slot),
        .mb_bits_valid (mb_bits_valid),
        .mb_bits_slot  (mb_bits_slot),
        .mb_bits       (mb_bits),
        .mb_qp         (mb_qp)
    );

    int errors = 0;
    int cycle = 0;

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG) $fatal(1, "watchdog: test hung at cycle %0d", cycle);
    end

    task automatic check_eq(input longint got, input longint exp, input string what);
        if (got != exp) begin
            errors++;
            $error("%s: got %0d, expected %0d", what, got, exp);
        end
    endtask

    // MODEL
    typedef struct {
        int  qp;
        int  qp_min;
        int  qp_max;
        int  i_offset;
        bit  cbr;
        int  target;
        longint bucket;
        longint fullness;
    } cfg_t;

    bit     m_init [NS];
    longint m_full [NS];
    int     m_base [NS];
    cfg_t   m_cfg  [NS];
    cfg_t   m_slot_cfg [NSL];     // configuration recorded at the frame start of each slot
    cfg_t   m_last_cfg;

    function automatic longint clip3(input longint low, input longint high, input longint value);
        if (value < low) return low;
        if (value > high) return high;
        return value;
    endfunction

    function automatic int model_req(input int s, input bit intra, input cfg_t cfg);
        int ofs = intra ? cfg.i_offset : 0;
        if (!m_init[s]) begin
            m_init[s] = 1;
            m_full[s] = cfg.fullness;
            m_base[s] = cfg.qp;
        end
        m_cfg[s] = cfg;
        m_last_cfg = cfg;
        if (cfg.cbr) return int'(clip3(cfg.qp_min, cfg.qp_max, m_base[s] + ofs));
        return int'(clip3(0, 51, cfg.qp + ofs));
    endfunction

    function automatic void model_upd(input int s, input longint bits, input bit intra);
        int zone = 0;
        int delta;
        int table_delta [8] = '{-3, -2, -1, 0, 0, 1, 2, 3};
        cfg_t c = m_slot_cfg[s % NSL];
        if (!m_init[s] || !c.cbr) return;
        m_full[s] = clip3(0, c.bucket, m_full[s] + bits - c.target);
        for (int k = 1; k <= 7; k++) if (8 * m_full[s] >= k * c.bucket) zone++;
        delta = table_delta[zone];
        if (intra) delta = int'(clip3(-1, 1, delta));
        m_base[s] = int'(clip3(c.qp_min, c.qp_max, m_base[s] + delta));
    endfunction

    function automatic [127:0] pack_cfg(input cfg_t c);
        pack_cfg = 0;
        pack_cfg[5:0]    = c.qp;
        pack_cfg[11:6]   = c.qp_min;
        pack_cfg[17:12]  = c.qp_max;
        pack_cfg[23:18]  = 6'(c.i_offset);
        pack_cfg[24]     = c.cbr;
        pack_cfg[55:32]  = c.target;
        pack_cfg[87:56]  = c.bucket[31:0];
        pack_cfg[119:88] = c.fullness[31:0];
        // unused bits carry noise to show they are ignored
        pack_cfg[127:120] = $urandom();
        pack_cfg[25]      = $urandom();
    endfunction

    // DRIVERS
    task automatic do_req(input int s, input bit intra, input cfg_t c, input string what);
        int exp_qp = model_req(s, intra, c);
        int guard = 0;
        @(negedge clk);
        req_valid = 1; req_stream = s; req_intra = intra; req_cfg = pack_cfg(c);
        @(negedge clk);
        req_valid = 0;
        while (!rsp_valid) begin
            @(negedge clk);
            guard++;
            if (guard > 50) $fatal(1, "no response");
        end
        check_eq(rsp_qp, exp_qp, {what, " QP"});
        check_eq(rsp_target, c.target, {what, " target"});
        // the dispatch starts its frame in slot s % NSL, which records the request for the update
        @(negedge clk);
        frame_start = 1; frame_slot = s % NSL;
        m_slot_cfg[s % NSL] = c;
        @(negedge clk);
        frame_start = 0;
        repeat ($urandom_range(0, 3)) @(negedge clk);
    endtask

    task automatic do_upd(input int s, input longint bits, input bit intra, input bit wait_after = 1);
        model_upd(s, bits, intra);
        @(negedge clk);
        upd_valid = 1; upd_stream = s; upd_slot = s % NSL; upd_bits = bits[31:0]; upd_intra = intra;
        @(negedge clk);
        upd_valid = 0;
        // the control unit sends at most one update per completion, eight or more cycles apart
        if (wait_after) repeat ($urandom_range(4, 9)) @(negedge clk);
    endtask

    task automatic do_clr(input int s);
        m_init[s] = 0;
        @(negedge clk);
        clr_valid = 1; clr_stream = s;
        @(negedge clk);
        clr_valid = 0;
        repeat ($urandom_range(0, 3)) @(negedge clk);
    endtask

    function automatic cfg_t random_cfg();
        cfg_t c;
        c.qp = $urandom_range(0, 51);
        c.qp_min = $urandom_range(0, 51);
        c.qp_max = $urandom_range(c.qp_min, 51);
        c.i_offset = int'($urandom_range(0, 24)) - 12;
        c.cbr = $urandom_range(0, 3) != 0;
        c.target = $urandom_range(1, 24'hFFFFFF);
        c.bucket = ($urandom_range(0, 3) == 0) ? 64'hFFFF_FFFF : $urandom_range(1, 32'h7FFF_FFFF);
        c.fullness = $urandom_range(0, 32'(c.bucket));
        return c;
    endfunction

    cfg_t c;

    initial begin
        foreach (m_init[s]) m_init[s] = 0;
        foreach (m_slot_cfg[k]) m_slot_cfg[k].cbr = 0;
        repeat (4) @(negedge clk);
        rst_n = 1;

        // ---- constant QP with the I-frame offset and clipping
        c = '{qp: 30, qp_min: 0, qp_max: 51, i_offset: -3, cbr: 0, target: 1000, bucket: 0, fullness: 0};
        do_req(2, 0, c, "constant P");
        do_req(2, 1, c, "constant I");
        check_eq(rsp_qp, 27, "constant I is QP plus offset");
        c.qp = 50; c.i_offset = 5;
        do_req(2, 1, c, "constant I clipped high");
        check_eq(rsp_qp, 51, "clip at 51");
        c.qp = 1; c.i_offset = -4;
        do_req(2, 1, c, "constant I clipped low");
        check_eq(rsp_qp, 0, "clip at 0");
        do_upd(2, 123456, 0);
        c.qp = 30; c.i_offset = 0;
        do_req(2, 0, c, "constant unaffected by update");
        check_eq(rsp_qp, 30, "constant QP after update");

        // ---- CBR worked by hand: B 8000, F 4000, T 1000, QP 30 within 10..45
        c = '{qp: 30, qp_min: 10, qp_max: 45, i_offset: -2, cbr: 1, target: 1000, bucket: 8000, fullness: 4000};
        do_req(5, 1, c, "CBR first IDR");
        check_eq(rsp_qp, 28, "first I frame at QP + offset");
        do_upd(5, 3000, 1);                  // F 6000, eighth 6, +2 limited to +1 after I
        do_req(5, 0, c, "CBR P 1");
        check_eq(rsp_qp, 31, "after an I frame the step is one");
        do_upd(5, 2000, 0);                  // F 7000, eighth 7, +3
        do_req(5, 0, c, "CBR P 2");
        check_eq(rsp_qp, 34, "full bucket raises QP by three");
        do_upd(5, 0, 0);                     // F 6000, eighth 6, +2
        do_upd(5, 0, 0);                     // F 5000, eighth 5, +1
        do_upd(5, 0, 0);                     // F 4000, eighth 4, 0
        do_upd(5, 0, 0);                     // F 3000, eighth 3, 0
        do_upd(5, 0, 0);                     // F 2000, eighth 2, -1
        do_req(5, 0, c, "CBR P 3");
        check_eq(rsp_qp, 36, "QP after draining");
        do_upd(5, 0, 0);                     // F 1000, eighth 1, -2
        do_upd(5, 0, 0);                     // F 0, eighth 0, -3
        do_upd(5, 0, 0);                     // F 0 clipped, -3
        do_req(5, 0, c, "CBR P 4");
        check_eq(rsp_qp, 28, "QP after an empty bucket");
        do_upd(5, 64'hFFFF_FFFF, 0);         // F clipped at B
        do_req(5, 0, c, "CBR overflow");
        check_eq(rsp_qp, 31, "QP after a huge frame");
        do_clr(5);
        c.qp = 20;
        do_req(5, 0, c, "CBR after clear");
        check_eq(rsp_qp, 20, "clear restarts from QP");

        // ---- request right behind an update waits for it
        do_upd(5, 20000, 0, 0);
        do_req(5, 0, c, "request behind update");

        // ---- random traffic over all streams
        for (int i = 0; i < 3000; i++) begin
            automatic int s = $urandom_range(0, NS - 1);
            automatic int op = $urandom_range(0, 9);
            if (op < 5) begin
                automatic cfg_t rc = m_init[s] && ($urandom_range(0, 3) != 0) ? m_cfg[s] : random_cfg();
                do_req(s, $urandom_range(0, 1), rc, $sformatf("random request %0d", i));
            end else if (op < 9) begin
                automatic longint bits = ($urandom_range(0, 7) == 0) ? longint'($urandom()) : longint'($urandom_range(0, 3 * m_cfg[s].target + 10));
                do_upd(s, bits, $urandom_range(0, 3) == 0, 1);
            end else begin
                do_clr(s);
            end
        end

        // ---- macroblock QP per slot follows the descriptor at frame start
        for (int i = 0; i < 20; i++) begin
            automatic int slot = $urandom_range(0, NSL - 1);
            automatic int qp = $urandom_range(0, 51);
            @(negedge clk);
            desc_flat[slot*`GV_D_W + `GV_D_QP_LSB +: 6] = qp;
            frame_start = 1; frame_slot = slot;
            m_slot_cfg[slot] = m_last_cfg;
            @(negedge clk);
            frame_start = 0;
            desc_flat[slot*`GV_D_W + `GV_D_QP_LSB +: 6] = ~qp;
            check_eq(mb_qp[slot*6 +: 6], qp, "MB QP of the slot");
            mb_bits_valid = 1; mb_bits_slot = slot; mb_bits = $urandom();
            @(negedge clk);
            mb_bits_valid = 0;
            check_eq(mb_qp[slot*6 +: 6], qp, "MB QP holds through the frame");
        end

        // ---- reset in the middle of an update clears every stream
        do_upd(5, 1000, 0, 0);
        rst_n = 0;
        foreach (m_init[s]) m_init[s] = 0;
        @(posedge clk);
        @(negedge clk);
        check_eq(rsp_valid, 0, "no response in reset");
        @(negedge clk);
        // the request below is sent in the first cycle after reset
        rst_n = 1;
        c = '{qp: 33, qp_min: 0, qp_max: 51, i_offset: 0, cbr: 1, target: 100, bucket: 1000, fullness: 0};
        do_req(5, 0, c, "first request after reset");
        check_eq(rsp_qp, 33, "state cleared by reset");

        mb_qp_law_cases();

        if (errors == 0) $display("PASS tb_rc");
        else $display("FAIL tb_rc: %0d errors", errors);
        $finish;
    end


    // MACROBLOCK QP LAW OF THE ALGORITHMS NOTE
    // Frames of up to four slots run at once, and their reports are interleaved at random. Reports of any
    // slots are 53 to 80 cycles apart, because every MB decision runs through the load and the copy.
    function automatic int mb_law_qp(input int qpf, input int qp_min, input int qp_max, input longint target,
                                     input longint count, input longint index, input longint spent);
        longint excess;
        longint scale;
        int z = 0;
        if (index < 2) return qpf;
        excess = 32 * (spent * count - target * (index - 1));
        scale = target * count;
        for (int k = 1; k <= 12; k++) begin
            if (excess >= k * scale) z++;
            if (excess <= -(k * scale)) z--;
        end
        return int'(clip3(qp_min, qp_max, qpf + z));
    endfunction

    int     law_qpf    [NSL];
    int     law_min    [NSL];
    int     law_max    [NSL];
    int     law_target [NSL];
    int     law_count  [NSL];
    int     law_index  [NSL];
    int     law_style  [NSL];
    bit     law_on     [NSL];
    longint law_total  [NSL];     // s(i-1)
    longint law_lagged [NSL];     // s(i-2)
    int     law_last_report;
    int     law_moved;

    function automatic int law_expected(input int slot, input int index);
        if (!law_on[slot]) return law_qpf[slot];
        return mb_law_qp(law_qpf[slot], law_min[slot], law_max[slot], law_target[slot], law_count[slot], index,
                         law_lagged[slot]);
    endfunction

    task automatic law_frame_start(input int slot);
        int width = $urandom_range(1, 12);
        int height = $urandom_range(1, 9);
        law_qpf[slot]    = $urandom_range(0, 51);
        law_min[slot]    = $urandom_range(0, 51);
        law_max[slot]    = $urandom_range(law_min[slot], 51);
        law_count[slot]  = width * height;
        law_target[slot] = $urandom_range(law_count[slot], 200 * law_count[slot]);
        law_on[slot]     = $urandom_range(0, 4) != 0;
        law_style[slot]  = $urandom_range(0, 3);
        law_index[slot]  = 0;
        law_total[slot]  = 0;
        law_lagged[slot] = 0;
        @(negedge clk);
        desc_flat[slot*`GV_D_W + `GV_D_QP_LSB +: 6]       = law_qpf[slot];
        desc_flat[slot*`GV_D_W + `GV_D_QP_MIN_LSB +: 6]   = law_min[slot];
        desc_flat[slot*`GV_D_W + `GV_D_QP_MAX_LSB +: 6]   = law_max[slot];
        desc_flat[slot*`GV_D_W + `GV_D_TARGET_LSB +: 24]  = law_target[slot];
        desc_flat[slot*`GV_D_W + `GV_D_WMB_LSB +: 7]      = width;
        desc_flat[slot*`GV_D_W + `GV_D_HMB_LSB +: 7]      = height;
        desc_flat[slot*`GV_D_W + `GV_D_NMB_LSB +: 14]     = law_count[slot];
        desc_flat[slot*`GV_D_W + `GV_D_MB_RC]             = law_on[slot];
        frame_start = 1;
        frame_slot = slot;
        @(negedge clk);
        frame_start = 0;
        check_eq(mb_qp[slot*6 +: 6], law_qpf[slot], "MB law: first MB of the frame takes the frame QP");
    endtask

    // Spending styles: near the share, far over it, far under it, and bursts
    function automatic int law_bits(input int slot);
        int share = law_target[slot] / law_count[slot];
        int bits;
        case (law_style[slot])
            0: bits = $urandom_range(0, 2 * share + 4);
            1: bits = $urandom_range(share, 6 * share + 40);
            2: bits = $urandom_range(0, share / 8);
            default: bits = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 8191) : 0;
        endcase
        return (bits > 8191) ? 8191 : bits;
    endfunction

    task automatic law_report(input int slot);
        int gap = $urandom_range(53, 80);
        int bits = law_bits(slot);
        int index = law_index[slot];
        while (cycle - law_last_report < gap) @(negedge clk);
        check_eq(mb_qp[slot*6 +: 6], law_expected(slot, index), $sformatf("MB law: slot %0d MB %0d of %0d QP",
                 slot, index, law_count[slot]));
        if (law_expected(slot, index) != law_qpf[slot]) law_moved++;
        mb_bits_valid = 1;
        mb_bits_slot = slot;
        mb_bits = bits;
        law_last_report = cycle;
        @(negedge clk);
        mb_bits_valid = 0;
        law_lagged[slot] = law_total[slot];
        law_total[slot] += bits;
        law_index[slot]++;
        if (law_index[slot] < law_count[slot])
            check_eq(mb_qp[slot*6 +: 6], law_expected(slot, law_index[slot]),
                     $sformatf("MB law: slot %0d MB %0d QP in the cycle after the report", slot, law_index[slot]));
    endtask

    task automatic mb_qp_law_cases();
        int frames = 0;
        int reports = 0;
        int open = 0;
        law_moved = 0;
        law_last_report = cycle;
        foreach (law_index[k]) begin
            law_count[k] = 0;
            law_index[k] = 0;
        end
        while (frames < 30 || open != 0) begin
            automatic int slot = $urandom_range(0, NSL - 1);
            if (law_index[slot] >= law_count[slot]) begin
                if (frames < 30 && $urandom_range(0, 1) == 0) begin
                    law_frame_start(slot);
                    frames++;
                end
            end else begin
                law_report(slot);
                reports++;
            end
            open = 0;
            foreach (law_index[k]) if (law_index[k] < law_count[k]) open++;
        end
        $display("MB law: %0d frames, %0d MBs, %0d away from the frame QP, cycle %0d", frames, reports, law_moved,
                 cycle);
        // the law must have moved the QP, or the checks above say little
        if (law_moved < 50) begin
            errors++;
            $error("MB law: the QP moved away from the frame QP on only %0d MBs", law_moved);
        end
    endtask

endmodule
