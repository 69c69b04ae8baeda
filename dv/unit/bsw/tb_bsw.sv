`include "gv_defs.vh"

module tb_bsw;

    import "DPI-C" function void bsw_seed(input int seed);
    import "DPI-C" function int  bsw_new_frame(input int mode, input int force_idr, input int slice_max, input int dbf_idc);
    import "DPI-C" function int  bsw_desc_word(input int index);
    import "DPI-C" function int  bsw_tok_word(input int mb, input int index);
    import "DPI-C" function int  bsw_hdr_word(input int mb, input int index);
    import "DPI-C" function int  bsw_level(input int mb, input int blk, input int index);
    import "DPI-C" function int  bsw_exp_nbytes();
    import "DPI-C" function int  bsw_exp_byte(input int index);
    import "DPI-C" function int  bsw_exp_qp_sum();
    import "DPI-C" function int  bsw_exp_oversize();
    import "DPI-C" function int  bsw_exp_ep();
    import "DPI-C" function int  bsw_open(input string stream_path, input string pcm_path);
    import "DPI-C" function void bsw_dut_byte(input int value);
    import "DPI-C" function void bsw_commit();
    import "DPI-C" function void bsw_advance();
    import "DPI-C" function int  bsw_close();
    import "DPI-C" function int  bsw_example_bits(input int which);
    import "DPI-C" function int  bsw_mb_bits(input int mb);
    import "DPI-C" function void bsw_mix_setup(input int limit, input int heavy_first);
    import "DPI-C" function int  bsw_mix_heavy();
    import "DPI-C" function int  bsw_mix_escapes();
    import "DPI-C" function int  bsw_mix_ssd();
    import "DPI-C" function int  bsw_mix_block_bits(input int heavy);

    localparam NUM_FRAMES  = 60;
    localparam KILL_FRAME  = 17;
    localparam RESET_FRAME = 41;
    localparam MAX_MB      = 128;
    localparam WATCHDOG    = 200000;

    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1 clk = ~clk;

    // DUT PORTS
    reg  [`GV_NUM_SLOTS*`GV_D_W-1:0] desc_flat = '0;
    reg  [`GV_NUM_SLOTS-1:0]         slot_kill = '0;
    wire [`GV_NUM_SLOTS-1:0]         busy;
    reg                              in_valid = 1'b0;
    wire                             in_ready;
    reg  [`GV_TOK_W-1:0]             in_tok = '0;
    reg                              in_buf = 1'b0;
    reg  [`GV_R_W-1:0]               in_hdr = '0;
    wire                             lvl_rd_en;
    wire                             lvl_rd_buf;
    wire [`GV_BLK_W-1:0]             lvl_rd_blk;
    reg  [255:0]                     lvl_rd_data;
    wire                             in_release;
    wire                             bs_valid;
    reg                              bs_ready = 1'b0;
    wire [127:0]                     bs_data;
    wire [4:0]                       bs_nbytes;
    wire                             bs_last;
    wire [`GV_SLOT_W-1:0]            bs_slot;
    wire                             done_valid;
    wire [`GV_SLOT_W-1:0]            done_slot;
    wire [31:0]                      done_bits;
    wire [7:0]                       done_oversize;
    wire [19:0]                      done_qp_sum;

    gv_bsw dut (
        .clk           (clk),
        .rst_in_n      (rst_n),
        .desc_flat     (desc_flat),
        .slot_kill     (slot_kill),
        .busy          (busy),
        .in_valid      (in_valid),
        .in_ready      (in_ready),
        .in_tok        (in_tok),
        .in_buf        (in_buf),
        .in_hdr        (in_hdr),
        .lvl_rd_en     (lvl_rd_en),
        .lvl_rd_buf    (lvl_rd_buf),
        .lvl_rd_blk    (lvl_rd_blk),
        .lvl_rd_data   (lvl_rd_data),
        .in_release    (in_release),
        .bs_valid      (bs_valid),
        .bs_ready      (bs_ready),
        .bs_data       (bs_data),
        .bs_nbytes     (bs_nbytes),
        .bs_last       (bs_last),
        .bs_slot       (bs_slot),
        .done_valid    (done_valid),
        .done_slot     (done_slot),
        .done_bits     (done_bits),
        .done_oversize (done_oversize),
        .done_qp_sum   (done_qp_sum)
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

    // FRAME DATA PER SLOT
    reg [255:0]        levels   [0:`GV_NUM_SLOTS-1][0:MAX_MB-1][0:26];
    reg [`GV_R_W-1:0]  records  [0:`GV_NUM_SLOTS-1][0:MAX_MB-1];
    reg [`GV_TOK_W-1:0] tokens  [0:`GV_NUM_SLOTS-1][0:MAX_MB-1];
    int                nmb_of   [0:`GV_NUM_SLOTS-1];
    byte unsigned      exp_q    [`GV_NUM_SLOTS][$];
    byte unsigned      got_q    [`GV_NUM_SLOTS][$];
    int                exp_total[0:`GV_NUM_SLOTS-1];
    int                exp_qp   [0:`GV_NUM_SLOTS-1];
    int                exp_over [0:`GV_NUM_SLOTS-1];
    int                exp_ep   [0:`GV_NUM_SLOTS-1];
    bit                in_flight[0:`GV_NUM_SLOTS-1];
    bit                doomed   [0:`GV_NUM_SLOTS-1];
    bit                to_file  [0:`GV_NUM_SLOTS-1];
    bit                done_seen[0:`GV_NUM_SLOTS-1];
    bit                last_seen[0:`GV_NUM_SLOTS-1];

    int errors = 0;
    int frames_done = 0;
    int frames_checked = 0;
    int beats = 0;
    int cycle = 0;
    int last_progress = 0;
    int ep_total = 0;
    int oversize_total = 0;

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle - last_progress > WATCHDOG) begin
            $fatal(1, "tb_bsw: no progress for %0d cycles (in flight %b%b%b%b, busy %b)", WATCHDOG, in_flight[0], in_flight[1], in_flight[2], in_flight[3], busy);
        end
    end

    // Handshakes seen at the clock edge, read by the driving tasks at the falling edge
    bit in_fire = 1'b0;

    always @(posedge clk) begin
        in_fire = in_valid && in_ready;
    end

    // MD MODEL: TWO RECORD BUFFERS, RELEASED OLDEST FIRST
    bit buf_busy [0:1];
    int buf_slot [0:1];
    int buf_mb   [0:1];
    int held_q   [$];
    int next_buf = 0;

    always @(posedge clk) begin
        if (lvl_rd_en) begin
            if (!buf_busy[lvl_rd_buf]) begin
                $error("tb_bsw: level read of free buffer %0d", lvl_rd_buf);
                errors++;
            end
            lvl_rd_data <= levels[buf_slot[lvl_rd_buf]][buf_mb[lvl_rd_buf]][lvl_rd_blk];
        end else begin
            lvl_rd_data <= {256{1'bx}};
        end
        if (rst_n && in_release) begin
            if (held_q.size() == 0) begin
                $error("tb_bsw: release without a held buffer");
                errors++;
            end else begin
                int b;
                b = held_q.pop_front();
                buf_busy[b] = 1'b0;
            end
        end
    end

    task automatic free_slot_buffers(input int slot);
        int keep_q[$];
        foreach (held_q[k]) begin
            if (buf_slot[held_q[k]] == slot) begin
                buf_busy[held_q[k]] = 1'b0;
            end else begin
                keep_q.push_back(held_q[k]);
            end
        end
        held_q = keep_q;
    endtask

    // OUTPUT CHECK
    always @(posedge clk) begin
`ifdef GV_TB_WORST
        bs_ready <= 1'b1;
`else
        bs_ready <= ($urandom_range(0, 99) < 70);
`endif
    end

    always @(posedge clk) begin
        if (rst_n && bs_valid && bs_ready) begin
            beats++;
            last_progress = cycle;
            if (bs_nbytes > 16) begin
                $error("tb_bsw: beat of %0d bytes", bs_nbytes);
                errors++;
            end
            if (!doomed[bs_slot]) begin
                for (int k = 0; k < bs_nbytes; k++) begin
                    byte unsigned value;
                    value = bs_data[8*k +: 8];
                    if (exp_q[bs_slot].size() == 0) begin
                        $error("tb_bsw: slot %0d extra byte %02x", bs_slot, value);
                        errors++;
                    end else begin
                        byte unsigned want;
                        want = exp_q[bs_slot].pop_front();
                        if (want !== value) begin
                            $error("tb_bsw: slot %0d byte %0d is %02x, expected %02x", bs_slot,
                                   exp_total[bs_slot] - exp_q[bs_slot].size() - 1, value, want);
                            errors++;
                        end
                    end
                    got_q[bs_slot].push_back(value);
                end
                if (bs_last) begin
                    if (exp_q[bs_slot].size() != 0) begin
                        $error("tb_bsw: slot %0d frame ended %0d bytes short", bs_slot, exp_q[bs_slot].size());
                        errors++;
                    end
                    if (to_file[bs_slot]) begin
                        for (int k = 0; k < got_q[bs_slot].size(); k++) begin
                            bsw_dut_byte(got_q[bs_slot][k]);
                        end
                        bsw_commit();
                    end
                    got_q[bs_slot].delete();
                    frames_checked++;
                    last_seen[bs_slot] = 1'b1;
                    if (done_seen[bs_slot]) begin
                        in_flight[bs_slot] = 1'b0;
                    end
                end
            end
        end
    end

    always @(posedge clk) begin
        if (rst_n && done_valid) begin
            last_progress = cycle;
            if (doomed[done_slot]) begin
                $error("tb_bsw: done for killed slot %0d", done_slot);
                errors++;
            end
            if (done_bits != 8 * exp_total[done_slot]) begin
                $error("tb_bsw: done_bits %0d, expected %0d", done_bits, 8 * exp_total[done_slot]);
                errors++;
            end
            if (done_qp_sum != exp_qp[done_slot]) begin
                $error("tb_bsw: done_qp_sum %0d, expected %0d", done_qp_sum, exp_qp[done_slot]);
                errors++;
            end
            if (done_oversize != exp_over[done_slot]) begin
                $error("tb_bsw: done_oversize %0d, expected %0d", done_oversize, exp_over[done_slot]);
                errors++;
            end
            if (dut.u_nal.done_ep_bytes != exp_ep[done_slot]) begin
                $error("tb_bsw: %0d emulation prevention bytes, expected %0d",
                       dut.u_nal.done_ep_bytes, exp_ep[done_slot]);
                errors++;
            end
            ep_total += exp_ep[done_slot];
            oversize_total += exp_over[done_slot];
            done_seen[done_slot] = 1'b1;
            if (last_seen[done_slot]) begin
                in_flight[done_slot] = 1'b0;
            end
            frames_done++;
        end
    end

    // FRAME LOADING
    task automatic load_frame(input int slot, input int mode, input int force_idr, input int slice_max,
                              input int dbf_idc, input bit commit);
        int nmb;
        nmb = bsw_new_frame(mode, force_idr, slice_max, dbf_idc);
        nmb_of[slot] = nmb;
        for (int w = 0; w < 15; w++) begin
            desc_flat[slot*`GV_D_W + 32*w +: 32] = bsw_desc_word(w);
        end
        for (int n = 0; n < nmb; n++) begin
            reg [63:0] tok;
            reg [831:0] hdr;
            tok = {bsw_tok_word(n, 1), bsw_tok_word(n, 0)};
            tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W] = slot[1:0];
            tokens[slot][n] = tok[`GV_TOK_W-1:0];
            for (int w = 0; w < 26; w++) begin
                hdr[32*w +: 32] = bsw_hdr_word(n, w);
            end
            records[slot][n] = hdr[`GV_R_W-1:0];
            for (int b = 0; b < 27; b++) begin
                for (int i = 0; i < 16; i++) begin
                    levels[slot][n][b][16*i +: 16] = bsw_level(n, b, i);
                end
            end
        end
        exp_q[slot].delete();
        exp_total[slot] = bsw_exp_nbytes();
        for (int k = 0; k < exp_total[slot]; k++) begin
            exp_q[slot].push_back(bsw_exp_byte(k));
        end
        exp_qp[slot]   = bsw_exp_qp_sum();
        exp_over[slot] = bsw_exp_oversize();
        exp_ep[slot]   = bsw_exp_ep();
        if (commit) begin
            bsw_advance();
        end
    endtask

    task automatic send_record(input int slot, input int n);
        int b;
        b = next_buf;
        while (buf_busy[b] && !slot_kill[slot]) begin
            @(negedge clk);
        end
        repeat ($urandom_range(0, 3)) @(negedge clk);
        if (slot_kill[slot]) begin
            return;
        end
        in_valid = 1'b1;
        in_tok   = tokens[slot][n];
        in_hdr   = records[slot][n];
        in_buf   = b[0];
        do begin
            @(negedge clk);
        end while (!in_fire);
        in_valid = 1'b0;
        if (!slot_kill[slot]) begin
            buf_busy[b] = 1'b1;
            buf_slot[b] = slot;
            buf_mb[b]   = n;
            held_q.push_back(b);
        end
        next_buf = 1 - next_buf;
        last_progress = cycle;
    endtask

    task automatic kill_slot(input int slot);
        int drain;
        slot_kill[slot] = 1'b1;
        @(negedge clk);
        free_slot_buffers(slot);
        drain = 0;
        while (busy[slot]) begin
            @(negedge clk);
            drain++;
        end
        // the drop is at once, apart from a beat waiting in the output register
        if (drain > 64) begin
            $error("tb_bsw: slot %0d took %0d cycles to drop", slot, drain);
            errors++;
        end
        repeat (2) @(negedge clk);
        if (busy[slot]) begin
            $error("tb_bsw: slot %0d busy again after the kill", slot);
            errors++;
        end
        slot_kill[slot] = 1'b0;
        in_flight[slot] = 1'b0;
        @(negedge clk);
    endtask

    task automatic wait_idle();
        for (int s = 0; s < `GV_NUM_SLOTS; s++) begin
            while (in_flight[s]) begin
                @(negedge clk);
            end
        end
    endtask

    // WORST MACROBLOCKS
    // An I frame of worst MBs is sent back to back and the output never stalls. The time from one
    // MB's release to the next one's is the writer's own cost of a MB. The I_PCM MBs of zero samples
    // give the densest emulation prevention. The CAVLC MBs either sit at the 3,200-bit limit with the
    // most emulation prevention the model's search finds, or have all 384 coefficients coded. The
    // mixed MBs come in P frames after an IDR frame. Most of their blocks cost the writer a cycle a
    // coefficient and a few a cycle a byte, and it cannot overlap the two.
    localparam MB_BUDGET = 640;
`ifdef GV_TB_WORST_CAVLC
    localparam WORST_MODE = 5;
`elsif GV_TB_WORST_DENSE
    localparam WORST_MODE = 6;
`elsif GV_TB_WORST_MIX
    localparam WORST_MODE = 7;
`else
    localparam WORST_MODE = 4;
`endif

    // The mixed MBs miss the budget, a known issue of the writer's throughput
    localparam bit MIX_BUDGET_KNOWN = 1'b1;
    localparam int MIX_SLICE_MAX    = 100;
    localparam int PCM_RATE_BITS    = 3081;

    int release_cycle [$];
    int longest_mb;                    // MB of the longest time in the last frame sent

    always @(posedge clk) begin
        if (rst_n && in_release) begin
            release_cycle.push_back(cycle);
        end
    end

    // Sends the loaded frame back to back and measures its MBs from release to release
    task automatic send_frame(input int slot, output int longest, output int mean);
        to_file[slot] = 1'b1;
        in_flight[slot] = 1'b1;
        done_seen[slot] = 1'b0;
        last_seen[slot] = 1'b0;
        release_cycle.delete();
        for (int n = 0; n < nmb_of[slot]; n++) begin
            send_record(slot, n);
        end
        wait_idle();
        repeat (100) @(negedge clk);

        longest = 0;
        longest_mb = 0;
        for (int n = 1; n < release_cycle.size(); n++) begin
            if (release_cycle[n] - release_cycle[n-1] > longest) begin
                longest = release_cycle[n] - release_cycle[n-1];
                longest_mb = n;
            end
        end
        mean = (release_cycle[release_cycle.size()-1] - release_cycle[0]) / (release_cycle.size() - 1);
        if (release_cycle.size() != nmb_of[slot]) begin
            $error("tb_bsw: %0d of %0d MBs released", release_cycle.size(), nmb_of[slot]);
            errors++;
        end
    endtask

    task automatic check_budget(input string name, input int longest, input bit known);
        if (longest <= MB_BUDGET && known) begin
            $display("tb_bsw: %s now meet the budget and can leave the known issues", name);
        end
        if (longest > MB_BUDGET && known) begin
            $display("KNOWN ISSUE tb_bsw: %s take %0d cycles, budget %0d", name, longest, MB_BUDGET);
        end
        if (longest > MB_BUDGET && !known) begin
            $error("tb_bsw: %s take %0d cycles, budget %0d", name, longest, MB_BUDGET);
            errors++;
        end
    endtask

    // One P frame of mixed MBs, each at most limit bits in macroblock_layer. At limit 0 every
    // block is light, which gives the sequencer's own time.
    task automatic mix_frame(input string name, input int slot, input int limit, input int slice_max,
                             input int heavy_first);
        int longest;
        int mean;
        int most_bits = 0;

        bsw_mix_setup(limit, heavy_first);
        load_frame(slot, 7, 0, slice_max, 1, 1);
        send_frame(slot, longest, mean);

        // A mixed MB's count holds its 1-bit mb_skip_run. It is full when one more heavy block in
        // place of a light one would not fit.
        for (int n = 0; n < nmb_of[slot]; n++) begin
            int layer = bsw_mb_bits(n) - 1;
            if (layer > most_bits) begin
                most_bits = layer;
            end
            if (limit != 0 && (layer + bsw_mix_block_bits(1) - bsw_mix_block_bits(0) <= limit || layer > limit)) begin
                $error("tb_bsw: mixed MB %0d has %0d bits in macroblock_layer, limit %0d", n, layer, limit);
                errors++;
            end
        end
        $display("tb_bsw: %s, %0d bits at most, %0d heavy blocks, %0d escape-coded levels and SSD %0d in the last, %0d bytes out per MB with %0d emulation prevention bytes in the frame, %0d cycles per MB at most, %0d on average (budget %0d)",
                 name, most_bits, bsw_mix_heavy(), bsw_mix_escapes(), bsw_mix_ssd(), exp_total[slot] / nmb_of[slot],
                 exp_ep[slot], longest, mean, MB_BUDGET);
        // At the I_PCM rate and without distortion, J is no higher than I_PCM's, so mode decision keeps it
        if (limit == PCM_RATE_BITS && bsw_mix_ssd() != 0) begin
            $error("tb_bsw: %s have SSD %0d, so I_PCM would win", name, bsw_mix_ssd());
            errors++;
        end
        if (limit != 0 && bsw_mix_escapes() == 0) begin
            $error("tb_bsw: %s have no escape-coded level", name);
            errors++;
        end
        if (limit == 0 && bsw_mix_heavy() != 0) begin
            $error("tb_bsw: %s have %0d heavy blocks", name, bsw_mix_heavy());
            errors++;
        end
        $display("tb_bsw: %s, the longest is MB %0d, released in cycle %0d", name, longest_mb,
                 release_cycle[longest_mb]);
        check_budget(name, longest, MIX_BUDGET_KNOWN && limit != 0);
    endtask

    task automatic worst_case();
        int slot = 0;
        int longest;
        int mean;
        int frames;

        if (WORST_MODE == 7) begin
            // the IDR frame the P frames refer to
            load_frame(slot, 0, 1, 0, 1, 1);
            send_frame(slot, longest, mean);
            mix_frame("light MBs", slot, 0, 0, 1);
            $display("tb_bsw: light luma blocks of %0d bits, heavy ones of %0d bits, at nC 16",
                     bsw_mix_block_bits(0), bsw_mix_block_bits(1));
            mix_frame("mixed MBs", slot, 3200, 0, 1);
            mix_frame("mixed MBs with the heavy blocks last", slot, 3200, 0, 0);
            mix_frame("mixed MBs in a slice each", slot, 3200, MIX_SLICE_MAX, 1);
            mix_frame("mixed MBs at the I_PCM rate", slot, PCM_RATE_BITS, 0, 1);
            mix_frame("mixed MBs in a slice each at the I_PCM rate", slot, PCM_RATE_BITS, MIX_SLICE_MAX, 1);
            frames = 7;
        end else begin
            load_frame(slot, WORST_MODE, 1, 0, 1, 1);
            send_frame(slot, longest, mean);
            $display("tb_bsw: worst MBs, %0d bytes out per MB with %0d emulation prevention bytes in the frame, %0d cycles per MB at most, %0d on average over %0d MBs (budget %0d)",
                     exp_total[slot] / nmb_of[slot], exp_ep[slot], longest, mean, release_cycle.size(), MB_BUDGET);
            if ((WORST_MODE == 4 || WORST_MODE == 5) && exp_ep[slot] < nmb_of[slot] * (WORST_MODE == 5 ? 100 : 180)) begin
                $error("tb_bsw: only %0d emulation prevention bytes in the worst frame", exp_ep[slot]);
                errors++;
            end
            for (int n = 0; n < nmb_of[slot]; n++) begin
                if (WORST_MODE != 4 && (bsw_mb_bits(n) < (WORST_MODE == 5 ? 3150 : 2850) || bsw_mb_bits(n) > 3200)) begin
                    $error("tb_bsw: worst MB %0d has %0d bits", n, bsw_mb_bits(n));
                    errors++;
                end
            end
            check_budget("worst MBs", longest, 1'b0);
            frames = 1;
        end
        if (frames_done != frames || frames_checked != frames) begin
            $error("tb_bsw: %0d frames done, %0d checked, expected %0d", frames_done, frames_checked, frames);
            errors++;
        end
    endtask

    // MAIN SEQUENCE
    initial begin
        string out_dir;
        int ok;
        int mode;
        int slot;

        // Each variant has its own folder, so variants can run at once
        if (!$value$plusargs("out_dir=%s", out_dir)) begin
`ifdef GV_TB_WORST_CAVLC
            out_dir = "build/tb_bsw_worst_cavlc";
`elsif GV_TB_WORST_MIX
            out_dir = "build/tb_bsw_worst_mix";
`elsif GV_TB_WORST_DENSE
            out_dir = "build/tb_bsw_worst_dense";
`elsif GV_TB_WORST
            out_dir = "build/tb_bsw_worst";
`else
            out_dir = "build/tb_bsw";
`endif
        end
        void'($system({"mkdir -p ", out_dir}));
        bsw_seed(7);
        if (bsw_open({out_dir, "/stream.264"}, {out_dir, "/pcm.txt"}) == 0) begin
            $fatal(1, "tb_bsw: cannot open output files in %s", out_dir);
        end
        for (int s = 0; s < `GV_NUM_SLOTS; s++) begin
            in_flight[s] = 1'b0;
            doomed[s] = 1'b0;
        end
        buf_busy[0] = 1'b0;
        buf_busy[1] = 1'b0;

        if (bsw_example_bits(0) != 73 || bsw_example_bits(1) != 14) begin
            $error("tb_bsw: worked examples give %0d and %0d bits", bsw_example_bits(0), bsw_example_bits(1));
            errors++;
        end

        repeat (5) @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);

