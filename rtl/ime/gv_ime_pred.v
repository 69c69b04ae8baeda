// Estimated 16x16 predictor and P_Skip zero test from the neighbours A, B, C and D
`include "gv_defs.vh"

module gv_ime_pred (
    input  wire [`GV_MBX_W-1:0]       mb_x,
    input  wire [`GV_MBY_W-1:0]       mb_y,
    input  wire [`GV_MBX_W-1:0]       width_mbs,
    input  wire signed [`GV_MV_W-1:0] left_x,      // own 16x16 vector of the left MB
    input  wire signed [`GV_MV_W-1:0] left_y,
    input  wire [4*`GV_MV_W:0]        above,       // coded as P, vector of block 15, vector of block 12
    input  wire [4*`GV_MV_W:0]        above_right,
    input  wire [4*`GV_MV_W:0]        above_left,
    output reg  signed [`GV_MV_W-1:0] pred_x,
    output reg  signed [`GV_MV_W-1:0] pred_y,
    output reg                        skip_zero    // P_Skip takes the zero vector
);

    localparam MV_W      = `GV_MV_W;
    localparam NBR_INTER = 4*MV_W;

    function signed [MV_W-1:0] median;
        input signed [MV_W-1:0] a;
        input signed [MV_W-1:0] b;
        input signed [MV_W-1:0] c;
        reg signed [MV_W-1:0] low;
        reg signed [MV_W-1:0] high;
        begin
            low    = (a < b) ? a : b;
            high   = (a < b) ? b : a;
            median = (c < low) ? low : ((c > high) ? high : c);
        end
    endfunction

    reg                   a_avail;
    reg                   b_avail;
    reg                   c_avail;
    reg                   d_avail;
    reg                   a_ref0;
    reg                   b_ref0;
    reg                   c_ref0;
    reg signed [MV_W-1:0] a_x;
    reg signed [MV_W-1:0] a_y;
    reg signed [MV_W-1:0] b_x;
    reg signed [MV_W-1:0] b_y;
    reg signed [MV_W-1:0] c_x;
    reg signed [MV_W-1:0] c_y;

    always @(*) begin
        a_avail = (mb_x != {`GV_MBX_W{1'b0}});
        b_avail = (mb_y != {`GV_MBY_W{1'b0}});
        c_avail = b_avail && (mb_x != width_mbs - 1'b1);
        d_avail = b_avail && a_avail;

        a_ref0 = a_avail;
        a_x    = a_avail ? left_x : {MV_W{1'b0}};
        a_y    = a_avail ? left_y : {MV_W{1'b0}};

        b_ref0 = b_avail && above[NBR_INTER];
        b_x    = b_ref0 ? above[0 +: MV_W] : {MV_W{1'b0}};
        b_y    = b_ref0 ? above[MV_W +: MV_W] : {MV_W{1'b0}};

        // P_Skip looks at A and B before any substitution
        skip_zero = !a_avail || !b_avail
                 || (a_x == {MV_W{1'b0}} && a_y == {MV_W{1'b0}})
                 || (b_ref0 && b_x == {MV_W{1'b0}} && b_y == {MV_W{1'b0}});

        // C falls back to D
        if (c_avail) begin
            c_ref0 = above_right[NBR_INTER];
            c_x    = c_ref0 ? above_right[0 +: MV_W] : {MV_W{1'b0}};
            c_y    = c_ref0 ? above_right[MV_W +: MV_W] : {MV_W{1'b0}};
        end else begin
            c_ref0 = d_avail && above_left[NBR_INTER];
            c_x    = c_ref0 ? above_left[2*MV_W +: MV_W] : {MV_W{1'b0}};
            c_y    = c_ref0 ? above_left[3*MV_W +: MV_W] : {MV_W{1'b0}};
        end

        // Only A available
        if (!b_avail && !(c_avail || d_avail) && a_avail) begin
            b_ref0 = a_ref0;
            b_x    = a_x;
            b_y    = a_y;
            c_ref0 = a_ref0;
            c_x    = a_x;
            c_y    = a_y;
        end

        case ({a_ref0, b_ref0, c_ref0})
            3'b100: begin
                pred_x = a_x;
                pred_y = a_y;
            end
            3'b010: begin
                pred_x = b_x;
                pred_y = b_y;
            end
            3'b001: begin
                pred_x = c_x;
                pred_y = c_y;
            end
            default: begin
                pred_x = median(a_x, b_x, c_x);
                pred_y = median(a_y, b_y, c_y);
            end
        endcase
    end

endmodule
