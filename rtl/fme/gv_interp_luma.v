// Quarter-pel luma interpolation of one 16-sample row per cycle
module gv_interp_luma (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              in_valid,
    input  wire              in_first,
    input  wire [1:0]        in_frac_x,
    input  wire [1:0]        in_frac_y,
    input  wire [21*8-1:0]   in_row,    // integer columns -2..18 of the block
    output reg               out_valid,
    output reg  [16*8-1:0]   out_row
);

    localparam PIX_W   = 8;
    localparam IN_COLS = 21;
    localparam COLS    = 16;
    localparam TAP_W   = 15;            // one 6-tap pass, signed
    localparam J_W     = 21;            // two passes, signed

    function signed [J_W-1:0] ext;
        input signed [TAP_W-1:0] value;
        begin
            ext = {{(J_W-TAP_W){value[TAP_W-1]}}, value};
        end
    endfunction

    // Six-tap filter (1, -5, 20, 20, -5, 1), first pass on samples
    function signed [TAP_W-1:0] tap_first;
        input [PIX_W-1:0] e;
        input [PIX_W-1:0] f;
        input [PIX_W-1:0] g;
        input [PIX_W-1:0] h;
        input [PIX_W-1:0] i;
        input [PIX_W-1:0] j;
        reg signed [TAP_W-1:0] outer;
        reg signed [TAP_W-1:0] near;
        reg signed [TAP_W-1:0] centre;
        begin
            outer     = $signed({{(TAP_W-PIX_W){1'b0}}, e}) + $signed({{(TAP_W-PIX_W){1'b0}}, j});
            near      = $signed({{(TAP_W-PIX_W){1'b0}}, f}) + $signed({{(TAP_W-PIX_W){1'b0}}, i});
            centre    = $signed({{(TAP_W-PIX_W){1'b0}}, g}) + $signed({{(TAP_W-PIX_W){1'b0}}, h});
            tap_first = outer - (near <<< 2) - near + (centre <<< 4) + (centre <<< 2);
        end
    endfunction

    // Second pass on first-pass values
    function signed [J_W-1:0] tap_second;
        input signed [TAP_W-1:0] e;
        input signed [TAP_W-1:0] f;
        input signed [TAP_W-1:0] g;
        input signed [TAP_W-1:0] h;
        input signed [TAP_W-1:0] i;
        input signed [TAP_W-1:0] j;
        reg signed [J_W-1:0] outer;
        reg signed [J_W-1:0] near;
        reg signed [J_W-1:0] centre;
        begin
            outer      = ext(e) + ext(j);
            near       = ext(f) + ext(i);
            centre     = ext(g) + ext(h);
            tap_second = outer - (near <<< 2) - near + (centre <<< 4) + (centre <<< 2);
        end
    endfunction

    function [PIX_W-1:0] clip_tap;
        input signed [J_W-1:0] value;
        input                  second;  // 0 after one pass, 1 after two
        reg signed [J_W-1:0]   rounded;
        begin
            if (second) begin
                rounded = (value + 21'sd512) >>> 10;
            end else begin
                rounded = (value + 21'sd16) >>> 5;
            end
            if (rounded < 0) begin
                clip_tap = {PIX_W{1'b0}};
            end else if (rounded > 255) begin
                clip_tap = {PIX_W{1'b1}};
            end else begin
                clip_tap = rounded[PIX_W-1:0];
            end
        end
    endfunction

    // Rounded mean without a carry bit, (a + b + 1) >> 1
    function [PIX_W-1:0] average;
        input [PIX_W-1:0] first;
        input [PIX_W-1:0] second;
        begin
            average = {1'b0, first[PIX_W-1:1]} + {1'b0, second[PIX_W-1:1]} + {{(PIX_W-1){1'b0}}, first[0] | second[0]};
        end
    endfunction

    // ROW WINDOW
    reg [IN_COLS*PIX_W-1:0] win_reg [0:5];  // 0 oldest, 5 newest
    reg [2:0]               count_reg;
    reg                     win_valid_reg;
    reg [3:0]               win_frac_reg;

    integer r;

    always @(posedge clk) begin
        if (in_valid) begin
            for (r = 0; r < 5; r = r + 1) begin
                win_reg[r] <= win_reg[r+1];
            end
            win_reg[5]   <= in_row;
            win_frac_reg <= {in_frac_y, in_frac_x};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            count_reg     <= 3'd0;
            win_valid_reg <= 1'b0;
        end else begin
            win_valid_reg <= 1'b0;
            if (in_valid) begin
                if (in_first) begin
                    count_reg <= 3'd1;
                end else if (count_reg != 3'd6) begin
                    count_reg <= count_reg + 3'd1;
                end
                win_valid_reg <= !in_first && (count_reg >= 3'd5);
            end
        end
    end

    // FIRST PASS
    // Row 2 of the window is the output row and row 3 the one below it.
    reg signed [TAP_W-1:0] b1_reg [0:COLS-1];        // horizontal half, row y
    reg signed [TAP_W-1:0] s1_reg [0:COLS-1];        // horizontal half, row y+1
    reg signed [TAP_W-1:0] h1_reg [0:IN_COLS-1];     // vertical half, columns -2..18
    reg [PIX_W-1:0]        g_reg  [0:COLS];          // integer samples, row y
    reg [PIX_W-1:0]        m_reg  [0:COLS-1];        // integer samples, row y+1
    reg                    s1_valid_reg;
    reg [3:0]              s1_frac_reg;

    genvar c;

    generate
        for (c = 0; c < COLS; c = c + 1) begin : g_horizontal
            wire signed [TAP_W-1:0] b1_tap;
            wire signed [TAP_W-1:0] s1_tap;

            assign b1_tap = tap_first(win_reg[2][c*PIX_W +: PIX_W],
                                 win_reg[2][(c+1)*PIX_W +: PIX_W],
                                 win_reg[2][(c+2)*PIX_W +: PIX_W],
                                 win_reg[2][(c+3)*PIX_W +: PIX_W],
                                 win_reg[2][(c+4)*PIX_W +: PIX_W],
                                 win_reg[2][(c+5)*PIX_W +: PIX_W]);
            assign s1_tap = tap_first(win_reg[3][c*PIX_W +: PIX_W],
                                 win_reg[3][(c+1)*PIX_W +: PIX_W],
                                 win_reg[3][(c+2)*PIX_W +: PIX_W],
                                 win_reg[3][(c+3)*PIX_W +: PIX_W],
                                 win_reg[3][(c+4)*PIX_W +: PIX_W],
                                 win_reg[3][(c+5)*PIX_W +: PIX_W]);

            always @(posedge clk) begin
                b1_reg[c] <= b1_tap;
                s1_reg[c] <= s1_tap;
                m_reg[c]  <= win_reg[3][(c+2)*PIX_W +: PIX_W];
            end
        end

        for (c = 0; c <= COLS; c = c + 1) begin : g_integer
            always @(posedge clk) begin
                g_reg[c] <= win_reg[2][(c+2)*PIX_W +: PIX_W];
            end
        end

        for (c = 0; c < IN_COLS; c = c + 1) begin : g_vertical
            wire signed [TAP_W-1:0] h1_tap;

            assign h1_tap = tap_first(win_reg[0][c*PIX_W +: PIX_W],
                                 win_reg[1][c*PIX_W +: PIX_W],
                                 win_reg[2][c*PIX_W +: PIX_W],
                                 win_reg[3][c*PIX_W +: PIX_W],
                                 win_reg[4][c*PIX_W +: PIX_W],
                                 win_reg[5][c*PIX_W +: PIX_W]);

            always @(posedge clk) begin
                h1_reg[c] <= h1_tap;
            end
        end
    endgenerate

    always @(posedge clk) begin
        s1_frac_reg <= win_frac_reg;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            s1_valid_reg <= 1'b0;
        end else begin
            s1_valid_reg <= win_valid_reg;
        end
    end

    // SECOND PASS AND ROUNDING
    reg [PIX_W-1:0] b_reg [0:COLS-1];
    reg [PIX_W-1:0] s_reg [0:COLS-1];
    reg [PIX_W-1:0] h_reg [0:COLS];      // vertical half, columns 0..16
    reg [PIX_W-1:0] j_reg [0:COLS-1];
    reg [PIX_W-1:0] g2_reg [0:COLS];
    reg [PIX_W-1:0] m2_reg [0:COLS-1];
    reg             s2_valid_reg;
    reg [3:0]       s2_frac_reg;

    generate
        for (c = 0; c < COLS; c = c + 1) begin : g_centre
            wire signed [J_W-1:0] j1_tap;

            assign j1_tap = tap_second(h1_reg[c],
                                 h1_reg[c+1],
                                 h1_reg[c+2],
                                 h1_reg[c+3],
                                 h1_reg[c+4],
                                 h1_reg[c+5]);

            always @(posedge clk) begin
                b_reg[c]  <= clip_tap(ext(b1_reg[c]), 1'b0);
                s_reg[c]  <= clip_tap(ext(s1_reg[c]), 1'b0);
                j_reg[c]  <= clip_tap(j1_tap, 1'b1);
                m2_reg[c] <= m_reg[c];
            end
        end

        for (c = 0; c <= COLS; c = c + 1) begin : g_half_vertical
            always @(posedge clk) begin
                h_reg[c]  <= clip_tap(ext(h1_reg[c+2]), 1'b0);
                g2_reg[c] <= g_reg[c];
            end
        end
    endgenerate

    always @(posedge clk) begin
        s2_frac_reg <= s1_frac_reg;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            s2_valid_reg <= 1'b0;
        end else begin
            s2_valid_reg <= s1_valid_reg;
        end
    end

    // POSITION SELECT
    generate
        for (c = 0; c < COLS; c = c + 1) begin : g_select
            reg [PIX_W-1:0] sample;

            always @(*) begin
                case (s2_frac_reg)
                    4'h0: sample = g2_reg[c];
                    4'h1: sample = average(g2_reg[c], b_reg[c]);
                    4'h2: sample = b_reg[c];
                    4'h3: sample = average(g2_reg[c+1], b_reg[c]);
                    4'h4: sample = average(g2_reg[c], h_reg[c]);
                    4'h5: sample = average(b_reg[c], h_reg[c]);
                    4'h6: sample = average(b_reg[c], j_reg[c]);
                    4'h7: sample = average(b_reg[c], h_reg[c+1]);
                    4'h8: sample = h_reg[c];
                    4'h9: sample = average(h_reg[c], j_reg[c]);
                    4'ha: sample = j_reg[c];
                    4'hb: sample = average(j_reg[c], h_reg[c+1]);
                    4'hc: sample = average(m2_reg[c], h_reg[c]);
                    4'hd: sample = average(h_reg[c], s_reg[c]);
                    4'he: sample = average(j_reg[c], s_reg[c]);
                    default: sample = average(h_reg[c+1], s_reg[c]);
                endcase
            end

            always @(posedge clk) begin
                out_row[c*PIX_W +: PIX_W] <= sample;
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            out_valid <= 1'b0;
        end else begin
            out_valid <= s2_valid_reg;
        end
    end

endmodule