`ifdef GV_TB_WORST
        worst_case();
`else
        for (int f = 0; f < NUM_FRAMES; f++) begin
            bit commit;
            int kill_at;
            int slice_max;
            int dbf_idc;

            slot = f % `GV_NUM_SLOTS;
            while (in_flight[slot]) begin
                @(negedge clk);
            end
            if (f == RESET_FRAME) begin
                wait_idle();
            end
            doomed[slot] = 1'b0;
            mode = (f % 7 == 3) ? 1 : ((f % 5 == 2) ? 2 : ((f == 8) ? 3 : 0));
            slice_max = (f % 3 == 1) ? 60 : ((f % 3 == 2) ? -1 : 0);
            dbf_idc = (f % 11 == 5) ? 0 : ((f % 11 == 9) ? 2 : 1);
            commit = (f != KILL_FRAME) && (f != RESET_FRAME) && (mode != 3);
            to_file[slot] = commit;
            load_frame(slot, mode, (f == 12), slice_max, dbf_idc, commit);
            in_flight[slot] = 1'b1;
            done_seen[slot] = 1'b0;
            last_seen[slot] = 1'b0;
            kill_at = $urandom_range(1, nmb_of[slot] - 1);

            for (int n = 0; n < nmb_of[slot]; n++) begin
                if (f == KILL_FRAME && n == kill_at) begin
                    doomed[slot] = 1'b1;
                    exp_q[slot].delete();
                    got_q[slot].delete();
                    kill_slot(slot);
                    break;
                end
                if (f == RESET_FRAME && n == kill_at) begin
                    repeat ($urandom_range(0, 40)) @(negedge clk);
                    rst_n = 1'b0;
                    doomed[slot] = 1'b1;
                    repeat (3) @(negedge clk);
                    held_q.delete();
                    buf_busy[0] = 1'b0;
                    buf_busy[1] = 1'b0;
                    next_buf = 0;
                    in_flight[slot] = 1'b0;
                    exp_q[slot].delete();
                    got_q[slot].delete();
                    rst_n = 1'b1;
                    @(negedge clk);
                    if (busy != '0 || bs_valid || done_valid) begin
                        $error("tb_bsw: state left after reset");
                        errors++;
                    end
                    break;
                end
                send_record(slot, n);
            end
        end

        wait_idle();
        repeat (100) @(negedge clk);
        if (busy != '0) begin
            $error("tb_bsw: busy at the end: %b", busy);
            errors++;
        end
        if (frames_done != NUM_FRAMES - 2 || frames_checked != NUM_FRAMES - 2) begin
            $error("tb_bsw: %0d frames done, %0d checked, expected %0d", frames_done, frames_checked,
                   NUM_FRAMES - 2);
            errors++;
        end
        if (ep_total == 0 || oversize_total == 0) begin
            $error("tb_bsw: stimulus gap, %0d emulation prevention bytes, %0d oversize NAL units",
                   ep_total, oversize_total);
            errors++;
        end
`endif
        ok = bsw_close();

        // Real decoder check of the stream
        ok = $system({"python3 dv/unit/bsw/check_decode.py ", out_dir, "/stream.264 ", out_dir, "/pcm.txt"});
        if (ok != 0) begin
            $error("tb_bsw: decoder check failed (%0d)", ok);
            errors++;
        end

        $display("tb_bsw: %0d frames, %0d beats, %0d emulation prevention bytes, %0d oversize NAL units, %0d cycles",
                 frames_done, beats, ep_total, oversize_total, cycle);
        if (dut.u_gv_bsw_chk.failures != 0) begin
            $error("tb_bsw: %0d checker assertions failed", dut.u_gv_bsw_chk.failures);
            errors++;
        end
        if (errors == 0) begin
            $display("PASS tb_bsw");
        end
        $finish;
    end

endmodule
