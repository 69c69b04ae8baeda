// Eighth-pel bilinear chroma interpolation of one row of Cb and Cr pairs per cycle
module gv_interp_chroma (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              in_valid,
    input  wire              in_first,
    input  wire [2:0]        in_frac_x,
    input  wire [2:0]        in_frac_y,
    input  wire [18*8-1:0]   in_row,    // pairs at chroma columns 0..8 of the block
    output reg               out_valid,
    output reg  [16*8-1:0]   out_row
);

    localparam PIX_W   = 8;
    localparam IN_BYTES = 18;
    localparam BYTES   = 16;
    localparam HOR_W   = 11;            // (8 - xFrac) * A + xFrac * B
    localparam SUM_W   = 14;

    // ROW PAIR
    reg [IN_BYTES*PIX_W-1:0] top_reg;
    reg [IN_BYTES*PIX_W-1:0] bottom_reg;
    reg                      pair_valid_reg;
    reg                      primed_reg;
    reg [5:0]                pair_frac_reg;

    always @(posedge clk) begin
        if (in_valid) begin
            top_reg       <= bottom_reg;
            bottom_reg    <= in_row;
            pair_frac_reg <= {in_frac_y, in_frac_x};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            primed_reg     <= 1'b0;
            pair_valid_reg <= 1'b0;
        end else begin
            pair_valid_reg <= in_valid && !in_first && primed_reg;
            if (in_valid) begin
                primed_reg <= 1'b1;
            end
        end
    end

    // HORIZONTAL WEIGHTS
    reg [HOR_W-1:0] top_hor_reg    [0:BYTES-1];
    reg [HOR_W-1:0] bottom_hor_reg [0:BYTES-1];
    reg             hor_valid_reg;
    reg [2:0]       hor_frac_y_reg;

    wire [3:0] weight_right;
    wire [3:0] weight_left;

    assign weight_right = {1'b0, pair_frac_reg[2:0]};
    assign weight_left  = 4'd8 - weight_right;

    genvar c;

    generate
        for (c = 0; c < BYTES; c = c + 1) begin : g_horizontal
            always @(posedge clk) begin
                top_hor_reg[c]    <= weight_left * top_reg[c*PIX_W +: PIX_W]
                                   + weight_right * top_reg[(c+2)*PIX_W +: PIX_W];
                bottom_hor_reg[c] <= weight_left * bottom_reg[c*PIX_W +: PIX_W]
                                   + weight_right * bottom_reg[(c+2)*PIX_W +: PIX_W];
            end
        end
    endgenerate

    always @(posedge clk) begin
        hor_frac_y_reg <= pair_frac_reg[5:3];
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            hor_valid_reg <= 1'b0;
        end else begin
            hor_valid_reg <= pair_valid_reg;
        end
    end

    // VERTICAL WEIGHTS AND ROUNDING
    reg [SUM_W-1:0] sum_reg [0:BYTES-1];
    reg             sum_valid_reg;

    wire [3:0] weight_bottom;
    wire [3:0] weight_top;

    assign weight_bottom = {1'b0, hor_frac_y_reg};
    assign weight_top    = 4'd8 - weight_bottom;

    generate
        for (c = 0; c < BYTES; c = c + 1) begin : g_vertical
            always @(posedge clk) begin
                sum_reg[c] <= weight_top * top_hor_reg[c] + weight_bottom * bottom_hor_reg[c] + 14'd32;
            end

            always @(posedge clk) begin
                out_row[c*PIX_W +: PIX_W] <= sum_reg[c][SUM_W-1:6];
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            sum_valid_reg <= 1'b0;
            out_valid     <= 1'b0;
        end else begin
            sum_valid_reg <= hor_valid_reg;
            out_valid     <= sum_valid_reg;
        end
    end

endmodule
