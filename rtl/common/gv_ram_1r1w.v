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
    output wire [WIDTH-1:0]  rd_data
);

    // Arrays of up to FLOP_BITS stay in registers. Larger ones become a grid of
    // register-file macros when GV_RAM_MACROS is defined (synthesis and layout).
`ifdef GV_RAM_MACROS
    localparam FLOP_BITS = 4096;
    localparam USE_MACRO = (WIDTH * DEPTH > FLOP_BITS);
`else
    localparam USE_MACRO = 0;
`endif

`ifdef GV_RAM_MACROS
    if (USE_MACRO) begin : g_macro
        // MACRO GRID
        // 32x46 for shallow arrays, 64x64 up to 64 words, 128x64 tiles above
        localparam TILE_DEPTH  = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
        localparam TILE_WIDTH  = (DEPTH <= 32) ? 46 : 64;
        localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
        localparam COLUMNS     = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
        localparam ROWS        = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
        localparam ROW_W       = (ROWS > 1) ? $clog2(ROWS) : 1;
        localparam ROW_SPAN    = 1 << ROW_W;
        localparam PAD_WIDTH   = COLUMNS * TILE_WIDTH;

        wire [TILE_ADDR_W-1:0]        wr_word;
        wire [TILE_ADDR_W-1:0]        rd_word;
        wire [ROW_W-1:0]              wr_row;
        wire [ROW_W-1:0]              rd_row;
        wire [PAD_WIDTH-1:0]          wr_pad;
        wire [ROW_SPAN*PAD_WIDTH-1:0] tile_out;  // rows past ROWS read as zero
        reg  [ROW_W-1:0]              rd_row_reg;

        // an array shallower than its tile uses the tile's low words
        if (ADDR_W < TILE_ADDR_W) begin : g_narrow
            assign wr_word = {{(TILE_ADDR_W - ADDR_W){1'b0}}, wr_addr};
            assign rd_word = {{(TILE_ADDR_W - ADDR_W){1'b0}}, rd_addr};
        end else begin : g_wide
            assign wr_word = wr_addr[TILE_ADDR_W-1:0];
            assign rd_word = rd_addr[TILE_ADDR_W-1:0];
        end

        if (ROWS > 1) begin : g_rows
            assign wr_row = wr_addr[ADDR_W-1:TILE_ADDR_W];
            assign rd_row = rd_addr[ADDR_W-1:TILE_ADDR_W];
        end else begin : g_one_row
            assign wr_row = 1'b0;
            assign rd_row = 1'b0;
        end

        if (PAD_WIDTH > WIDTH) begin : g_pad
            assign wr_pad = {{(PAD_WIDTH - WIDTH){1'b0}}, wr_data};
        end else begin : g_no_pad
            assign wr_pad = wr_data;
        end

        // Keeps the tile row of the last read, so that rd_data holds between reads
        always @(posedge clk) begin
            if (rd_en) begin
                rd_row_reg <= rd_row;
            end
        end

        assign rd_data = tile_out[rd_row_reg*PAD_WIDTH +: WIDTH];

        genvar row;
        genvar column;
        for (row = 0; row < ROWS; row = row + 1) begin : g_row
            wire row_wr = wr_en && (wr_row == row);
            wire row_rd = rd_en && (rd_row == row);

            for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
                wire [TILE_WIDTH-1:0] tile_wdata = wr_pad[column*TILE_WIDTH +: TILE_WIDTH];
                wire [TILE_WIDTH-1:0] tile_rdata;

                if (TILE_DEPTH == 32) begin : g_32x46
                    fakeregfile_32x46 u_tile (
                        .rclk      (clk),
                        .wclk      (clk),
                        .ren_in    (row_rd),
                        .raddr_in  (rd_word),
                        .rdata_out (tile_rdata),
                        .wen_in    (row_wr),
                        .waddr_in  (wr_word),
                        .wdata_in  (tile_wdata),
                        .wmask_in  ({TILE_WIDTH{1'b1}})
                    );
                end else if (TILE_DEPTH == 64) begin : g_64x64
                    fakeregfile_64x64 u_tile (
                        .rclk      (clk),
                        .wclk      (clk),
                        .ren_in    (row_rd),
                        .raddr_in  (rd_word),
                        .rdata_out (tile_rdata),
                        .wen_in    (row_wr),
                        .waddr_in  (wr_word),
                        .wdata_in  (tile_wdata),
                        .wmask_in  ({TILE_WIDTH{1'b1}})
                    );
                end else begin : g_128x64
                    fakeregfile_128x64 u_tile (
                        .rclk      (clk),
                        .wclk      (clk),
                        .ren_in    (row_rd),
                        .raddr_in  (rd_word),
                        .rdata_out (tile_rdata),
                        .wen_in    (row_wr),
                        .waddr_in  (wr_word),
                        .wdata_in  (tile_wdata),
                        .wmask_in  ({TILE_WIDTH{1'b1}})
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
        reg  [WIDTH-1:0] rd_data_reg;
        wire             wr_in_range;

        if (FULL) begin : g_full
            assign wr_in_range = 1'b1;
        end else begin : g_short
            assign wr_in_range = (wr_addr <= LAST);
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
            if (wr_en && wr_in_range) begin
                mem[wr_addr] <= wr_data;
            end
        end

        // A read of the address being written returns the old word
        always @(posedge clk) begin
            if (rd_en) begin
                rd_data_reg <= stored[rd_addr];
            end
        end

        assign rd_data = rd_data_reg;
    end

endmodule
