// Motion vector predictor of one partition from its neighbours A, B and C
module gv_md_mvpred (
    input  wire [2:0]  shape,        // 0 median, 1 16x8 upper, 2 16x8 lower, 3 8x16 left, 4 8x16 right
    input  wire        a_avail,
    input  wire        a_inter,
    input  wire [19:0] a_mv,         // x in the low 10 bits
    input  wire        b_avail,
    input  wire        b_inter,
    input  wire [19:0] b_mv,
    input  wire        c_avail,      // C already replaced by D where C is unavailable
    input  wire        c_inter,
    input  wire [19:0] c_mv,
    output reg  [19:0] pred
);

    localparam SHAPE_UPPER = 3'd1;
    localparam SHAPE_LOWER = 3'd2;
    localparam SHAPE_LEFT  = 3'd3;
    localparam SHAPE_RIGHT = 3'd4;

    function [9:0] median;
        input signed [9:0] p;
        input signed [9:0] q;
        input signed [9:0] r;
        begin
            if ((p >= q && p <= r) || (p <= q && p >= r)) begin
                median = p;
            end else if ((q >= p && q <= r) || (q <= p && q >= r)) begin
                median = q;
            end else begin
                median = r;
            end
        end
    endfunction

    reg        ra;
    reg        rb;
    reg        rc;
    reg [19:0] ma;
    reg [19:0] mb;
    reg [19:0] mc;

    always @* begin
        // Unavailable or intra neighbours count as reference -1 with a zero vector
        ra = a_avail && a_inter;
        rb = b_avail && b_inter;
        rc = c_avail && c_inter;
        ma = ra ? a_mv : 20'd0;
        mb = rb ? b_mv : 20'd0;
        mc = rc ? c_mv : 20'd0;

        if (shape == SHAPE_UPPER && rb) begin
            pred = mb;
        end else if (shape == SHAPE_LOWER && ra) begin
            pred = ma;
        end else if (shape == SHAPE_LEFT && ra) begin
            pred = ma;
        end else if (shape == SHAPE_RIGHT && rc) begin
            pred = mc;
        end else begin
            // MEDIAN
            if (!b_avail && !c_avail && a_avail) begin
                rb = ra;
                rc = ra;
                mb = ma;
                mc = ma;
            end
            if (ra && !rb && !rc) begin
                pred = ma;
            end else if (!ra && rb && !rc) begin
                pred = mb;
            end else if (!ra && !rb && rc) begin
                pred = mc;
            end else begin
                pred = {median(ma[19:10], mb[19:10], mc[19:10]), median(ma[9:0], mb[9:0], mc[9:0])};
            end
        end
    end

endmodule
