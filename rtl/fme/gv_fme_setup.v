// Window origin and the nine candidate vectors of one refinement step
module gv_fme_setup (
    input  wire                     quarter,      // 0 for the half step
    input  wire [3:0]               position,     // x and y of the partition in 4x4 units
    input  wire signed [9:0]        centre_x,
    input  wire signed [9:0]        centre_y,
    output reg  signed [9:0]        start,        // first window column, before clamping
    output reg  signed [9:0]        top,          // first window row
    output reg  [9*10-1:0]          lane_x,
    output reg  [9*10-1:0]          lane_y,
    output reg  [8:0]               lane_dx,      // integer column one right of the origin
    output reg  [8:0]               lane_dy       // integer row one below the origin
);

    localparam LANES = 9;
    localparam MV_W  = 10;

    // Lane offsets in the refinement order: centre, then the eight neighbours row by row
    function signed [1:0] off_x;
        input integer lane;
        begin
            off_x = (lane == 0 || lane == 2 || lane == 7) ? 2'sd0 :
                    ((lane == 1 || lane == 4 || lane == 6) ? -2'sd1 : 2'sd1);
        end
    endfunction

    function signed [1:0] off_y;
        input integer lane;
        begin
            off_y = (lane == 0 || lane == 4 || lane == 5) ? 2'sd0 : ((lane <= 3) ? -2'sd1 : 2'sd1);
        end
    endfunction

    reg signed [MV_W-1:0] step;
    reg signed [MV_W-1:0] origin_x;
    reg signed [MV_W-1:0] origin_y;
    reg signed [MV_W-1:0] x;
    reg signed [MV_W-1:0] y;

    integer k;

    always @(*) begin
        step     = quarter ? 10'sd1 : 10'sd2;
        origin_x = (centre_x - step) >>> 2;
        origin_y = (centre_y - step) >>> 2;
        start    = {5'd0, position[3:2], 2'd0} + origin_x - 10'sd2;
        top      = {5'd0, position[1:0], 2'd0} + origin_y - 10'sd2;
        for (k = 0; k < LANES; k = k + 1) begin
            x                      = centre_x + (off_x(k) * step);
            y                      = centre_y + (off_y(k) * step);
            lane_x[k*MV_W +: MV_W] = x;
            lane_y[k*MV_W +: MV_W] = y;
            lane_dx[k]             = x[2] ^ origin_x[0];
            lane_dy[k]             = y[2] ^ origin_y[0];
        end
    end

endmodule
