// Unit test of gv_rate_cabac against the reference model's estimator
`timescale 1ns / 1ps

module tb_cabacrate;
    import gvm_dpi_pkg::*;

    localparam TAG_W      = 8;
    localparam WATCHDOG   = 2000;
    localparam MAX_CYCLES = 400000;
    localparam SLOTS      = 44;
    localparam LATENCY    = 7;        // cycles from a block taken into an empty lane to m_valid, after its chunks

    // BLOCK STYLES
    localparam STYLE_ZERO     = 0;
    localparam STYLE_ONE      = 1;
    localparam STYLE_HEAVY    = 2;    // sixteen levels of 15 and more
    localparam STYLE_TRAILING = 3;
    localparam STYLE_NEGATIVE = 4;
    localparam STYLE_SPARSE   = 5;
    localparam STYLE_DENSE    = 6;
    localparam STYLE_HELD     = 7;
    localparam STYLES         = 8;

    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1 clk = ~clk;

    // DUT PORTS
    reg                s_valid = 1'b0;
    wire               s_ready;
    reg  [TAG_W-1:0]   s_tag = '0;
    reg  [2:0]         s_cat = 3'd0;
    reg  [255:0]       s_levels = '0;
    reg                s_cbf_a = 1'b0;
    reg                s_cbf_b = 1'b0;
    reg                s_coded = 1'b0;
    reg                s_chain = 1'b0;
    reg  [307:0]       s_states = '0;
    reg  [31:0]        s_sig = '0;
    wire               m_valid;
    wire [TAG_W-1:0]   m_tag;
    wire [19:0]        m_rate;
    wire [307:0]       m_states;
    wire [31:0]        m_sig;
    wire [8:0]         m_ctx_bins;
    wire [8:0]         m_bypass_bins;
    wire [7:0]         m_entries;

    gv_rate_cabac #(
        .TAG_W (TAG_W)
    ) dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_valid       (s_valid),
        .s_ready       (s_ready),
        .s_tag         (s_tag),
        .s_cat         (s_cat),
        .s_levels      (s_levels),
        .s_cbf_a       (s_cbf_a),
        .s_cbf_b       (s_cbf_b),
        .s_coded       (s_coded),
        .s_chain       (s_chain),
        .s_states      (s_states),
        .s_sig         (s_sig),
        .m_valid       (m_valid),
        .m_tag         (m_tag),
        .m_rate        (m_rate),
        .m_states      (m_states),
        .m_sig         (m_sig),
        .m_ctx_bins    (m_ctx_bins),
        .m_bypass_bins (m_bypass_bins),
        .m_entries     (m_entries)
    );

    // EXPECTED RESULTS IN ISSUE ORDER
    typedef struct {
        bit [TAG_W-1:0] tag;
        int             cat;
        int             style;
        int             rate;
        int             ctx_bins;
        int             bypass_bins;
        int             entries;
        int             chunks;         // cycles of the state stage
        bit             alone;          // taken into an empty lane
        int             sig;
        int             states [SLOTS];
        int             states_in [SLOTS];
        int             levels [16];
        bit             chain;
    } expect_t;

    expect_t expected [$];

    int errors = 0;
    int cycle = 0;
    int last_progress = 0;
    int seed = 1;
    bit [TAG_W-1:0] next_tag = '0;

    // CHECK COUNTS
    int checks_rate = 0;
    int checks_states = 0;
    int checks_sig = 0;
    int checks_counts = 0;
    int checks_tag = 0;
    int checks_style [STYLES][5];
    int checks_chain = 0;
    int checks_feedback = 0;
    int checks_init = 0;
    int checks_random = 0;
    int checks_prefix14 = 0;
    int checks_back = 0;
    int checks_latency = 0;
    int checks_held_chain = 0;
    int taken_at [int];
    int outputs = 0;
    int sent = 0;

    // the model's states and signature after the last block sent, for chained blocks
    int chain_states [SLOTS];
    int chain_sig;

    // MACROBLOCK FIGURES
    int mb_start;
    int mb_end;
    int mb_entries;
    int mb_style;

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle - last_progress > WATCHDOG) begin
            $fatal(1, "tb_cabacrate: no result for %0d cycles with %0d blocks owed", WATCHDOG, expected.size());
        end
        if (cycle > MAX_CYCLES) begin
            $fatal(1, "tb_cabacrate: still running after %0d cycles", MAX_CYCLES);
        end
    end

    always @(posedge clk) begin
        if (rst_n && s_valid && s_ready) taken_at[s_tag] = cycle;
    end

    // OUTPUT MONITOR
    always @(posedge clk) begin
        if (rst_n && m_valid) begin
            expect_t e;
            last_progress <= cycle;
            outputs++;
            mb_end = cycle;
            mb_entries += m_entries;
            if (expected.size() == 0) begin
                errors++;
                $error("tb_cabacrate: result with tag %0d and nothing owed", m_tag);
            end else begin
                automatic bit wrong_states = 0;
                e = expected.pop_front();
                checks_tag++;
                if (m_tag !== e.tag) begin
                    errors++;
                    $error("tb_cabacrate: tag %0d, expected %0d", m_tag, e.tag);
                end
                checks_rate++;
                if (m_rate !== 20'(e.rate)) begin
                    errors++;
                    $error("tb_cabacrate: tag %0d cat %0d style %0d rate %0d, model %0d", e.tag, e.cat, e.style, m_rate, e.rate);
                end
                checks_counts++;
                if (m_ctx_bins !== 9'(e.ctx_bins) || m_bypass_bins !== 9'(e.bypass_bins) || m_entries !== 8'(e.entries)) begin
                    errors++;
                    $error("tb_cabacrate: tag %0d cat %0d style %0d bins %0d/%0d entries %0d, model %0d/%0d entries %0d",
                           e.tag, e.cat, e.style, m_ctx_bins, m_bypass_bins, m_entries, e.ctx_bins, e.bypass_bins, e.entries);
                end
                checks_sig++;
                if (m_sig !== 32'(e.sig)) begin
                    errors++;
                    $error("tb_cabacrate: tag %0d cat %0d style %0d signature %08x, model %08x", e.tag, e.cat, e.style, m_sig, e.sig);
                end
                checks_states++;
                for (int s = 0; s < SLOTS; s++) begin
                    if (m_states[7*s +: 7] !== 7'(e.states[s])) wrong_states = 1;
                end
                if (wrong_states) begin
                    errors++;
                    $error("tb_cabacrate: tag %0d cat %0d style %0d chained %0d states differ from the model", e.tag, e.cat, e.style, e.chain);
                    for (int s = 0; s < SLOTS; s++) begin
                        if (m_states[7*s +: 7] !== 7'(e.states[s])) begin
                            $display("  slot %0d: from %0d, lane %0d, model %0d", s, e.states_in[s], m_states[7*s +: 7], e.states[s]);
                        end
                    end
                    for (int i = 0; i < 16; i++) $display("  level %0d: %0d", i, e.levels[i]);
                end
                if (e.alone) begin
                    checks_latency++;
                    if (cycle - taken_at[e.tag] != e.chunks + LATENCY) begin
                        errors++;
                        $error("tb_cabacrate: tag %0d of %0d state cycles took %0d cycles", e.tag, e.chunks, cycle - taken_at[e.tag]);
                    end
                end
                checks_style[e.style][e.cat]++;
                if (e.bypass_bins > 16 && e.style == STYLE_HEAVY) checks_prefix14++;
            end
        end
    end

    // STIMULUS
    function automatic int max_coeff(input int cat);
        case (cat)
            1, 4:    return 15;
            3:       return 4;
            default: return 16;
        endcase
    endfunction

    // entry of scan position p of the block
    function automatic int entry_of(input int cat, input int p);
        return max_coeff(cat) == 15 ? p + 1 : p;
    endfunction

    function automatic int magnitude(input int limit);
        int r = $urandom_range(0, 99);
        if (r < 55) return 1;
        if (r < 75) return $urandom_range(2, 4);
        if (r < 88) return $urandom_range(5, 14);
        if (r < 96) return $urandom_range(15, 40);
        return $urandom_range(41, limit);
    endfunction

    function automatic int signed_level(input int size);
        if (size == 32768) return -32768;
        return $urandom_range(0, 1) ? -size : size;
    endfunction

    // Entries outside the block are filled with noise, which the lane must ignore
    task automatic make_levels(input int cat, input int style, output int levels [16]);
        int n = max_coeff(cat);
        for (int i = 0; i < 16; i++) levels[i] = 0;
        if (style != STYLE_HELD) begin
            for (int i = 0; i < 16; i++) begin
                if ((n == 15 && i == 0) || (n == 4 && i >= 4)) levels[i] = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 65535) - 32768;
            end
        end
        case (style)
            STYLE_ONE: begin
                int p = $urandom_range(0, 2) == 0 ? n - 1 : $urandom_range(0, n - 1);
                int pick = $urandom_range(0, 9);
                int size = pick == 0 ? 32768 : (pick == 1 ? 32767 : (pick < 4 ? $urandom_range(13, 16) : magnitude(3000)));
                levels[entry_of(cat, p)] = signed_level(size);
            end
            STYLE_HEAVY: begin
                for (int p = 0; p < n; p++) begin
                    int pick = $urandom_range(0, 5);
                    int size = pick == 0 ? 15 : (pick == 1 ? $urandom_range(16, 30) : (pick == 2 ? $urandom_range(31, 32768)
                                                                                         : $urandom_range(15, 300)));
                    levels[entry_of(cat, p)] = signed_level(size);
                end
            end
            STYLE_TRAILING: begin
                int last = $urandom_range(0, n - 1);
                int ones = $urandom_range(1, 4);
                for (int p = 0; p <= last; p++) begin
                    if (p > last - ones) levels[entry_of(cat, p)] = signed_level(1);
                    else if ($urandom_range(0, 2) == 0) levels[entry_of(cat, p)] = signed_level(magnitude(60));
                end
            end
            STYLE_NEGATIVE: begin
                for (int p = 0; p < n; p++) begin
                    if ($urandom_range(0, 2) == 0) levels[entry_of(cat, p)] = -$urandom_range(14, 32768);
                end
                levels[entry_of(cat, $urandom_range(0, n - 1))] = -32768;
            end
            STYLE_SPARSE: begin
                int chance = $urandom_range(5, 60);
                for (int p = 0; p < n; p++) begin
                    if ($urandom_range(0, 99) < chance) levels[entry_of(cat, p)] = signed_level(magnitude(2047));
                end
            end
            STYLE_DENSE: begin
                for (int p = 0; p < n; p++) levels[entry_of(cat, p)] = signed_level($urandom_range(1, 4));
            end
            default: ;
        endcase
    endtask

    task automatic random_states(output int states [SLOTS]);
        int extreme = $urandom_range(0, 3);
        for (int s = 0; s < SLOTS; s++) begin
            int st = $urandom_range(0, 62);
            if (extreme == 0 && $urandom_range(0, 1)) st = $urandom_range(0, 1) ? 62 : $urandom_range(0, 3);
            states[s] = (st << 1) | $urandom_range(0, 1);
        end
    endtask

    task automatic init_states(input int cat, output int states [SLOTS]);
        int is_p = $urandom_range(0, 1);
        gvm_dpi_cabac_init(cat, $urandom_range(0, 51), is_p, is_p ? $urandom_range(0, 2) : 0, states);
    endtask

    // One block: the model's result is queued, then the block is offered until taken
    // cycles of the state stage: four bins of the flag and significance map, and of each level's
    // context-coded bins, a cycle
    function automatic int chunks(input int cat, input int levels [16], input bit coded);
        int n = max_coeff(cat), last = -1, map = 0, total = 0;
        if (!coded) return 1;
        for (int p = 0; p < n; p++) if (levels[entry_of(cat, p)] != 0) last = p;
        for (int p = 0; p <= last && p < n - 1; p++) map += (levels[entry_of(cat, p)] != 0) ? 2 : 1;
        total = (1 + map + 3) / 4;
        for (int p = 0; p <= last; p++) begin
            int size = levels[entry_of(cat, p)] < 0 ? -levels[entry_of(cat, p)] : levels[entry_of(cat, p)];
            if (size != 0) total += ((size - 1 < 13 ? size : 14) + 3) / 4;
        end
        return total;
    endfunction

    task automatic send(input int cat, input int style, input int levels [16], input bit chain,
                        input int states [SLOTS], input int sig, input int gap, input bit alone = 0);
        expect_t e;
        int cbf_inc = $urandom_range(0, 3);
        int model_states [SLOTS];
        int model_sig;
        bit coded = style != STYLE_HELD;

        model_states = chain ? chain_states : states;
        model_sig    = chain ? chain_sig : sig;
        e.states_in  = model_states;
        e.levels     = levels;
        e.chain      = chain;
        gvm_dpi_cabac_block(cat, levels, cbf_inc, coded, model_states, model_sig, e.rate, e.ctx_bins,
                            e.bypass_bins, e.entries);
        e.tag   = next_tag;
        e.chunks = chunks(cat, levels, coded);
        e.alone = alone;
        e.cat   = cat;
        e.style = style;
        e.sig   = model_sig;
        e.states = model_states;
        chain_states = model_states;
        chain_sig    = model_sig;
        expected.push_back(e);
        if (chain) checks_chain++;

        if (gap != 0) begin
            idle();
            repeat (gap) @(posedge clk);
        end
        s_valid <= 1'b1;
        s_tag   <= next_tag;
        s_cat   <= 3'(cat);
        s_cbf_a <= cbf_inc[0];
        s_cbf_b <= cbf_inc[1];
        s_coded <= coded;
        s_chain <= chain;
        s_sig   <= chain ? $urandom() : 32'(sig);
        for (int i = 0; i < 16; i++) s_levels[16*i +: 16] <= 16'(levels[i]);
        for (int s = 0; s < SLOTS; s++) s_states[7*s +: 7] <= chain ? 7'(2 * $urandom_range(0, 62)) : 7'(states[s]);
        // s_ready does not depend on s_valid, so it is read in the middle of the cycle
        do @(negedge clk); while (!s_ready);
        @(posedge clk);
        next_tag++;
        sent++;
    endtask

    // s_valid stays up after a block is taken, so that a block sent in the same step follows at once.
    // Lowering it and raising it again in one step lost blocks in Verilator.
    task automatic idle();
        s_valid <= 1'b0;
        s_chain <= 1'b0;
    endtask

    task automatic wait_idle();
        idle();
        while (expected.size() != 0) @(posedge clk);
    endtask

    // a run of blocks on one category, chained inside the lane from the second on
    task automatic chain_run(input int cat, input int count, input bit from_init, input int max_gap);
        int levels [16];
        int states [SLOTS];
        if (from_init) init_states(cat, states); else random_states(states);
        for (int b = 0; b < count; b++) begin
            int style = $urandom_range(0, STYLES - 1);
            make_levels(cat, style, levels);
            send(cat, style, levels, b != 0, states, $urandom(), $urandom_range(0, max_gap));
        end
    endtask

    // a chained block after held blocks and a pause, when the lane is idle
    task automatic held_then_chain(input int cat);
        int levels [16];
        int states [SLOTS];
        random_states(states);
        make_levels(cat, STYLE_DENSE, levels);
        send(cat, STYLE_DENSE, levels, 0, states, $urandom(), 0);
        for (int b = 0; b < 3; b++) begin
            make_levels(cat, STYLE_HELD, levels);
            send(cat, STYLE_HELD, levels, 1, states, 0, b == 2 ? $urandom_range(1, 12) : 0);
        end
        make_levels(cat, STYLE_HEAVY, levels);
        send(cat, STYLE_HEAVY, levels, 1, states, 0, $urandom_range(1, 12));
        checks_held_chain++;
    endtask

    // a run that feeds each result's states back as the next block's input, as mode decision does
    task automatic feedback_run(input int cat, input int count);
        int levels [16];
        int states [SLOTS];
        int sig = $urandom();
        init_states(cat, states);
        for (int b = 0; b < count; b++) begin
            int style = $urandom_range(0, STYLES - 1);
            make_levels(cat, style, levels);
            send(cat, style, levels, 0, states, sig, 0, 1);
            idle();
            do @(negedge clk); while (!m_valid);
            for (int s = 0; s < SLOTS; s++) states[s] = m_states[7*s +: 7];
            sig = m_sig;
            checks_feedback++;
            @(posedge clk);
        end
        wait_idle();
    endtask

    // Cycles of one candidate's residual on one lane: sixteen luma blocks, chroma DC and AC,
    // each category chained in the lane
    // the levels of one macroblock's blocks: luma 0 to 15, Intra 16x16 DC 16, chroma DC 17 and 18,
    // chroma AC 19 to 26
    int mb_levels [27][16];

    function automatic int mb_block(input int cat, input int b);
        case (cat)
            0:       return 16;
            3:       return 17 + b;
            4:       return 19 + b;
            default: return b;
        endcase
    endfunction

    task automatic macroblock(input bit intra16, input int groups, output int cycles, output int entries);
        int states [SLOTS];
        int cats [4];
        int counts [4];
        int n = 0;
        wait_idle();
        repeat (4) @(posedge clk);
        if (groups != 2) begin
            if (intra16) begin
                cats[n] = 0; counts[n] = 1; n++;
                cats[n] = 1; counts[n] = 16; n++;
            end else begin
                cats[n] = 2; counts[n] = 16; n++;
            end
        end
        if (groups != 1) begin
            cats[n] = 3; counts[n] = 2; n++;
            cats[n] = 4; counts[n] = 8; n++;
        end
        mb_entries = 0;
        mb_start = cycle;
        for (int g = 0; g < n; g++) begin
            init_states(cats[g], states);
            for (int b = 0; b < counts[g]; b++) begin
                send(cats[g], mb_style, mb_levels[mb_block(cats[g], b)], b != 0, states, $urandom(), 0);
            end
        end
        wait_idle();
        cycles  = mb_end - mb_start + 1;
        entries = mb_entries;
    endtask

    // the same blocks on one lane, then the luma and the chroma blocks each on their own
    task automatic report_macroblock(input string name, input int style, input bit intra16);
        int all_cycles, all_entries, luma_cycles, luma_entries, chroma_cycles, chroma_entries;
        int levels [16];
        mb_style = style;
        for (int b = 0; b < 27; b++) begin
            make_levels(b == 16 ? 0 : (b < 16 ? (intra16 ? 1 : 2) : (b < 19 ? 3 : 4)), style, levels);
            mb_levels[b] = levels;
        end
        macroblock(intra16, 0, all_cycles, all_entries);
        macroblock(intra16, 1, luma_cycles, luma_entries);
        macroblock(intra16, 2, chroma_cycles, chroma_entries);
        if (luma_entries + chroma_entries != all_entries) begin
            errors++;
            $error("tb_cabacrate: macroblock %s gave %0d entries, its parts %0d and %0d", name, all_entries, luma_entries, chroma_entries);
        end
        $display("tb_cabacrate: macroblock %s, one lane %4d cycles, luma lane %4d and chroma lane %4d cycles, residual entries %4d",
                 name, all_cycles, luma_cycles, chroma_cycles, all_entries);
    endtask

    initial begin
        int levels [16];
        int states [SLOTS];
        automatic int missing = 0;

        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        for (int s = 0; s < SLOTS; s++) chain_states[s] = 0;
        chain_sig = 0;

        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        repeat (2) @(posedge clk);

        // DIRECTED: every style of every category from random and initialized states
        for (int cat = 0; cat < 5; cat++) begin
            for (int style = 0; style < STYLES; style++) begin
                for (int n = 0; n < 12; n++) begin
                    if (n & 1) begin
                        init_states(cat, states);
                        checks_init++;
                    end else begin
                        random_states(states);
                    end
                    make_levels(cat, style, levels);
                    send(cat, style, levels, 0, states, $urandom(), n < 4 ? 0 : $urandom_range(0, 3));
                end
            end
        end
        wait_idle();

        // BACK TO BACK: blocks on every cycle, each category chained in the lane
        for (int r = 0; r < 40; r++) begin
            chain_run($urandom_range(0, 4), $urandom_range(2, 17), $urandom_range(0, 1), r < 20 ? 0 : 2);
            checks_back++;
        end
        for (int r = 0; r < 20; r++) held_then_chain(r % 5);
        wait_idle();

        // FEEDBACK: states returned and sent again
        for (int cat = 0; cat < 5; cat++) feedback_run(cat, 16);

        // RANDOM
        for (int n = 0; n < 3000; n++) begin
            automatic int cat = $urandom_range(0, 4);
            automatic int style = $urandom_range(0, STYLES - 1);
            if ($urandom_range(0, 1)) random_states(states); else init_states(cat, states);
            make_levels(cat, style, levels);
            send(cat, style, levels, 0, states, $urandom(), $urandom_range(0, 1) ? 0 : $urandom_range(0, 6));
            checks_random++;
        end
        wait_idle();

        // MACROBLOCK CYCLES
        report_macroblock("zero", STYLE_ZERO, 0);
        report_macroblock("trailing", STYLE_TRAILING, 0);
        report_macroblock("sparse", STYLE_SPARSE, 0);
        report_macroblock("dense", STYLE_DENSE, 0);
        report_macroblock("heavy", STYLE_HEAVY, 0);
        report_macroblock("i16-dense", STYLE_DENSE, 1);
        repeat (20) @(posedge clk);

        // COVERAGE OF THE PLAN
        for (int style = 0; style < STYLES; style++) begin
            for (int cat = 0; cat < 5; cat++) begin
                if (checks_style[style][cat] < 6) begin
                    missing++;
                    $error("tb_cabacrate: style %0d of category %0d checked %0d times", style, cat, checks_style[style][cat]);
                end
            end
        end
        if (checks_latency < 80 || checks_held_chain < 20 || checks_prefix14 == 0 || checks_chain < 100 || checks_feedback < 80 || checks_init < 100 ||
            checks_random < 3000 || checks_back < 40) begin
            missing++;
            $error("tb_cabacrate: a part of the plan did not run");
        end
        if (outputs != sent || expected.size() != 0) begin
            missing++;
            $error("tb_cabacrate: %0d blocks sent, %0d results", sent, outputs);
        end

        $display("tb_cabacrate: %0d blocks, checks: rate %0d, states %0d, signature %0d, counts %0d, tag %0d",
                 sent, checks_rate, checks_states, checks_sig, checks_counts, checks_tag);
        $display("tb_cabacrate: chained %0d, fed back %0d, latency %0d, from initialized states %0d, heavy with a suffix %0d",
                 checks_chain, checks_feedback, checks_latency, checks_init, checks_prefix14);
        if (dut.u_gv_rate_cabac_chk.failures != 0) begin
            errors++;
            $error("tb_cabacrate: %0d checker assertions failed", dut.u_gv_rate_cabac_chk.failures);
        end
        if (errors == 0 && missing == 0) begin
            $display("PASS tb_cabacrate");
        end else begin
            $display("FAIL tb_cabacrate: %0d errors, %0d parts missing", errors, missing);
        end
        $finish;
    end

endmodule
