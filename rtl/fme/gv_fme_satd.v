// Hadamard SATD of one prediction lane, accumulated over the rows of a partition
module gv_fme_satd (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              flush,
    input  wire              in_valid,
    input  wire [3:0]        in_row,        // row of the partition
    input  wire              in_last,       // last row of the partition
    input  wire [3:0]        in_blocks,     // 4x4 columns inside the partition
    input  wire [16*8-1:0]   in_pred,
    input  wire [16*8-1:0]   in_src,
    output reg               out_valid,
    output reg  [17:0]       out_satd
);

    localparam PIX_W  = 8;
    localparam DIFF_W = 9;
    localparam HOR_W  = 11;
    localparam VER_W  = 13;
    localparam ABS_W  = 12;
    localparam BLK_W  = 15;
    localparam SUM_W  = 18;

    genvar b;
    genvar c;

    // DIFFERENCE AND ROW TRANSFORM
    reg signed [HOR_W-1:0] hor_reg [0:3][0:3];     // [block][coefficient]
    reg                    s1_valid_reg;
    reg [3:0]              s1_row_reg;
    reg                    s1_last_reg;
    reg [3:0]              s1_blocks_reg;

    generate
        for (b = 0; b < 4; b = b + 1) begin : g_row
            wire signed [DIFF_W-1:0] diff [0:3];
            wire signed [HOR_W-1:0]  wide [0:3];

            for (c = 0; c < 4; c = c + 1) begin : g_pixel
                assign diff[c] = $signed({1'b0, in_src[(4*b+c)*PIX_W +: PIX_W]})
                               - $signed({1'b0, in_pred[(4*b+c)*PIX_W +: PIX_W]});
                assign wide[c] = {{(HOR_W-DIFF_W){diff[c][DIFF_W-1]}}, diff[c]};
            end

            always @(posedge clk) begin
                hor_reg[b][0] <= wide[0] + wide[1] + wide[2] + wide[3];
                hor_reg[b][1] <= wide[0] + wide[1] - wide[2] - wide[3];
                hor_reg[b][2] <= wide[0] - wide[1] - wide[2] + wide[3];
                hor_reg[b][3] <= wide[0] - wide[1] + wide[2] - wide[3];
            end
        end
    endgenerate

    always @(posedge clk) begin
        s1_row_reg    <= in_row;
        s1_last_reg   <= in_last;
        s1_blocks_reg <= in_blocks;
    end

    // ROWS OF THE CURRENT 4X4 GROUP
    reg signed [HOR_W-1:0] held_reg [0:2][0:3][0:3];   // [row][block][coefficient]

    integer r;
    integer k;

    always @(posedge clk) begin
        if (s1_valid_reg && s1_row_reg[1:0] != 2'd3) begin
            for (r = 0; r < 4; r = r + 1) begin
                for (k = 0; k < 4; k = k + 1) begin
                    held_reg[s1_row_reg[1:0]][r][k] <= hor_reg[r][k];
                end
            end
        end
    end

    // COLUMN TRANSFORM AND MAGNITUDES
    reg [ABS_W-1:0] mag_reg [0:3][0:15];
    reg             s2_valid_reg;
    reg             s2_first_reg;
    reg             s2_last_reg;
    reg [3:0]       s2_blocks_reg;

    // Column sums stay below 4096 in magnitude, so the low bits carry the absolute value
    function [ABS_W-1:0] magnitude;
        input signed [VER_W-1:0] value;
        begin
            magnitude = value[VER_W-1] ? (~value[ABS_W-1:0] + 1'b1) : value[ABS_W-1:0];
        end
    endfunction

    function signed [VER_W-1:0] ext;
        input signed [HOR_W-1:0] value;
        begin
            ext = {{(VER_W-HOR_W){value[HOR_W-1]}}, value};
        end
    endfunction

    generate
        for (b = 0; b < 4; b = b + 1) begin : g_column_block
            for (c = 0; c < 4; c = c + 1) begin : g_column
                wire signed [VER_W-1:0] row0;
                wire signed [VER_W-1:0] row1;
                wire signed [VER_W-1:0] row2;
                wire signed [VER_W-1:0] row3;

                assign row0 = ext(held_reg[0][b][c]);
                assign row1 = ext(held_reg[1][b][c]);
                assign row2 = ext(held_reg[2][b][c]);
                assign row3 = ext(hor_reg[b][c]);

                always @(posedge clk) begin
                    mag_reg[b][c]      <= magnitude(row0 + row1 + row2 + row3);
                    mag_reg[b][4 + c]  <= magnitude(row0 + row1 - row2 - row3);
                    mag_reg[b][8 + c]  <= magnitude(row0 - row1 - row2 + row3);
                    mag_reg[b][12 + c] <= magnitude(row0 - row1 + row2 - row3);
                end
            end
        end
    endgenerate

    always @(posedge clk) begin
        s2_first_reg  <= (s1_row_reg[3:2] == 2'd0);
        s2_last_reg   <= s1_last_reg;
        s2_blocks_reg <= s1_blocks_reg;
    end

    // BLOCK SATD
    reg [BLK_W-1:0] block_reg [0:3];
    reg             s3_valid_reg;
    reg             s3_first_reg;
    reg             s3_last_reg;

    generate
        for (b = 0; b < 4; b = b + 1) begin : g_block
            reg [BLK_W:0] total;

            always @(*) begin
                total = {(BLK_W+1){1'b0}};
                for (k = 0; k < 16; k = k + 1) begin
                    total = total + {{(BLK_W+1-ABS_W){1'b0}}, mag_reg[b][k]};
                end
            end

            always @(posedge clk) begin
                block_reg[b] <= s2_blocks_reg[b] ? total[BLK_W:1] : {BLK_W{1'b0}};
            end
        end
    endgenerate

    always @(posedge clk) begin
        s3_first_reg <= s2_first_reg;
        s3_last_reg  <= s2_last_reg;
    end

    // PARTITION SUM
    reg [SUM_W-1:0] acc_reg;
    reg [SUM_W-1:0] group_sum;

    always @(*) begin
        group_sum = {{(SUM_W-BLK_W){1'b0}}, block_reg[0]} + {{(SUM_W-BLK_W){1'b0}}, block_reg[1]}
                  + {{(SUM_W-BLK_W){1'b0}}, block_reg[2]} + {{(SUM_W-BLK_W){1'b0}}, block_reg[3]};
    end

    always @(posedge clk) begin
        if (s3_valid_reg) begin
            acc_reg <= (s3_first_reg ? {SUM_W{1'b0}} : acc_reg) + group_sum;
        end
        out_satd <= (s3_first_reg ? {SUM_W{1'b0}} : acc_reg) + group_sum;
    end

    // VALIDS
    always @(posedge clk) begin
        if (!rst_n || flush) begin
            s1_valid_reg <= 1'b0;
            s2_valid_reg <= 1'b0;
            s3_valid_reg <= 1'b0;
            out_valid    <= 1'b0;
        end else begin
            s1_valid_reg <= in_valid;
            s2_valid_reg <= s1_valid_reg && (s1_row_reg[1:0] == 2'd3);
            s3_valid_reg <= s2_valid_reg;
            out_valid    <= s3_valid_reg && s3_last_reg;
        end
    end

endmodule
