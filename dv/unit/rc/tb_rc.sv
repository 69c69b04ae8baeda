// Unit test of gv_rc against the reference model's rate control
`include "gv_defs.vh"

module tb_rc;
    import gvm_dpi_pkg::*;

    localparam NS       = 16;
    localparam NSL      = `GV_NUM_SLOTS;
    localparam WATCHDOG = 3000000;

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
        .rst_in_n      (rst_n),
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
    cfg_t   m_cfg  [NS];
    chandle rc_model;

    function automatic longint clip3(input longint low, input longint high, input longint value);
        if (value < low) return low;
        if (value > high) return high;
        return value;
    endfunction

    function automatic int model_req(input int s, input bit intra, input cfg_t cfg);
        m_init[s] = 1;
        m_cfg[s] = cfg;
        return gvm_dpi_rc_request(rc_model, s, intra, cfg.qp, cfg.qp_min, cfg.qp_max, cfg.i_offset, cfg.cbr,
                                  cfg.target, int'(cfg.bucket), int'(cfg.fullness));
    endfunction

    function automatic void model_upd(input int s, input int slot, input longint bits, input bit intra);
        gvm_dpi_rc_update(rc_model, s, slot, int'(bits), intra);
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
    int last_qp;
    // The dispatch starts its frame in slot s % NSL unless the caller starts it.
    task automatic do_req(input int s, input bit intra, input cfg_t c, input string what, input bit start = 1);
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
        last_qp = rsp_qp;
        if (start) begin
            @(negedge clk);
            frame_start = 1; frame_slot = s % NSL;
            gvm_dpi_rc_start(rc_model, s % NSL);
            @(negedge clk);
            frame_start = 0;
        end
        check_eq(rsp_target, c.target, {what, " target"});
        repeat ($urandom_range(0, 3)) @(negedge clk);
    endtask

    task automatic do_upd(input int s, input longint bits, input bit intra, input bit wait_after = 1,
                          input int slot = -1);
        int upd_from = (slot < 0) ? s % NSL : slot;
        model_upd(s, upd_from, bits, intra);
        @(negedge clk);
        upd_valid = 1; upd_stream = s; upd_slot = upd_from; upd_bits = bits[31:0]; upd_intra = intra;
        @(negedge clk);
        upd_valid = 0;
        // the control unit sends at most one update per completion, eight or more cycles apart
        if (wait_after) repeat ($urandom_range(4, 9)) @(negedge clk);
    endtask

    task automatic do_clr(input int s);
        m_init[s] = 0;
        gvm_dpi_rc_clear(rc_model, s);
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


    // MACROBLOCK LAW
    // The report bus and frame_start are shared by the slots, so each use
    // takes a key. Mode decision is one pipeline, so any two reports, of any
    // slots, are report_gap_min or more cycles apart. The QP for MB j is
    // checked just before MB j is reported.
    semaphore report_bus = new(1);
    semaphore start_bus = new(1);
    semaphore request_bus = new(1);
    semaphore update_bus = new(1);
    int report_gap_min = 53;
    int report_gap_max = 120;
    int last_report = 0;
    int mb_frames_checked = 0;
    int mb_qp_moved = 0;

    task automatic set_desc(input int slot, input int qpf, input bit mb_rc, input int dqp, input int target,
                            input int wmb, input int hmb, input int qp_min, input int qp_max);
        desc_flat[slot*`GV_D_W + `GV_D_QP_LSB +: 6] = qpf;
        desc_flat[slot*`GV_D_W + `GV_D_MB_RC] = mb_rc;
        desc_flat[slot*`GV_D_W + `GV_D_DQP_MAX_LSB +: 3] = dqp;
        desc_flat[slot*`GV_D_W + `GV_D_TARGET_LSB +: 24] = target;
        desc_flat[slot*`GV_D_W + `GV_D_WMB_LSB +: 7] = wmb;
        desc_flat[slot*`GV_D_W + `GV_D_HMB_LSB +: 7] = hmb;
        desc_flat[slot*`GV_D_W + `GV_D_NMB_LSB +: 14] = wmb * hmb;
        desc_flat[slot*`GV_D_W + `GV_D_QP_MIN_LSB +: 6] = qp_min;
        desc_flat[slot*`GV_D_W + `GV_D_QP_MAX_LSB +: 6] = qp_max;
    endtask

    // bits of one MB: skips, typical sizes around the share, and large ones
    function automatic int random_mb_bits(input int share, input int kind);
        case (kind)
            0: return $urandom_range(0, 2 * share + 8) % 8192;
            1: return ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(0, 8191);
            2: return $urandom_range(0, share / 4 + 1) % 8192;
            4: return (8 * share + 8 > 8191) ? 8191 : $urandom_range(4 * share, 8 * share + 8);
            5: return 0;
            default: return ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(share, 4 * share + 8) % 8192;
        endcase
    endfunction

    // One frame of the stream in a slot: request, MB reports, then the
    // update unless the frame is dropped. Returns the frame's bits.
    task automatic mb_frame(input int slot, input int s, input bit intra, input cfg_t c, input bit mb_rc,
                            input int wmb, input int hmb, input int kind, input bit dropped, input string what);
        int nmb = wmb * hmb;
        int qpf;
        int share;
        int expected;
        int bits;
        longint spent [2] = '{0, 0};
        longint frame_bits;
        bit law = mb_rc && c.cbr;

        request_bus.get(1);
        do_req(s, intra, c, {what, " request"}, 0);
        qpf = last_qp;
        share = c.target / nmb;
        set_desc(slot, qpf, law, $urandom_range(0, 7), c.target, wmb, hmb, c.qp_min, c.qp_max);
        start_bus.get(1);
        @(negedge clk);
        frame_start = 1;
        frame_slot = slot;
        gvm_dpi_rc_start(rc_model, slot);
        @(negedge clk);
        frame_start = 0;
        check_eq(mb_qp[slot*6 +: 6], qpf, {what, " MB 0 QP in the cycle after the frame start"});
        start_bus.put(1);
        request_bus.put(1);
        for (int j = 0; j < nmb; j++) begin
            int gap = $urandom_range(report_gap_min, report_gap_max);
            repeat ($urandom_range(0, report_gap_max)) @(negedge clk);
            report_bus.get(1);
            while (cycle - last_report < gap) @(negedge clk);
            expected = law ? gvm_dpi_rc_mb_request(qpf, c.qp_min, c.qp_max, c.target, nmb, j, spent[0]) : qpf;
            if (mb_qp[slot*6 +: 6] != expected) begin
                errors++;
                $error("%s: slot %0d stream %0d MB %0d of %0d QP %0d, model %0d (QPF %0d, T %0d, s(i-2) %0d)",
                       what, slot, s, j, nmb, mb_qp[slot*6 +: 6], expected, qpf, c.target, spent[0]);
            end
            if (expected != qpf) mb_qp_moved++;
            bits = random_mb_bits(share, kind);
            @(negedge clk);
            mb_bits_valid = 1;
            mb_bits_slot = slot;
            mb_bits = bits;
            last_report = cycle;
            @(negedge clk);
            mb_bits_valid = 0;
            spent[0] = spent[1];
            spent[1] += bits;

            // MD may take the next MB in the cycle after the report
            if (j + 1 < nmb) begin
                expected = law ? gvm_dpi_rc_mb_request(qpf, c.qp_min, c.qp_max, c.target, nmb, j + 1, spent[0])
                               : qpf;
                if (mb_qp[slot*6 +: 6] != expected) begin
                    errors++;
                    $error("%s: slot %0d stream %0d MB %0d of %0d QP %0d in the cycle after the report, model %0d",
                           what, slot, s, j + 1, nmb, mb_qp[slot*6 +: 6], expected);
                end
            end
            report_bus.put(1);
        end
        mb_frames_checked++;
        frame_bits = spent[1] + $urandom_range(40, 400);
        if (!dropped) begin
            update_bus.get(1);
            do_upd(s, frame_bits, intra, 1, slot);
            repeat (8) @(negedge clk);
            update_bus.put(1);
        end
    endtask

    function automatic cfg_t mb_cfg(input int qp, input int target);
        cfg_t c;
        c = '{qp: qp, qp_min: 0, qp_max: 51, i_offset: 0, cbr: 1, target: target, bucket: 40 * target,
              fullness: 20 * target};
        return c;
    endfunction

    task automatic mb_law_cases();
        cfg_t c;
        cfg_t d;
        int sizes [6][2] = '{'{1, 1}, '{2, 1}, '{1, 3}, '{11, 9}, '{22, 18}, '{7, 5}};

        // clamps at QP_MAX and QP_MIN: overspent from the start, then nothing spent
        c = mb_cfg(44, 9900);
        c.qp_min = 20;
        c.qp_max = 47;
        do_clr(3);
        mb_frame(0, 3, 0, c, 1, 11, 9, 4, 0, "QP_MAX clamp");
        c.qp = 22;
        do_clr(4);
        mb_frame(1, 4, 0, c, 1, 11, 9, 5, 0, "QP_MIN clamp");
        c = mb_cfg(49, 990);
        do_clr(3);
        mb_frame(2, 3, 0, c, 1, 11, 9, 4, 0, "clamp at 51");
        c = mb_cfg(3, 99000);
        do_clr(4);
        mb_frame(3, 4, 0, c, 1, 11, 9, 5, 0, "clamp at 0");

        // whole frames of random bits, N from 1 to 396
        foreach (sizes[i]) begin
            c = mb_cfg($urandom_range(10, 45), $urandom_range(sizes[i][0] * sizes[i][1] * 20, 200000));
            do_clr(6);
            for (int f = 0; f < 3; f++)
                mb_frame(f % 4, 6, f == 0, c, 1, sizes[i][0], sizes[i][1], $urandom_range(0, 3), 0,
                         $sformatf("random bits %0dx%0d frame %0d", sizes[i][0], sizes[i][1], f));
        end

        // an IDR with I_QP_OFFSET, then a retarget between P frames
        c = mb_cfg(30, 20000);
        c.i_offset = -4;
        do_clr(7);
        mb_frame(0, 7, 1, c, 1, 11, 9, 0, 0, "IDR with offset");
        check_eq(last_qp, 26, "IDR frame QP with offset");
        mb_frame(1, 7, 0, c, 1, 11, 9, 0, 0, "P before retarget");
        c.target = 5000;
        c.bucket = 100000;
        mb_frame(2, 7, 0, c, 1, 11, 9, 0, 0, "P after retarget");
        mb_frame(3, 7, 0, c, 1, 11, 9, 3, 0, "second P after retarget");

        // a dropped frame leaves the state as it was
        mb_frame(0, 7, 0, c, 1, 11, 9, 3, 1, "dropped frame");
        mb_frame(1, 7, 0, c, 1, 11, 9, 0, 0, "frame after the drop");

        // MB_RC without CBR, and CBR without MB_RC, keep the frame QP
        d = mb_cfg(31, 3000);
        d.cbr = 0;
        mb_frame(2, 8, 0, d, 1, 11, 9, 1, 0, "MB_RC in constant QP");
        d.cbr = 1;
        mb_frame(3, 8, 0, d, 0, 11, 9, 1, 0, "CBR without MB_RC");

        // two streams in two slots, reports interleaved at random
        for (int round = 0; round < 3; round++) begin
            c = mb_cfg($urandom_range(15, 40), $urandom_range(2000, 60000));
            d = mb_cfg($urandom_range(15, 40), $urandom_range(2000, 60000));
            fork
                mb_frame(round % 4, 9, round == 0, c, 1, 11, 9, round, 0, $sformatf("stream 9 round %0d", round));
                mb_frame((round + 1) % 4, 10, round == 0, d, 1, 9, 7, 3 - round, round == 1,
                         $sformatf("stream 10 round %0d", round));
            join
        end

        // four slots at once, one of them MB_RC off
        fork
            mb_frame(0, 11, 0, mb_cfg(20, 30000), 1, 11, 9, 0, 0, "four slots 0");
            mb_frame(1, 12, 0, mb_cfg(30, 8000), 1, 5, 4, 1, 0, "four slots 1");
            mb_frame(2, 13, 0, mb_cfg(40, 90000), 0, 8, 8, 2, 0, "four slots 2");
            mb_frame(3, 14, 1, mb_cfg(25, 50000), 1, 11, 9, 3, 0, "four slots 3");
        join

        // a 1080p frame, the largest MB count, reports 32 to 36 cycles apart
        // (the QP of MB i + 2 is due 30 cycles after the report of MB i)
        report_gap_min = 32;
        report_gap_max = 36;
        mb_frame(0, 15, 0, mb_cfg(28, 400000), 1, 120, 68, 0, 0, "1080p frame");
        report_gap_min = 53;
        report_gap_max = 120;

        check_eq(mb_frames_checked >= 30, 1, "MB-level frames run");
        if (mb_qp_moved == 0) begin
            errors++;
            $error("the law never moved a macroblock QP away from the frame QP");
        end
        $display("tb_rc: %0d MB-level frames, %0d MB QPs away from the frame QP", mb_frames_checked,
                 mb_qp_moved);
    endtask

    cfg_t c;

    initial begin
        rc_model = gvm_dpi_rc_new();
        foreach (m_init[s]) m_init[s] = 0;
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
            gvm_dpi_rc_start(rc_model, slot);
            @(negedge clk);
            frame_start = 0;
            desc_flat[slot*`GV_D_W + `GV_D_QP_LSB +: 6] = ~qp;
            check_eq(mb_qp[slot*6 +: 6], qp, "MB QP of the slot");
            mb_bits_valid = 1; mb_bits_slot = slot; mb_bits = $urandom();
            @(negedge clk);
            mb_bits_valid = 0;
            check_eq(mb_qp[slot*6 +: 6], qp, "MB QP holds through the frame");
        end

        // ---- macroblock law against the model
        mb_law_cases();

        // ---- reset in the middle of an update clears every stream
        do_upd(5, 1000, 0, 0);
        rst_n = 0;
        foreach (m_init[s]) begin
            m_init[s] = 0;
            gvm_dpi_rc_clear(rc_model, s);
        end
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
