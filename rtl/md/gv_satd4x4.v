// Hadamard SATD of one 4x4 difference block, three register stages
module gv_satd4x4 (
    input  wire            clk,
    input  wire [16*9-1:0] diff,             // raster, signed
    output wire [14:0]     satd              // (sum |T|) >> 1
);

    integer k;
    integer row;
    integer col;

    // STAGE 1 ROWS
    reg signed [12:0] row_next [0:15];
    reg signed [12:0] value [0:3];
    reg signed [12:0] pair [0:3];

    always @(*) begin
        for (row = 0; row < 4; row = row + 1) begin
            for (col = 0; col < 4; col = col + 1) begin
                value[col] = {{4{diff[9*(4*row+col)+8]}}, diff[9*(4*row+col) +: 9]};
            end
            pair[0] = value[0] + value[1];
            pair[1] = value[2] + value[3];
            pair[2] = value[0] - value[1];
            pair[3] = value[2] - value[3];
            row_next[4*row]   = pair[0] + pair[1];
            row_next[4*row+1] = pair[0] - pair[1];
            row_next[4*row+2] = pair[2] - pair[3];
            row_next[4*row+3] = pair[2] + pair[3];
        end
    end

    reg signed [12:0] row_1 [0:15];

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            row_1[k] <= row_next[k];
        end
    end

    // STAGE 2 COLUMNS AND MAGNITUDES
    reg [11:0]        magnitude_next [0:15];
    reg signed [12:0] column [0:3];
    reg signed [12:0] term [0:3];
    /* verilator lint_off UNUSEDSIGNAL */
    // A transform term of a 9-bit difference is at most 4080, so 12 bits hold its magnitude
    reg signed [12:0] negated;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(*) begin
        for (col = 0; col < 4; col = col + 1) begin
            column[0] = row_1[col] + row_1[col+4];
            column[1] = row_1[col+8] + row_1[col+12];
            column[2] = row_1[col] - row_1[col+4];
            column[3] = row_1[col+8] - row_1[col+12];
            term[0]   = column[0] + column[1];
            term[1]   = column[0] - column[1];
            term[2]   = column[2] - column[3];
            term[3]   = column[2] + column[3];
            for (row = 0; row < 4; row = row + 1) begin
                negated = -term[row];
                magnitude_next[4*row+col] = term[row][12] ? negated[11:0] : term[row][11:0];
            end
        end
    end

    reg [11:0] magnitude_2 [0:15];

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            magnitude_2[k] <= magnitude_next[k];
        end
    end

    // STAGE 3 SUM
    /* verilator lint_off UNUSEDSIGNAL */
    // The halving drops the low bit of the sum
    reg [15:0] sum_next;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(*) begin
        sum_next = 16'd0;
        for (k = 0; k < 16; k = k + 1) begin
            sum_next = sum_next + {4'd0, magnitude_2[k]};
        end
    end

    reg [14:0] satd_3;

    always @(posedge clk) begin
        satd_3 <= sum_next[15:1];
    end

    assign satd = satd_3;

endmodule
