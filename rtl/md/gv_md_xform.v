// One 4x4 block through forward transform, quantization, dequantization and reconstruction
module gv_md_xform (
    input  wire [127:0] src,          // 16 samples, raster, first in the low byte
    input  wire [127:0] pred,
    input  wire [3:0]   qp_div,
    input  wire [2:0]   qp_mod,
    input  wire         intra,
    input  wire         ac_only,      // DC comes from dc_deq, levels 0..14 hold scan 1..15
    input  wire [31:0]  dc_deq,       // dequantized DC, signed
    output reg  [255:0] levels,       // 16 levels of 16 bits in scan order
    output reg  [127:0] recon,
    output reg  [19:0]  ssd,
    output reg  [4:0]   total_coeff,
    output reg          range_bad     // an inverse transform value leaves 16 bits
);

    function out16;
        input signed [31:0] v;
        begin
            out16 = (v < -32'sd32768) || (v > 32'sd32767);
        end
    endfunction

    // CONSTANT TABLES
    function [13:0] mf;
        input [2:0] m;
        input [1:0] c;
        begin
            case ({m, c})
                {3'd0, 2'd0}: mf = 14'd13107;  {3'd0, 2'd1}: mf = 14'd5243;  {3'd0, 2'd2}: mf = 14'd8066;
                {3'd1, 2'd0}: mf = 14'd11916;  {3'd1, 2'd1}: mf = 14'd4660;  {3'd1, 2'd2}: mf = 14'd7490;
                {3'd2, 2'd0}: mf = 14'd10082;  {3'd2, 2'd1}: mf = 14'd4194;  {3'd2, 2'd2}: mf = 14'd6554;
                {3'd3, 2'd0}: mf = 14'd9362;   {3'd3, 2'd1}: mf = 14'd3647;  {3'd3, 2'd2}: mf = 14'd5825;
                {3'd4, 2'd0}: mf = 14'd8192;   {3'd4, 2'd1}: mf = 14'd3355;  {3'd4, 2'd2}: mf = 14'd5243;
                {3'd5, 2'd0}: mf = 14'd7282;   {3'd5, 2'd1}: mf = 14'd2893;  {3'd5, 2'd2}: mf = 14'd4559;
                default:                       mf = 14'd0;
            endcase
        end
    endfunction

    function [4:0] vscale;
        input [2:0] m;
        input [1:0] c;
        begin
            case ({m, c})
                {3'd0, 2'd0}: vscale = 5'd10;  {3'd0, 2'd1}: vscale = 5'd16;  {3'd0, 2'd2}: vscale = 5'd13;
                {3'd1, 2'd0}: vscale = 5'd11;  {3'd1, 2'd1}: vscale = 5'd18;  {3'd1, 2'd2}: vscale = 5'd14;
                {3'd2, 2'd0}: vscale = 5'd13;  {3'd2, 2'd1}: vscale = 5'd20;  {3'd2, 2'd2}: vscale = 5'd16;
                {3'd3, 2'd0}: vscale = 5'd14;  {3'd3, 2'd1}: vscale = 5'd23;  {3'd3, 2'd2}: vscale = 5'd18;
                {3'd4, 2'd0}: vscale = 5'd16;  {3'd4, 2'd1}: vscale = 5'd25;  {3'd4, 2'd2}: vscale = 5'd20;
                {3'd5, 2'd0}: vscale = 5'd18;  {3'd5, 2'd1}: vscale = 5'd29;  {3'd5, 2'd2}: vscale = 5'd23;
                default:                       vscale = 5'd0;
            endcase
        end
    endfunction

    // Intra rounding offset (1 << (15 + d)) / 3, inter takes half of it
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

    // Position class of a raster index: 0 both even, 1 both odd, 2 mixed
    function [1:0] pclass;
        input x0;
        input y0;
        begin
            if (!x0 && !y0) begin
                pclass = 2'd0;
            end else if (x0 && y0) begin
                pclass = 2'd1;
            end else begin
                pclass = 2'd2;
            end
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
    integer k;
    reg signed [15:0] res [0:15];
    reg signed [15:0] row [0:15];
    reg signed [15:0] coef [0:15];
    reg signed [15:0] lvl [0:15];
    reg signed [31:0] deq [0:15];
    reg signed [31:0] tmp [0:15];
    reg signed [31:0] out [0:15];
    reg signed [31:0] e0;
    reg signed [31:0] e1;
    reg signed [31:0] e2;
    reg signed [31:0] e3;
    reg [4:0]  qbits;
    reg [31:0] offset;
    reg [31:0] mag;
    reg signed [31:0] pix;
    reg signed [15:0] diff;
    reg [4:0] count;

    always @* begin
        // RESIDUAL
        for (i = 0; i < 16; i = i + 1) begin
            res[i] = $signed({8'd0, src[8*i +: 8]}) - $signed({8'd0, pred[8*i +: 8]});
        end

        // FORWARD CORE TRANSFORM
        for (r = 0; r < 4; r = r + 1) begin
            row[4*r+0] = res[4*r+0] + res[4*r+1] + res[4*r+2] + res[4*r+3];
            row[4*r+1] = 2 * res[4*r+0] + res[4*r+1] - res[4*r+2] - 2 * res[4*r+3];
            row[4*r+2] = res[4*r+0] - res[4*r+1] - res[4*r+2] + res[4*r+3];
            row[4*r+3] = res[4*r+0] - 2 * res[4*r+1] + 2 * res[4*r+2] - res[4*r+3];
        end
        for (r = 0; r < 4; r = r + 1) begin
            coef[r+0]  = row[r] + row[4+r] + row[8+r] + row[12+r];
            coef[r+4]  = 2 * row[r] + row[4+r] - row[8+r] - 2 * row[12+r];
            coef[r+8]  = row[r] - row[4+r] - row[8+r] + row[12+r];
            coef[r+12] = row[r] - 2 * row[4+r] + 2 * row[8+r] - row[12+r];
        end

        // QUANTIZATION
        qbits  = 5'd15 + {1'b0, qp_div};
        offset = intra ? {10'd0, third(qp_div)} : {10'd0, third(qp_div) >> 1};
        for (i = 0; i < 16; i = i + 1) begin
            mag = {16'd0, (coef[i] < 0) ? -coef[i] : coef[i]};
            mag = (mag * mf(qp_mod, pclass(i[0], i[2])) + offset) >> qbits;
            lvl[i] = (coef[i] < 0) ? -$signed(mag[15:0]) : $signed(mag[15:0]);
        end
        if (ac_only) begin
            lvl[0] = 16'sd0;
        end

        // SCAN ORDER OUTPUT
        count = 5'd0;
        levels = 256'd0;
        for (k = 0; k < 16; k = k + 1) begin
            if (ac_only) begin
                if (k > 0) begin
                    levels[16*(k-1) +: 16] = lvl[zigzag(k[3:0])];
                end
            end else begin
                levels[16*k +: 16] = lvl[zigzag(k[3:0])];
            end
            if (lvl[k] != 16'sd0) begin
                count = count + 5'd1;
            end
        end
        total_coeff = count;

        // DEQUANTIZATION
        for (i = 0; i < 16; i = i + 1) begin
            deq[i] = (lvl[i] * $signed({27'd0, vscale(qp_mod, pclass(i[0], i[2]))})) <<< qp_div;
        end
        if (ac_only) begin
            deq[0] = $signed(dc_deq);
        end

        // INVERSE CORE TRANSFORM
        range_bad = 1'b0;
        for (i = 0; i < 16; i = i + 1) begin
            range_bad = range_bad || out16(deq[i]);
        end
        for (r = 0; r < 4; r = r + 1) begin
            e0 = deq[4*r+0] + deq[4*r+2];
            e1 = deq[4*r+0] - deq[4*r+2];
            e2 = (deq[4*r+1] >>> 1) - deq[4*r+3];
            e3 = deq[4*r+1] + (deq[4*r+3] >>> 1);
            tmp[4*r+0] = e0 + e3;
            tmp[4*r+1] = e1 + e2;
            tmp[4*r+2] = e1 - e2;
            tmp[4*r+3] = e0 - e3;
            range_bad = range_bad || out16(e0) || out16(e1) || out16(e2) || out16(e3) ||
                        out16(tmp[4*r+0]) || out16(tmp[4*r+1]) || out16(tmp[4*r+2]) || out16(tmp[4*r+3]);
        end
        for (r = 0; r < 4; r = r + 1) begin
            e0 = tmp[r] + tmp[8+r];
            e1 = tmp[r] - tmp[8+r];
            e2 = (tmp[4+r] >>> 1) - tmp[12+r];
            e3 = tmp[4+r] + (tmp[12+r] >>> 1);
            range_bad = range_bad || out16(e0) || out16(e1) || out16(e2) || out16(e3) ||
                        out16(e0 + e3) || out16(e1 + e2) || out16(e1 - e2) || out16(e0 - e3);
            out[r]    = (e0 + e3 + 32) >>> 6;
            out[4+r]  = (e1 + e2 + 32) >>> 6;
            out[8+r]  = (e1 - e2 + 32) >>> 6;
            out[12+r] = (e0 - e3 + 32) >>> 6;
        end

        // RECONSTRUCTION AND DISTORTION
        ssd = 20'd0;
        for (i = 0; i < 16; i = i + 1) begin
            pix = $signed({24'd0, pred[8*i +: 8]}) + out[i];
            if (pix < 0) begin
                pix = 32'sd0;
            end else if (pix > 255) begin
                pix = 32'sd255;
            end
            recon[8*i +: 8] = pix[7:0];
            diff = $signed({8'd0, src[8*i +: 8]}) - $signed({8'd0, pix[7:0]});
            ssd = ssd + diff * diff;
        end
    end

endmodule
