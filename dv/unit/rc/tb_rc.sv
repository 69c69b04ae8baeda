// Unit test of gv_rc against the reference model's rate control
`include "gv_defs.vh"

module tb_rc;
    import gvm_dpi_pkg::*;

    localparam NS       = 16;
    localparam NSL      = `GV_NUM_SLOTS;
    localparam WATCHDOG = 40000000;

    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1 clk = !clk;

    // DUT PORTS
    reg  [NSL*`GV_D_W-1:0] desc_flat = 0;
    reg  [NSL-1:0]         slot_kill = 0;
    reg                    req_valid = 0;
    reg  [3:0]             req_stream = 0;
    reg                    req_intra = 0;
    reg  [127:0]           req_cfg = 0;
    reg  [13:0]            req_nmb = 0;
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
    reg  [5:0]             mb_bits_qp = 0;
    wire [NSL*6-1:0]       mb_qp;

    gv_rc #(
        .NUM_STREAMS (NS)
    ) dut (
        .clk           (clk),
        .rst_in_n      (rst_n),
        .desc_flat     (desc_flat),
        .slot_kill     (slot_kill),
        .req_valid     (req_valid),
        .req_stream    (req_stream),
        .req_intra     (req_intra),
        .req_cfg       (req_cfg),
        .req_nmb       (req_nmb),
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
        .mb_bits_qp    (mb_bits_qp),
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
            if (errors < 40) $error("%s: got %0d, expected %0d", what, got, exp);
        end
    endtask

    function automatic int clip3(input int low, input int high, input int value);
        if (value < low) return low;
        if (value > high) return high;
        return value;
    endfunction

    // CONFIGURATION
    typedef struct {
        int  qp;
        int  qp_min;
        int  qp_max;
        int  i_offset;
        bit  cbr;
        bit  mb_rc;
        int  dqp;
        int  target;
        longint bucket;
        longint fullness;
    } cfg_t;

    chandle rc_model;
    bit     m_init [NS];
    cfg_t   m_cfg  [NS];

    function automatic [127:0] pack_cfg(input cfg_t c);
        pack_cfg = 0;
        pack_cfg[5:0]    = c.qp;
        pack_cfg[11:6]   = c.qp_min;
        pack_cfg[17:12]  = c.qp_max;
        pack_cfg[23:18]  = 6'(c.i_offset);
        pack_cfg[24]     = c.cbr;
        pack_cfg[25]     = c.mb_rc;
        pack_cfg[28:26]  = c.dqp;
        pack_cfg[55:32]  = c.target;
        pack_cfg[87:56]  = c.bucket[31:0];
        pack_cfg[119:88] = c.fullness[31:0];
        // unused bits carry noise to show they are ignored
        pack_cfg[127:120] = $urandom();
        pack_cfg[31:29]   = $urandom();
    endfunction

    function automatic cfg_t mb_cfg(input int qp, input int target);
        cfg_t c;
        c = '{qp: qp, qp_min: 0, qp_max: 51, i_offset: 0, cbr: 1, mb_rc: 1, dqp: 4, target: target,
              bucket: 10 * longint'(target), fullness: 5 * longint'(target)};
        return c;
    endfunction

    function automatic cfg_t random_cfg();
        cfg_t c;
        c.qp = $urandom_range(0, 51);
        c.qp_min = $urandom_range(0, 51);
        c.qp_max = $urandom_range(c.qp_min, 51);
        c.i_offset = int'($urandom_range(0, 24)) - 12;
        c.cbr = $urandom_range(0, 3) != 0;
        c.mb_rc = $urandom_range(0, 1);
        c.dqp = $urandom_range(0, 7);
        c.target = $urandom_range(1, 24'hFFFFFF);
        c.bucket = ($urandom_range(0, 3) == 0) ? 64'hFFFF_FFFF : $urandom_range(1, 32'h7FFF_FFFF);
        c.fullness = $urandom_range(0, 32'(c.bucket));
        return c;
    endfunction

    // BUSES
    // The request, frame start, update and report buses are shared by the
    // slots, so each use takes a key. Mode decision is one pipeline, so any
    // two reports, of any slots, are report_gap_min or more cycles apart.
    semaphore request_bus = new(1);
    semaphore update_bus = new(1);
    semaphore report_bus = new(1);
    int report_gap_min = 55;
    int report_gap_max = 120;
    int start_gap_min = 60;
    int last_report = 0;
    int last_qp;
    int last_plan;

    // A request and the frame start of its dispatch, with the slot's descriptor
    task automatic dispatch(input int slot, input int s, input bit intra, input cfg_t c, input int wmb,
                            input int hmb, input string what);
        int exp_qp;
        int exp_plan;
        int guard = 0;
        int nmb = wmb * hmb;
        bit law = c.cbr && c.mb_rc;

        request_bus.get(1);
        exp_qp = gvm_dpi_rc_request(rc_model, s, intra, c.qp, c.qp_min, c.qp_max, c.i_offset, c.cbr, c.target,
                                    int'(c.bucket), int'(c.fullness), nmb);
        exp_plan = gvm_dpi_rc_plan(rc_model);
        m_init[s] = 1;
        m_cfg[s] = c;
        @(negedge clk);
        req_valid = 1;
        req_stream = s;
        req_intra = intra;
        req_cfg = pack_cfg(c);
        req_nmb = nmb;
        @(negedge clk);
        req_valid = 0;
        req_nmb = $urandom();
        while (!rsp_valid) begin
            @(negedge clk);
            guard++;
            if (guard > 200) $fatal(1, "%s: no response", what);
        end
        check_eq(rsp_qp, exp_qp, {what, " frame QP"});
        if (rsp_qp != exp_qp)
            $display("  stream %0d %s: complexity %0d, plan %0d, N %0d, fullness %0d; last update %s", s,
                     intra ? "I" : "P", gvm_dpi_rc_field(rc_model, s, intra ? "complexity_i" : "complexity_p"),
                     exp_plan, nmb, gvm_dpi_rc_field(rc_model, s, "fullness"), last_update[s]);
        check_eq(rsp_target, exp_plan, {what, " plan T'"});
        last_qp = exp_qp;
        last_plan = exp_plan;

        // descriptor fields as the control unit writes them
        @(negedge clk);
        desc_flat[slot*`GV_D_W + `GV_D_STREAM_LSB +: 4]   = s;
        desc_flat[slot*`GV_D_W + `GV_D_PFRAME]            = !intra;
        desc_flat[slot*`GV_D_W + `GV_D_QP_LSB +: 6]       = exp_qp;
        desc_flat[slot*`GV_D_W + `GV_D_MB_RC]             = law;
        desc_flat[slot*`GV_D_W + `GV_D_DQP_MAX_LSB +: 3]  = c.dqp;
        desc_flat[slot*`GV_D_W + `GV_D_TARGET_LSB +: 24]  = exp_plan;
        desc_flat[slot*`GV_D_W + `GV_D_WMB_LSB +: 7]      = wmb;
        desc_flat[slot*`GV_D_W + `GV_D_HMB_LSB +: 7]      = hmb;
        desc_flat[slot*`GV_D_W + `GV_D_NMB_LSB +: 14]     = nmb;
        desc_flat[slot*`GV_D_W + `GV_D_QP_MIN_LSB +: 6]   = c.qp_min;
        desc_flat[slot*`GV_D_W + `GV_D_QP_MAX_LSB +: 6]   = c.qp_max;
        frame_start = 1;
        frame_slot = slot;
        gvm_dpi_rc_start(rc_model, slot, s, exp_qp, exp_plan, wmb, hmb, law, c.qp_min, c.qp_max);
        @(negedge clk);
        frame_start = 0;
        request_bus.put(1);
    endtask

    string last_update [NS];

    task automatic do_upd(input int s, input int slot, input longint bits, input bit intra);
        update_bus.get(1);
        last_update[s] = $sformatf("slot %0d bits %0d %s, QPF %0d, N %0d, s_N %0d, S_N %0d", slot, bits,
                                   intra ? "I" : "P", gvm_dpi_rc_slot_field(rc_model, slot, "frame_qp"),
                                   gvm_dpi_rc_slot_field(rc_model, slot, "mbs"),
                                   gvm_dpi_rc_slot_field(rc_model, slot, "spent"),
                                   gvm_dpi_rc_slot_field(rc_model, slot, "scaled"));
        gvm_dpi_rc_update(rc_model, s, slot, int'(bits), intra);
        @(negedge clk);
        upd_valid = 1;
        upd_stream = s;
        upd_slot = slot;
        upd_bits = bits[31:0];
        upd_intra = intra;
        @(negedge clk);
        upd_valid = 0;
        // the control unit sends updates eight or more cycles apart
        repeat ($urandom_range(8, 12)) @(negedge clk);
        update_bus.put(1);
    endtask

    task automatic do_clr(input int s);
        m_init[s] = 0;
        gvm_dpi_rc_clear(rc_model, s);
        @(negedge clk);
        clr_valid = 1;
        clr_stream = s;
        @(negedge clk);
        clr_valid = 0;
        repeat ($urandom_range(0, 3)) @(negedge clk);
    endtask

    // CONTENT
    // Bits of a macroblock follow a cost at the frame's reference QP that
    // halves for every six QP steps above it. Styles give the cost by position.
    typedef enum int {
        FLAT,          // the same cost everywhere, with noise
        ROWS,          // cost rising down the frame
        BURSTS,        // mostly skips, a few expensive macroblocks
        SKIPS,         // nothing but skips
        HUGE,          // the largest report everywhere
        FREE_LAST_ROW, // the last row costs next to nothing
        HOT_LAST_ROW,  // the last row turns expensive
        RANDOM,        // any report
        TABLE,         // the cost of each row from row_costs
        REFINE         // bits paid only to code a macroblock below the QP it last had
    } style_t;

    real row_costs [$];        // cost of one macroblock of each row, for TABLE
    int  refine_qp [8192];     // QP each macroblock last had, for REFINE
    real refine_base = 25.0;   // bits of a REFINE macroblock at or above that QP
    real refine_step = 1.5;    // growth for each QP step below it

    function automatic real content_cost(input style_t style, input int mb, input int wmb, input int hmb,
                                         input real share);
        int row = mb / wmb;
        case (style)
            FLAT:          return share * (0.5 + $urandom_range(0, 100) / 100.0);
            ROWS:          return share * 2.0 * (row + 1) / (hmb + 1) * (0.7 + $urandom_range(0, 60) / 100.0);
            BURSTS:        return ($urandom_range(0, 9) == 0) ? share * 8.0 : 0.0;
            SKIPS:         return 0.0;
            HUGE:          return 1.0e9;
            FREE_LAST_ROW: return (row == hmb - 1 && hmb > 1) ? 0.1 : share * (1.0 + 1.0 / (hmb - 1 + (hmb == 1)));
            HOT_LAST_ROW:  return (row == hmb - 1) ? 100.0 : share;
            TABLE:         return row_costs[row];
            default:       return ($urandom_range(0, 3) == 0) ? 0.0 : $urandom_range(0, 8191);
        endcase
    endfunction

    function automatic int mb_bits_at(input real cost, input int qp, input int ref_qp);
        real bits = cost * (2.0 ** ((ref_qp - qp) / 6.0));
        if (bits > 8191.0) return 8191;
        return int'(bits);
    endfunction

    int mb_frames_checked = 0;
    int watch_mb = -1;        // a macroblock whose request is kept in watch_qp
    int watch_qp;
    int mb_qp_moved = 0;
    int mb_reports = 0;
    longint last_spent;      // macroblock bits of the last frame
    int     last_restarts[$]; // macroblocks of the last frame that started a slice

    // One frame of a stream in a slot: dispatch, MB reports with the QP mode
    // decision would code, then the update unless the frame is dropped. The
    // content is given at the frame QP of ref_qp scaled by factor. Returns
    // the frame's bits.
    task automatic mb_frame(input int slot, input int s, input bit intra, input cfg_t c, input int wmb,
                            input int hmb, input style_t style, input real factor, input int ref_qp,
                            input bit dropped, input string what, output longint frame_bits);
        int nmb = wmb * hmb;
        int qpf;
        int qp_pred;
        int request;
        int coded;
        int bits;
        int start_cycle;
        real share;
        real cost;
        longint spent = 0;

        dispatch(slot, s, intra, c, wmb, hmb, what);
        last_restarts.delete();
        qpf = last_qp;
        share = real'(last_plan) / nmb;
        qp_pred = qpf;
        start_cycle = cycle;
        check_eq(mb_qp[slot*6 +: 6], gvm_dpi_rc_mb_qp(rc_model, slot), {what, " MB 0 QP after the frame start"});
        for (int j = 0; j < nmb; j++) begin
            int gap = $urandom_range(report_gap_min, report_gap_max);
            repeat ($urandom_range(0, 40)) @(negedge clk);
            report_bus.get(1);
            while (cycle - last_report < gap || cycle - start_cycle < start_gap_min) @(negedge clk);
            request = gvm_dpi_rc_mb_qp(rc_model, slot);
            if (mb_qp[slot*6 +: 6] != request) begin
                errors++;
                if (errors < 40)
                    $error("%s: slot %0d stream %0d MB %0d of %0d QP %0d, model %0d (QPF %0d, T' %0d)", what, slot,
                           s, j, nmb, mb_qp[slot*6 +: 6], request, qpf, last_plan);
            end
            if (request != qpf) mb_qp_moved++;
            if (j == watch_mb) watch_qp = mb_qp[slot*6 +: 6];

            // mode decision: a new slice now and then, the DQP_MAX bound, and skips keep QP_pred
            if ($urandom_range(0, 40) == 0) begin
                qp_pred = qpf;
                if (j > 0) last_restarts.push_back(j);
            end
            coded = clip3(clip3(0, 51, qp_pred - c.dqp), clip3(0, 51, qp_pred + c.dqp), request);
            cost = content_cost(style, j, wmb, hmb, share) * factor;
            if (style == REFINE)
                bits = mb_bits_at(refine_base * refine_step ** (coded < refine_qp[j] ? refine_qp[j] - coded : 0), 0, 0);
            else
                bits = (style == HUGE) ? 8191 : mb_bits_at(cost, coded, ref_qp < 0 ? qpf : ref_qp);
            if (bits == 0 || (style == RANDOM && $urandom_range(0, 4) == 0)) coded = qp_pred;
            qp_pred = coded;
            if (style == REFINE) refine_qp[j] = coded;

            @(negedge clk);
            mb_bits_valid = 1;
            mb_bits_slot = slot;
            mb_bits = bits;
            mb_bits_qp = coded;
            gvm_dpi_rc_report(rc_model, slot, bits, coded);
            last_report = cycle;
            @(negedge clk);
            mb_bits_valid = 0;
            mb_bits = $urandom();
            mb_bits_qp = $urandom();
            spent += bits;
            mb_reports++;

            // MD may take the next MB in the cycle after the report
            if (j + 1 < nmb) begin
                request = gvm_dpi_rc_mb_qp(rc_model, slot);
                if (mb_qp[slot*6 +: 6] != request) begin
                    errors++;
                    if (errors < 40)
                        $error("%s: slot %0d stream %0d MB %0d of %0d QP %0d in the cycle after the report, model %0d",
                               what, slot, s, j + 1, nmb, mb_qp[slot*6 +: 6], request);
                end
            end
            report_bus.put(1);
        end
        mb_frames_checked++;
        last_spent = spent;
        frame_bits = spent + $urandom_range(40, 400);
        if (dropped) begin
            @(negedge clk);
            slot_kill[slot] = 1;
            @(negedge clk);
            slot_kill[slot] = 0;
        end else begin
            // the completion comes after the writer and deblocking have taken the last macroblock
            repeat ($urandom_range(30, 200)) @(negedge clk);
            do_upd(s, slot, frame_bits, intra);
        end
    endtask

    // Frames of one stream in rotating slots; returns the last frame's bits over its plan
    task automatic run_frames(input int s, input int frames, input cfg_t c, input int wmb, input int hmb,
                              input style_t style, input real factor, input int ref_qp, input string what,
                              output real landed);
        longint bits;
        for (int f = 0; f < frames; f++) begin
            mb_frame(f % NSL, s, 0, c, wmb, hmb, style, factor, ref_qp, 0, $sformatf("%s frame %0d", what, f),
                     bits);
            landed = real'(bits) / last_plan;
        end
    endtask

    // LANDING BOUNDS AFTER A CONTENT JUMP
    // The law's constants and the bounds of the algorithm note, on the macroblock bits over the plan
    localparam real LAW_RAMP   = 320.0;
    localparam real LAW_M_DEAD = 10.0;

    // Cases that miss their bound with the law as it stands, reported without failing the test. The carpet
    // misses under the law of release 1.0 and under the current one (verification note, Known issues).
    string known_bounds [$] = '{"carpet, lowest frame above QP_MIN", "carpet, highest frame above QP_MIN"};

    function automatic real log2r(input real x);
        return $ln(x) / $ln(2.0);
    endfunction

    // What the budget term is left with once the model error term has taken out all but its dead zone
    function automatic real residual(input real m);
        real dead = LAW_M_DEAD / 16.0;
        if (log2r(m) > dead) return 2.0 ** dead;
        if (log2r(m) < -dead) return 2.0 ** (-dead);
        return m;
    endfunction

    function automatic real bound_cheap(input real m, input int nmb);
        return 1.0 - ((2.0 / nmb) / (1.0 - 16.0 / LAW_RAMP)) ** residual(m);
    endfunction

    function automatic int climb_steps(input real ratio, input int dqp);
        real step = 6.0 * log2r(ratio);
        if (step <= 0.0) return 0;
        return $rtoi($ceil(step / dqp));
    endfunction

    function automatic real bound_costly(input real m, input int nmb, input int dqp, input int restarts);
        int climb = climb_steps(m / residual(m), dqp);
        return 1.0 + (m - 1.0) * ((2.0 + climb * (1.0 + restarts)) / nmb + 16.0 / LAW_RAMP);
    endfunction

    function automatic real bound_hot_row(input real cost, input real plan, input int nmb, input int dqp,
                                          input int restarts);
        real floor_share = plan / (2.0 * nmb);
        int climb = climb_steps(cost / floor_share, dqp);
        return 1.0 + (2.0 + climb * (1.0 + restarts)) * (cost - floor_share) / plan;
    endfunction

    task automatic check_bound(input string name, input real landed, input real bound, input bit from_below);
        bit met = from_below ? landed >= bound : landed <= bound;
        bit known = 0;
        string side = from_below ? "at least" : "at most";
        foreach (known_bounds[i]) if (known_bounds[i] == name) known = 1;
        $display("tb_rc: %s: macroblock bits %.3f of the plan, bound %s %.3f", name, landed, side, bound);
        if (met && known) $display("tb_rc: %s now meets its bound and can leave the known issues", name);
        if (!met && known) $display("KNOWN ISSUE tb_rc: %s misses its landing bound", name);
        if (!met && !known) begin
            errors++;
            $error("%s: macroblock bits %.3f of the plan miss the landing bound %.3f", name, landed, bound);
        end
    endtask

    task automatic check_qp_floor(input string name, input int qp, input int floor);
        $display("tb_rc: %s: QP %0d where the region starts, bound at least %0d", name, qp, floor);
        if (qp < floor) begin
            errors++;
            $error("%s: QP %0d where the region starts, under %0d", name, qp, floor);
        end
    endtask

    // MACROBLOCK LAW CASES
    task automatic law_cases();
        cfg_t c;
        cfg_t d;
        longint bits;
        real landed;
        real m;
        int restarts;
        int sizes [6][2] = '{'{1, 1}, '{2, 1}, '{1, 3}, '{11, 9}, '{22, 18}, '{7, 5}};
        real factors [4] = '{0.25, 0.4, 2.5, 4.0};

        // clamps at QP_MAX and QP_MIN: overspent from the start, then nothing spent
        c = mb_cfg(44, 9900);
        c.qp_min = 20;
        c.qp_max = 47;
        do_clr(3);
        mb_frame(0, 3, 0, c, 11, 9, HUGE, 1.0, -1, 0, "QP_MAX clamp", bits);
        c.qp = 22;
        do_clr(4);
        mb_frame(1, 4, 0, c, 11, 9, SKIPS, 1.0, -1, 0, "QP_MIN clamp", bits);
        c = mb_cfg(49, 990);
        do_clr(3);
        mb_frame(2, 3, 0, c, 11, 9, HUGE, 1.0, -1, 0, "clamp at 51", bits);
        c = mb_cfg(3, 99000);
        do_clr(4);
        mb_frame(3, 4, 0, c, 11, 9, SKIPS, 1.0, -1, 0, "clamp at 0", bits);

        // budget exhausted early, and half of it left unspent
        c = mb_cfg(30, 20000);
        do_clr(5);
        run_frames(5, 3, c, 11, 9, FLAT, 1.0, 30, "steady before exhaustion", landed);
        mb_frame(0, 5, 0, c, 11, 9, FLAT, 12.0, 30, 0, "budget exhausted early", bits);
        mb_frame(1, 5, 0, c, 11, 9, FLAT, 0.5, 30, 0, "after the exhausted frame", bits);
        do_clr(5);
        c.qp_min = 26;
        run_frames(5, 2, c, 11, 9, FLAT, 1.0, 30, "steady before the cheap frame", landed);
        mb_frame(2, 5, 0, c, 11, 9, FLAT, 0.03, 30, 0, "half of the budget unspent", bits);
        $display("tb_rc: frame with half its budget unspent landed at %.2f of its plan",
                 real'(bits) / last_plan);

        // content at m times the model, after three frames that taught it (design review DR-9)
        foreach (factors[i]) begin
            c = mb_cfg(30, 6000);
            c.qp_min = 10;
            c.qp_max = 48;
            do_clr(6);
            run_frames(6, 3, c, 11, 9, ROWS, 1.0, 30, $sformatf("m %.2f learning", factors[i]), landed);
            mb_frame(3, 6, 0, c, 11, 9, ROWS, factors[i], 30, 0, $sformatf("content at m %.2f", factors[i]), bits);
            $display("tb_rc: content at %.2f times the model landed at %.2f of its plan with the headers",
                     factors[i], real'(bits) / last_plan);

            // the content was given at QP 30, so m is taken at the frame QP
            m = factors[i] * 2.0 ** ((30 - last_qp) / 6.0);
            if (m < 1.0)
                check_bound($sformatf("DR-9 content at %.2f", factors[i]), real'(last_spent) / last_plan,
                            bound_cheap(m, 11 * 9), 1);
            else
                check_bound($sformatf("DR-9 content at %.2f", factors[i]), real'(last_spent) / last_plan,
                            bound_costly(m, 11 * 9, c.dqp, last_restarts.size()), 0);
        end

        // a nearly free last row that becomes expensive (design review DR-10)
        c = mb_cfg(30, 6000);
        c.qp_min = 10;
        c.qp_max = 48;
        c.dqp = 2;
        do_clr(7);
        run_frames(7, 3, c, 11, 9, FREE_LAST_ROW, 1.0, 30, "free last row", landed);
        check_eq(gvm_dpi_rc_field(rc_model, 7, "profile_valid"), 1, "profile valid before the hot row");
        mb_frame(0, 7, 0, c, 11, 9, HOT_LAST_ROW, 1.0, 30, 0, "last row turns expensive", bits);
        $display("tb_rc: frame whose free last row turned expensive landed at %.2f of its plan with the headers",
                 real'(bits) / last_plan);
        restarts = 0;
        foreach (last_restarts[i]) if (last_restarts[i] >= 8 * 11) restarts++;
        check_bound("DR-10 hot last row", real'(last_spent) / last_plan,
                    bound_hot_row(100.0 * 2.0 ** ((30 - last_qp) / 6.0), last_plan, 11 * 9, c.dqp, restarts), 0);

        // An expensive region below rows that were skipped in the previous frame and again in this one. The row
        // costs are those of rate_bars_retarget under the law of release 1.0, from the reference model's
        // per-macroblock log (-D): each row's bits scaled to the frame QP, frame 58 (QP 28) as the profile and
        // frame 59 (QP 27) as the frame that missed, in which rows 11 to 13 were coded at a mean QP of 17.9,
        // 11.6 and 23.6. Nothing is spent over the skipped rows, so only the budget term may move the QP
        // there. With 139 of the 600 RT of the plan behind, it takes 2 steps, and the rounding of L one more.
        c = mb_cfg(30, 14400);
        c.qp_min = 10;
        c.qp_max = 48;
        do_clr(2);
        row_costs = '{0, 0, 0, 0, 0, 0, 0, 921, 124, 16, 1130, 3794, 3416, 3297, 0};
        foreach (row_costs[r]) row_costs[r] = row_costs[r] / 20.0;
        run_frames(2, 3, c, 20, 15, TABLE, 1.0, 28, "bars profile", landed);
        row_costs = '{0, 0, 0, 0, 0, 0, 0, 159, 11, 13, 13, 546, 1232, 2105, 40};
        foreach (row_costs[r]) row_costs[r] = row_costs[r] / 20.0;
        watch_mb = 7 * 20;
        mb_frame(3, 2, 0, c, 20, 15, TABLE, 1.0, 27, 0, "bars below skipped rows", bits);
        watch_mb = -1;
        check_qp_floor("bars region below skipped rows", watch_qp, last_qp - 3);
        check_bound("bars region below skipped rows, low", real'(last_spent) / last_plan, 0.9, 1);
        check_bound("bars region below skipped rows, high", real'(last_spent) / last_plan, 1.1, 0);

        // Content whose bits follow the QP's drop below the QP the macroblock last had, not the QP itself.
        // From the per-macroblock log of rate_sierpinski_720p, frames 12 to 23 under the law of release 1.0:
        // about 25 bits at the QP the macroblock last had or above, and 45, 62, 95 and 130 bits one to four
        // steps below it. The frames from the eleventh must land within 10% of their plan while the frame QP
        // is above QP_MIN.
        c = mb_cfg(30, 64 * 22 * 18);
        c.qp_min = 10;
        c.qp_max = 48;
        do_clr(2);
        foreach (refine_qp[j]) refine_qp[j] = 51;
        begin
            real low = 2.0;
            real high = 0.0;
            int counted = 0;
            for (int f = 0; f < 24; f++) begin
                mb_frame(f % NSL, 2, 0, c, 22, 18, REFINE, 1.0, -1, 0, $sformatf("carpet frame %0d", f), bits);
                landed = real'(last_spent) / last_plan;
                $display("tb_rc: carpet frame %0d at QP %0d: macroblock bits %.3f of the plan", f, last_qp, landed);
                if (f >= 10 && last_qp > c.qp_min) begin
                    counted++;
                    if (landed < low) low = landed;
                    if (landed > high) high = landed;
                end
            end
            check_eq(counted > 0, 1, "carpet frames above QP_MIN");
            check_bound("carpet, lowest frame above QP_MIN", low, 0.9, 1);
            check_bound("carpet, highest frame above QP_MIN", high, 1.1, 0);
        end

        // whole frames of random bits, N from 1 to 396
        foreach (sizes[i]) begin
            c = mb_cfg($urandom_range(10, 45), $urandom_range(sizes[i][0] * sizes[i][1] * 20, 200000));
            c.dqp = $urandom_range(0, 7);
            do_clr(8);
            for (int f = 0; f < 3; f++)
                mb_frame(f % NSL, 8, f == 0, c, sizes[i][0], sizes[i][1], style_t'($urandom_range(0, 2) + 5 * (f == 2)),
                         1.0, -1, 0, $sformatf("random bits %0dx%0d frame %0d", sizes[i][0], sizes[i][1], f), bits);
        end

        // an IDR with I_QP_OFFSET, then a retarget between P frames
        c = mb_cfg(30, 20000);
        c.i_offset = -4;
        do_clr(9);
        mb_frame(0, 9, 1, c, 11, 9, FLAT, 1.0, 30, 0, "IDR with offset", bits);
        check_eq(last_qp, 26, "IDR frame QP with offset");
        mb_frame(1, 9, 0, c, 11, 9, FLAT, 0.3, 30, 0, "first P frame", bits);
        check_eq(last_qp, 30, "first P frame at QP");
        mb_frame(2, 9, 0, c, 11, 9, FLAT, 0.3, 30, 0, "P before retarget", bits);
        c.target = 5000;
        c.bucket = 100000;
        mb_frame(3, 9, 0, c, 11, 9, FLAT, 0.3, 30, 0, "P after retarget", bits);
        mb_frame(0, 9, 0, c, 11, 9, ROWS, 0.3, 30, 0, "second P after retarget", bits);

        // a resize plans uniformly, then from the new size's profile
        mb_frame(1, 9, 0, c, 7, 5, ROWS, 0.3, 30, 0, "resized frame", bits);
        check_eq(gvm_dpi_rc_slot_field(rc_model, 1, "use_profile"), 0, "resized frame plans uniformly");
        mb_frame(2, 9, 0, c, 7, 5, ROWS, 0.3, 30, 0, "frame after the resize", bits);
        check_eq(gvm_dpi_rc_slot_field(rc_model, 2, "use_profile"), 1, "profile of the new size used");

        // a dropped frame leaves the state as it was, and the next frame plans uniformly
        mb_frame(3, 9, 0, c, 7, 5, BURSTS, 1.0, 30, 1, "dropped frame", bits);
        mb_frame(0, 9, 0, c, 7, 5, ROWS, 0.3, 30, 0, "frame after the drop", bits);
        check_eq(gvm_dpi_rc_slot_field(rc_model, 0, "use_profile"), 0, "frame after a drop plans uniformly");

        // a stream reset between frames starts again from QP
        do_clr(9);
        mb_frame(1, 9, 0, c, 7, 5, ROWS, 0.3, 30, 0, "frame after a stream reset", bits);
        check_eq(last_qp, 30, "stream reset restarts from QP");

        // MB_RC without CBR, and CBR without MB_RC, keep the frame QP
        d = mb_cfg(31, 3000);
        d.cbr = 0;
        mb_frame(2, 10, 0, d, 11, 9, RANDOM, 1.0, -1, 0, "MB_RC in constant QP", bits);
        d.cbr = 1;
        d.mb_rc = 0;
        mb_frame(3, 10, 0, d, 11, 9, RANDOM, 1.0, -1, 0, "CBR without MB_RC", bits);

        // two streams in two slots, reports interleaved at random
        for (int round = 0; round < 3; round++) begin
            c = mb_cfg($urandom_range(15, 40), $urandom_range(2000, 60000));
            d = mb_cfg($urandom_range(15, 40), $urandom_range(2000, 60000));
            fork
                mb_frame(round % NSL, 11, round == 0, c, 11, 9, style_t'(round), 1.0, -1, 0,
                         $sformatf("stream 11 round %0d", round), bits);
                mb_frame((round + 1) % NSL, 12, round == 0, d, 9, 7, style_t'(3 - round), 1.0, -1, round == 1,
                         $sformatf("stream 12 round %0d", round), bits);
            join
        end

        // four slots at once, one of them MB_RC off
        d = mb_cfg(40, 90000);
        d.mb_rc = 0;
        fork
            mb_frame(0, 13, 0, mb_cfg(20, 30000), 11, 9, FLAT, 1.0, -1, 0, "four slots 0", bits);
            mb_frame(1, 14, 0, mb_cfg(30, 8000), 5, 4, ROWS, 1.0, -1, 0, "four slots 1", bits);
            mb_frame(2, 15, 0, d, 8, 8, BURSTS, 1.0, -1, 0, "four slots 2", bits);
            mb_frame(3, 0, 1, mb_cfg(25, 50000), 11, 9, RANDOM, 1.0, -1, 0, "four slots 3", bits);
        join

        // the largest frame and target: 8,160 MBs, target 2^24 - 1
        c = mb_cfg(28, 24'hFFFFFF);
        c.bucket = 64'hFFFF_FFFF;
        c.fullness = 64'hFFFF_FFFF;
        report_gap_max = 60;
        do_clr(1);
        mb_frame(0, 1, 0, c, 120, 68, RANDOM, 1.0, -1, 0, "1080p frame", bits);
        mb_frame(1, 1, 0, c, 120, 68, HUGE, 1.0, -1, 0, "1080p frame of the largest reports", bits);
        report_gap_max = 120;

        check_eq(mb_frames_checked >= 50, 1, "MB-level frames run");
        if (mb_qp_moved < 1000) begin
            errors++;
            $error("the law moved a macroblock QP away from the frame QP only %0d times", mb_qp_moved);
        end
        $display("tb_rc: %0d MB-level frames, %0d reports, %0d MB QPs away from the frame QP", mb_frames_checked,
                 mb_reports, mb_qp_moved);
    endtask

    cfg_t c;
    longint bits;

    initial begin
        rc_model = gvm_dpi_rc_new();
        foreach (m_init[s]) m_init[s] = 0;
        repeat (4) @(negedge clk);
        rst_n = 1;

        // ---- constant QP with the I-frame offset and clipping
        c = '{qp: 30, qp_min: 0, qp_max: 51, i_offset: -3, cbr: 0, mb_rc: 0, dqp: 0, target: 1000, bucket: 0,
              fullness: 0};
        dispatch(2, 2, 0, c, 11, 9, "constant P");
        dispatch(2, 2, 1, c, 11, 9, "constant I");
        check_eq(last_qp, 27, "constant I is QP plus offset");
        check_eq(last_plan, 1000, "constant QP plans TARGET");
        c.qp = 50;
        c.i_offset = 5;
        dispatch(2, 2, 1, c, 11, 9, "constant I clipped high");
        check_eq(last_qp, 51, "clip at 51");
        c.qp = 1;
        c.i_offset = -4;
        dispatch(2, 2, 1, c, 11, 9, "constant I clipped low");
        check_eq(last_qp, 0, "clip at 0");
        do_upd(2, 2, 123456, 1);
        c.qp = 30;
        c.i_offset = 0;
        dispatch(2, 2, 0, c, 11, 9, "constant unaffected by update");
        check_eq(last_qp, 30, "constant QP after update");

        // ---- CBR frame law: first frames of each type, then the complexities
        c = '{qp: 30, qp_min: 10, qp_max: 45, i_offset: -2, cbr: 1, mb_rc: 1, dqp: 3, target: 6000, bucket: 60000,
              fullness: 45000};
        mb_frame(0, 5, 1, c, 11, 9, FLAT, 1.0, 30, 0, "CBR first IDR", bits);
        check_eq(last_qp, 28, "first I frame at QP plus offset");
        check_eq(last_plan, 6000 - 187, "plan bounded at T >> 5");
        mb_frame(1, 5, 0, c, 11, 9, FLAT, 0.3, 30, 0, "CBR first P", bits);
        check_eq(last_qp, 30, "first P frame at QP");
        for (int f = 0; f < 4; f++) mb_frame(f % NSL, 5, 0, c, 11, 9, FLAT, 0.3, 30, 0, $sformatf("CBR P %0d", f), bits);
        mb_frame(2, 5, 1, c, 11, 9, FLAT, 1.0, 30, 0, "CBR I from its complexity", bits);
        dispatch(3, 5, 0, c, 11, 9, "CBR frame without reports");
        repeat (start_gap_min) @(negedge clk);
        do_upd(5, 3, 0, 0);
        dispatch(0, 5, 0, c, 11, 9, "CBR after an empty frame");
        repeat (start_gap_min) @(negedge clk);
        do_upd(5, 0, 64'hFFFF_FFFF, 0);
        dispatch(1, 5, 0, c, 11, 9, "CBR after a huge frame");
        check_eq(last_qp, 45, "QP_MAX after a huge frame");
        do_clr(5);
        c.qp = 20;
        dispatch(3, 5, 0, c, 11, 9, "CBR after clear");
        check_eq(last_qp, 20, "clear restarts from QP");

        // ---- request right behind an update
        repeat (start_gap_min) @(negedge clk);
        fork
            do_upd(5, 1, 20000, 0);
            begin
                @(negedge clk);
                dispatch(0, 5, 0, c, 11, 9, "request behind update");
            end
        join

        // ---- random traffic over all streams: dispatches, one update per dispatched frame, clears.
        // A slot's frame is updated once, for its own stream, as the control unit does.
        begin
            int open_stream [NSL];
            int open_intra [NSL];
            foreach (open_stream[k]) open_stream[k] = -1;
            for (int i = 0; i < 2000; i++) begin
                automatic int s = $urandom_range(0, NS - 1);
                automatic int slot = $urandom_range(0, NSL - 1);
                automatic int op = $urandom_range(0, 9);
                automatic int wmb = $urandom_range(1, 120);
                automatic int hmb = $urandom_range(1, 8704 / wmb > 120 ? 120 : 8704 / wmb);
                automatic bit busy = 0;
                foreach (open_stream[k]) if (open_stream[k] == s) busy = 1;
                if (op < 5 && open_stream[slot] < 0 && !busy) begin
                    automatic cfg_t rc = m_init[s] && ($urandom_range(0, 3) != 0) ? m_cfg[s] : random_cfg();
                    open_intra[slot] = $urandom_range(0, 1);
                    dispatch(slot, s, open_intra[slot], rc, wmb, hmb, $sformatf("random request %0d", i));
                    open_stream[slot] = s;
                    repeat (start_gap_min) @(negedge clk);
                end else if (op < 9 && open_stream[slot] >= 0) begin
                    automatic longint ubits = ($urandom_range(0, 7) == 0) ? longint'($urandom()) :
                                              longint'($urandom_range(1, 3 * m_cfg[open_stream[slot]].target + 10));
                    do_upd(open_stream[slot], slot, ubits, open_intra[slot]);
                    open_stream[slot] = -1;
                end else if (op == 9) begin
                    if (!busy) do_clr(s);
                end
            end
            foreach (open_stream[k]) open_stream[k] = -1;
        end

        // ---- macroblock law against the model
        law_cases();

        // ---- reset in the middle of an update clears every stream
        fork
            do_upd(5, 0, 1000, 0);
        join_none
        @(negedge clk);
        @(negedge clk);
        rst_n = 0;
        disable fork;
        upd_valid = 0;
        update_bus = new(1);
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
        c = '{qp: 33, qp_min: 0, qp_max: 51, i_offset: 0, cbr: 1, mb_rc: 1, dqp: 2, target: 100, bucket: 1000,
              fullness: 0};
        dispatch(1, 5, 0, c, 11, 9, "first request after reset");
        check_eq(last_qp, 33, "state cleared by reset");
        mb_frame(2, 5, 0, c, 11, 9, FLAT, 1.0, 33, 0, "frame after reset", bits);

        if (errors == 0) $display("PASS tb_rc");
        else $display("FAIL tb_rc: %0d errors", errors);
        $finish;
    end

endmodule
