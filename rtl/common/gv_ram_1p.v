// Single-port RAM wrapper with one cycle of read latency
module gv_ram_1p #(
    parameter WIDTH = 32,
    parameter DEPTH = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [WIDTH-1:0]  wdata,
    output reg  [WIDTH-1:0]  rdata
);

    // BEHAVIOURAL ARRAY
    // Rounded up to a power of two, so that no address can read past its end
    localparam ARRAY_DEPTH = 1 << ADDR_W;

    reg [WIDTH-1:0] mem [0:ARRAY_DEPTH-1];

    always @(posedge clk) begin
        if (en) begin
            if (we) begin
                mem[addr] <= wdata;
            end else begin
                rdata <= mem[addr];
            end
        end
    end

endmodule
