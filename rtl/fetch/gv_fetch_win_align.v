// Byte alignment and edge clamping of one 32-byte window read
`include "gv_defs.vh"

module gv_fetch_win_align (
    input  wire               clk,
    input  wire               en,
    input  wire               chroma,
    input  wire signed [13:0] c0,
    input  wire [1:0]         t0,
    input  wire [6:0]         wmb,
    input  wire [383:0]       strips,
    output reg  [255:0]       data
);

    wire signed [13:0] width_bytes = $signed({3'b000, wmb, 4'd0});

    // the index never passes 47, and the zero pad keeps the select inside the vector
    wire [511:0] padded = {128'd0, strips};

    // chroma clamps to the edge Cb and Cr pair, luma to the edge sample
    genvar gb;
    generate
        for (gb = 0; gb < 32; gb = gb + 1) begin : g_byte
            localparam [5:0] OFFSET = gb;

            wire signed [13:0] column = c0 + $signed({8'd0, OFFSET});
            wire               low    = (column < 14'sd0);
            wire               high   = (column > width_bytes - 14'sd1);
            // the clamped column lies in the three strips read, so six bits locate it
            /* verilator lint_off UNUSEDSIGNAL */
            wire signed [13:0] clamped = low ? (chroma ? {13'd0, column[0]} : 14'sd0)
                                       : high ? (chroma ? width_bytes - 14'sd2 + {13'd0, column[0]} : width_bytes - 14'sd1)
                                       : column;
            /* verilator lint_on UNUSEDSIGNAL */
            wire [5:0]         index  = clamped[5:0] - {t0[1:0], 4'd0};

            always @(posedge clk) begin
                if (en) begin
                    data[gb*8 +: 8] <= padded[index*8 +: 8];
                end
            end
        end
    endgenerate

endmodule
