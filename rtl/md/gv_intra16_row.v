// One row of an Intra 16x16 or chroma prediction from prepared neighbours
module gv_intra16_row (
    input  wire                chroma,
    input  wire [1:0]          mode,         // luma 0 V, 1 H, 2 DC, 3 plane; chroma 0 DC, 1 H, 2 V, 3 plane
    input  wire [3:0]          row,
    input  wire [16*8-1:0]     top,          // luma x = 0..15, or Cb then Cr x = 0..7
    input  wire [16*8-1:0]     left,
    input  wire [8*8-1:0]      dc,           // luma in entry 0, chroma Cb blocks 0..3 then Cr
    input  wire [2*15-1:0]     plane_a,      // luma or Cb, then Cr
    input  wire [2*13-1:0]     plane_b,
    input  wire [2*13-1:0]     plane_c,
    output reg  [16*8-1:0]     row_data
);

    localparam MODE_V     = 2'd0;
    localparam MODE_H     = 2'd1;
    localparam MODE_DC    = 2'd2;
    localparam MODE_C_DC  = 2'd0;
    localparam MODE_C_V   = 2'd2;
    localparam MODE_PLANE = 2'd3;

    integer x;

    // PLANE ROW TERMS
    wire signed [17:0] a_luma  = $signed({{3{plane_a[14]}}, plane_a[0 +: 15]});
    wire signed [17:0] a_cr    = $signed({{3{plane_a[29]}}, plane_a[15 +: 15]});
    wire signed [17:0] b_luma  = $signed({{5{plane_b[12]}}, plane_b[0 +: 13]});
    wire signed [17:0] b_cr    = $signed({{5{plane_b[25]}}, plane_b[13 +: 13]});
    wire signed [17:0] c_luma  = $signed({{5{plane_c[12]}}, plane_c[0 +: 13]});
    wire signed [17:0] c_cr    = $signed({{5{plane_c[25]}}, plane_c[13 +: 13]});
    wire signed [17:0] y_luma  = $signed({14'd0, row}) - 18'sd7;
    wire signed [17:0] y_chr   = $signed({14'd0, row}) - 18'sd3;
    wire signed [17:0] base_luma = a_luma + c_luma * y_luma + 18'sd16;
    wire signed [17:0] base_cr   = a_cr + c_cr * y_chr + 18'sd16;
    wire signed [17:0] base_cb   = a_luma + c_luma * y_chr + 18'sd16;

    reg signed [17:0] value;
    reg signed [17:0] offset;
    reg        [2:0]  block;

    always @(*) begin
        for (x = 0; x < 16; x = x + 1) begin
            value  = 18'sd0;
            offset = 18'sd0;
            block  = 3'd0;
            if (!chroma) begin
                offset = $signed({13'd0, x[4:0]}) - 18'sd7;
                value  = (base_luma + b_luma * offset) >>> 5;
                case (mode)
                    MODE_V:  row_data[8*x +: 8] = top[8*x +: 8];
                    MODE_H:  row_data[8*x +: 8] = left[8*row +: 8];
                    MODE_DC: row_data[8*x +: 8] = dc[0 +: 8];
                    default: row_data[8*x +: 8] = clip_pixel(value);
                endcase
            end else begin
                offset = $signed({15'd0, x[2:0]}) - 18'sd3;
                value  = (x < 8) ? (base_cb + b_luma * offset) >>> 5 : (base_cr + b_cr * offset) >>> 5;
                block  = {x[3], row[2], x[2]};
                case (mode)
                    MODE_C_DC: row_data[8*x +: 8] = dc[8*block +: 8];
                    MODE_C_V:  row_data[8*x +: 8] = top[8*x +: 8];
                    MODE_PLANE: row_data[8*x +: 8] = clip_pixel(value);
                    default:   row_data[8*x +: 8] = left[8*({x[3], row[2:0]}) +: 8];
                endcase
            end
        end
    end

    function automatic [7:0] clip_pixel;
        input signed [17:0] pixel;
        begin
            if (pixel < 0) begin
                clip_pixel = 8'd0;
            end else if (pixel > 18'sd255) begin
                clip_pixel = 8'd255;
            end else begin
                clip_pixel = pixel[7:0];
            end
        end
    endfunction

endmodule
