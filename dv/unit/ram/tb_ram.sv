`timescale 1ns / 1ps

// Random traffic on one two-port wrapper against a plain array
module tb_ram_1r1w_case #(
    parameter WIDTH = 8,
    parameter DEPTH = 16,
    parameter CYCLES = 4000
) (
    input  wire clk,
    input  wire run,
    output reg  done,
    output int  errors,
    output int  reads
);

    localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    reg              wr_en;
    reg [ADDR_W-1:0] wr_addr;
    reg [WIDTH-1:0]  wr_data;
    reg              rd_en;
    reg [ADDR_W-1:0] rd_addr;
    wire [WIDTH-1:0] rd_data;

    gv_ram_1r1w #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH)
    ) u_ram (
        .clk     (clk),
        .wr_en   (wr_en),
        .wr_addr (wr_addr),
        .wr_data (wr_data),
        .rd_en   (rd_en),
        .rd_addr (rd_addr),
        .rd_data (rd_data)
    );

    reg [WIDTH-1:0] model [0:DEPTH-1];
    reg [DEPTH-1:0] known;
    reg [WIDTH-1:0] expect_data;
    reg             expect_known;

    function automatic [WIDTH-1:0] random_word();
        reg [WIDTH-1:0] word;
        for (int i = 0; i < WIDTH; i += 32) begin
            word = (word << 32) | $urandom;
        end
        return word;
    endfunction

    initial begin
        done = 1'b0;
        errors = 0;
        reads = 0;
        wr_en = 1'b0;
        rd_en = 1'b0;
        known = '0;
        expect_known = 1'b0;
        wait (run);
        for (int cycle = 0; cycle < CYCLES; cycle++) begin
            wr_en   = ($urandom % 3) != 0;
            wr_addr = $urandom % DEPTH;
            wr_data = random_word();
            rd_en   = ($urandom % 3) != 0;
            rd_addr = ($urandom % 4 == 0) ? wr_addr : $urandom % DEPTH;
            @(posedge clk);
            if (rd_en) begin
                expect_data  = model[rd_addr];
                expect_known = known[rd_addr];
            end
            if (wr_en) begin
                model[wr_addr] = wr_data;
                known[wr_addr] = 1'b1;
            end
            #0.1;
            if (expect_known) begin
                reads++;
                if (rd_data !== expect_data) begin
                    errors++;
                    if (errors < 5) begin
                        $error("1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expect_data);
                    end
                end
            end
        end
        wr_en = 1'b0;
        rd_en = 1'b0;
        done = 1'b1;
    end

endmodule

// Random traffic on one single-port wrapper against a plain array
module tb_ram_1p_case #(
    parameter WIDTH = 8,
    parameter DEPTH = 16,
    parameter CYCLES = 4000
) (
    input  wire clk,
    input  wire run,
    output reg  done,
    output int  errors,
    output int  reads
);

    localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    reg              en;
    reg              we;
    reg [ADDR_W-1:0] addr;
    reg [WIDTH-1:0]  wdata;
    wire [WIDTH-1:0] rdata;

    gv_ram_1p #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH)
    ) u_ram (
        .clk   (clk),
        .en    (en),
        .we    (we),
        .addr  (addr),
        .wdata (wdata),
        .rdata (rdata)
    );

    reg [WIDTH-1:0] model [0:DEPTH-1];
    reg [DEPTH-1:0] known;
    reg [WIDTH-1:0] expect_data;
    reg             expect_known;

    function automatic [WIDTH-1:0] random_word();
        reg [WIDTH-1:0] word;
        for (int i = 0; i < WIDTH; i += 32) begin
            word = (word << 32) | $urandom;
        end
        return word;
    endfunction

    initial begin
        done = 1'b0;
        errors = 0;
        reads = 0;
        en = 1'b0;
        we = 1'b0;
        known = '0;
        expect_known = 1'b0;
        wait (run);
        for (int cycle = 0; cycle < CYCLES; cycle++) begin
            en    = ($urandom % 4) != 0;
            we    = $urandom % 2;
            addr  = $urandom % DEPTH;
            wdata = random_word();
            @(posedge clk);
            if (en && we) begin
                model[addr] = wdata;
                known[addr] = 1'b1;
            end else if (en) begin
                expect_data  = model[addr];
                expect_known = known[addr];
            end
            #0.1;
            if (expect_known) begin
                reads++;
                if (rdata !== expect_data) begin
                    errors++;
                    if (errors < 5) begin
                        $error("1p %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expect_data);
                    end
                end
            end
        end
        en = 1'b0;
        done = 1'b1;
    end

endmodule

module tb_ram;

    reg clk = 1'b0;
    reg run = 1'b0;
    always #1 clk = !clk;

    // SHAPES
    // Each tile size of both wrappers, with tiles in width and depth and a
    // width that leaves part of a tile unused
    localparam CASES = 9;

    wire [CASES-1:0] done;
    int errors [0:CASES-1];
    int reads  [0:CASES-1];

    tb_ram_1r1w_case #(.WIDTH (100), .DEPTH (32))  u_rf_32    (.clk (clk), .run (run), .done (done[0]), .errors (errors[0]), .reads (reads[0]));
    tb_ram_1r1w_case #(.WIDTH (130), .DEPTH (64))  u_rf_64    (.clk (clk), .run (run), .done (done[1]), .errors (errors[1]), .reads (reads[1]));
    tb_ram_1r1w_case #(.WIDTH (106), .DEPTH (120)) u_rf_128   (.clk (clk), .run (run), .done (done[2]), .errors (errors[2]), .reads (reads[2]));
    tb_ram_1r1w_case #(.WIDTH (70),  .DEPTH (300)) u_rf_deep  (.clk (clk), .run (run), .done (done[3]), .errors (errors[3]), .reads (reads[3]));
    tb_ram_1r1w_case #(.WIDTH (32),  .DEPTH (64))  u_rf_flops (.clk (clk), .run (run), .done (done[4]), .errors (errors[4]), .reads (reads[4]));
    tb_ram_1p_case   #(.WIDTH (200), .DEPTH (32))  u_sp_32    (.clk (clk), .run (run), .done (done[5]), .errors (errors[5]), .reads (reads[5]));
    tb_ram_1p_case   #(.WIDTH (80),  .DEPTH (64))  u_sp_64    (.clk (clk), .run (run), .done (done[6]), .errors (errors[6]), .reads (reads[6]));
    tb_ram_1p_case   #(.WIDTH (65),  .DEPTH (128)) u_sp_128   (.clk (clk), .run (run), .done (done[7]), .errors (errors[7]), .reads (reads[7]));
    tb_ram_1p_case   #(.WIDTH (70),  .DEPTH (600)) u_sp_deep  (.clk (clk), .run (run), .done (done[8]), .errors (errors[8]), .reads (reads[8]));

    initial begin
        int total_errors;
        repeat (2) @(posedge clk);
        run = 1'b1;
        fork
            begin
                wait (&done);
            end
            begin
                repeat (20000) @(posedge clk);
                $fatal(1, "watchdog: traffic did not end");
            end
        join_any
        total_errors = 0;
        for (int i = 0; i < CASES; i++) begin
            total_errors += errors[i];
            if (reads[i] < 1000) begin
                $error("case %0d checked only %0d reads", i, reads[i]);
                total_errors++;
            end
        end
`ifdef GV_RAM_MACROS
        // the deep case must have been built as a grid of three tile rows
        if ($bits(u_rf_deep.u_ram.g_macro.rd_row_reg) != 2) begin
            $error("deep case not built from macros");
            total_errors++;
        end
`endif
        if (total_errors == 0) begin
            $display("PASS tb_ram");
        end else begin
            $display("FAIL tb_ram: %0d errors", total_errors);
        end
        $finish;
    end

endmodule
