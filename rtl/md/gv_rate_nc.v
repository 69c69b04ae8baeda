// nC of a coeff_token from the neighbouring blocks' total_coeff
module gv_rate_nc (
    input  wire              avail_left,
    input  wire              avail_top,
    input  wire [4:0]        total_left,
    input  wire [4:0]        total_top,
    input  wire              chroma_dc,
    output wire signed [5:0] nc
);

    wire [5:0] both = ({1'b0, total_left} + {1'b0, total_top} + 6'd1) >> 1;

    assign nc = chroma_dc                  ? -6'sd1 :
                (avail_left && avail_top)  ? $signed(both) :
                avail_left                 ? $signed({1'b0, total_left}) :
                avail_top                  ? $signed({1'b0, total_top}) :
                                             6'sd0;

endmodule
