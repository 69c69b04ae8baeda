`timescale 1ns / 1ps

module tb_tq;

    import "DPI-C" function void model_tq_block(input int kind, input int qp, input int intra, input int offset,
                                                input bit [143:0] residual, input bit [127:0] pred, input int dc_in,
                                                output bit [255:0] levels, output int total_coeff,
                                                output int dc_coef, output bit [127:0] rec, output int ssd,
                                                output int range_err);
    import "DPI-C" function void model_tq_dc(input int chroma, input int qp, input int intra, input int offset,
                                             input bit [255:0] coef, output bit [255:0] levels,
                                             output int total_coeff, output bit [255:0] deq, output int range_err);

    localparam TAG_W    = 16;
    localparam LVL_LAT  = 6;
    localparam REC_LAT  = 12;
    localparam DC_LAT   = 8;
    localparam WATCHDOG = 300000;

    // CLOCK AND RESET
    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1.3 clk = !clk;

    integer cycle = 0;
    integer errors = 0;
    integer checks = 0;

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG) begin
            $fatal(1, "tb_tq: watchdog expired at cycle %0d", cycle);
        end
    end

    // DEVICE UNDER TEST
    reg signed [4:0]   chroma_qp_offset;
    reg                in_valid;
    reg [TAG_W-1:0]    in_tag;
    reg [1:0]          in_kind;
    reg                in_intra;
    reg [5:0]          in_qp;
    reg [143:0]        in_residual;
    reg [127:0]        in_pred;
    reg signed [15:0]  in_dc;
    wire               lvl_valid;
    wire [TAG_W-1:0]   lvl_tag;
    wire [255:0]       lvl_levels;
    wire [4:0]         lvl_total_coeff;
    wire signed [15:0] lvl_dc_coef;
    wire               rec_valid;
    wire [TAG_W-1:0]   rec_tag;
    wire [127:0]       rec_pixels;
    wire [19:0]        rec_ssd;
    wire               rec_range_err;
    reg                dc_valid;
    reg [TAG_W-1:0]    dc_tag;
    reg                dc_chroma;
    reg                dc_intra;
    reg [5:0]          dc_qp;
    reg [255:0]        dc_coef;
    wire               dcq_valid;
    wire [TAG_W-1:0]   dcq_tag;
    wire [255:0]       dcq_levels;
    wire [4:0]         dcq_total_coeff;
    wire [255:0]       dcq_deq;
    wire               dcq_range_err;

    gv_tq #(
        .TAG_W (TAG_W)
    ) dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .chroma_qp_offset (chroma_qp_offset),
        .in_valid         (in_valid),
        .in_tag           (in_tag),
        .in_kind          (in_kind),
        .in_intra         (in_intra),
        .in_qp            (in_qp),
        .in_residual      (in_residual),
        .in_pred          (in_pred),
        .in_dc            (in_dc),
        .lvl_valid        (lvl_valid),
        .lvl_tag          (lvl_tag),
        .lvl_levels       (lvl_levels),
        .lvl_total_coeff  (lvl_total_coeff),
        .lvl_dc_coef      (lvl_dc_coef),
        .rec_valid        (rec_valid),
        .rec_tag          (rec_tag),
        .rec_pixels       (rec_pixels),
        .rec_ssd          (rec_ssd),
        .rec_range_err    (rec_range_err),
        .dc_valid         (dc_valid),
        .dc_tag           (dc_tag),
        .dc_chroma        (dc_chroma),
        .dc_intra         (dc_intra),
        .dc_qp            (dc_qp),
        .dc_coef          (dc_coef),
        .dcq_valid        (dcq_valid),
        .dcq_tag          (dcq_tag),
        .dcq_levels       (dcq_levels),
        .dcq_total_coeff  (dcq_total_coeff),
        .dcq_deq          (dcq_deq),
        .dcq_range_err    (dcq_range_err)
    );

    // SCOREBOARD
    typedef struct {
        int         tag;
        int         due;
        bit [255:0] levels;
        int         total;
        int         dc_coef;
        bit [127:0] rec;
        int         ssd;
        int         range_err;
        bit [255:0] deq;
    } expect_t;

    expect_t lvl_queue [$];
    expect_t rec_queue [$];
    expect_t dc_queue [$];

    // Results by tag, for the macroblock flows
    int         captured_dc [int];
    bit [255:0] captured_deq [int];

    always @(posedge clk) begin
        if (rst_n && lvl_valid) captured_dc[lvl_tag] = lvl_dc_coef;
        if (rst_n && dcq_valid) captured_deq[dcq_tag] = dcq_deq;
    end

    always @(posedge clk) begin
        expect_t e;
        if (rst_n && lvl_valid) begin
            if (lvl_queue.size() == 0) begin
                $error("tb_tq: level output without a block");
                errors++;
            end else begin
                e = lvl_queue.pop_front();
                checks++;
                if (e.due != cycle || lvl_tag != e.tag[TAG_W-1:0] || lvl_levels != e.levels ||
                    lvl_total_coeff != e.total[4:0] || lvl_dc_coef != e.dc_coef[15:0]) begin
                    $error("tb_tq: levels of tag %0d differ (cycle %0d due %0d, total %0d/%0d, dc %0d/%0d)\n got %h\n exp %h",
                           e.tag, cycle, e.due, lvl_total_coeff, e.total, lvl_dc_coef, e.dc_coef, lvl_levels, e.levels);
                    errors++;
                end
            end
        end
        if (rst_n && rec_valid) begin
            if (rec_queue.size() == 0) begin
                $error("tb_tq: reconstruction without a block");
                errors++;
            end else begin
                e = rec_queue.pop_front();
                checks++;
                if (e.due != cycle || rec_tag != e.tag[TAG_W-1:0] || rec_range_err != e.range_err[0] ||
                    (!e.range_err[0] && (rec_pixels != e.rec || rec_ssd != e.ssd[19:0]))) begin
                    $error("tb_tq: reconstruction of tag %0d differs (ssd %0d/%0d, range %0d/%0d)\n got %h\n exp %h",
                           e.tag, rec_ssd, e.ssd, rec_range_err, e.range_err, rec_pixels, e.rec);
                    errors++;
                end
            end
        end
        if (rst_n && dcq_valid) begin
            if (dc_queue.size() == 0) begin
                $error("tb_tq: DC output without input");
                errors++;
            end else begin
                e = dc_queue.pop_front();
                checks++;
                if (e.due != cycle || dcq_tag != e.tag[TAG_W-1:0] || dcq_levels != e.levels ||
                    dcq_total_coeff != e.total[4:0] || dcq_range_err != e.range_err[0] ||
                    (!e.range_err[0] && dcq_deq != e.deq)) begin
                    $error("tb_tq: DC tag %0d differs (total %0d/%0d range %0d/%0d)\n lv %h\n ex %h\n dq %h\n ex %h",
                           e.tag, dcq_total_coeff, e.total, dcq_range_err, e.range_err, dcq_levels, e.levels,
                           dcq_deq, e.deq);
                    errors++;
                end
            end
        end
    end

    // STIMULUS
    int next_tag = 1;
    int dc_count;
    int range_cases = 0;
    int boundary_cases = 0;
    int flows = 0;
    int dc_range_cases = 0;

    // Quantizer factor of position class 0 and the chroma QP of Table 8-15, at offset 0
    function automatic longint mf_even(input int rem);
        case (rem)
            0: return 13107;
            1: return 11916;
            2: return 10082;
            3: return 9362;
            4: return 8192;
            default: return 7282;
        endcase
    endfunction

    function automatic int chroma_qp_of(input int qp);
        int table_high [22] = '{29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36, 36, 37, 37, 37, 38, 38, 38, 39, 39, 39, 39};
        return qp < 30 ? qp : table_high[qp - 30];
    endfunction
    int coverage_qp [0:51][0:1];

    task automatic step;
        @(negedge clk);
        in_valid = 1'b0;
        dc_valid = 1'b0;
    endtask

    task automatic put_block(input int kind, input int qp, input int intra, input int offset,
                             input bit [127:0] source, input bit [127:0] pred, input int dc_in);
        expect_t e;
        bit [143:0] residual;
        int tag;
        for (int k = 0; k < 16; k++) begin
            int diff;
            diff = int'(source[8*k +: 8]) - int'(pred[8*k +: 8]);
            residual[9*k +: 9] = diff[8:0];
        end
        tag = next_tag;
        next_tag = (next_tag + 1) % 65536;
        model_tq_block(kind, qp, intra, offset, residual, pred, dc_in, e.levels, e.total, e.dc_coef, e.rec,
                       e.ssd, e.range_err);
        range_cases += e.range_err;
        e.tag = tag;
        e.due = cycle + LVL_LAT;
        lvl_queue.push_back(e);
        e.due = cycle + REC_LAT;
        rec_queue.push_back(e);
        in_valid         = 1'b1;
        in_tag           = tag[TAG_W-1:0];
        in_kind          = kind[1:0];
        in_intra         = intra[0];
        in_qp            = qp[5:0];
        chroma_qp_offset = offset[4:0];
        in_residual      = residual;
        in_pred          = pred;
        in_dc            = dc_in[15:0];
        coverage_qp[qp][intra]++;
    endtask

    task automatic put_dc(input int chroma, input int qp, input int intra, input int offset, input bit [255:0] coef);
        expect_t e;
        int tag;
        tag = next_tag;
        next_tag = (next_tag + 1) % 65536;
        model_tq_dc(chroma, qp, intra, offset, coef, e.levels, e.total, e.deq, e.range_err);
        dc_range_cases += e.range_err;
        e.tag = tag;
        e.due = cycle + DC_LAT;
        dc_queue.push_back(e);
        dc_valid  = 1'b1;
        dc_tag    = tag[TAG_W-1:0];
        dc_chroma = chroma[0];
        dc_intra  = intra[0];
        dc_qp     = qp[5:0];
        dc_coef   = coef;
        chroma_qp_offset = offset[4:0];
        dc_count++;
    endtask

    function automatic bit [127:0] random_pixels(input int style, input int base);
        bit [127:0] pixels;
        for (int k = 0; k < 16; k++) begin
            int value;
            case (style)
                0: value = $urandom_range(0, 255);
                1: value = base + $urandom_range(0, 20) - 10;
                2: value = ((k + k / 4) % 2 != 0) ? 255 : 0;
                default: value = $urandom_range(0, 1) ? 255 : 0;
            endcase
            if (value < 0) value = 0;
            if (value > 255) value = 255;
            pixels[8*k +: 8] = value[7:0];
        end
        return pixels;
    endfunction

    // Residual block whose coefficient in row 1 and column 1 equals target (at most 9180): every
    // sample starts at 255 with the sign of its weight, then the heaviest samples give way first.
    task automatic class1_block(input int target, output bit [127:0] source, output bit [127:0] pred);
        int row_weight [4] = '{2, 1, -1, -2};
        int excess = 9180 - target;
        source = '0;
        pred = '0;
        for (int pass = 4; pass >= 1; pass--) begin
            for (int k = 0; k < 16; k++) begin
                int weight = row_weight[k / 4] * row_weight[k % 4];
                int magnitude = weight < 0 ? -weight : weight;
                int value;
                if (magnitude != pass) continue;
                value = 255 - ((excess / magnitude > 255) ? 255 : excess / magnitude);
                excess -= (255 - value) * magnitude;
                if (weight > 0) source[8*k +: 8] = value[7:0];
                else pred[8*k +: 8] = value[7:0];
            end
        end
    endtask

    // TEST SEQUENCE
    bit [127:0] source;
    bit [127:0] pred;
    bit [255:0] coef;
    int offset;

    initial begin
        in_valid = 1'b0;
        dc_valid = 1'b0;
        chroma_qp_offset = 5'sd0;
        in_tag = '0;
        in_kind = 2'd0;
        in_intra = 1'b0;
        in_qp = 6'd0;
        in_residual = '0;
        in_pred = '0;
        in_dc = '0;
        dc_tag = '0;
        dc_chroma = 1'b0;
        dc_intra = 1'b0;
        dc_qp = 6'd0;
        dc_coef = '0;
        dc_count = 0;
        repeat (4) step();
        rst_n = 1'b1;
        step();

        // Extreme residuals of +255 and -255 at every QP, intra and inter, all kinds
        for (int qp = 0; qp < 52; qp++) begin
            for (int intra = 0; intra < 2; intra++) begin
                for (int kind = 0; kind < 3; kind++) begin
                    put_block(kind, qp, intra, 0, {16{8'd255}}, {16{8'd0}}, 16320);
                    step();
                    put_block(kind, qp, intra, 0, {16{8'd0}}, {16{8'd255}}, -16320);
                    step();
                    put_block(kind, qp, intra, 0, random_pixels(2, 0), random_pixels(3, 0), 0);
                    step();
                    put_block(kind, qp, intra, 0, random_pixels(0, 0), random_pixels(0, 0), (qp % 2 != 0) ? 32767 : -32768);
                    step();
                end
            end
        end

        // Random blocks at every QP, intra and inter, with the chroma offset in use
        for (int n = 0; n < 12000; n++) begin
            int kind;
            int style;
            int base;
            int dc_in;
            kind   = $urandom_range(0, 2);
            style  = $urandom_range(0, 3);
            base   = $urandom_range(0, 255);
            offset = $urandom_range(0, 24) - 12;
            source = random_pixels(style == 1 ? 1 : 0, base);
            pred   = random_pixels(style == 1 ? 1 : style, base);
            dc_in  = $urandom_range(0, 8000) - 4000;
            put_block(kind, n % 52, (n / 52) % 2, offset, source, pred, dc_in);

            // DC paths run beside the blocks and share the chroma offset of the cycle
            if ($urandom_range(0, 1) != 0) begin
                int chroma;
                int spread;
                chroma = $urandom_range(0, 1);
                spread = $urandom_range(0, 3);
                coef = '0;
                for (int k = 0; k < (chroma != 0 ? 4 : 16); k++) begin
                    int value;
                    case (spread)
                        0: value = $urandom_range(0, 8160) - 4080;
                        1: value = ($urandom_range(0, 1) != 0) ? 4080 : -4080;
                        2: value = 4080;
                        default: value = $urandom_range(0, 200) - 100;
                    endcase
                    coef[16*k +: 16] = value[15:0];
                end
                put_dc(chroma, $urandom_range(0, 51), $urandom_range(0, 1), offset, coef);
            end
            step();
            if ($urandom_range(0, 7) == 0) step();

            // Reset in the middle of traffic drops everything in flight
            if (n == 6000) begin
                rst_n = 1'b0;
                step();
                lvl_queue.delete();
                rec_queue.delete();
                dc_queue.delete();
                step();
                rst_n = 1'b1;
                checks++;
                if (lvl_valid || rec_valid || dcq_valid) begin
                    $error("tb_tq: output valid right after reset");
                    errors++;
                end
            end
        end

        // One nonzero DC term whose transform lands exactly on a rounding boundary of the quantizer
        for (int qp = 0; qp < 52; qp++) begin
            for (int intra = 0; intra < 2; intra++) begin
                for (int chroma = 0; chroma < 2; chroma++) begin
                    int qpc;
                    int qbits;
                    longint round;
                    qpc   = chroma != 0 ? chroma_qp_of(qp) : qp;
                    qbits = 16 + qpc / 6;
                    round = 2 * ((longint'(1) << (qbits - 1)) / (intra != 0 ? 3 : 6));
                    for (int v = 1; v <= 8160; v++) begin
                        longint term;
                        term = longint'(chroma != 0 ? v : v / 2) * mf_even(qpc % 6) + round;
                        if (term % (longint'(1) << qbits) == 0) begin
                            put_dc(chroma, qp, intra, 0, {240'd0, v[15:0]});
                            step();
                            boundary_cases++;
                            break;
                        end
                    end
                end
            end
        end

        // Intra offset at QP 18 to 23 (qbits 18): no reachable term lies within one of a rounding
        // boundary, so these sit at the nearest ones. Coefficient 6928 of class 1 at QP 22 moves with
        // f - 6, 3469 at QP 19 with f + 7, and Intra 16x16 DC terms of 21827 and -21867 at QP 18
        // with f - 2 and f + 3.
        class1_block(6928, source, pred);
        put_block(0, 22, 1, 0, source, pred, 0);
        step();
        class1_block(3469, source, pred);
        put_block(0, 19, 1, 0, source, pred, 0);
        step();
        coef = '0;
        for (int k = 0; k < 10; k++) coef[16*k +: 16] = 16'sd4080;
        coef[160 +: 16] = 16'sd2854;
        put_dc(0, 18, 1, 0, coef);
        step();
        for (int k = 0; k < 10; k++) coef[16*k +: 16] = -16'sd4080;
        coef[160 +: 16] = -16'sd2934;
        put_dc(0, 18, 1, 0, coef);
        step();
        boundary_cases += 4;

        // Intra 16x16 and chroma flows: forward pass, DC path fed from the DC outputs, second pass
        for (int mb = 0; mb < 60; mb++) begin
            int qp;
            int chroma;
            int blocks;
            int first_tag;
            int dc_tag_used;
            bit [127:0] mb_source [16];
            bit [127:0] mb_pred [16];
            qp     = $urandom_range(0, 51);
            chroma = mb % 2;
            blocks = chroma != 0 ? 4 : 16;
            offset = chroma != 0 ? $urandom_range(0, 24) - 12 : 0;
            first_tag = next_tag;
            for (int b = 0; b < blocks; b++) begin
                mb_source[b] = random_pixels(0, 0);
                mb_pred[b]   = random_pixels(1, $urandom_range(0, 255));
                put_block(chroma != 0 ? 2 : 1, qp, 1, offset, mb_source[b], mb_pred[b], 0);
                step();
            end
            repeat (LVL_LAT + 1) step();
            coef = '0;
            for (int b = 0; b < blocks; b++) begin
                int value;
                value = captured_dc[(first_tag + b) % 65536];
                coef[16*b +: 16] = value[15:0];
            end
            dc_tag_used = next_tag;
            put_dc(chroma, qp, 1, offset, coef);
            step();
            repeat (DC_LAT + 1) step();
            for (int b = 0; b < blocks; b++) begin
                int dc_value;
                dc_value = $signed(captured_deq[dc_tag_used % 65536][16*b +: 16]);
                put_block(chroma != 0 ? 2 : 1, qp, 1, offset, mb_source[b], mb_pred[b], dc_value);
                step();
            end
            flows++;
        end
        repeat (REC_LAT + 2) step();

        // DC terms beyond those of a real block drive the decoder's values out of range
        for (int qp = 30; qp < 52; qp++) begin
            put_dc(0, qp, 1, 0, {16{16'sd32767}});
            step();
            put_dc(1, qp, 0, 0, {16{-16'sd32768}});
            step();
        end

        // Extreme DC sets at every QP
        for (int qp = 0; qp < 52; qp++) begin
            for (int chroma = 0; chroma < 2; chroma++) begin
                put_dc(chroma, qp, 1, 0, {16{16'sd4080}});
                step();
                put_dc(chroma, qp, 0, 0, {16{-16'sd4080}});
                step();
            end
        end
        repeat (REC_LAT + 2) step();

        checks++;
        if (lvl_queue.size() != 0 || rec_queue.size() != 0 || dc_queue.size() != 0) begin
            $error("tb_tq: results missing at the end");
            errors++;
        end
        for (int qp = 0; qp < 52; qp++) begin
            if (coverage_qp[qp][0] == 0 || coverage_qp[qp][1] == 0) begin
                $error("tb_tq: QP %0d not covered", qp);
                errors++;
            end
        end
        if (errors == 0 && checks > 20000 && dc_count > 1000 && range_cases > 0 && dc_range_cases > 0 && flows == 60) begin
            $display("tb_tq: %0d checks, %0d DC sets, %0d blocks and %0d DC sets out of range, %0d rounding boundaries",
                     checks, dc_count, range_cases, dc_range_cases, boundary_cases);
            $display("PASS tb_tq");
        end else begin
            $error("tb_tq: %0d errors in %0d checks", errors, checks);
        end
        $finish;
    end

endmodule
