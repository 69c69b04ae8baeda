// Unit test of the luma and chroma interpolators against a C model
`timescale 1ns / 1ps

module tb_interp;

    import "DPI-C" function void interp_fill(input int seed, input int mode);
    import "DPI-C" function int interp_sample(input int x, input int y);
    import "DPI-C" function int interp_luma(input int x, input int y, input int fx, input int fy);
    import "DPI-C" function int interp_chroma(input int x, input int y, input int fx, input int fy);

    localparam LATENCY  = 4;
    localparam WATCHDOG = 200000;

    reg clk;
    reg rst_n;

    reg            luma_valid;
    reg            luma_first;
    reg  [1:0]     luma_frac_x;
    reg  [1:0]     luma_frac_y;
    reg  [167:0]   luma_row;
    wire           luma_out_valid;
    wire [127:0]   luma_out_row;

    reg            chroma_valid;
    reg            chroma_first;
    reg  [2:0]     chroma_frac_x;
    reg  [2:0]     chroma_frac_y;
    reg  [143:0]   chroma_row;
    wire           chroma_out_valid;
    wire [127:0]   chroma_out_row;

    gv_interp_luma u_luma (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (luma_valid),
        .in_first  (luma_first),
        .in_frac_x (luma_frac_x),
        .in_frac_y (luma_frac_y),
        .in_row    (luma_row),
        .out_valid (luma_out_valid),
        .out_row   (luma_out_row)
    );

    gv_interp_chroma u_chroma (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (chroma_valid),
        .in_first  (chroma_first),
        .in_frac_x (chroma_frac_x),
        .in_frac_y (chroma_frac_y),
        .in_row    (chroma_row),
        .out_valid (chroma_out_valid),
        .out_row   (chroma_out_row)
    );

    initial clk = 1'b0;
    always #1 clk = ~clk;

    // EXPECTED ROWS
    reg [127:0] luma_expect   [$];
    longint     luma_due      [$];
    reg [127:0] chroma_expect [$];
    longint     chroma_due    [$];
    longint     cycle;                  // read by a task just after an edge, it still holds the previous count
    int         errors;
    int         luma_checked;
    int         chroma_checked;
    bit         stall_enable;

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG) begin
            $fatal(1, "watchdog: interpolator test hung");
        end
    end

    // OUTPUT CHECKS
    always @(posedge clk) begin
        if (rst_n && luma_out_valid) begin
            if (luma_expect.size() == 0) begin
                $error("luma row without an expected row");
                errors++;
            end else begin
                if (luma_out_row !== luma_expect[0] || cycle != luma_due[0]) begin
                    $error("luma row mismatch at cycle %0d (due %0d): got %h expected %h",
                           cycle, luma_due[0], luma_out_row, luma_expect[0]);
                    errors++;
                end
                void'(luma_expect.pop_front());
                void'(luma_due.pop_front());
                luma_checked++;
            end
        end
        if (rst_n && chroma_out_valid) begin
            if (chroma_expect.size() == 0) begin
                $error("chroma row without an expected row");
                errors++;
            end else begin
                if (chroma_out_row !== chroma_expect[0] || cycle != chroma_due[0]) begin
                    $error("chroma row mismatch at cycle %0d (due %0d): got %h expected %h",
                           cycle, chroma_due[0], chroma_out_row, chroma_expect[0]);
                    errors++;
                end
                void'(chroma_expect.pop_front());
                void'(chroma_due.pop_front());
                chroma_checked++;
            end
        end
        if (rst_n && luma_due.size() != 0 && cycle > luma_due[0]) begin
            $error("luma row due at cycle %0d missing", luma_due[0]);
            errors++;
            void'(luma_expect.pop_front());
            void'(luma_due.pop_front());
        end
        if (rst_n && chroma_due.size() != 0 && cycle > chroma_due[0]) begin
            $error("chroma row due at cycle %0d missing", chroma_due[0]);
            errors++;
            void'(chroma_expect.pop_front());
            void'(chroma_due.pop_front());
        end
    end

    // LUMA BLOCKS
    task automatic luma_rows(input int x0, input int y0, input int height, input int fx, input int fy,
                             input int abort_row);
        reg [127:0] expect_row;
        reg [167:0] row;
        for (int r = 0; r < height + 5; r++) begin
            while (stall_enable && ($urandom % 4) == 0) begin
                luma_valid <= 1'b0;
                @(posedge clk);
            end
            if (r == abort_row) begin
                luma_valid <= 1'b0;
                return;
            end
            luma_valid  <= 1'b1;
            luma_first  <= (r == 0);
            luma_frac_x <= fx[1:0];
            luma_frac_y <= fy[1:0];
            for (int c = 0; c < 21; c++) begin
                row[c*8 +: 8] = interp_sample(x0 - 2 + c, y0 - 2 + r);
            end
            luma_row <= row;
            if (r >= 5) begin
                for (int c = 0; c < 16; c++) begin
                    expect_row[c*8 +: 8] = interp_luma(x0 + c, y0 + r - 5, fx, fy);
                end
                luma_expect.push_back(expect_row);
                luma_due.push_back(cycle + 1 + LATENCY);
            end
            @(posedge clk);
        end
    endtask

    task automatic luma_block(input int x0, input int y0, input int height, input int fx, input int fy,
                              input int abort_row);
        luma_rows(x0, y0, height, fx, fy, abort_row);
        luma_valid <= 1'b0;
    endtask

    // CHROMA BLOCKS
    task automatic chroma_rows(input int x0, input int y0, input int height, input int fx, input int fy,
                               input int abort_row);
        reg [127:0] expect_row;
        reg [143:0] row;
        for (int r = 0; r < height + 1; r++) begin
            while (stall_enable && ($urandom % 4) == 0) begin
                chroma_valid <= 1'b0;
                @(posedge clk);
            end
            if (r == abort_row) begin
                chroma_valid <= 1'b0;
                return;
            end
            chroma_valid  <= 1'b1;
            chroma_first  <= (r == 0);
            chroma_frac_x <= fx[2:0];
            chroma_frac_y <= fy[2:0];
            for (int c = 0; c < 18; c++) begin
                row[c*8 +: 8] = interp_sample(x0 + c, y0 + r);
            end
            chroma_row <= row;
            if (r >= 1) begin
                for (int c = 0; c < 16; c++) begin
                    expect_row[c*8 +: 8] = interp_chroma(x0 + c, y0 + r - 1, fx, fy);
                end
                chroma_expect.push_back(expect_row);
                chroma_due.push_back(cycle + 1 + LATENCY);
            end
            @(posedge clk);
        end
    endtask

    task automatic chroma_block(input int x0, input int y0, input int height, input int fx, input int fy,
                                input int abort_row);
        chroma_rows(x0, y0, height, fx, fy, abort_row);
        chroma_valid <= 1'b0;
    endtask

    task automatic drain();
        repeat (LATENCY + 2) @(posedge clk);
    endtask

    task automatic luma_sweep(input int blocks);
        int heights[3] = '{4, 8, 16};
        // Random arguments are drawn first, so every simulator evaluates them once. Blocks follow
        // without a gap and valid drops after the last, because Verilator applies two nonblocking
        // writes of one variable in a loop body in code order.
        for (int i = 0; i < blocks; i++) begin
            int x0 = $urandom % 44 + 2;
            int y0 = $urandom % 44 + 2;
            int height = heights[$urandom % 3];
            luma_rows(x0, y0, height, i % 4, (i / 4) % 4, -1);
        end
        luma_valid <= 1'b0;
    endtask

    task automatic chroma_sweep(input int blocks);
        int heights[3] = '{2, 4, 8};
        for (int i = 0; i < blocks; i++) begin
            int x0 = $urandom % 40;
            int y0 = $urandom % 50;
            int height = heights[$urandom % 3];
            chroma_rows(x0, y0, height, i % 8, (i / 8) % 8, -1);
        end
        chroma_valid <= 1'b0;
    endtask

    initial begin
        errors         = 0;
        luma_checked   = 0;
        chroma_checked = 0;
        cycle          = 0;
        stall_enable   = 0;
        rst_n          = 1'b0;
        luma_valid     = 1'b0;
        luma_first     = 1'b0;
        luma_frac_x    = 2'd0;
        luma_frac_y    = 2'd0;
        luma_row       = '0;
        chroma_valid   = 1'b0;
        chroma_first   = 1'b0;
        chroma_frac_x  = 3'd0;
        chroma_frac_y  = 3'd0;
        chroma_row     = '0;
        repeat (4) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);

        // Random content, back to back, every fraction
        interp_fill(1, 0);
        fork
            luma_sweep(64);
            chroma_sweep(128);
        join
        drain();

        // Extremes that exercise clipping, with stalls
        stall_enable = 1;
        interp_fill(2, 1);
        fork
            luma_sweep(64);
            chroma_sweep(128);
        join
        drain();
        interp_fill(3, 2);
        fork
            luma_sweep(32);
            chroma_sweep(64);
        join
        drain();

        // Reset in mid-block, then a block right after reset
        fork
            luma_block(10, 10, 16, 2, 2, 9);
            chroma_block(10, 10, 8, 5, 3, 5);
        join
        luma_expect.delete();
        luma_due.delete();
        chroma_expect.delete();
        chroma_due.delete();
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
        fork
            luma_block(20, 12, 8, 3, 1, -1);
            chroma_block(4, 6, 4, 7, 7, -1);
        join
        drain();

        // Abandoned block followed by a new block with in_first
        fork
            luma_block(30, 30, 16, 1, 3, 7);
            chroma_block(30, 30, 8, 1, 6, 1);
        join
        fork
            luma_block(5, 40, 16, 2, 3, -1);
            chroma_block(8, 40, 8, 6, 2, -1);
        join
        drain();

        if (luma_expect.size() != 0 || chroma_expect.size() != 0) begin
            $error("rows left unproduced: %0d luma, %0d chroma", luma_expect.size(), chroma_expect.size());
            errors++;
        end
        $display("interp: %0d luma rows and %0d chroma rows checked", luma_checked, chroma_checked);
        if (errors == 0 && luma_checked > 1000 && chroma_checked > 1000) begin
            $display("PASS tb_interp");
        end else begin
            $error("tb_interp failed with %0d errors", errors);
        end
        $finish;
    end

endmodule
