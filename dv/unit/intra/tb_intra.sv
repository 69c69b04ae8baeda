`timescale 1ns / 1ps

module tb_intra;

    import "DPI-C" function void model_i4(input bit [103:0] nbr, input int left_ok, input int top_ok,
                                          input int topleft_ok, input int topright_ok, input bit [127:0] src,
                                          input int pred_mode, input int lambda);
    import "DPI-C" function int model_i4_pred(input int mode, input int index);
    import "DPI-C" function int model_i4_satd(input int mode);
    import "DPI-C" function int model_i4_cost(input int mode);
    import "DPI-C" function int model_i4_order(input int rank);
    import "DPI-C" function int model_i4_avail();
    import "DPI-C" function int model_i4_count();
    import "DPI-C" function void model_i16(input int left_ok, input int top_ok, input int topleft_ok,
                                           input bit [127:0] top, input bit [127:0] left, input int topleft,
                                           input bit [127:0] ctop, input bit [127:0] cleft, input int ctopleft,
                                           input bit [3071:0] src);
    import "DPI-C" function void model_i16_row(input int chroma, input int mode, input int row,
                                               output bit [127:0] data);
    import "DPI-C" function int model_i16_satd(input int chroma, input int mode);
    import "DPI-C" function int model_i16_order(input int chroma, input int rank);
    import "DPI-C" function int model_i16_avail(input int chroma);
    import "DPI-C" function int model_i16_count(input int chroma);

    localparam I4_PRED_LAT = 2;
    localparam I4_DONE_LAT = 8;
    localparam WATCHDOG    = 400000;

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
            $fatal(1, "tb_intra: watchdog expired at cycle %0d", cycle);
        end
    end

    // DEVICE UNDER TEST
    reg            i4_valid = 1'b0;
    reg [103:0]    i4_nbr;
    reg            i4_avail_left;
    reg            i4_avail_top;
    reg            i4_avail_topleft;
    reg            i4_avail_topright;
    reg [127:0]    i4_src;
    reg [3:0]      i4_pred_mode;
    reg [8:0]      i4_lambda;
    wire           i4_pred_valid;
    wire [1151:0]  i4_pred;
    wire           i4_done;
    wire [8:0]     i4_mode_avail;
    wire [134:0]   i4_satd;
    wire [143:0]   i4_cost;
    wire [35:0]    i4_order;
    wire [3:0]     i4_num_avail;
    wire           i16_idle;
    reg            i16_start = 1'b0;
    reg            i16_avail_left;
    reg            i16_avail_top;
    reg            i16_avail_topleft;
    reg [127:0]    i16_top;
    reg [127:0]    i16_left;
    reg [7:0]      i16_topleft;
    reg [127:0]    c_top;
    reg [127:0]    c_left;
    reg [15:0]     c_topleft;
    reg            i16_src_valid = 1'b0;
    wire           i16_src_ready;
    reg [127:0]    i16_src_row;
    wire           i16_done;
    wire [3:0]     i16_mode_avail;
    wire [75:0]    i16_satd;
    wire [7:0]     i16_order;
    wire [2:0]     i16_num_avail;
    wire [3:0]     c_mode_avail;
    wire [75:0]    c_satd;
    wire [7:0]     c_order;
    wire [2:0]     c_num_avail;
    reg            pred_rd_en = 1'b0;
    reg            pred_rd_chroma;
    reg [1:0]      pred_rd_mode;
    reg [3:0]      pred_rd_row;
    wire [127:0]   pred_rd_data;

    gv_intra dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .i4_valid          (i4_valid),
        .i4_nbr            (i4_nbr),
        .i4_avail_left     (i4_avail_left),
        .i4_avail_top      (i4_avail_top),
        .i4_avail_topleft  (i4_avail_topleft),
        .i4_avail_topright (i4_avail_topright),
        .i4_src            (i4_src),
        .i4_pred_mode      (i4_pred_mode),
        .i4_lambda         (i4_lambda),
        .i4_pred_valid     (i4_pred_valid),
        .i4_pred           (i4_pred),
        .i4_done           (i4_done),
        .i4_mode_avail     (i4_mode_avail),
        .i4_satd           (i4_satd),
        .i4_cost           (i4_cost),
        .i4_order          (i4_order),
        .i4_num_avail      (i4_num_avail),
        .i16_idle          (i16_idle),
        .i16_start         (i16_start),
        .i16_avail_left    (i16_avail_left),
        .i16_avail_top     (i16_avail_top),
        .i16_avail_topleft (i16_avail_topleft),
        .i16_top           (i16_top),
        .i16_left          (i16_left),
        .i16_topleft       (i16_topleft),
        .c_top             (c_top),
        .c_left            (c_left),
        .c_topleft         (c_topleft),
        .i16_src_valid     (i16_src_valid),
        .i16_src_ready     (i16_src_ready),
        .i16_src_row       (i16_src_row),
        .i16_done          (i16_done),
        .i16_mode_avail    (i16_mode_avail),
        .i16_satd          (i16_satd),
        .i16_order         (i16_order),
        .i16_num_avail     (i16_num_avail),
        .c_mode_avail      (c_mode_avail),
        .c_satd            (c_satd),
        .c_order           (c_order),
        .c_num_avail       (c_num_avail),
        .pred_rd_en        (pred_rd_en),
        .pred_rd_chroma    (pred_rd_chroma),
        .pred_rd_mode      (pred_rd_mode),
        .pred_rd_row       (pred_rd_row),
        .pred_rd_data      (pred_rd_data)
    );

    task automatic step;
        @(negedge clk);
    endtask

    task automatic check(input bit condition, input string what);
        checks++;
        if (!condition) begin
            $error("tb_intra: %s", what);
            errors++;
        end
    endtask

    function automatic bit [127:0] random_bytes(input int count, input int style, input int base);
        bit [127:0] bytes;
        bytes = '0;
        for (int k = 0; k < count; k++) begin
            int value;
            case (style)
                0: value = $urandom_range(0, 255);
                1: value = base + k * 3 + $urandom_range(0, 4);
                2: value = ($urandom_range(0, 1) != 0) ? 255 : 0;
                default: value = base;
            endcase
            if (value > 255) value = 255;
            bytes[8*k +: 8] = value[7:0];
        end
        return bytes;
    endfunction

    // INTRA 4X4 BLOCK CHECK
    int i4_blocks = 0;

    task automatic run_i4_block(input int avail_bits, input int style);
        int base;
        int avail;
        int count;
        base = $urandom_range(0, 200);
        i4_nbr            = {random_bytes(13, style, base)}[103:0];
        i4_src            = random_bytes(16, style == 3 ? 0 : style, base);
        i4_avail_left     = avail_bits[3];
        i4_avail_top      = avail_bits[2];
        i4_avail_topleft  = avail_bits[1];
        i4_avail_topright = avail_bits[0];
        i4_pred_mode      = 4'($urandom_range(0, 8));
        i4_lambda         = 9'($urandom_range(1, 334));
        model_i4(i4_nbr, i4_avail_left, i4_avail_top, i4_avail_topleft, i4_avail_topright, i4_src,
                 i4_pred_mode, i4_lambda);
        i4_valid = 1'b1;
        step();
        i4_valid = 1'b0;
        repeat (I4_PRED_LAT - 1) step();
        avail = model_i4_avail();
        check(i4_pred_valid, "i4_pred_valid at its latency");
        for (int m = 0; m < 9; m++) begin
            if (avail[m]) begin
                for (int k = 0; k < 16; k++) begin
                    check(i4_pred[128*m + 8*k +: 8] == model_i4_pred(m, k)[7:0],
                          $sformatf("i4 mode %0d sample %0d: %0d, expected %0d (avail %b)", m, k,
                                    i4_pred[128*m + 8*k +: 8], model_i4_pred(m, k), avail_bits[3:0]));
                end
            end
        end
        repeat (I4_DONE_LAT - I4_PRED_LAT) step();
        check(i4_done, "i4_done at its latency");
        check(i4_mode_avail == avail[8:0], $sformatf("i4 mode availability %b, expected %b", i4_mode_avail, avail[8:0]));
        count = model_i4_count();
        check(i4_num_avail == count[3:0], "i4 number of available modes");
        for (int m = 0; m < 9; m++) begin
            if (avail[m]) begin
                check(i4_satd[15*m +: 15] == model_i4_satd(m)[14:0],
                      $sformatf("i4 SATD of mode %0d: %0d, expected %0d", m, i4_satd[15*m +: 15], model_i4_satd(m)));
                check(i4_cost[16*m +: 16] == model_i4_cost(m)[15:0], $sformatf("i4 cost of mode %0d", m));
            end
        end
        for (int r = 0; r < count; r++) begin
            check(i4_order[4*r +: 4] == model_i4_order(r)[3:0],
                  $sformatf("i4 rank %0d: mode %0d, expected %0d", r, i4_order[4*r +: 4], model_i4_order(r)));
        end
        i4_blocks++;
    endtask

    // BACK-TO-BACK 4X4 MONITOR
    typedef struct {
        int avail;
        int count;
        int satd [9];
        int order [9];
    } i4_expect_t;

    i4_expect_t i4_queue [$];
    int i4_streamed = 0;

    always @(posedge clk) begin
        i4_expect_t e;
        if (rst_n && i4_done && i4_queue.size() != 0) begin
            e = i4_queue.pop_front();
            i4_streamed++;
            checks++;
            if (i4_mode_avail != e.avail[8:0] || i4_num_avail != e.count[3:0]) begin
                $error("tb_intra: streamed 4x4 block availability %b/%0d, expected %b/%0d", i4_mode_avail,
                       i4_num_avail, e.avail[8:0], e.count);
                errors++;
            end
            for (int m = 0; m < 9; m++) begin
                if ((e.avail[m] && i4_satd[15*m +: 15] != e.satd[m][14:0]) ||
                    (m < e.count && i4_order[4*m +: 4] != e.order[m][3:0])) begin
                    $error("tb_intra: streamed 4x4 block differs at mode or rank %0d", m);
                    errors++;
                end
            end
        end
    end

    // INTRA 16X16 AND CHROMA CHECK
    int i16_runs = 0;
    bit [3071:0] mb_src;

    task automatic run_i16(input int avail_bits, input int style, input bit reset_inside);
        int base;
        int row;
        int waited;
        int avail;
        int count;
        bit [127:0] expected_row;
        base = $urandom_range(0, 200);
        i16_avail_left    = avail_bits[2];
        i16_avail_top     = avail_bits[1];
        i16_avail_topleft = avail_bits[0];
        i16_top     = random_bytes(16, style, base);
        i16_left    = random_bytes(16, style, base);
        i16_topleft = 8'($urandom_range(0, 255));
        c_top       = random_bytes(16, style, base);
        c_left      = random_bytes(16, style, base);
        c_topleft   = 16'($urandom());
        for (int r = 0; r < 24; r++) begin
            mb_src[128*r +: 128] = random_bytes(16, style == 3 ? 0 : style, base);
        end
        model_i16(i16_avail_left, i16_avail_top, i16_avail_topleft, i16_top, i16_left, i16_topleft, c_top,
                  c_left, c_topleft, mb_src);

        waited = 0;
        while (!i16_idle) begin
            step();
            waited++;
            if (waited > 100) begin
                $error("tb_intra: 16x16 search never became idle");
                errors++;
                break;
            end
        end
        i16_start = 1'b1;
        step();
        i16_start = 1'b0;

        // Source rows with random gaps, held while not accepted
        row = 0;
        while (row < 24) begin
            i16_src_valid = ($urandom_range(0, 3) != 0);
            i16_src_row   = mb_src[128*row +: 128];
            @(posedge clk);
            if (i16_src_valid && i16_src_ready) begin
                row++;
            end
            step();
            if (reset_inside && row == 9) begin
                i16_src_valid = 1'b0;
                rst_n = 1'b0;
                step();
                rst_n = 1'b1;
                check(i16_idle && !i16_done, "16x16 search idle after a reset in mid-stream");
                return;
            end
        end
        i16_src_valid = 1'b0;

        waited = 0;
        while (!i16_done) begin
            step();
            waited++;
            if (waited > 50) begin
                $error("tb_intra: 16x16 search did not finish");
                errors++;
                return;
            end
        end

        for (int chroma = 0; chroma < 2; chroma++) begin
            avail = model_i16_avail(chroma);
            count = model_i16_count(chroma);
            check((chroma ? c_mode_avail : i16_mode_avail) == avail[3:0], $sformatf("mode availability, chroma %0d", chroma));
            check((chroma ? c_num_avail : i16_num_avail) == count[2:0], $sformatf("mode count, chroma %0d", chroma));
            for (int m = 0; m < 4; m++) begin
                if (avail[m]) begin
                    check((chroma ? c_satd[19*m +: 19] : i16_satd[19*m +: 19]) == model_i16_satd(chroma, m)[18:0],
                          $sformatf("SATD chroma %0d mode %0d: %0d, expected %0d", chroma, m,
                                    chroma ? c_satd[19*m +: 19] : i16_satd[19*m +: 19], model_i16_satd(chroma, m)));
                end
            end
            for (int r = 0; r < count; r++) begin
                check((chroma ? c_order[2*r +: 2] : i16_order[2*r +: 2]) == model_i16_order(chroma, r)[1:0],
                      $sformatf("rank %0d chroma %0d", r, chroma));
            end
        end

        // Prediction read port over every row of every available mode
        for (int chroma = 0; chroma < 2; chroma++) begin
            avail = model_i16_avail(chroma);
            for (int m = 0; m < 4; m++) begin
                if (avail[m]) begin
                    for (int r = 0; r < (chroma ? 8 : 16); r++) begin
                        pred_rd_en     = 1'b1;
                        pred_rd_chroma = chroma[0];
                        pred_rd_mode   = m[1:0];
                        pred_rd_row    = r[3:0];
                        step();
                        pred_rd_en = 1'b0;
                        step();
                        model_i16_row(chroma, m, r, expected_row);
                        check(pred_rd_data == expected_row, $sformatf("read chroma %0d mode %0d row %0d\n got %h\n exp %h",
                                                                      chroma, m, r, pred_rd_data, expected_row));
                    end
                end
            end
        end
        i16_runs++;
    endtask

    // TEST SEQUENCE
    initial begin
        repeat (4) step();
        rst_n = 1'b1;
        step();

        // Every availability combination of the 4x4 lanes
        for (int pass = 0; pass < 60; pass++) begin
            for (int avail_bits = 0; avail_bits < 16; avail_bits++) begin
                run_i4_block(avail_bits, pass % 4);
            end
        end

        // Random 4x4 blocks one at a time
        for (int n = 0; n < 200; n++) begin
            run_i4_block($urandom_range(0, 15), $urandom_range(0, 3));
        end

        // Back-to-back 4x4 blocks, one a cycle
        repeat (2) step();
        for (int n = 0; n < 400; n++) begin
            i4_expect_t e;
            int base;
            base = $urandom_range(0, 200);
            i4_nbr            = {random_bytes(13, n % 4, base)}[103:0];
            i4_src            = random_bytes(16, 0, base);
            {i4_avail_left, i4_avail_top, i4_avail_topleft, i4_avail_topright} = 4'($urandom_range(0, 15));
            i4_pred_mode      = 4'($urandom_range(0, 8));
            i4_lambda         = 9'($urandom_range(1, 334));
            model_i4(i4_nbr, i4_avail_left, i4_avail_top, i4_avail_topleft, i4_avail_topright, i4_src,
                     i4_pred_mode, i4_lambda);
            e.avail = model_i4_avail();
            e.count = model_i4_count();
            for (int m = 0; m < 9; m++) begin
                e.satd[m]  = model_i4_satd(m);
                e.order[m] = (m < e.count) ? model_i4_order(m) : 0;
            end
            i4_queue.push_back(e);
            i4_valid = 1'b1;
            step();
        end
        i4_valid = 1'b0;
        repeat (I4_DONE_LAT + 2) step();
        check(i4_queue.size() == 0, "every back-to-back 4x4 block finished");
        check(i4_streamed == 400, "400 back-to-back 4x4 blocks checked");

        // Every availability combination of the 16x16 and chroma search
        for (int pass = 0; pass < 6; pass++) begin
            for (int avail_bits = 0; avail_bits < 8; avail_bits++) begin
                run_i16(avail_bits, pass % 4, 1'b0);
            end
        end

        // Reset in the middle of a source stream, then a full search
        run_i16(7, 0, 1'b1);
        run_i16(7, 0, 1'b0);
        run_i16(3, 1, 1'b0);

        if (errors == 0 && i4_blocks == 1160 && i16_runs == 50) begin
            $display("tb_intra: %0d checks, %0d 4x4 blocks, %0d 16x16 searches", checks, i4_blocks, i16_runs);
            $display("PASS tb_intra");
        end else begin
            $error("tb_intra: %0d errors in %0d checks", errors, checks);
        end
        $finish;
    end

endmodule
