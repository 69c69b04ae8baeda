// Luma working array of the deblocking filter in sixteen skewed byte banks
module gv_dbf_work (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         swap,       // the current half becomes the previous one

    input  wire         rd_en,
    input  wire         rd_vert,    // lanes run down a column, else along a row
    input  wire [4:0]   rd_row,
    input  wire [4:0]   rd_col,
    output wire [127:0] rd_data,

    input  wire         wr_en,
    input  wire         wr_vert,
    input  wire [4:0]   wr_row,
    input  wire [4:0]   wr_col,
    input  wire [15:0]  wr_lanes,
    input  wire [127:0] wr_data
);

    // Byte (row, column) sits in bank (row + column) mod 16 at word {row, column[4]}.
    // Sixteen bytes along a row or down a column then fall in sixteen different
    // banks, and lane i of a run goes to bank (start + i) mod 16.
    localparam BANKS      = 16;
    localparam BANK_DEPTH = 40;         // 20 rows by two halves
    localparam WORD_W     = 6;

    // HALF SELECT
    // Swapping the halves replaces copying the current macroblock into the
    // previous one: column bit 4 is inverted while half_reg is set.
    reg half_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            half_reg <= 1'b0;
        end else if (swap) begin
            half_reg <= !half_reg;
        end
    end

    // RUN STARTS
    wire [3:0] rd_start = rd_row[3:0] + rd_col[3:0];
    wire [3:0] wr_start = wr_row[3:0] + wr_col[3:0];
    reg  [3:0] rd_start_reg;

    always @(posedge clk) begin
        if (rd_en) begin
            rd_start_reg <= rd_start;
        end
    end

    // BANKS
    wire [BANKS*8-1:0] bank_data;

    genvar bank;
    generate
        for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
            wire [3:0]        rd_lane = bank[3:0] - rd_start;
            wire [3:0]        wr_lane = bank[3:0] - wr_start;
            wire [4:0]        rd_bank_row = rd_row + (rd_vert ? {1'b0, rd_lane} : 5'd0);
            wire [4:0]        wr_bank_row = wr_row + (wr_vert ? {1'b0, wr_lane} : 5'd0);
            wire              rd_carry = !rd_vert && ({1'b0, rd_col[3:0]} + {1'b0, rd_lane} > 5'd15);
            wire              wr_carry = !wr_vert && ({1'b0, wr_col[3:0]} + {1'b0, wr_lane} > 5'd15);
            wire [WORD_W-1:0] rd_word = {rd_bank_row, rd_col[4] ^ rd_carry ^ half_reg};
            wire [WORD_W-1:0] wr_word = {wr_bank_row, wr_col[4] ^ wr_carry ^ half_reg};

            gv_ram_1r1w #(
                .WIDTH  (8),
                .DEPTH  (BANK_DEPTH),
                .ADDR_W (WORD_W)
            ) u_bank (
                .clk     (clk),
                .wr_en   (wr_en && wr_lanes[wr_lane]),
                .wr_addr (wr_word),
                .wr_data (wr_data[wr_lane*8 +: 8]),
                .rd_en   (rd_en),
                .rd_addr (rd_word),
                .rd_data (bank_data[bank*8 +: 8])
            );
        end
    endgenerate

    // LANE ORDER
    wire [2*BANKS*8-1:0] bank_twice = {bank_data, bank_data};

    assign rd_data = bank_twice[rd_start_reg*8 +: BANKS*8];

endmodule
