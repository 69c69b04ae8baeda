// Two-port RAM wrapper, one read and one write port, one cycle of read latency
module gv_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [WIDTH-1:0]  wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [WIDTH-1:0]  rd_data
);

    // BEHAVIOURAL ARRAY
    // Rounded up to a power of two, so that no address can read past its end
    localparam ARRAY_DEPTH = 1 << ADDR_W;

    reg [WIDTH-1:0] mem [0:ARRAY_DEPTH-1];

    always @(posedge clk) begin
        if (wr_en) begin
            mem[wr_addr] <= wr_data;
        end
    end

    // A read of the address being written returns the old word
    always @(posedge clk) begin
        if (rd_en) begin
            rd_data <= mem[rd_addr];
        end
    end

endmodule
