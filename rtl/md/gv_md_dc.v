// Luma 4x4 and chroma 2x2 DC transforms with quantization and dequantization
module gv_md_dc (
    input  wire         chroma,       // 2x2 on entries 0..3
    input  wire [207:0] dc_raw,       // 16 x 13 bits signed, block raster order
    input  wire [3:0]   qp_div,
    input  wire [2:0]   qp_mod,
    input  wire         intra,
    output reg  [255:0] levels,       // scan order
    output reg  [511:0] dc_deq,       // 16 x 32 bits signed, block raster order
    output reg  [4:0]   total_coeff,
    output reg          range_bad     // dcY or dcC leaves 16 bits
);

    function [13:0] mf0;
        input [2:0] m;
        begin
            case (m)
                3'd0:    mf0 = 14'd13107;
                3'd1:    mf0 = 14'd11916;
                3'd2:    mf0 = 14'd10082;
                3'd3:    mf0 = 14'd9362;
                3'd4:    mf0 = 14'd8192;
                default: mf0 = 14'd7282;
            endcase
        end
    endfunction

    function [4:0] v0;
        input [2:0] m;
        begin
            case (m)
                3'd0:    v0 = 5'd10;
                3'd1:    v0 = 5'd11;
                3'd2:    v0 = 5'd13;
                3'd3:    v0 = 5'd14;
                3'd4:    v0 = 5'd16;
                default: v0 = 5'd18;
            endcase
        end
    endfunction

    function [21:0] third;
        input [3:0] d;
        begin
            case (d)
                4'd0:    third = 22'd10922;
                4'd1:    third = 22'd21845;
                4'd2:    third = 22'd43690;
                4'd3:    third = 22'd87381;
                4'd4:    third = 22'd174762;
                4'd5:    third = 22'd349525;
                4'd6:    third = 22'd699050;
                4'd7:    third = 22'd1398101;
                default: third = 22'd2796202;
            endcase
        end
    endfunction

    function [3:0] zigzag;
        input [3:0] k;
        begin
            case (k)
                4'd0:  zigzag = 4'd0;   4'd1:  zigzag = 4'd1;   4'd2:  zigzag = 4'd4;   4'd3:  zigzag = 4'd8;
                4'd4:  zigzag = 4'd5;   4'd5:  zigzag = 4'd2;   4'd6:  zigzag = 4'd3;   4'd7:  zigzag = 4'd6;
                4'd8:  zigzag = 4'd9;   4'd9:  zigzag = 4'd12;  4'd10: zigzag = 4'd13;  4'd11: zigzag = 4'd10;
                4'd12: zigzag = 4'd7;   4'd13: zigzag = 4'd11;  4'd14: zigzag = 4'd14;  default: zigzag = 4'd15;
            endcase
        end
    endfunction

    integer i;
    integer r;
    reg signed [31:0] x [0:15];
    reg signed [31:0] t [0:15];
    reg signed [31:0] y [0:15];
    reg signed [31:0] lvl [0:15];
    reg signed [31:0] f [0:15];
    reg signed [31:0] scaled;
    reg [4:0]  qbits;
    reg [31:0] offset;
    reg [31:0] mag;
    reg [4:0]  count;

    always @* begin
        for (i = 0; i < 16; i = i + 1) begin
            t[i] = 32'sd0;
            f[i] = 32'sd0;
        end
        for (i = 0; i < 16; i = i + 1) begin
            x[i] = {{19{dc_raw[13*i+12]}}, dc_raw[13*i +: 13]};
        end

        // FORWARD HADAMARD
        if (chroma) begin
            for (i = 0; i < 16; i = i + 1) begin
                y[i] = 32'sd0;
            end
            y[0] = x[0] + x[1] + x[2] + x[3];
            y[1] = x[0] - x[1] + x[2] - x[3];
            y[2] = x[0] + x[1] - x[2] - x[3];
            y[3] = x[0] - x[1] - x[2] + x[3];
        end else begin
            for (r = 0; r < 4; r = r + 1) begin
                t[4*r+0] = x[4*r+0] + x[4*r+1] + x[4*r+2] + x[4*r+3];
                t[4*r+1] = x[4*r+0] + x[4*r+1] - x[4*r+2] - x[4*r+3];
                t[4*r+2] = x[4*r+0] - x[4*r+1] - x[4*r+2] + x[4*r+3];
                t[4*r+3] = x[4*r+0] - x[4*r+1] + x[4*r+2] - x[4*r+3];
            end
            for (r = 0; r < 4; r = r + 1) begin
                y[r]    = (t[r] + t[4+r] + t[8+r] + t[12+r]) >>> 1;
                y[4+r]  = (t[r] + t[4+r] - t[8+r] - t[12+r]) >>> 1;
                y[8+r]  = (t[r] - t[4+r] - t[8+r] + t[12+r]) >>> 1;
                y[12+r] = (t[r] - t[4+r] + t[8+r] - t[12+r]) >>> 1;
            end
        end

        // QUANTIZATION
        qbits  = 5'd16 + {1'b0, qp_div};
        offset = intra ? {9'd0, third(qp_div), 1'b0} : {9'd0, third(qp_div) >> 1, 1'b0};
        count  = 5'd0;
        for (i = 0; i < 16; i = i + 1) begin
            mag = (y[i] < 0) ? -y[i] : y[i];
            mag = (mag * mf0(qp_mod) + offset) >> qbits;
            lvl[i] = (y[i] < 0) ? -$signed({16'd0, mag[15:0]}) : $signed({16'd0, mag[15:0]});
            if (chroma && i > 3) begin
                lvl[i] = 32'sd0;
            end
            if (lvl[i] != 32'sd0) begin
                count = count + 5'd1;
            end
        end
        total_coeff = count;
        range_bad = 1'b0;
        levels = 256'd0;
        for (i = 0; i < 16; i = i + 1) begin
            levels[16*i +: 16] = chroma ? lvl[i][15:0] : lvl[zigzag(i[3:0])][15:0];
        end

        // DEQUANTIZATION
        if (chroma) begin
            for (i = 0; i < 16; i = i + 1) begin
                f[i] = 32'sd0;
            end
            f[0] = lvl[0] + lvl[1] + lvl[2] + lvl[3];
            f[1] = lvl[0] - lvl[1] + lvl[2] - lvl[3];
            f[2] = lvl[0] + lvl[1] - lvl[2] - lvl[3];
            f[3] = lvl[0] - lvl[1] - lvl[2] + lvl[3];
            for (i = 0; i < 16; i = i + 1) begin
                scaled = (f[i] * $signed({27'd0, v0(qp_mod)})) <<< qp_div;
                dc_deq[32*i +: 32] = scaled >>> 1;
            end
        end else begin
            for (r = 0; r < 4; r = r + 1) begin
                t[4*r+0] = lvl[4*r+0] + lvl[4*r+1] + lvl[4*r+2] + lvl[4*r+3];
                t[4*r+1] = lvl[4*r+0] + lvl[4*r+1] - lvl[4*r+2] - lvl[4*r+3];
                t[4*r+2] = lvl[4*r+0] - lvl[4*r+1] - lvl[4*r+2] + lvl[4*r+3];
                t[4*r+3] = lvl[4*r+0] - lvl[4*r+1] + lvl[4*r+2] - lvl[4*r+3];
            end
            for (r = 0; r < 4; r = r + 1) begin
                f[r]    = t[r] + t[4+r] + t[8+r] + t[12+r];
                f[4+r]  = t[r] + t[4+r] - t[8+r] - t[12+r];
                f[8+r]  = t[r] - t[4+r] - t[8+r] + t[12+r];
                f[12+r] = t[r] - t[4+r] + t[8+r] - t[12+r];
            end
            for (i = 0; i < 16; i = i + 1) begin
                scaled = f[i] * $signed({23'd0, v0(qp_mod), 4'd0});
                if (qp_div >= 4'd6) begin
                    dc_deq[32*i +: 32] = scaled <<< (qp_div - 4'd6);
                end else begin
                    dc_deq[32*i +: 32] = (scaled + (32'sd1 <<< (4'd5 - qp_div))) >>> (4'd6 - qp_div);
                end
            end
        end
        for (i = 0; i < 16; i = i + 1) begin
            range_bad = range_bad || ($signed(dc_deq[32*i +: 32]) < -32'sd32768) || ($signed(dc_deq[32*i +: 32]) > 32'sd32767);
        end
    end

endmodule
