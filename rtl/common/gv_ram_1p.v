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
    output wire [WIDTH-1:0]  rdata
);

    // Arrays of up to FLOP_BITS stay in registers. Larger ones become a grid of
    // one-port RAM macros when GV_RAM_MACROS is defined (synthesis and layout).
`ifdef GV_RAM_MACROS
    localparam FLOP_BITS = 4096;
    localparam USE_MACRO = (WIDTH * DEPTH > FLOP_BITS);
`else
    localparam USE_MACRO = 0;
`endif

`ifdef GV_RAM_MACROS
    if (USE_MACRO) begin : g_macro
        // MACRO GRID
        // 32x46 and 64x28 for shallow arrays, 128x64 up to 128 words, 256x64 tiles above
        localparam TILE_DEPTH  = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : 256;
        localparam TILE_WIDTH  = (DEPTH <= 32) ? 46 : (DEPTH <= 64) ? 28 : 64;
        localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
        localparam COLUMNS     = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
        localparam ROWS        = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
        localparam ROW_W       = (ROWS > 1) ? $clog2(ROWS) : 1;
        localparam ROW_SPAN    = 1 << ROW_W;
        localparam PAD_WIDTH   = COLUMNS * TILE_WIDTH;

        wire [TILE_ADDR_W-1:0]        word = addr[TILE_ADDR_W-1:0];
        wire [ROW_W-1:0]              row_sel;
        wire [PAD_WIDTH-1:0]          wr_pad;
        wire [ROW_SPAN*PAD_WIDTH-1:0] tile_out;  // rows past ROWS read as zero
        reg  [ROW_W-1:0]              rd_row_reg;

        if (ROWS > 1) begin : g_rows
            assign row_sel = addr[ADDR_W-1:TILE_ADDR_W];
        end else begin : g_one_row
            assign row_sel = 1'b0;
        end

        if (PAD_WIDTH > WIDTH) begin : g_pad
            assign wr_pad = {{(PAD_WIDTH - WIDTH){1'b0}}, wdata};
        end else begin : g_no_pad
            assign wr_pad = wdata;
        end

        always @(posedge clk) begin
            if (en && !we) begin
                rd_row_reg <= row_sel;
            end
        end

        assign rdata = tile_out[rd_row_reg*PAD_WIDTH +: WIDTH];

        genvar row;
        genvar column;
        for (row = 0; row < ROWS; row = row + 1) begin : g_row
            wire row_en = en && (row_sel == row);

            for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
                wire [TILE_WIDTH-1:0] tile_wdata = wr_pad[column*TILE_WIDTH +: TILE_WIDTH];
                wire [TILE_WIDTH-1:0] tile_rdata;

                if (TILE_DEPTH == 32) begin : g_32x46
                    fakeram_32x46 u_tile (
                        .clk     (clk),
                        .ce_in   (row_en),
                        .we_in   (we),
                        .addr_in (word),
                        .wd_in   (tile_wdata),
                        .rd_out  (tile_rdata)
                    );
                end else if (TILE_DEPTH == 64) begin : g_64x28
                    fakeram7_64x28 u_tile (
                        .clk     (clk),
                        .ce_in   (row_en),
                        .we_in   (we),
                        .addr_in (word),
                        .wd_in   (tile_wdata),
                        .rd_out  (tile_rdata)
                    );
                end else if (TILE_DEPTH == 128) begin : g_128x64
                    fakeram7_128x64 u_tile (
                        .clk     (clk),
                        .ce_in   (row_en),
                        .we_in   (we),
                        .addr_in (word),
                        .wd_in   (tile_wdata),
                        .rd_out  (tile_rdata)
                    );
                end else begin : g_256x64
                    fakeram_256x64 u_tile (
                        .clk     (clk),
                        .ce_in   (row_en),
                        .we_in   (we),
                        .addr_in (word),
                        .wd_in   (tile_wdata),
                        .rd_out  (tile_rdata)
                    );
                end

                assign tile_out[(row*PAD_WIDTH + column*TILE_WIDTH) +: TILE_WIDTH] = tile_rdata;
            end
        end

        if (ROW_SPAN > ROWS) begin : g_row_pad
            assign tile_out[ROW_SPAN*PAD_WIDTH-1:ROWS*PAD_WIDTH] = {((ROW_SPAN - ROWS)*PAD_WIDTH){1'b0}};
        end
    end
`endif

    if (!USE_MACRO) begin : g_flops
        // BEHAVIOURAL ARRAY
        // A depth short of a power of two drops writes past the end and reads
        // them as zero, so that no register is built for words that are never used.
        // Reads go through a view of every address, so that no index passes the
        // end of the array.
        localparam SPAN = 1 << ADDR_W;
        localparam FULL = (DEPTH == SPAN);
        localparam [31:0]       LAST_WORD = DEPTH - 1;
        localparam [ADDR_W-1:0] LAST = LAST_WORD[ADDR_W-1:0];

        reg  [WIDTH-1:0] mem [0:DEPTH-1];
        wire [WIDTH-1:0] stored [0:SPAN-1];
        reg  [WIDTH-1:0] rdata_reg;
        wire             in_range;

        if (FULL) begin : g_full
            assign in_range = 1'b1;
        end else begin : g_short
            assign in_range = (addr <= LAST);
        end

        genvar address;
        for (address = 0; address < SPAN; address = address + 1) begin : g_word
            if (address < DEPTH) begin : g_stored
                assign stored[address] = mem[address];
            end else begin : g_unused
                assign stored[address] = {WIDTH{1'b0}};
            end
        end

        always @(posedge clk) begin
            if (en) begin
                if (we) begin
                    if (in_range) begin
                        mem[addr] <= wdata;
                    end
                end else begin
                    rdata_reg <= stored[addr];
                end
            end
        end

        assign rdata = rdata_reg;
    end

endmodule
