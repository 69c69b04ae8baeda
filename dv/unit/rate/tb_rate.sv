`timescale 1ns / 1ps

module tb_rate;

    import "DPI-C" function int model_block_bits(input int kind, input int nc, input bit [255:0] levels,
                                                 output int total_coeff, output int uncodable);
    import "DPI-C" function int model_last_part(input int which);
    import "DPI-C" function int model_nc(input int avail_left, input int avail_top, input int total_left,
                                         input int total_top, input int chroma_dc);
    import "DPI-C" function int model_mb_bits(input int p_slice, input int skip_run, input int mb_type,
                                              input int sub_types, input bit [63:0] i4_modes,
                                              input int chroma_mode, input int cbp, input int qp_delta,
                                              input int num_mvd, input bit [351:0] mvd,
                                              input bit [269:0] blk_bits, output int layer_bits);

    localparam LANES      = 2;
    localparam TAG_W      = 16;
    localparam RATE_LAT   = 6;
    localparam MB_LAT     = 3;
    localparam WATCHDOG   = 200000;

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
            $fatal(1, "tb_rate: watchdog expired at cycle %0d", cycle);
        end
    end

    // RATE LANES
    reg  [LANES-1:0]         in_valid;
    reg  [LANES*TAG_W-1:0]   in_tag;
    reg  [LANES*2-1:0]       in_kind;
    reg  [LANES*6-1:0]       in_nc;
    reg  [LANES*256-1:0]     in_levels;
    wire [LANES-1:0]         out_valid;
    wire [LANES*TAG_W-1:0]   out_tag;
    wire [LANES*10-1:0]      out_bits;
    wire [LANES*5-1:0]       out_total_coeff;
    wire [LANES-1:0]         out_uncodable;

    gv_rate #(
        .LANES (LANES),
        .TAG_W (TAG_W)
    ) dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .in_valid        (in_valid),
        .in_tag          (in_tag),
        .in_kind         (in_kind),
        .in_nc           (in_nc),
        .in_levels       (in_levels),
        .out_valid       (out_valid),
        .out_tag         (out_tag),
        .out_bits        (out_bits),
        .out_total_coeff (out_total_coeff),
        .out_uncodable   (out_uncodable)
    );

    // NC HELPER
    reg              nc_left_ok;
    reg              nc_top_ok;
    reg  [4:0]       nc_left;
    reg  [4:0]       nc_top;
    reg              nc_chroma_dc;
    wire signed [5:0] nc_out;

    gv_rate_nc u_nc (
        .avail_left (nc_left_ok),
        .avail_top  (nc_top_ok),
        .total_left (nc_left),
        .total_top  (nc_top),
        .chroma_dc  (nc_chroma_dc),
        .nc         (nc_out)
    );

    // MACROBLOCK SUM
    reg              mb_valid;
    reg [TAG_W-1:0]  mb_tag;
    reg              mb_p_slice;
    reg [13:0]       mb_skip_run;
    reg [4:0]        mb_type;
    reg [7:0]        mb_sub_types;
    reg [63:0]       mb_i4_modes;
    reg [1:0]        mb_chroma_mode;
    reg [5:0]        mb_cbp;
    reg signed [6:0] mb_qp_delta;
    reg [4:0]        mb_num_mvd;
    reg [351:0]      mb_mvd;
    reg [269:0]      mb_blk_bits;
    wire             mb_out_valid;
    wire [TAG_W-1:0] mb_out_tag;
    wire [15:0]      mb_out_bits;
    wire [15:0]      mb_out_layer_bits;

    gv_rate_mb #(
        .TAG_W (TAG_W)
    ) u_mb (
        .clk            (clk),
        .rst_n          (rst_n),
        .in_valid       (mb_valid),
        .in_tag         (mb_tag),
        .in_p_slice     (mb_p_slice),
        .in_skip_run    (mb_skip_run),
        .in_mb_type     (mb_type),
        .in_sub_types   (mb_sub_types),
        .in_i4_modes    (mb_i4_modes),
        .in_chroma_mode (mb_chroma_mode),
        .in_cbp         (mb_cbp),
        .in_qp_delta    (mb_qp_delta),
        .in_num_mvd     (mb_num_mvd),
        .in_mvd         (mb_mvd),
        .in_blk_bits    (mb_blk_bits),
        .out_valid      (mb_out_valid),
        .out_tag        (mb_out_tag),
        .out_bits       (mb_out_bits),
        .out_layer_bits (mb_out_layer_bits)
    );

    // SCOREBOARD
    typedef struct {
        int tag;
        int bits;
        int total;
        int bad;
        int due;
    } expect_t;

    expect_t lane_queue [LANES][$];
    expect_t mb_queue [$];

    always @(posedge clk) begin
        for (int lane = 0; lane < LANES; lane++) begin
            if (rst_n && out_valid[lane]) begin
                if (lane_queue[lane].size() == 0) begin
                    $error("tb_rate: lane %0d result without a block", lane);
                    errors++;
                end else begin
                    expect_t e;
                    e = lane_queue[lane].pop_front();
                    checks++;
                    if (e.due != cycle) begin
                        $error("tb_rate: lane %0d tag %0d came at cycle %0d, due %0d", lane, e.tag, cycle, e.due);
                        errors++;
                    end
                    // The bit count of an uncodable block has no meaning
                    if (out_tag[lane*TAG_W +: TAG_W] != e.tag[TAG_W-1:0] ||
                        (out_bits[lane*10 +: 10] != e.bits[9:0] && !e.bad[0]) ||
                        out_total_coeff[lane*5 +: 5] != e.total[4:0] || out_uncodable[lane] != e.bad[0]) begin
                        $error("tb_rate: lane %0d tag %0d got bits %0d tc %0d bad %0d, expected %0d %0d %0d",
                               lane, e.tag, out_bits[lane*10 +: 10], out_total_coeff[lane*5 +: 5],
                               out_uncodable[lane], e.bits, e.total, e.bad);
                        errors++;
                    end
                end
            end
        end
        if (rst_n && mb_out_valid) begin
            if (mb_queue.size() == 0) begin
                $error("tb_rate: macroblock result without input");
                errors++;
            end else begin
                expect_t e;
                e = mb_queue.pop_front();
                checks++;
                if (e.due != cycle || mb_out_tag != e.tag[TAG_W-1:0] || mb_out_bits != e.bits[15:0] ||
                    mb_out_layer_bits != e.total[15:0]) begin
                    $error("tb_rate: macroblock tag %0d got %0d/%0d at %0d, expected %0d/%0d at %0d",
                           e.tag, mb_out_bits, mb_out_layer_bits, cycle, e.bits, e.total, e.due);
                    errors++;
                end
            end
        end
    end

    // STIMULUS HELPERS
    int next_tag = 1;

    function automatic bit [255:0] pack16(input int values [16]);
        bit [255:0] packed_levels;
        for (int i = 0; i < 16; i++) begin
            packed_levels[16*i +: 16] = values[i][15:0];
        end
        return packed_levels;
    endfunction

    // Drive one block on a lane for this cycle and queue its expected result
    task automatic put_block(input int lane, input int kind, input int nc, input bit [255:0] levels,
                             output int bits, output int total, output int bad);
        int tag;
        expect_t e;
        tag  = next_tag;
        next_tag = (next_tag + 1) % 65536;
        bits = model_block_bits(kind, nc, levels, total, bad);
        in_valid[lane]                 = 1'b1;
        in_tag[lane*TAG_W +: TAG_W]    = tag[TAG_W-1:0];
        in_kind[lane*2 +: 2]           = kind[1:0];
        in_nc[lane*6 +: 6]             = nc[5:0];
        in_levels[lane*256 +: 256]     = levels;
        e.tag   = tag;
        e.bits  = bits;
        e.total = total;
        e.bad   = bad;
        e.due   = cycle + RATE_LAT;
        lane_queue[lane].push_back(e);
    endtask

    task automatic idle_inputs;
        in_valid = '0;
        mb_valid = 1'b0;
    endtask

    task automatic step;
        @(negedge clk);
        idle_inputs();
    endtask

    task automatic drain;
        repeat (RATE_LAT + 2) begin
            idle_inputs();
            step();
        end
    endtask

    task automatic check(input bit condition, input string what);
        checks++;
        if (!condition) begin
            $error("tb_rate: %s", what);
            errors++;
        end
    endtask

    function automatic int random_level(input int style);
        int magnitude;
        int roll;
        roll = $urandom_range(0, 99);
        case (style)
            0: magnitude = (roll < 55) ? 0 : (roll < 85) ? 1 : $urandom_range(2, 4);
            1: magnitude = (roll < 20) ? 0 : (roll < 40) ? 1 : (roll < 80) ? $urandom_range(2, 15) : $urandom_range(16, 300);
            2: magnitude = (roll < 5) ? 1 : $urandom_range(16, 2100);
            default: magnitude = (roll < 90) ? 0 : $urandom_range(1, 40);
        endcase
        return ($urandom_range(0, 1) != 0) ? -magnitude : magnitude;
    endfunction

    // TEST SEQUENCE
    int values [16];
    int bits;
    int total;
    int bad;
    int nc;
    int layer;
    bit [255:0] levels;

    initial begin
        in_valid = '0;
        in_tag = '0;
        in_kind = '0;
        in_nc = '0;
        in_levels = '0;
        mb_valid = 1'b0;
        nc_left_ok = 1'b0;
        nc_top_ok = 1'b0;
        nc_left = 5'd0;
        nc_top = 5'd0;
        nc_chroma_dc = 1'b0;
        repeat (4) step();
        rst_n = 1'b1;
        step();

        // Worked example of CAVLC bit-length estimation, section 2.1.2.6
        nc_left_ok = 1'b1;
        nc_top_ok = 1'b1;
        nc_left = 5'd8;
        nc_top = 5'd6;
        #0.1;
        check(nc_out == 6'sd7, $sformatf("worked example nC %0d, expected 7", nc_out));
        values = '{-2, -2, 1, 10, 0, 3, -1, 8, -4, 1, 5, -1, 4, 1, 0, 0};
        put_block(0, 0, 7, pack16(values), bits, total, bad);
        check(bits == 73 && total == 13 && bad == 0, $sformatf("worked example model gives %0d bits, TC %0d", bits, total));
        check(model_last_part(5) == 1, "worked example T1");
        check(model_last_part(0) == 9, "worked example coeff_token length");
        check(model_last_part(1) == 1, "worked example trailing ones length");
        check(model_last_part(2) == 51, "worked example level length");
        check(model_last_part(3) == 3, "worked example total_zeros length");
        check(model_last_part(4) == 9, "worked example run_before length");
        step();

        // T1 = 2, TC = 10 and nC = 1 give a 14-bit coeff_token, section 2.1.2.1
        idle_inputs();
        values = '{3, 2, -2, 2, 0, 2, 2, -2, 2, 0, 1, -1, 0, 0, 0, 0};
        put_block(1, 0, 1, pack16(values), bits, total, bad);
        check(model_last_part(0) == 14 && model_last_part(5) == 2 && total == 10, "coeff_token of T1 2, TC 10, nC 1");
        step();
        drain();

        // All sixteen coefficients nonzero, levels of 16 and more take the escape code
        values = '{20, -17, 16, 300, -2000, 16, 45, -16, 18, 19, -22, 1000, 16, -16, 17, 2000};
        put_block(0, 0, 3, pack16(values), bits, total, bad);
        check(total == 16 && bad == 0 && model_last_part(6) > 0, "sixteen escapes block uses escape codes");
        step();
        values = '{-16, 16, -16, 16, -16, 16, -16, 16, -16, 16, -16, 16, -16, 16, -16, 16};
        put_block(1, 0, 9, pack16(values), bits, total, bad);
        check(total == 16 && bad == 0, "alternating 16 block is codable");
        step();

        // Largest codable and smallest uncodable first level at suffixLength 0
        foreach (values[i]) values[i] = 0;
        values[0] = 2064;
        put_block(0, 0, 0, pack16(values), bits, total, bad);
        check(bad == 0 && bits == 1 + 6 + 28 + 0 - 1 + 1, $sformatf("level 2064 is codable in %0d bits", bits));
        values[0] = 2065;
        put_block(1, 0, 0, pack16(values), bits, total, bad);
        check(bad == 1, "level 2065 needs level_prefix 16");
        step();
        values[0] = -2064;
        put_block(0, 0, 0, pack16(values), bits, total, bad);
        check(bad == 0, "level -2064 is codable");
        values[0] = -2065;
        put_block(1, 0, 0, pack16(values), bits, total, bad);
        check(bad == 1, "level -2065 needs level_prefix 16");
        step();
        values = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 30000};
        put_block(0, 0, 12, pack16(values), bits, total, bad);
        check(bad == 1, "level 30000 after suffixLength growth is uncodable");
        step();
        drain();

        // nC at picture edges and slice boundaries: a neighbour outside is unavailable
        for (int left_ok = 0; left_ok < 2; left_ok++) begin
            for (int top_ok = 0; top_ok < 2; top_ok++) begin
                for (int trial = 0; trial < 40; trial++) begin
                    nc_left_ok = left_ok[0];
                    nc_top_ok = top_ok[0];
                    nc_left = 5'($urandom_range(0, 16));
                    nc_top = 5'($urandom_range(0, 16));
                    nc_chroma_dc = ($urandom_range(0, 9) == 0);
                    #0.1;
                    check(nc_out == model_nc(left_ok, top_ok, nc_left, nc_top, nc_chroma_dc),
                          $sformatf("nC left %0d/%0d top %0d/%0d chroma %0d gave %0d", left_ok, nc_left, top_ok,
                                    nc_top, nc_chroma_dc, nc_out));
                end
            end
        end
        nc_chroma_dc = 1'b1;
        #0.1;
        check(nc_out == -6'sd1, "chroma DC nC is -1");
        nc_chroma_dc = 1'b0;

        // Intra 16x16 AC blocks: fifteen coefficients, nC from the neighbours' AC counts
        values = '{99, 1, -1, 2, 3, 1, 1, -4, 5, 2, 1, 1, -1, 6, 7, 1};
        nc_left_ok = 1'b1;
        nc_top_ok = 1'b0;
        nc_left = 5'd15;
        #0.1;
        nc = nc_out;
        put_block(0, 1, nc, pack16(values), bits, total, bad);
        check(total == 15 && model_last_part(3) == 0, "full AC block has no total_zeros");
        step();
        values = '{-50, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1};
        put_block(1, 1, 0, pack16(values), bits, total, bad);
        check(total == 1, "AC block ignores scan position 0");
        step();

        // Chroma DC with nC = -1; the entries above 3 are ignored
        values = '{1, 0, -1, 0, 77, 77, 77, 77, 77, 77, 77, 77, 77, 77, 77, 77};
        put_block(0, 2, -1, pack16(values), bits, total, bad);
        check(total == 2, "chroma DC counts four entries");
        step();
        values = '{-3, 2, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
        put_block(1, 2, -1, pack16(values), bits, total, bad);
        step();
        drain();

        // Random blocks on both lanes with gaps
        for (int n = 0; n < 20000; n++) begin
            idle_inputs();
            for (int lane = 0; lane < LANES; lane++) begin
                if ($urandom_range(0, 99) < 80) begin
                    int kind;
                    int style;
                    kind  = $urandom_range(0, 2);
                    style = $urandom_range(0, 3);
                    for (int i = 0; i < 16; i++) values[i] = random_level(style);
                    if (kind == 2) begin
                        for (int i = 4; i < 16; i++) values[i] = $urandom_range(0, 65535) - 32768;
                    end
                    if (kind == 1) values[0] = $urandom_range(0, 65535) - 32768;
                    nc = $urandom_range(0, 16);
                    put_block(lane, kind, nc, pack16(values), bits, total, bad);
                end
            end
            step();

            // Reset in the middle of traffic drops every block in flight
            if (n == 10000) begin
                rst_n = 1'b0;
                step();
                step();
                for (int lane = 0; lane < LANES; lane++) lane_queue[lane].delete();
                rst_n = 1'b1;
                check(out_valid == '0, "no lane result right after reset");
            end
        end
        drain();

        // Random macroblocks
        for (int n = 0; n < 3000; n++) begin
            expect_t e;
            int tag;
            int intra_type;
            int luma;
            int chroma;
            int expected;
            mb_valid       = 1'b1;
            tag            = next_tag;
            next_tag       = (next_tag + 1) % 65536;
            mb_tag         = tag[TAG_W-1:0];
            mb_p_slice     = $urandom_range(0, 1);
            mb_skip_run    = ($urandom_range(0, 3) == 0) ? 14'($urandom_range(0, 8703)) : 14'($urandom_range(0, 3));
            mb_type        = mb_p_slice ? 5'($urandom_range(0, 29)) : 5'($urandom_range(0, 24));
            mb_sub_types   = 8'($urandom());
            mb_i4_modes    = {$urandom(), $urandom()};
            for (int b = 0; b < 16; b++) begin
                if ($urandom_range(0, 2) == 0) mb_i4_modes[4*b +: 4] = 4'd8;
                else mb_i4_modes[4*b +: 4] = 4'($urandom_range(0, 7));
            end
            mb_chroma_mode = 2'($urandom_range(0, 3));
            mb_cbp         = 6'($urandom_range(0, 47));
            intra_type     = mb_p_slice ? mb_type - 5 : mb_type;
            if (intra_type > 0) begin
                luma   = ((intra_type - 1) / 12) != 0 ? 15 : 0;
                chroma = ((intra_type - 1) % 12) / 4;
                mb_cbp = 6'(chroma * 16 + luma);
            end
            mb_qp_delta    = 7'($urandom_range(0, 51) - 26);
            mb_num_mvd     = 5'($urandom_range(0, 16));
            for (int c = 0; c < 32; c++) mb_mvd[11*c +: 11] = 11'($urandom_range(0, 2047));
            for (int k = 0; k < 27; k++) mb_blk_bits[10*k +: 10] = 10'($urandom_range(0, 1023));
            expected = model_mb_bits(mb_p_slice, mb_skip_run, mb_type, mb_sub_types, mb_i4_modes, mb_chroma_mode,
                                     mb_cbp, mb_qp_delta, mb_num_mvd, mb_mvd, mb_blk_bits, layer);
            e.tag   = tag;
            e.bits  = expected;
            e.total = layer;
            e.bad   = 0;
            e.due   = cycle + MB_LAT;
            mb_queue.push_back(e);
            step();
            if ($urandom_range(0, 3) == 0) begin
                mb_valid = 1'b0;
                step();
            end
        end
        // Every coded_block_pattern of an Intra 4x4 and of a P_L0_16x16 macroblock
        for (int n = 0; n < 96; n++) begin
            expect_t e;
            int tag;
            int expected;
            mb_valid    = 1'b1;
            tag         = next_tag;
            next_tag    = (next_tag + 1) % 65536;
            mb_tag      = tag[TAG_W-1:0];
            mb_p_slice  = n >= 48;
            mb_type     = 5'd0;
            mb_cbp      = 6'(n % 48);
            mb_num_mvd  = 5'd1;
            expected = model_mb_bits(mb_p_slice, mb_skip_run, mb_type, mb_sub_types, mb_i4_modes, mb_chroma_mode,
                                     mb_cbp, mb_qp_delta, mb_num_mvd, mb_mvd, mb_blk_bits, layer);
            e.tag   = tag;
            e.bits  = expected;
            e.total = layer;
            e.bad   = 0;
            e.due   = cycle + MB_LAT;
            mb_queue.push_back(e);
            step();
        end
        idle_inputs();
        repeat (MB_LAT + 2) step();

        check(lane_queue[0].size() == 0 && lane_queue[1].size() == 0 && mb_queue.size() == 0,
              "every queued result arrived");
        if (errors == 0 && checks > 20000) begin
            $display("tb_rate: %0d checks", checks);
            $display("PASS tb_rate");
        end else begin
            $error("tb_rate: %0d errors in %0d checks", errors, checks);
        end
        $finish;
    end

endmodule
