`timescale 1ns / 1ps

module tb_cabac;

    localparam WATCHDOG   = 20000;
    localparam MAX_CYCLES = 150000;   // about five times a passing run
    localparam CONTEXTS = 276;

    localparam [2:0] KIND_CTX    = 3'd0;
    localparam [2:0] KIND_BYPASS = 3'd1;
    localparam [2:0] KIND_TERM   = 3'd2;
    localparam [2:0] KIND_START  = 3'd3;
    localparam [2:0] KIND_PAIR   = 3'd4;
    localparam [2:0] KIND_LEVEL  = 3'd5;
    localparam [2:0] KIND_QUAD   = 3'd6;

    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1 clk = ~clk;

    // DUT PORTS
    reg         s_valid = 1'b0;
    wire        s_ready;
    reg  [2:0]  s_kind = 3'd0;
    reg  [8:0]  s_ctx = 9'd0;
    reg  [26:0] s_ctx_rest = 27'd0;
    reg  [15:0] s_bins = 16'd0;
    reg  [3:0]  s_count = 4'd0;
    reg  [15:0] s_tail = 16'd0;
    reg  [4:0]  s_tail_count = 5'd0;
    reg  [5:0]  s_qp = 6'd0;
    reg  [1:0]  s_table = 2'd0;
    wire        m_valid;
    reg         m_ready = 1'b0;
    wire [63:0] m_bits;
    wire [6:0]  m_len;
    wire        m_end;
    wire        busy;

    gv_bsw_cabac dut (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (s_valid),
        .s_ready (s_ready),
        .s_kind  (s_kind),
        .s_ctx   (s_ctx),
        .s_ctx_rest (s_ctx_rest),
        .s_bins  (s_bins),
        .s_count (s_count),
        .s_tail  (s_tail),
        .s_tail_count (s_tail_count),
        .s_qp    (s_qp),
        .s_table (s_table),
        .m_valid (m_valid),
        .m_ready (m_ready),
        .m_bits  (m_bits),
        .m_len   (m_len),
        .m_end   (m_end),
        .busy    (busy)
    );

    int errors = 0;
    int cycle = 0;
    int last_progress = 0;

    // CHECK COUNTS BY KIND
    int checks_init = 0;
    int checks_ctx = 0;
    int checks_pair = 0;
    int checks_level = 0;
    int checks_tail = 0;
    int checks_quad = 0;
    int checks_spare = 0;
    int checks_bypass = 0;
    int checks_term = 0;
    int checks_flush = 0;
    int checks_stream = 0;
    int checks_rate = 0;
    int checks_idle = 0;

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if ((s_valid && s_ready) || (m_valid && m_ready)) begin
            last_progress <= cycle;
        end
        if (cycle - last_progress > WATCHDOG) begin
            $fatal(1, "tb_cabac: no progress for %0d cycles", WATCHDOG);
        end
        if (cycle > MAX_CYCLES) begin
            $fatal(1, "tb_cabac: still running after %0d cycles", MAX_CYCLES);
        end
    end

    // STATE TABLES OF THE STANDARD, Tables 9-44 and 9-45
    int range_tab [64][4] = '{
        '{128, 176, 208, 240}, '{128, 167, 197, 227}, '{128, 158, 187, 216}, '{123, 150, 178, 205},
        '{116, 142, 169, 195}, '{111, 135, 160, 185}, '{105, 128, 152, 175}, '{100, 122, 144, 166},
        '{95, 116, 137, 158},  '{90, 110, 130, 150},  '{85, 104, 123, 142},  '{81, 99, 117, 135},
        '{77, 94, 111, 128},   '{73, 89, 105, 122},   '{69, 85, 100, 116},   '{66, 80, 95, 110},
        '{62, 76, 90, 104},    '{59, 72, 86, 99},     '{56, 69, 81, 94},     '{53, 65, 77, 89},
        '{51, 62, 73, 85},     '{48, 59, 69, 80},     '{46, 56, 66, 76},     '{43, 53, 63, 72},
        '{41, 50, 59, 69},     '{39, 48, 56, 65},     '{37, 45, 54, 62},     '{35, 43, 51, 59},
        '{33, 41, 48, 56},     '{32, 39, 46, 53},     '{30, 37, 43, 50},     '{29, 35, 41, 48},
        '{27, 33, 39, 45},     '{26, 31, 37, 43},     '{24, 30, 35, 41},     '{23, 28, 33, 39},
        '{22, 27, 32, 37},     '{21, 26, 30, 35},     '{20, 24, 29, 33},     '{19, 23, 27, 31},
        '{18, 22, 26, 30},     '{17, 21, 25, 28},     '{16, 20, 23, 27},     '{15, 19, 22, 25},
        '{14, 18, 21, 24},     '{14, 17, 20, 23},     '{13, 16, 19, 22},     '{12, 15, 18, 21},
        '{12, 14, 17, 20},     '{11, 14, 16, 19},     '{11, 13, 15, 18},     '{10, 12, 15, 17},
        '{10, 12, 14, 16},     '{9, 11, 13, 15},      '{9, 11, 12, 14},      '{8, 10, 12, 14},
        '{8, 9, 11, 13},       '{7, 9, 11, 12},       '{7, 9, 10, 12},       '{7, 8, 10, 11},
        '{6, 8, 9, 11},        '{6, 7, 9, 10},        '{6, 7, 8, 9},         '{2, 2, 2, 2}
    };
    int trans_lps [64] = '{
        0, 0, 1, 2, 2, 4, 4, 5, 6, 7, 8, 9, 9, 11, 11, 12, 13, 13, 15, 15, 16, 16, 18, 18, 19, 19,
        21, 21, 22, 22, 23, 24, 24, 25, 26, 26, 27, 27, 28, 29, 29, 30, 30, 30, 31, 32, 32, 33, 33, 33,
        34, 34, 35, 35, 35, 36, 36, 36, 37, 37, 37, 38, 38, 63
    };

    function automatic int trans_mps(input int state);
        return (state < 62) ? state + 1 : state;
    endfunction

    // M AND N, read from the data file the RTL table is generated from
    int  init_m [4][CONTEXTS];
    int  init_n [4][CONTEXTS];
    int  init_pairs = 0;

    function automatic int kind_index(input string name);
        if (name == "I")  return 0;
        if (name == "P0") return 1;
        if (name == "P1") return 2;
        if (name == "P2") return 3;
        return -1;
    endfunction

    task automatic read_init_file(input string path);
        int    fd;
        string line;
        fd = $fopen(path, "r");
        if (fd == 0) begin
            $fatal(1, "tb_cabac: cannot open %s", path);
        end
        for (int k = 0; k < 4; k++) begin
            for (int c = 0; c < CONTEXTS; c++) begin
                init_m[k][c] = 0;
                init_n[k][c] = 64;
            end
        end
        while ($fgets(line, fd)) begin
            string name;
            int    numbers [$];
            int    i, value, kind;
            bit    negative, digits;
            i = 0;
            name = "";
            while (i < line.len() && (line[i] == " " || line[i] == "\t")) i++;
            if (i >= line.len() || line[i] == "#" || line[i] == "\n") continue;
            while (i < line.len() && line[i] != " " && line[i] != "\t") begin
                name = {name, string'(line[i])};
                i++;
            end
            value = 0;
            negative = 0;
            digits = 0;
            for (; i < line.len(); i++) begin
                if (line[i] == "-") begin
                    negative = 1;
                end else if (line[i] >= "0" && line[i] <= "9") begin
                    value = value * 10 + (line[i] - "0");
                    digits = 1;
                end else begin
                    if (digits) numbers.push_back(negative ? -value : value);
                    value = 0;
                    negative = 0;
                    digits = 0;
                end
            end
            if (digits) numbers.push_back(negative ? -value : value);
            kind = kind_index(name);
            if (kind < 0 || numbers.size() < 3 || numbers.size() % 2 != 1) begin
                $fatal(1, "tb_cabac: unparsed line in %s: %s", path, line);
            end
            for (int p = 0; p < (numbers.size() - 1) / 2; p++) begin
                init_m[kind][numbers[0] + p] = numbers[1 + 2 * p];
                init_n[kind][numbers[0] + p] = numbers[2 + 2 * p];
                init_pairs++;
            end
        end
        $fclose(fd);
    endtask

    // Section 9.3.1.1
    function automatic void init_state(input int table_kind, input int qp, input int ctx,
                                       output int state, output bit mps);
        int pre, q;
        q = (qp > 51) ? 51 : (qp < 0) ? 0 : qp;
        pre = ((init_m[table_kind][ctx] * q) >>> 4) + init_n[table_kind][ctx];
        pre = (pre < 1) ? 1 : (pre > 126) ? 126 : pre;
        if (pre <= 63) begin
            state = 63 - pre;
            mps = 0;
        end else begin
            state = pre - 64;
            mps = 1;
        end
    endfunction

    // ENCODER MODEL, section 9.3.4.2, which steers the stimulus and gives the expected stream
    int enc_state [CONTEXTS];
    bit enc_mps [CONTEXTS];
    int enc_low = 0;
    int enc_range = 510;
    int enc_outstanding = 0;
    bit enc_first = 1;
    int enc_max_outstanding = 0;
    bit model_bits [$];

    function automatic void put_bit(input bit b);
        if (enc_first) begin
            enc_first = 0;
        end else begin
            model_bits.push_back(b);
        end
        while (enc_outstanding > 0) begin
            model_bits.push_back(!b);
            enc_outstanding--;
        end
    endfunction

    function automatic void renorm_e();
        while (enc_range < 256) begin
            if (enc_low < 256) begin
                put_bit(0);
            end else if (enc_low >= 512) begin
                enc_low -= 512;
                put_bit(1);
            end else begin
                enc_low -= 256;
                enc_outstanding++;
                if (enc_outstanding > enc_max_outstanding) enc_max_outstanding = enc_outstanding;
            end
            enc_range = enc_range << 1;
            enc_low = enc_low << 1;
        end
    endfunction

    function automatic void encode_decision(input int ctx, input bit bin);
        int lps;
        lps = range_tab[enc_state[ctx]][(enc_range >> 6) & 3];
        enc_range -= lps;
        if (bin != enc_mps[ctx]) begin
            enc_low += enc_range;
            enc_range = lps;
            if (enc_state[ctx] == 0) enc_mps[ctx] = !enc_mps[ctx];
            enc_state[ctx] = trans_lps[enc_state[ctx]];
        end else begin
            enc_state[ctx] = trans_mps(enc_state[ctx]);
        end
        renorm_e();
    endfunction

    function automatic void encode_bypass(input bit bin);
        enc_low = enc_low << 1;
        if (bin) enc_low += enc_range;
        if (enc_low >= 1024) begin
            put_bit(1);
            enc_low -= 1024;
        end else if (enc_low < 512) begin
            put_bit(0);
        end else begin
            enc_low -= 512;
            enc_outstanding++;
            if (enc_outstanding > enc_max_outstanding) enc_max_outstanding = enc_outstanding;
        end
    endfunction

    function automatic void encode_terminate(input bit bin);
        enc_range -= 2;
        if (bin) begin
            enc_low += enc_range;
            enc_range = 2;
            renorm_e();
            put_bit((enc_low >> 9) & 1);
            model_bits.push_back((enc_low >> 8) & 1);
            model_bits.push_back(1'b1);
            enc_low = 0;
            enc_range = 510;
            enc_outstanding = 0;
            enc_first = 1;
        end else begin
            renorm_e();
        end
    endfunction

    // A bypass bin that keeps the model's bits outstanding, where one does
    function automatic bit steer_bypass();
        int low0, low1;
        low0 = enc_low << 1;
        low1 = (enc_low << 1) + enc_range;
        if (low0 >= 512 && low0 < 1024 && low0 != 512) return 0;
        if (low1 >= 512 && low1 < 1024 && low1 != 512) return 1;
        return $urandom_range(1);
    endfunction

    // WINDOW MODEL FOR THE CARRY HUNT
    // The coder keeps codILow as nine bits and the bits above them as a pending bit and its run of
    // ones. A carry into a pending bit that has ones after it, with every bit shifted out in that
    // step a one, is rare in random bins, so this model of the window steers bins towards it.
    // It picks stimulus only, and checks nothing.
    int shadow_low = 0;
    bit shadow_bit = 0;
    int shadow_ones = 0;

    // 2 for a carry into a run of ones with an all-ones step, 1 for a carry that leaves a pending one
    function automatic int shadow_step(input int ctx, input bit [3:0] values, input int count, input bit commit,
                                       output int low_out, output int ones_out, output int range_out);
        int     state, r, shift, trailing, total;
        bit     mps, carry, pending;
        longint add, x, high;
        int     kind;
        state = enc_state[ctx];
        mps = enc_mps[ctx];
        r = enc_range;
        add = 0;
        total = 0;
        for (int i = 0; i < count; i++) begin
            int lps, a;
            lps = range_tab[state][(r >> 6) & 3];
            a = 0;
            if (values[i] != mps) begin
                a = r - lps;
                r = lps;
                if (state == 0) mps = !mps;
                state = trans_lps[state];
            end else begin
                r = r - lps;
                state = trans_mps(state);
            end
            shift = 0;
            while (r < 256) begin
                r = r << 1;
                shift++;
            end
            add = (add + a) << shift;
            total += shift;
        end
        x = (longint'(shadow_low) << total) + add;
        high = x >>> 9;
        carry = (high >>> total) & 1;
        trailing = 0;
        while (trailing < total && ((high >>> trailing) & 1)) trailing++;
        kind = 0;
        pending = shadow_bit;
        ones_out = shadow_ones;
        if (trailing >= total) begin
            if (carry && shadow_ones != 0) begin
                kind = 2;
                pending = 0;
                ones_out = total;
            end else begin
                if (carry) kind = 1;
                pending = shadow_bit | carry;
                ones_out = shadow_ones + total;
            end
        end else begin
            pending = 0;
            ones_out = trailing;
        end
        low_out = int'(x & 511);
        range_out = r;
        if (commit) begin
            shadow_low = low_out;
            shadow_bit = pending;
            shadow_ones = ones_out;
        end
        return kind;
    endfunction

    // STIMULUS QUEUE
    typedef struct {
        bit [2:0]  kind;
        int        ctx;
        int        rest0;       // context of bin 1 of a pair or quad, of bins 1 to 3 of a level
        int        rest1;       // contexts of bins 2 and 3 of a quad
        int        rest2;
        bit [15:0] values;
        int        count;
        bit [15:0] tail;        // bypass tail of a level
        int        tail_count;
        int        qp;
        int        table_kind;
    } entry_t;

    entry_t pending [$];
    entry_t sent [$];
    int gap_pct = 0;
    int ready_pct = 100;
    int slice_qp = 26;
    int slice_table = 0;

    function automatic int quad_ctx(input entry_t e, input int i);
        return (i == 0) ? e.ctx : (i == 1) ? e.rest0 : (i == 2) ? e.rest1 : e.rest2;
    endfunction

    function automatic void push(input entry_t e, input bit encoded = 0);
        pending.push_back(e);
        if (encoded) return;
        case (e.kind)
            KIND_CTX:    for (int i = 0; i < e.count; i++) encode_decision(e.ctx, e.values[i]);
            KIND_BYPASS: for (int i = 0; i < e.count; i++) encode_bypass(e.values[i]);
            KIND_TERM:   encode_terminate(e.values[0]);
            KIND_PAIR: begin
                encode_decision(e.ctx, e.values[0]);
                encode_decision(e.rest0, e.values[1]);
            end
            KIND_QUAD: for (int i = 0; i < e.count; i++) encode_decision(quad_ctx(e, i), e.values[i]);
            KIND_LEVEL: begin
                for (int i = 0; i < e.count; i++) encode_decision((i == 0) ? e.ctx : e.rest0, e.values[i]);
                for (int i = 0; i < e.tail_count; i++) encode_bypass(e.tail[i]);
            end
            default: begin
                for (int c = 0; c < CONTEXTS; c++) begin
                    init_state(e.table_kind, e.qp, c, enc_state[c], enc_mps[c]);
                end
                enc_low = 0;
                enc_range = 510;
                enc_outstanding = 0;
                enc_first = 1;
            end
        endcase
    endfunction

    function automatic void push_start(input int qp, input int table_kind);
        entry_t e;
        e = '{kind: KIND_START, ctx: 0, rest0: 0, rest1: 0, rest2: 0, values: 16'd0, count: 1, tail: 16'd0, tail_count: 0, qp: qp, table_kind: table_kind};
        slice_qp = qp;
        slice_table = table_kind;
        push(e);
    endfunction

    // Contexts sent with bypass and terminate entries, which do not use them
    int spare_ctx = 0;
    int spare_rest = 0;

    function automatic void push_term(input bit bin);
        entry_t e;
        e = '{kind: KIND_TERM, ctx: spare_ctx, rest0: spare_rest, rest1: spare_rest, rest2: spare_rest, values: {15'd0, bin}, count: 1, tail: 16'd0, tail_count: 0, qp: 0, table_kind: 0};
        push(e);
    endfunction

    function automatic void push_bins(input bit [2:0] kind, input int ctx, input bit [15:0] values, input int count,
                                      input bit encoded = 0);
        entry_t e;
        e = '{kind: kind, ctx: (kind == KIND_BYPASS) ? spare_ctx : ctx, rest0: spare_rest, rest1: spare_rest,
              rest2: spare_rest, values: values, count: count, tail: 16'd0, tail_count: 0, qp: 0, table_kind: 0};
        push(e, encoded);
    endfunction

    // A bin that follows the model's MPS of the context with probability mps_pct, coded by the model
    function automatic bit draw_decision(input int ctx, input int mps_pct);
        bit value;
        value = ($urandom_range(99) < mps_pct) ? enc_mps[ctx] : !enc_mps[ctx];
        encode_decision(ctx, value);
        return value;
    endfunction

    // One coeff_abs_level_minus1 of value v and its sign: a level entry with the first four prefix
    // bins, and when the prefix goes on, a context entry with the rest of it and a bypass entry with
    // the suffix and sign. A prefix that ends within the level entry takes the sign and extra
    // bypass bins as its tail, or leaves the sign to a bypass entry of its own (extra < 0).
    function automatic void push_level(input int ctx0, input int ctx1, input int v, input int extra, input bit steer);
        entry_t    e;
        int        length;
        bit [15:0] prefix;
        prefix = '0;
        length = (v < 14) ? v + 1 : 14;
        for (int i = 0; i < v && i < 14; i++) prefix[i] = 1'b1;
        e = '{kind: KIND_LEVEL, ctx: ctx0, rest0: ctx1, rest1: 0, rest2: 0, values: prefix & 16'h000f, count: (length < 4) ? length : 4,
              tail: 16'd0, tail_count: 0, qp: 0, table_kind: 0};
        for (int i = 0; i < e.count; i++) encode_decision((i == 0) ? ctx0 : ctx1, e.values[i]);
        if (length <= 4 && extra >= 0) begin
            e.tail_count = 1 + extra;
            for (int i = 0; i < e.tail_count; i++) begin
                e.tail[i] = steer ? steer_bypass() : 1'($urandom_range(1));
                encode_bypass(e.tail[i]);
            end
        end
        push(e, 1);
        if (length > 4) begin
            push_bins(KIND_CTX, ctx1, prefix >> 4, length - 4);
        end
        if (length > 4 || extra < 0) begin
            bit [15:0] suffix;
            int        count, x, k;
            suffix = '0;
            count = 0;
            // UEG0 suffix, Exp-Golomb of order 0, then the sign
            if (v >= 14) begin
                x = v - 14;
                k = 0;
                while (x >= (1 << k)) begin
                    suffix[count++] = 1'b1;
                    x -= 1 << k;
                    k++;
                end
                suffix[count++] = 1'b0;
                while (k > 0) begin
                    k--;
                    suffix[count++] = (x >> k) & 1;
                end
            end
            suffix[count++] = 1'($urandom_range(1));
            push_bins(KIND_BYPASS, 0, suffix, count);
        end
    endfunction

    // A level entry whose bins are each the LPS of its context where the checker's rule on a tail
    // allows (the last bin is 0, an LPS on a context whose MPS is 1), and a random 16-bin tail, to
    // bring more new bits than a transfer holds after a run
    int split_ctx;

    function automatic void push_level_lps(input int ctx0, input int ctx1);
        entry_t e;
        e = '{kind: KIND_LEVEL, ctx: ctx0, rest0: ctx1, rest1: 0, rest2: 0, values: 16'd0, count: 4, tail: 16'd0, tail_count: 16,
              qp: 0, table_kind: 0};
        for (int i = 0; i < 3; i++) begin
            e.values[i] = !enc_mps[(i == 0) ? ctx0 : ctx1];
            encode_decision((i == 0) ? ctx0 : ctx1, e.values[i]);
        end
        e.values[3] = 1'b0;
        encode_decision(ctx1, 1'b0);
        for (int i = 0; i < 16; i++) begin
            e.tail[i] = 1'($urandom_range(1));
            encode_bypass(e.tail[i]);
        end
        push(e, 1);
    endfunction

    // The levels of one block, with the contexts of clause 9.3.3.1.3 from the levels coded so far
    int level_eq1 = 0;
    int level_gt1 = 0;

    function automatic void push_block(input int base, input int levels, input int max_value, input int max_extra,
                                       input bit steer);
        level_eq1 = 0;
        level_gt1 = 0;
        for (int n = 0; n < levels; n++) begin
            int v, ctx0, ctx1;
            v = ($urandom_range(3) == 0) ? $urandom_range(max_value) : $urandom_range((max_value < 2) ? max_value : 2);
            ctx0 = base + ((level_gt1 != 0) ? 0 : ((1 + level_eq1 < 4) ? 1 + level_eq1 : 4));
            ctx1 = base + 5 + ((level_gt1 < 4) ? level_gt1 : 4);
            push_level(ctx0, ctx1, v, (max_extra < 0) ? -1 : $urandom_range(max_extra), steer);
            if (v == 0) level_eq1++; else level_gt1++;
        end
    endfunction

    function automatic void push_quad(input int ctx0, input int ctx1, input int ctx2, input int ctx3, input int count,
                                      input int mps_pct);
        entry_t e;
        e = '{kind: KIND_QUAD, ctx: ctx0, rest0: ctx1, rest1: ctx2, rest2: ctx3, values: 16'd0, count: count,
              tail: 16'd0, tail_count: 0, qp: 0, table_kind: 0};
        for (int i = 0; i < count; i++) e.values[i] = draw_decision(quad_ctx(e, i), mps_pct);
        push(e, 1);
    endfunction

    // A quad of 1 to 4 bins on contexts drawn from a pool
    function automatic void push_quad_pool(input int first, input int size, input int mps_pct);
        push_quad(first + $urandom_range(size - 1), first + $urandom_range(size - 1), first + $urandom_range(size - 1),
                  first + $urandom_range(size - 1), $urandom_range(1, 4), mps_pct);
    endfunction

    function automatic void push_pair(input int ctx0, input int ctx1, input int mps_pct);
        entry_t e;
        e = '{kind: KIND_PAIR, ctx: ctx0, rest0: ctx1, rest1: 0, rest2: 0, values: 16'd0, count: 2, tail: 16'd0, tail_count: 0, qp: 0, table_kind: 0};
        e.values[0] = draw_decision(ctx0, mps_pct);
        e.values[1] = draw_decision(ctx1, mps_pct);
        push(e, 1);
    endfunction

    // A context entry whose values follow the model's MPS with probability mps_pct
    function automatic void push_ctx(input int ctx, input int count, input int mps_pct);
        bit [15:0] values;
        int        state;
        bit        mps;
        state = enc_state[ctx];
        mps = enc_mps[ctx];
        for (int i = 0; i < count; i++) begin
            values[i] = ($urandom_range(99) < mps_pct) ? mps : !mps;
            if (values[i] != mps) begin
                if (state == 0) mps = !mps;
                state = trans_lps[state];
            end else begin
                state = trans_mps(state);
            end
        end
        push_bins(KIND_CTX, ctx, values, count);
    endfunction

    function automatic void push_bypass(input int count, input bit steer);
        bit [15:0] values;
        // Each bin is drawn against the model state it meets, so the model codes it here
        values = '0;
        for (int i = 0; i < count; i++) begin
            values[i] = steer ? steer_bypass() : 1'($urandom_range(1));
            encode_bypass(values[i]);
        end
        push_bins(KIND_BYPASS, 0, values, count, 1);
    endfunction

    // Context steps of one to four bins, each the best of 60 draws for the window model. Steps that
    // leave ones pending lead to the first kind of carry, steps that leave none to the second. The
    // model starts from a new engine, so each block of 100 steps follows a flush and a slice start
    // at a random QP and table, which also brings the contexts back to low states.
    function automatic void carry_hunt(input int steps, input bit after_ones);
        int pool [16];
        foreach (pool[i]) pool[i] = $urandom_range(105, 226);
        for (int n = 0; n < steps; n++) begin
            int        best_score, best_ctx, best_count;
            bit [3:0]  best_values;
            if (n % 100 == 0) begin
                push_term(1);
                push_start($urandom_range(0, 51), $urandom_range(3));
                shadow_low = 0;
                shadow_bit = 0;
                shadow_ones = 0;
            end
            best_score = -1;
            for (int d = 0; d < 60; d++) begin
                int       ctx, count, score, low, ones, range, kind;
                bit [3:0] values;
                ctx = pool[$urandom_range(15)];
                count = $urandom_range(1, 4);
                values = 4'($urandom_range(15));
                kind = shadow_step(ctx, values, count, 0, low, ones, range);
                if (after_ones) begin
                    score = ((kind == 2) ? 1000 : 0) + ((ones != 0) ? 100 : 0) + low / 8 + $urandom_range(9);
                end else begin
                    score = ((kind == 1) ? 100000 : 0) + ((ones == 0) ? 10000 : 0) + low + range + $urandom_range(9);
                end
                if (score > best_score) begin
                    best_score = score;
                    best_ctx = ctx;
                    best_count = count;
                    best_values = values;
                end
            end
            void'(shadow_step(best_ctx, best_values, best_count, 1, best_score, best_score, best_score));
            push_bins(KIND_CTX, best_ctx, {12'd0, best_values}, best_count);
        end
    endfunction

    // DRIVER
    entry_t current;
    int     accept_cycle [$];

    always @(posedge clk) begin
        if (s_valid && s_ready) begin
            sent.push_back(current);
            accept_cycle.push_back(cycle);
            s_valid <= 1'b0;
        end
        if ((!s_valid || s_ready) && pending.size() != 0 && $urandom_range(99) >= gap_pct) begin
            current = pending.pop_front();
            s_valid <= 1'b1;
            s_kind  <= current.kind;
            s_ctx   <= current.ctx[8:0];
            s_ctx_rest <= {current.rest2[8:0], current.rest1[8:0], current.rest0[8:0]};
            s_tail  <= current.tail;
            s_tail_count <= 5'(current.tail_count);
            s_bins  <= current.values;
            s_count <= 4'(current.count - 1);
            s_qp    <= current.qp[5:0];
            s_table <= current.table_kind[1:0];
        end
    end

    // OUTPUT COLLECTOR
    bit stream [$];
    int flush_ends [$];
    int max_pending = 0;
    int carry_settle = 0;
    int carry_hold = 0;
    int carry_run = 0;
    int out_splits = 0;

    always @(posedge clk) begin
        if (m_valid && m_ready) begin
            for (int k = int'(m_len) - 1; k >= 0; k--) begin
                stream.push_back(m_bits[k]);
            end
            if (m_end) flush_ends.push_back(stream.size());
        end
        if (rst_n && dut.u_low.go && dut.u_low.top_valid_reg && dut.u_low.carry) begin
            if (dut.u_low.settle) carry_settle++;
            if (dut.u_low.hold) carry_hold++;
            if (!dut.u_low.hold && dut.u_low.pend_ones_reg != 0) carry_run++;
        end
        if (rst_n && m_valid && m_ready && !dut.u_low.out_final_reg && dut.u_low.out_short) begin
            out_splits++;
        end
        // A read port reads 0 for a context past the memory
        for (int p = 0; p < 4; p++) begin
            if (rst_n && dut.u_ctx.rd_ctx[9*p +: 9] >= CONTEXTS) begin
                checks_spare++;
                if (dut.u_ctx.rd_state[7*p +: 7] !== 7'd0) begin
                    errors++;
                    if (errors < 20) $error("tb_cabac: read port %0d gives %b for context %0d", p,
                                            dut.u_ctx.rd_state[7*p +: 7], dut.u_ctx.rd_ctx[9*p +: 9]);
                end
            end
        end
        if (rst_n && dut.u_low.pend_ones_reg > max_pending) begin
            max_pending = dut.u_low.pend_ones_reg;
        end
        m_ready <= ($urandom_range(99) < ready_pct);
    end

    // DECODER, section 9.3.3.2
    int dec_state [CONTEXTS];
    bit dec_mps [CONTEXTS];
    int dec_range;
    int dec_offset;
    int dec_pos = 0;
    int dec_flush = 0;
    bit dec_idle = 1;
    int decoded = 0;
    int model_pos = 0;

    function automatic bit read_bit();
        if (dec_pos >= stream.size()) begin
            errors++;
            $error("tb_cabac: decoder ran past the %0d bits of the stream", stream.size());
            return 0;
        end
        dec_pos++;
        return stream[dec_pos - 1];
    endfunction

    function automatic void dec_engine();
        dec_range = 510;
        dec_offset = 0;
        for (int i = 0; i < 9; i++) dec_offset = (dec_offset << 1) | read_bit();
        dec_idle = 0;
    endfunction

    function automatic bit decode_decision(input int ctx);
        int lps;
        bit bin;
        lps = range_tab[dec_state[ctx]][(dec_range >> 6) & 3];
        dec_range -= lps;
        if (dec_offset >= dec_range) begin
            bin = !dec_mps[ctx];
            dec_offset -= dec_range;
            dec_range = lps;
            if (dec_state[ctx] == 0) dec_mps[ctx] = !dec_mps[ctx];
            dec_state[ctx] = trans_lps[dec_state[ctx]];
        end else begin
            bin = dec_mps[ctx];
            dec_state[ctx] = trans_mps(dec_state[ctx]);
        end
        while (dec_range < 256) begin
            dec_range = dec_range << 1;
            dec_offset = (dec_offset << 1) | read_bit();
        end
        return bin;
    endfunction

    function automatic bit decode_bypass();
        dec_offset = (dec_offset << 1) | read_bit();
        if (dec_offset >= dec_range) begin
            dec_offset -= dec_range;
            return 1;
        end
        return 0;
    endfunction

    function automatic bit decode_terminate();
        dec_range -= 2;
        if (dec_offset >= dec_range) return 1;
        while (dec_range < 256) begin
            dec_range = dec_range << 1;
            dec_offset = (dec_offset << 1) | read_bit();
        end
        return 0;
    endfunction

    function automatic void expect_bin(input string what, input int index, input bit got, input bit want,
                                       inout int count);
        count++;
        if (got !== want) begin
            errors++;
            if (errors < 20) $error("tb_cabac: %s bin of entry %0d decoded as %0d, sent %0d", what, index, got, want);
        end
    endfunction

    // Decodes every entry sent since the last call and compares the stream with the model's
    task automatic decode_sent();
        while (decoded < sent.size()) begin
            entry_t e;
            e = sent[decoded];
            if (e.kind == KIND_START) begin
                if (!dec_idle) begin
                    errors++;
                    $error("tb_cabac: slice start %0d on an engine that was not flushed", decoded);
                end
                for (int c = 0; c < CONTEXTS; c++) init_state(e.table_kind, e.qp, c, dec_state[c], dec_mps[c]);
            end else begin
                if (dec_idle) dec_engine();
                case (e.kind)
                    KIND_CTX:    for (int i = 0; i < e.count; i++) expect_bin("context", decoded, decode_decision(e.ctx), e.values[i], checks_ctx);
                    KIND_BYPASS: for (int i = 0; i < e.count; i++) expect_bin("bypass", decoded, decode_bypass(), e.values[i], checks_bypass);
                    KIND_PAIR: begin
                        expect_bin("pair", decoded, decode_decision(e.ctx), e.values[0], checks_pair);
                        expect_bin("pair", decoded, decode_decision(e.rest0), e.values[1], checks_pair);
                    end
                    KIND_QUAD: for (int i = 0; i < e.count; i++) begin
                        expect_bin("quad", decoded, decode_decision(quad_ctx(e, i)), e.values[i], checks_quad);
                    end
                    KIND_LEVEL: begin
                        for (int i = 0; i < e.count; i++) begin
                            expect_bin("level", decoded, decode_decision((i == 0) ? e.ctx : e.rest0), e.values[i], checks_level);
                        end
                        for (int i = 0; i < e.tail_count; i++) begin
                            expect_bin("tail", decoded, decode_bypass(), e.tail[i], checks_tail);
                        end
                    end
                    default: begin
                        expect_bin("terminate", decoded, decode_terminate(), e.values[0], checks_term);
                        if (e.values[0]) begin
                            checks_flush++;
                            if (dec_flush >= flush_ends.size() || flush_ends[dec_flush] != dec_pos) begin
                                errors++;
                                $error("tb_cabac: flush %0d ends at bit %0d of the decoder, not at its marked end", dec_flush, dec_pos);
                            end
                            dec_flush++;
                            dec_idle = 1;
                        end
                    end
                endcase
            end
            decoded++;
        end
        checks_stream++;
        if (dec_pos != stream.size() || stream.size() != model_bits.size()) begin
            errors++;
            $error("tb_cabac: %0d bits out, %0d decoded, %0d from the encoder model", stream.size(), dec_pos, model_bits.size());
        end
        for (int i = model_pos; i < stream.size() && i < model_bits.size(); i++) begin
            if (stream[i] != model_bits[i]) begin
                errors++;
                $error("tb_cabac: bit %0d of the stream differs from the encoder model", i);
                break;
            end
        end
        model_pos = stream.size();
    endtask

    // Runs the queue out, with the last entry a flush, then checks the stream
    task automatic drain();
        int quiet;
        quiet = 0;
        while (quiet < 4) begin
            @(posedge clk);
            quiet = (pending.size() == 0 && !s_valid && !busy) ? quiet + 1 : 0;
        end
        decode_sent();
    endtask

    // CONTEXT MEMORY AFTER A SLICE START
    task automatic check_init(input int qp, input int table_kind);
        push_start(qp, table_kind);
        drain();
        for (int c = 0; c < CONTEXTS; c++) begin
            int state;
            bit mps;
            init_state(table_kind, qp, c, state, mps);
            checks_init++;
            if (dut.u_ctx.state_mem[c] !== {mps, 6'(state)}) begin
                errors++;
                if (errors < 20) $error("tb_cabac: context %0d after a start at QP %0d, table %0d is %b, expected %0d %0d",
                                        c, qp, table_kind, dut.u_ctx.state_mem[c], mps, state);
            end
        end
    endtask

    // THROUGHPUT: entries accepted back to back against the cycles the rule gives
    int rate_cycles;
    int rate_base;

    // The driver records the cycle of every entry taken, and this reads them at the falling edge
    task automatic measure(input string name, input int steps_per_entry, input int entries, input int base);
        int bin_total;
        while (accept_cycle.size() < base + entries) @(negedge clk);
        rate_cycles = accept_cycle[base + entries - 1] - accept_cycle[base] + steps_per_entry;
        bin_total = 0;
        for (int n = base; n < base + entries; n++) begin
            bin_total += (sent[n].kind == KIND_PAIR) ? 2 : sent[n].count + sent[n].tail_count;
        end
        checks_rate++;
        $display("tb_cabac: %s, %0d entries, %0d bins in %0d cycles, %0.2f bins a cycle", name, entries,
                 bin_total, rate_cycles, real'(bin_total) / real'(rate_cycles));
        if (rate_cycles != entries * steps_per_entry) begin
            errors++;
            $error("tb_cabac: %s took %0d cycles, the rule gives %0d", name, rate_cycles, entries * steps_per_entry);
        end
    endtask

    // RANDOM SLICE
    function automatic void random_slice(input int entries, input int contexts_used);
        int ctx_pool [$];
        for (int i = 0; i < contexts_used; i++) ctx_pool.push_back($urandom_range(CONTEXTS - 1));
        for (int i = 0; i < entries; i++) begin
            int pick;
            pick = $urandom_range(99);
            if (pick < 45) begin
                push_ctx(ctx_pool[$urandom_range(ctx_pool.size() - 1)], $urandom_range(1, 16), $urandom_range(40, 98));
            end else if (pick < 55) begin
                push_pair(ctx_pool[$urandom_range(ctx_pool.size() - 1)], ctx_pool[$urandom_range(ctx_pool.size() - 1)],
                          $urandom_range(40, 98));
            end else if (pick < 58) begin
                push_quad(ctx_pool[$urandom_range(ctx_pool.size() - 1)], ctx_pool[$urandom_range(ctx_pool.size() - 1)],
                          ctx_pool[$urandom_range(ctx_pool.size() - 1)], ctx_pool[$urandom_range(ctx_pool.size() - 1)],
                          $urandom_range(1, 4), $urandom_range(40, 98));
            end else if (pick < 62) begin
                push_level(ctx_pool[$urandom_range(ctx_pool.size() - 1)], ctx_pool[$urandom_range(ctx_pool.size() - 1)],
                           $urandom_range(20), $urandom_range(4) - 1, 0);
            end else if (pick < 85) begin
                push_bypass($urandom_range(1, 16), $urandom_range(3) == 0);
            end else if (pick < 97) begin
                push_term(0);
            end else begin
                push_term(1);
            end
        end
        push_term(1);
    endfunction

    // TEST SEQUENCE
    int seed;
    int init_qps [7] = '{0, 1, 17, 26, 38, 51, 63};
    int block_base [5] = '{0, 10, 20, 30, 39};
    // The 15 patterns of repeats among four bins, as the first bin of each context
    int quad_patterns [15][4] = '{
        '{0, 0, 0, 0}, '{0, 0, 0, 1}, '{0, 0, 1, 0}, '{0, 0, 1, 1}, '{0, 0, 1, 2},
        '{0, 1, 0, 0}, '{0, 1, 0, 1}, '{0, 1, 0, 2}, '{0, 1, 1, 0}, '{0, 1, 1, 1},
        '{0, 1, 1, 2}, '{0, 1, 2, 0}, '{0, 1, 2, 1}, '{0, 1, 2, 2}, '{0, 1, 2, 3}
    };

    initial begin
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        read_init_file("rtl/bsw/cabac_init_mn.txt");
        if (init_pairs != 995) begin
            errors++;
            $error("tb_cabac: %0d m and n pairs read, 995 expected", init_pairs);
        end

        repeat (4) @(posedge clk);
        rst_n <= 1'b1;
        repeat (4) begin
            @(negedge clk);
            checks_idle++;
            if (busy !== 1'b0 || m_valid !== 1'b0 || s_ready !== 1'b0) begin
                errors++;
                $error("tb_cabac: the coder is not idle after reset");
            end
        end

        // Initialization of every table kind at QPs across the range, and above it
        gap_pct = 20;
        ready_pct = 70;
        for (int i = 0; i < 7; i++) begin
            for (int t = 0; t < 4; t++) check_init(init_qps[i], t);
        end

        // Long runs on one context: MPS runs, LPS runs and mixed
        push_start(30, 1);
        for (int i = 0; i < 40; i++) push_ctx(230, 16, 100);
        for (int i = 0; i < 20; i++) push_ctx(231, 16, 0);
        for (int i = 0; i < 40; i++) push_ctx(232, $urandom_range(1, 16), 60);
        for (int i = 0; i < 30; i++) push_ctx(233, 13, 85);
        push_term(1);
        drain();

        // Alternating contexts, and single values back to back on one context
        push_start(12, 0);
        for (int i = 0; i < 300; i++) push_ctx((i % 2) ? 105 : 166, 1, 70);
        for (int i = 0; i < 300; i++) push_ctx(60, 1, 50);
        for (int i = 0; i < 300; i++) push_ctx(227 + (i % 3), $urandom_range(1, 5), 80);
        push_term(1);
        drain();

        // Pairs on one context and on two, back to back on the contexts that the step ahead writes,
        // after context entries on the same contexts, and from a small pool
        push_start(20, 2);
        for (int i = 0; i < 200; i++) push_pair(105, 105, 70);
        for (int i = 0; i < 200; i++) push_pair(106, 107, 70);
        for (int i = 0; i < 200; i++) push_pair((i % 2) ? 108 : 109, (i % 2) ? 109 : 108, 70);
        for (int i = 0; i < 200; i++) begin
            case (i % 4)
                0: push_ctx(110, $urandom_range(1, 16), 70);
                1: push_pair(111, 110, 70);
                2: push_pair(110, 110, 70);
                default: push_pair(110, 111, 70);
            endcase
        end
        for (int i = 0; i < 400; i++) begin
            if ($urandom_range(2) == 0) begin
                push_ctx(112 + $urandom_range(2), $urandom_range(1, 6), 60);
            end else begin
                push_pair(112 + $urandom_range(2), 112 + $urandom_range(2), 60);
            end
        end
        push_term(1);
        drain();

        // Levels of blocks of every category: tails of the sign and more bins, signs on their own,
        // prefixes longer than the entry with their suffix, both prefix contexts the same, and
        // long tails after outstanding bits
        push_start(28, 0);
        for (int b = 0; b < 100; b++) push_block(227 + block_base[b % 5], $urandom_range(1, 16), 20, 15, 0);
        for (int b = 0; b < 40; b++) push_block(227 + block_base[b % 5], $urandom_range(1, 16), 40, -1, 0);
        for (int i = 0; i < 200; i++) push_level(232, 232, $urandom_range(6), $urandom_range(3) - 1, 0);
        for (int i = 0; i < 200; i++) begin
            if (i % 2) begin
                push_pair(237, 232, 70);
            end else begin
                push_level(232, 237, $urandom_range(6), 0, 0);
            end
        end
        push_term(1);
        drain();
        push_start(33, 1);
        for (int b = 0; b < 120; b++) begin
            for (int i = 0; i < 8; i++) push_bypass(16, 1);
            push_block(227 + block_base[b % 5], $urandom_range(1, 8), 3, 15, 1);
        end
        split_ctx = 241;
        while (enc_mps[split_ctx] != 1'b1) split_ctx++;
        for (int n = 0; n < 300; n++) begin
            for (int i = 0; i < 4; i++) begin
                push_ctx(240, 16, 100);
                push_ctx(split_ctx, 16, 100);
            end
            push_bypass(16, 1);
            push_bypass($urandom_range(14, 16), 1);
            push_level_lps(240, split_ctx);
        end
        push_term(1);
        drain();
        if (out_splits < 20) begin
            errors++;
            $error("tb_cabac: only %0d level tails went out after their run", out_splits);
        end

        // Quads on one context, on four, in every pattern of repeats, back to back on the contexts
        // that the step ahead writes, between pairs, levels and context entries on the same contexts,
        // and from pools of two to five contexts
        push_start(24, 3);
        for (int i = 0; i < 100; i++) push_quad(120, 120, 120, 120, 4, 70);
        for (int i = 0; i < 100; i++) push_quad(121, 122, 123, 124, 4, 70);
        for (int i = 0; i < 400; i++) begin
            int pattern, pick [4];
            pattern = $urandom_range(14);
            for (int k = 0; k < 4; k++) pick[k] = quad_patterns[pattern][k];
            push_quad(125 + pick[0], 125 + pick[1], 125 + pick[2], 125 + pick[3], $urandom_range(2, 4), 65);
        end
        for (int i = 0; i < 400; i++) begin
            case ($urandom_range(3))
                0: push_ctx(130 + $urandom_range(2), $urandom_range(1, 9), 70);
                1: push_pair(130 + $urandom_range(2), 130 + $urandom_range(2), 70);
                2: push_level(130 + $urandom_range(2), 130 + $urandom_range(2), $urandom_range(5), $urandom_range(2) - 1, 0);
                default: push_quad_pool(130, 3, 70);
            endcase
        end
        for (int i = 0; i < 800; i++) push_quad_pool(135, 2 + (i / 200), 60);
        push_term(1);
        drain();

        // Bypass runs, terminate 0, and flushes with a new engine inside the slice
        push_start(40, 2);
        for (int i = 0; i < 60; i++) push_bypass(16, 0);
        for (int i = 0; i < 40; i++) begin
            push_ctx(3 + (i % 8), 2, 70);
            push_term(0);
        end
        for (int i = 0; i < 12; i++) begin
            push_ctx(5, 3, 60);
            push_bypass($urandom_range(1, 16), 0);
            push_term(1);
        end
        push_term(1);
        push_term(1);
        drain();

        // Many outstanding bits
        push_start(22, 3);
        for (int i = 0; i < 8; i++) push_ctx(70 + 3 + i, 4, 50);
        for (int i = 0; i < 120; i++) push_bypass(16, 1);
        for (int i = 0; i < 20; i++) begin
            push_ctx(100, 1, 50);
            push_bypass(16, 1);
        end
        push_term(1);
        drain();
        if (enc_max_outstanding < 100 || max_pending < 64) begin
            errors++;
            $error("tb_cabac: outstanding bits reached only %0d in the model and %0d in the coder", enc_max_outstanding, max_pending);
        end

        // Carries into runs of pending ones
        carry_hunt(1500, 1);
        carry_hunt(1500, 0);
        push_term(1);
        drain();
        if (carry_settle < 20 || carry_hold < 20 || carry_run < 100) begin
            errors++;
            $error("tb_cabac: carries %0d into an all-ones step after ones, %0d held, %0d through a run",
                   carry_settle, carry_hold, carry_run);
        end

        // Slice restarts at several QPs with every table kind, random content and backpressure. The
        // later slices send contexts past the memory, 276 among them, with their bypass and terminate
        // entries.
        for (int s = 0; s < 24; s++) begin
            gap_pct = $urandom_range(0, 40);
            ready_pct = $urandom_range(20, 100);
            push_start($urandom_range(0, 51), s % 4);
            if (s >= 12) begin
                spare_ctx = (s % 3 == 0) ? CONTEXTS : $urandom_range(CONTEXTS, 511);
                spare_rest = (s % 3 == 1) ? CONTEXTS : $urandom_range(CONTEXTS, 511);
            end
            random_slice(250, (s % 3 == 0) ? 4 : 40);
            drain();
        end
        spare_ctx = 0;
        spare_rest = 0;

        // Throughput with no gaps and no backpressure
        gap_pct = 0;
        ready_pct = 100;
        push_start(26, 1);
        push_term(1);
        drain();
        rate_base = accept_cycle.size();
        for (int i = 0; i < 150; i++) push_ctx(240, 13, 75);
        measure("runs of 13 context bins", 4, 150, rate_base);
        rate_base = accept_cycle.size();
        for (int i = 0; i < 100; i++) push_ctx(250, 16, 75);
        measure("runs of 16 context bins", 4, 100, rate_base);
        rate_base = accept_cycle.size();
        for (int i = 0; i < 150; i++) push_bypass(16, 0);
        measure("bypass runs of 16 bins", 1, 150, rate_base);
        rate_base = accept_cycle.size();
        for (int i = 0; i < 300; i++) push_ctx(61, 1, 80);
        measure("single bins on one context", 1, 300, rate_base);
        rate_base = accept_cycle.size();
        for (int i = 0; i < 300; i++) push_ctx((i % 2) ? 62 : 63, 1, 80);
        measure("single bins on alternating contexts", 1, 300, rate_base);
        rate_base = accept_cycle.size();
        for (int i = 0; i < 300; i++) push_pair(64, 64, 80);
        measure("pairs on one context", 1, 300, rate_base);
        rate_base = accept_cycle.size();
        for (int i = 0; i < 300; i++) push_pair((i % 2) ? 65 : 66, (i % 2) ? 66 : 65, 80);
        measure("pairs on two contexts written by the step ahead", 1, 300, rate_base);
        rate_base = accept_cycle.size();
        push_block(227, 300, 3, 6, 0);
        measure("levels of up to 4 prefix bins with tails of up to 7 bins", 1, 300, rate_base);
        rate_base = accept_cycle.size();
        for (int i = 0; i < 300; i++) push_quad(67, 67, 67, 67, 4, 80);
        measure("quads on one context", 1, 300, rate_base);
        rate_base = accept_cycle.size();
        for (int i = 0; i < 300; i++) push_quad_pool(68, 3, 80);
        measure("quads of 1 to 4 bins on three contexts", 1, 300, rate_base);
        push_term(1);
        drain();

        // RESULT
        if (dut.u_gv_bsw_cabac_chk.failures != 0) begin
            errors++;
            $error("tb_cabac: %0d checker assertions failed", dut.u_gv_bsw_cabac_chk.failures);
        end
        if (checks_init != 28 * CONTEXTS || checks_ctx < 20000 || checks_bypass < 10000 || checks_term < 500 ||
            checks_flush < 60 || checks_stream < 30 || checks_pair < 3000 || checks_level < 3000 ||
            checks_tail < 3000 || checks_quad < 5000 || checks_spare < 1000 || checks_rate != 10 || checks_idle != 4) begin
            errors++;
            $error("tb_cabac: too few checks ran");
        end
        $display("tb_cabac: %0d init, %0d context, %0d pair, %0d level, %0d tail, %0d quad, %0d spare context, %0d bypass, %0d terminate, %0d flush, %0d stream and %0d rate checks, %0d bits, outstanding up to %0d (model %0d), carries %0d %0d %0d, %0d split transfers, %0d cycles",
                 checks_init, checks_ctx, checks_pair, checks_level, checks_tail, checks_quad, checks_spare, checks_bypass, checks_term, checks_flush, checks_stream, checks_rate,
                 stream.size(), max_pending, enc_max_outstanding, carry_settle, carry_hold, carry_run, out_splits, cycle);
        if (errors == 0) begin
            $display("PASS tb_cabac");
        end else begin
            $display("FAIL tb_cabac: %0d errors", errors);
        end
        $finish;
    end

endmodule
