// Hadamard SATD of one 4x4 block
module gv_md_satd (
    input  wire [127:0] src,
    input  wire [127:0] pred,
    output reg  [15:0]  satd
);

    integer r;
    integer i;
    reg signed [15:0] d [0:15];
    reg signed [15:0] t [0:15];
    reg signed [15:0] u [0:15];
    reg [15:0] sum;

    always @* begin
        for (i = 0; i < 16; i = i + 1) begin
            d[i] = $signed({8'd0, src[8*i +: 8]}) - $signed({8'd0, pred[8*i +: 8]});
        end

        // ROWS THEN COLUMNS
        for (r = 0; r < 4; r = r + 1) begin
            t[4*r+0] = d[4*r+0] + d[4*r+1] + d[4*r+2] + d[4*r+3];
            t[4*r+1] = d[4*r+0] + d[4*r+1] - d[4*r+2] - d[4*r+3];
            t[4*r+2] = d[4*r+0] - d[4*r+1] - d[4*r+2] + d[4*r+3];
            t[4*r+3] = d[4*r+0] - d[4*r+1] + d[4*r+2] - d[4*r+3];
        end
        for (r = 0; r < 4; r = r + 1) begin
            u[r]    = t[r] + t[4+r] + t[8+r] + t[12+r];
            u[4+r]  = t[r] + t[4+r] - t[8+r] - t[12+r];
            u[8+r]  = t[r] - t[4+r] - t[8+r] + t[12+r];
            u[12+r] = t[r] - t[4+r] + t[8+r] - t[12+r];
        end

        sum = 16'd0;
        for (i = 0; i < 16; i = i + 1) begin
            sum = sum + ((u[i] < 0) ? -u[i] : u[i]);
        end
        satd = sum >> 1;
    end

endmodule
