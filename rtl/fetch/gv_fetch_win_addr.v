// Column and bank selection of one 32-byte window read
`include "gv_defs.vh"

module gv_fetch_win_addr (
    input  wire               chroma,
    input  wire [6:0]         dy,
    input  wire [7:0]         dx,
    input  wire [6:0]         mbx,
    input  wire [6:0]         wmb,
    input  wire [1:0]         base,
    output wire signed [13:0] c0,
    output wire [1:0]         t0,
    output wire [6:0]         row,
    output wire [3:0]         bank0,
    output wire [3:0]         bank1,
    output wire [3:0]         bank2
);

    localparam LUMA_ROWS = 56;

    wire signed [13:0] width_bytes = $signed({3'b000, wmb, 4'd0});
    // only the strip number of the clamped first column is needed
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [13:0] lo;
    /* verilator lint_on UNUSEDSIGNAL */

    assign c0 = $signed({3'b000, mbx, 4'd0}) + {{6{dx[7]}}, dx};
    assign lo = (c0 < 14'sd0) ? 14'sd0 : (c0 > width_bytes - 14'sd1) ? width_bytes - 14'sd1 : c0;
    wire [6:0] first_strip = lo[10:4];

    assign t0 = first_strip[1:0];

    // window rows start 20 luma or 10 chroma rows above the macroblock
    assign row = chroma ? (dy + 7'd10 + LUMA_ROWS[6:0]) : (dy + 7'd20);

    // strips past the right edge read the last one, whose group entry needs its low bits only
    /* verilator lint_off UNUSEDSIGNAL */
    function [3:0] bank_of;
        input [6:0] strip;
        input [6:0] width;
        input [1:0] entry;
        reg   [6:0] clamped;
        begin
            clamped = (strip > width - 7'd1) ? width - 7'd1 : strip;
            bank_of = {entry + clamped[3:2], clamped[1:0]};
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    assign bank0 = bank_of(first_strip, wmb, base);
    assign bank1 = bank_of(first_strip + 7'd1, wmb, base);
    assign bank2 = bank_of(first_strip + 7'd2, wmb, base);

endmodule
