// Unit test of the CABAC binarizer against the reference model's writer entries
`include "gv_defs.vh"

module tb_cabacbins;
    import gvm_dpi_pkg::*;

    localparam WATCHDOG   = 5000;     // cycles without an entry or a record
    localparam MAX_CYCLES = 1000000;  // about ten times a passing run
    localparam MAX_ERRORS = 20;
    localparam MAX_MB   = 512;

    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1 clk = !clk;

    // DUT PORTS
    reg                    in_valid = 1'b0;
    wire                   in_ready;
    reg  [`GV_R_W-1:0]     in_hdr = '0;
    reg                    in_buf = 1'b0;
    reg  [6:0]             in_mb_x = 7'd0;
    reg  [6:0]             width_mbs = 7'd1;
    reg                    p_slice = 1'b0;
    reg  [5:0]             slice_qp = 6'd26;
    reg  [1:0]             cabac_init_idc = 2'd0;
    wire                   lvl_rd_en;
    wire                   lvl_rd_buf;
    wire [`GV_BLK_W-1:0]   lvl_rd_blk;
    reg  [255:0]           lvl_rd_data = '0;
    wire                   in_release;
    wire                   e_valid;
    wire                   e_ready;
    wire [2:0]             e_kind;
    wire [8:0]             e_ctx;
    wire [26:0]            e_ctx_rest;
    wire [15:0]            e_bins;
    wire [3:0]             e_count;
    wire [15:0]            e_tail;
    wire [4:0]             e_tail_count;
    wire [5:0]             e_qp;
    wire [1:0]             e_table;
    wire [3:0]             e_class;
    wire                   e_last;
    wire                   mb_done;
    wire [11:0]            mb_w;
    wire                   sig_valid;
    wire [383:0]           sig_flat;
    wire [467:0]           count_flat;

    gv_bsw_cabac_bins dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .in_valid       (in_valid),
        .in_ready       (in_ready),
        .in_hdr         (in_hdr),
        .in_buf         (in_buf),
        .in_mb_x        (in_mb_x),
        .width_mbs      (width_mbs),
        .p_slice        (p_slice),
        .slice_qp       (slice_qp),
        .cabac_init_idc (cabac_init_idc),
        .lvl_rd_en      (lvl_rd_en),
        .lvl_rd_buf     (lvl_rd_buf),
        .lvl_rd_blk     (lvl_rd_blk),
        .lvl_rd_data    (lvl_rd_data),
        .in_release     (in_release),
        .m_valid        (e_valid),
        .m_ready        (e_ready),
        .m_kind         (e_kind),
        .m_ctx          (e_ctx),
        .m_ctx_rest     (e_ctx_rest),
        .m_bins         (e_bins),
        .m_count        (e_count),
        .m_tail         (e_tail),
        .m_tail_count   (e_tail_count),
        .m_qp           (e_qp),
        .m_table        (e_table),
        .m_class        (e_class),
        .m_last         (e_last),
        .mb_done        (mb_done),
        .mb_w           (mb_w),
        .sig_valid      (sig_valid),
        .sig_flat       (sig_flat),
        .count_flat     (count_flat)
    );

    // CODER: its entry port holds the binarizer back as in the writer
    reg         out_ready = 1'b1;
    wire        out_valid;
    wire [63:0] out_bits;
    wire [6:0]  out_len;
    wire        out_end;
    wire        coder_busy;

    gv_bsw_cabac u_coder (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_valid      (e_valid),
        .s_ready      (e_ready),
        .s_kind       (e_kind),
        .s_ctx        (e_ctx),
        .s_ctx_rest   (e_ctx_rest),
        .s_bins       (e_bins),
        .s_count      (e_count),
        .s_tail       (e_tail),
        .s_tail_count (e_tail_count),
        .s_qp         (e_qp),
        .s_table      (e_table),
        .m_valid      (out_valid),
        .m_ready      (out_ready),
        .m_bits       (out_bits),
        .m_len        (out_len),
        .m_end        (out_end),
        .busy         (coder_busy)
    );

    always @(posedge clk) begin
        out_ready <= ($urandom_range(0, 7) != 0);
    end

    // LEVEL BUFFERS
    reg [255:0] levels [0:1][0:26];

    always @(posedge clk) begin
        if (lvl_rd_en) begin
            lvl_rd_data <= levels[lvl_rd_buf][lvl_rd_blk];
        end else begin
            lvl_rd_data <= {256{1'bx}};
        end
    end

    // SCOREBOARD
    typedef struct {
        int kind, cls, ctx, rest0, rest1, rest2, values, count, tail, tail_count, qp, table_kind, mb;
    } entry_t;

    entry_t     expect_q [$];
    int         w_q [$];
    int         sig_q [$];            // 12 words a macroblock
    int         count_q [$];          // 36 words a macroblock
    int         errors = 0;
    int         checks_entry = 0;
    int         checks_field = 0;
    int         checks_w = 0;
    int         checks_sig = 0;
    int         checks_count = 0;
    int         mbs_sent = 0;
    int         idle = 0;
    int         class_seen [0:9];
    int         kind_seen [0:6];
    int         bypass_full = 0;      // bypass entries of 16 bins
    int         bypass_split = 0;     // a bypass entry right after another one
    int         mvd_suffix = 0;       // mvd bypass entries of more than the sign
    int         level_long = 0;       // levels whose prefix goes on past the level entry
    int         qpd_run = 0;          // mb_qp_delta bins past the second
    int         previous_kind = -1;
    int         slices_seen = 0;
    int         worst_w = 0;
    longint     cycles_busy = 0;
    longint     cycle = 0;
    longint     accept_cycle = 0;
    longint     last_taken = 0;
    bit         first_pending = 1;
    bit         after_last = 0;
    int         start_min = 1000, start_max = 0;
    int         gap_min = 1000, gap_max = 0;
    longint     entries_out = 0;

    task automatic fail(input string text);
        errors++;
        $error("tb_cabacbins: %s", text);
        if (errors >= MAX_ERRORS) $fatal(1, "tb_cabacbins: stopped after %0d errors", errors);
    endtask

    task automatic check_field(input entry_t e, input string name, input int got, input int want);
        checks_field++;
        if (got != want) begin
            fail($sformatf("MB %0d entry kind %0d: %s is %0d, model %0d", e.mb, e.kind, name, got, want));
        end
    endtask

    always @(posedge clk) begin
        if (rst_n && e_valid && e_ready) begin
            entry_t e;
            int n;
            entries_out++;
            idle = 0;
            if (expect_q.size() == 0) begin
                fail("entry without an expected entry");
            end else begin
                e = expect_q.pop_front();
                checks_entry++;
                kind_seen[e_kind]++;
                if (e.kind == 1 && e.count == 15) bypass_full++;
                if (e.kind == 1 && previous_kind == 1) bypass_split++;
                if (e.kind == 1 && e.cls == 4 && e.count > 0) mvd_suffix++;
                if (e.kind == 0 && e.cls >= 7) level_long++;
                if (e.kind == 0 && e.cls == 6) qpd_run++;
                previous_kind = e.kind;
                check_field(e, "kind", e_kind, e.kind);
                if (e_kind == e.kind) begin
                    n = e.count + 1;
                    case (e.kind)
                        0: begin
                            check_field(e, "ctx", e_ctx, e.ctx);
                            check_field(e, "count", e_count, e.count);
                            check_field(e, "bins", e_bins & ((1 << n) - 1), e.values);
                            check_field(e, "class", e_class, e.cls);
                        end
                        1: begin
                            check_field(e, "count", e_count, e.count);
                            check_field(e, "bins", e_bins & ((1 << n) - 1), e.values);
                            check_field(e, "class", e_class, e.cls);
                        end
                        2: begin
                            check_field(e, "bin", e_bins[0], e.values & 1);
                            check_field(e, "class", e_class, e.cls);
                        end
                        3: begin
                            check_field(e, "qp", e_qp, e.qp);
                            check_field(e, "table", e_table, e.table_kind);
                        end
                        5: begin
                            check_field(e, "ctx", e_ctx, e.ctx);
                            check_field(e, "count", e_count, e.count);
                            check_field(e, "bins", e_bins & ((1 << n) - 1), e.values);
                            if (e.count > 0) check_field(e, "rest", e_ctx_rest[8:0], e.rest0);
                            check_field(e, "tail_count", e_tail_count, e.tail_count);
                            check_field(e, "tail", e_tail & ((1 << e.tail_count) - 1), e.tail);
                            check_field(e, "class", e_class, e.cls);
                        end
                        6: begin
                            check_field(e, "ctx", e_ctx, e.ctx);
                            check_field(e, "count", e_count, e.count);
                            check_field(e, "bins", e_bins & ((1 << n) - 1), e.values);
                            if (e.count > 0) check_field(e, "rest0", e_ctx_rest[8:0], e.rest0);
                            if (e.count > 1) check_field(e, "rest1", e_ctx_rest[17:9], e.rest1);
                            if (e.count > 2) check_field(e, "rest2", e_ctx_rest[26:18], e.rest2);
                            check_field(e, "class", e_class, e.cls);
                        end
                        default: fail($sformatf("model entry of kind %0d", e.kind));
                    endcase
                end
            end
        end
    end

    always @(posedge clk) begin
        if (rst_n && mb_done) begin
            if (w_q.size() == 0) begin
                fail("macroblock end without an expected macroblock");
            end else begin
                int w;
                w = w_q.pop_front();
                checks_w++;
                if (mb_w != w) fail($sformatf("W %0d, model %0d", mb_w, w));
                if (mb_w > worst_w) worst_w = mb_w;
            end
        end
        if (rst_n && sig_valid) begin
            if (sig_q.size() < 12 || count_q.size() < 36) begin
                fail("signature without an expected macroblock");
            end else begin
                int word;
                for (int k = 0; k < 12; k++) begin
                    word = sig_q.pop_front();
                    checks_sig++;
                    if (sig_flat[32*k +: 32] != word)
                        fail($sformatf("class %0d signature %08x, model %08x", k, sig_flat[32*k +: 32], word));
                end
                for (int k = 0; k < 36; k++) begin
                    word = count_q.pop_front();
                    checks_count++;
                    if (count_flat[13*k +: 13] != word)
                        fail($sformatf("class %0d count %0d is %0d, model %0d", k / 3, k % 3,
                                       count_flat[13*k +: 13], word));
                end
            end
        end
        if (rst_n && (!in_valid || !in_ready) && !(e_valid && e_ready)) begin
            idle++;
            if (idle > WATCHDOG) begin
                $fatal(1, "tb_cabacbins: watchdog, no entry for %0d cycles (%0d expected entries left)",
                       WATCHDOG, expect_q.size());
            end
        end
        if (rst_n && expect_q.size() != 0) cycles_busy++;

        // cycles from a record's acceptance to its first entry, and from the last entry taken
        // of one macroblock to the first entry of the next when the record was waiting
        if (rst_n && first_pending && e_valid) begin
            first_pending = 1'b0;
            if (cycle - accept_cycle < start_min) start_min = cycle - accept_cycle;
            if (cycle - accept_cycle > start_max) start_max = cycle - accept_cycle;
            if (after_last && accept_cycle <= last_taken) begin
                if (cycle - last_taken < gap_min) gap_min = cycle - last_taken;
                if (cycle - last_taken > gap_max) gap_max = cycle - last_taken;

            end
        end
        if (rst_n && in_valid && in_ready) begin
            accept_cycle = cycle;
        end
        if (rst_n && e_valid && e_ready && e_last) begin
            last_taken    = cycle;
            after_last    = 1'b1;
            first_pending = 1'b1;
        end
        cycle++;
        if (cycle > MAX_CYCLES) $fatal(1, "tb_cabacbins: cycle limit of %0d reached", MAX_CYCLES);
    end

    // STIMULUS FROM THE MODEL
    int wmb_cfg, hmb_cfg;

    function automatic int sample(input int kind, input int plane, input int x, input int y, input int frame);
        int v;
        case (kind)
            0: v = (x * 3 + y * 2 + frame * 5) % 256;
            1: v = $urandom_range(0, 255);
            3: v = (((x / 16) + (y / 16) + frame) % 2 == 1) ? 250 : 5 + plane * 20;
            default: begin
                int xs, ys;
                xs = x - 2 * frame;
                ys = y - frame;
                if (x < 24 && plane == 0) v = $urandom_range(0, 255);
                else if (((xs / 8) + (ys / 8)) % 2 == 0) v = 40 + ((xs * 7 + ys * 3) & 63);
                else v = 180 - ((xs * 5) & 31) + plane * 10;
                if (y > 24 && x > 24) v = (x * 13 + y * 7 + frame * 3) & 255;
            end
        endcase
        return v < 0 ? 0 : (v > 255 ? 255 : v);
    endfunction

    task automatic send_frame(input chandle h, input int kind, input int frame, input int frame_type,
                              input int init_idc);
        int width, height, wmb, nmb, is_p, qp, nent, result;
        width  = wmb_cfg * 16;
        height = hmb_cfg * 16;
        for (int y = 0; y < height; y++)
            for (int x = 0; x < width; x++)
                gvm_dpi_put_sample(h, 0, x, y, sample(kind, 0, x, y, frame));
        for (int p = 1; p < 3; p++)
            for (int y = 0; y < height / 2; y++)
                for (int x = 0; x < width / 2; x++)
                    gvm_dpi_put_sample(h, p, x, y, sample(kind, p, 2 * x, 2 * y, frame));
        result = gvm_dpi_encode(h, frame_type);
        if (result != 0) begin
            fail($sformatf("model refused frame %0d (%0d)", frame, result));
            return;
        end
        if (gvm_dpi_frame_field(h, "bit_mismatch") != 0) begin
            fail($sformatf("model writer mismatch on frame %0d", frame));
        end
        wmb  = gvm_dpi_frame_field(h, "width_mbs");
        nmb  = gvm_dpi_frame_field(h, "mbs");
        is_p = gvm_dpi_frame_field(h, "p");
        qp   = gvm_dpi_frame_field(h, "qp");
        for (int n = 0; n < nmb; n++) begin
            reg [`GV_R_W-1:0] hdr;
            int mbkind;
            entry_t e;
            hdr    = '0;
            mbkind = gvm_dpi_mb_field(h, n, "kind", 0);
            hdr[`GV_R_SKIP]  = mbkind == 0;
            hdr[`GV_R_INTRA] = mbkind >= 5;
            hdr[`GV_R_I16]   = mbkind == 6;
            hdr[`GV_R_PCM]   = mbkind == 7;
            hdr[`GV_R_MBTYPE_LSB +: 5] = gvm_dpi_mb_field(h, n, "mb_type", 0);
            for (int k = 0; k < 4; k++)
                hdr[`GV_R_SUBTYPE_LSB + 2*k +: 2] = gvm_dpi_mb_field(h, n, "sub_type", k);
            for (int k = 0; k < 16; k++)
                hdr[`GV_R_I4MODE_LSB + 4*k +: 4] = gvm_dpi_mb_field(h, n, "i4_code", k);
            hdr[`GV_R_CMODE_LSB +: 2] = gvm_dpi_mb_field(h, n, "chroma_mode", 0);
            hdr[`GV_R_CBP_LSB +: 6]   = gvm_dpi_mb_field(h, n, "cbp", 0);
            hdr[`GV_R_DQP_LSB +: 7]   = gvm_dpi_mb_field(h, n, "qp_delta", 0);
            hdr[`GV_R_QP_LSB +: 6]    = gvm_dpi_mb_field(h, n, "qp", 0);
            hdr[`GV_R_SLICE_START]    = gvm_dpi_mb_field(h, n, "slice_start", 0);
            hdr[`GV_R_SLICE_END]      = gvm_dpi_mb_field(h, n, "slice_end", 0);
            hdr[`GV_R_NMVD_LSB +: 5]  = gvm_dpi_mb_field(h, n, "n_mvd", 0);
            for (int k = 0; k < 16; k++) begin
                hdr[`GV_R_MVD_LSB + 22*k +: 11]      = gvm_dpi_mb_field(h, n, "mvd_x", k);
                hdr[`GV_R_MVD_LSB + 22*k + 11 +: 11] = gvm_dpi_mb_field(h, n, "mvd_y", k);
            end
            for (int b = 0; b < 27; b++)
                hdr[`GV_R_TC_LSB + 5*b +: 5] = gvm_dpi_mb_field(h, n, "total_coeff", b);

            // expected entries, with the slice start the model's list leaves out
            if (hdr[`GV_R_SLICE_START]) begin
                e = '{kind: 3, cls: 0, ctx: 0, rest0: 0, rest1: 0, rest2: 0, values: 0, count: 0, tail: 0,
                      tail_count: 0, qp: qp, table_kind: is_p ? 1 + init_idc : 0, mb: mbs_sent};
                expect_q.push_back(e);
                slices_seen++;
            end
            nent = gvm_dpi_cabac_entries(h, n);
            if (nent <= 0) fail($sformatf("model has no entries for MB %0d", n));
            for (int k = 0; k < nent; k++) begin
                e.kind       = gvm_dpi_cabac_entry(h, n, k, "kind");
                e.cls        = gvm_dpi_cabac_entry(h, n, k, "class");
                e.ctx        = gvm_dpi_cabac_entry(h, n, k, "ctx");
                e.rest0      = gvm_dpi_cabac_entry(h, n, k, "rest0");
                e.rest1      = gvm_dpi_cabac_entry(h, n, k, "rest1");
                e.rest2      = gvm_dpi_cabac_entry(h, n, k, "rest2");
                e.values       = gvm_dpi_cabac_entry(h, n, k, "bins");
                e.count      = gvm_dpi_cabac_entry(h, n, k, "count");
                e.tail       = gvm_dpi_cabac_entry(h, n, k, "tail");
                e.tail_count = gvm_dpi_cabac_entry(h, n, k, "tail_count");
                e.qp         = 0;
                e.table_kind = 0;
                e.mb         = mbs_sent;
                expect_q.push_back(e);
            end
            w_q.push_back(gvm_dpi_mb_field(h, n, "est_cycles", 0));
            for (int k = 0; k < 12; k++) sig_q.push_back(gvm_dpi_mb_field(h, n, "cabac_sig", k));
            for (int k = 0; k < 36; k++) count_q.push_back(gvm_dpi_mb_field(h, n, "cabac_count", k));
            class_seen[mbkind]++;

            // the record waits for the binarizer, its levels go into the buffer it names
            @(posedge clk);
            for (int b = 0; b < 27; b++)
                for (int i = 0; i < 16; i++)
                    levels[mbs_sent & 1][b][16*i +: 16] = gvm_dpi_mb_field(h, n, "level", 16 * b + i);
            in_hdr         <= hdr;
            in_buf         <= mbs_sent & 1;
            in_mb_x        <= n % wmb;
            width_mbs      <= wmb;
            p_slice        <= is_p;
            slice_qp       <= qp;
            cabac_init_idc <= init_idc;
            in_valid       <= 1'b1;
            @(posedge clk);
            while (!in_ready) @(posedge clk);
            in_valid <= 1'b0;
            mbs_sent++;
        end
    endtask

    task automatic run_clip(input int kind, input int wmb, input int hmb, input int qp, input int frames,
                            input int slice_bytes, input int init_idc, input int target = 0);
        chandle h;
        wmb_cfg = wmb;
        hmb_cfg = hmb;
        h = gvm_dpi_new();
        gvm_dpi_set(h, "width", 16 * wmb);
        gvm_dpi_set(h, "height", 16 * hmb);
        gvm_dpi_set(h, "qp", qp);
        gvm_dpi_set(h, "entropy", 1);
        gvm_dpi_set(h, "cabac_init_idc", init_idc);
        gvm_dpi_set(h, "slice_max_bytes", slice_bytes);
        if (target != 0) begin
            // macroblock rate control, for mb_qp_delta of every size
            gvm_dpi_set(h, "cbr", 1);
            gvm_dpi_set(h, "mb_rc", 1);
            gvm_dpi_set(h, "target_bits", target);
            gvm_dpi_set(h, "bucket_bits", 4 * target);
            gvm_dpi_set(h, "fullness_bits", 2 * target);
            gvm_dpi_set(h, "dqp_max", 7);
        end
        for (int f = 0; f < frames; f++) begin
            send_frame(h, kind, f, f == 0 ? GVM_FRAME_IDR : GVM_FRAME_P, init_idc);
        end
        // the frame's last record must leave the binarizer before the model is freed
        while (expect_q.size() != 0) @(posedge clk);
        gvm_dpi_free(h);
    endtask

    initial begin
        repeat (4) @(posedge clk);
        rst_n <= 1'b1;
        repeat (4) @(posedge clk);

        run_clip(2, 4, 3, 26, 4, 0, 0);
        run_clip(2, 5, 3, 20, 3, 120, 1);
        run_clip(0, 3, 2, 36, 3, 0, 2);
        run_clip(1, 4, 2, 12, 2, 0, 0);
        run_clip(2, 6, 4, 32, 3, 200, 2);
        run_clip(1, 3, 3, 30, 2, 300, 1);
        run_clip(2, 1, 4, 26, 3, 0, 1);
        run_clip(2, 8, 6, 28, 3, 0, 0);
        run_clip(0, 2, 5, 22, 3, 150, 2);
        run_clip(3, 4, 3, 0, 2, 0, 1);
        run_clip(2, 6, 4, 30, 5, 0, 1, 6000);
        run_clip(0, 5, 4, 24, 4, 250, 2, 3000);

        repeat (40) @(posedge clk);
        if (expect_q.size() != 0) fail($sformatf("%0d expected entries never came", expect_q.size()));
        if (w_q.size() != 0) fail($sformatf("%0d macroblocks without W", w_q.size()));
        if (sig_q.size() != 0) fail($sformatf("%0d macroblocks without signatures", sig_q.size()));
        for (int k = 0; k < 8; k++) begin
            if (class_seen[k] == 0) fail($sformatf("no macroblock of kind %0d in the clips", k));
        end
        if (slices_seen < 10) fail($sformatf("only %0d slices", slices_seen));
        $display("tb_cabacbins: %0d macroblocks (kinds skip %0d, 16x16 %0d, 16x8 %0d, 8x16 %0d, 8x8 %0d, I4 %0d, I16 %0d, PCM %0d), %0d slices",
                 mbs_sent, class_seen[0], class_seen[1], class_seen[2], class_seen[3], class_seen[4],
                 class_seen[5], class_seen[6], class_seen[7], slices_seen);
        $display("tb_cabacbins: entries by kind %0d context, %0d bypass, %0d terminate, %0d start, %0d level, %0d quad",
                 kind_seen[0], kind_seen[1], kind_seen[2], kind_seen[3], kind_seen[5], kind_seen[6]);
        $display("tb_cabacbins: %0d bypass entries of 16 bins, %0d split bypass runs, %0d mvd suffixes, %0d level context runs, %0d mb_qp_delta runs",
                 bypass_full, bypass_split, mvd_suffix, level_long, qpd_run);
        if (bypass_split == 0 || mvd_suffix == 0 || level_long == 0 || qpd_run == 0) fail("a kind of run never came");
        $display("tb_cabacbins: first entry %0d to %0d cycles after the record, %0d to %0d cycles after the last entry of the macroblock before",
                 start_min, start_max, gap_min, gap_max);
        $display("tb_cabacbins: checks %0d entries, %0d fields, %0d W, %0d signatures, %0d counts; worst W %0d",
                 checks_entry, checks_field, checks_w, checks_sig, checks_count, worst_w);
        if (dut.u_gv_bsw_cabac_bins_chk.failures != 0 || u_coder.u_gv_bsw_cabac_chk.failures != 0)
            fail($sformatf("%0d binarizer and %0d coder assertion failures", dut.u_gv_bsw_cabac_bins_chk.failures,
                           u_coder.u_gv_bsw_cabac_chk.failures));
        if (checks_entry == 0 || checks_w == 0 || checks_sig == 0 || checks_count == 0 || mbs_sent == 0)
            fail("a check never ran");
        if (errors == 0) begin
            $display("PASS tb_cabacbins");
        end else begin
            $display("FAIL tb_cabacbins: %0d errors", errors);
        end
        $finish;
    end

endmodule
