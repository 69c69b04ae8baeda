// One line of the H.264 edge filter, four samples on each side
`include "gv_defs.vh"

module gv_dbf_filter (
    input  wire [2:0]  bs,
    input  wire        chroma,
    input  wire [7:0]  alpha,
    input  wire [4:0]  beta,
    input  wire [4:0]  tc0,
    input  wire [63:0] line_in,     // p3 p2 p1 p0 q0 q1 q2 q3 from the low byte
    output reg  [63:0] line_out
);

    wire signed [12:0] p3 = {5'b00000, line_in[7:0]};
    wire signed [12:0] p2 = {5'b00000, line_in[15:8]};
    wire signed [12:0] p1 = {5'b00000, line_in[23:16]};
    wire signed [12:0] p0 = {5'b00000, line_in[31:24]};
    wire signed [12:0] q0 = {5'b00000, line_in[39:32]};
    wire signed [12:0] q1 = {5'b00000, line_in[47:40]};
    wire signed [12:0] q2 = {5'b00000, line_in[55:48]};
    wire signed [12:0] q3 = {5'b00000, line_in[63:56]};

    function [12:0] absdiff;
        input signed [12:0] a;
        input signed [12:0] b;
        begin
            absdiff = (a > b) ? a - b : b - a;
        end
    endfunction

    function [7:0] clip1;
        input signed [12:0] v;
        begin
            clip1 = (v < 13'sd0) ? 8'd0 : (v > 13'sd255) ? 8'd255 : v[7:0];
        end
    endfunction

    function signed [12:0] clip3;
        input signed [12:0] lo;
        input signed [12:0] hi;
        input signed [12:0] v;
        begin
            clip3 = (v < lo) ? lo : (v > hi) ? hi : v;
        end
    endfunction

    wire [12:0] ap      = absdiff(p2, p0);
    wire [12:0] aq      = absdiff(q2, q0);
    wire [12:0] d_pq    = absdiff(p0, q0);
    wire        active  = (bs != 3'd0) && (d_pq < {5'd0, alpha}) && (absdiff(p1, p0) < {8'd0, beta})
                          && (absdiff(q1, q0) < {8'd0, beta});
    wire        ap_small = (ap < {8'd0, beta});
    wire        aq_small = (aq < {8'd0, beta});

    // NORMAL FILTER
    wire signed [12:0] tc0_s  = {8'd0, tc0};
    wire signed [12:0] tc     = chroma ? tc0_s + 13'sd1 : tc0_s + {12'd0, ap_small} + {12'd0, aq_small};
    wire signed [12:0] delta  = clip3(-tc, tc, ((((q0 - p0) <<< 2) + (p1 - q1) + 13'sd4) >>> 3));
    wire signed [12:0] dp1    = clip3(-tc0_s, tc0_s, ((p2 + ((p0 + q0 + 13'sd1) >>> 1) - (p1 <<< 1)) >>> 1));
    wire signed [12:0] dq1    = clip3(-tc0_s, tc0_s, ((q2 + ((p0 + q0 + 13'sd1) >>> 1) - (q1 <<< 1)) >>> 1));

    // STRONG FILTER
    wire        strong_gap = (d_pq < {7'd0, alpha[7:2]} + 13'd2);
    wire        strong_p   = !chroma && ap_small && strong_gap;
    wire        strong_q   = !chroma && aq_small && strong_gap;

    always @(*) begin
        line_out = line_in;
        if (active) begin
            if (bs == 3'd4) begin
                if (strong_p) begin
                    line_out[31:24] = clip1((p2 + (p1 <<< 1) + (p0 <<< 1) + (q0 <<< 1) + q1 + 13'sd4) >>> 3);
                    line_out[23:16] = clip1((p2 + p1 + p0 + q0 + 13'sd2) >>> 2);
                    line_out[15:8]  = clip1(((p3 <<< 1) + p2 + (p2 <<< 1) + p1 + p0 + q0 + 13'sd4) >>> 3);
                end else begin
                    line_out[31:24] = clip1(((p1 <<< 1) + p0 + q1 + 13'sd2) >>> 2);
                end
                if (strong_q) begin
                    line_out[39:32] = clip1((p1 + (p0 <<< 1) + (q0 <<< 1) + (q1 <<< 1) + q2 + 13'sd4) >>> 3);
                    line_out[47:40] = clip1((p0 + q0 + q1 + q2 + 13'sd2) >>> 2);
                    line_out[55:48] = clip1(((q3 <<< 1) + q2 + (q2 <<< 1) + q1 + q0 + p0 + 13'sd4) >>> 3);
                end else begin
                    line_out[39:32] = clip1(((q1 <<< 1) + q0 + p1 + 13'sd2) >>> 2);
                end
            end else begin
                line_out[31:24] = clip1(p0 + delta);
                line_out[39:32] = clip1(q0 - delta);
                if (!chroma && ap_small) begin
                    line_out[23:16] = clip1(p1 + dp1);
                end
                if (!chroma && aq_small) begin
                    line_out[47:40] = clip1(q1 + dq1);
                end
            end
        end
    end

endmodule
