// Length of the se(v) code of a signed value
module gv_rate_se_len (
    input  wire signed [15:0] value,
    output wire [5:0]         length
);

    // Code number is 2v - 1 for v > 0 and -2v otherwise
    wire [16:0] magnitude = value[15] ? -{value[15], value} : {value[15], value};
    wire [17:0] code_num  = value[15] ? {magnitude, 1'b0} :
                            (value == 16'sd0) ? 18'd0 : {magnitude, 1'b0} - 18'd1;
    wire [18:0] plus_one  = {1'b0, code_num} + 19'd1;
    reg  [4:0]  top_bit;
    integer     k;

    always @(*) begin
        top_bit = 5'd0;
        for (k = 1; k < 19; k = k + 1) begin
            if (plus_one[k]) begin
                top_bit = k[4:0];
            end
        end
    end

    assign length = {top_bit, 1'b1};

endmodule
