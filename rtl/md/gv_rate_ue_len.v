// Length of the ue(v) code of a value
module gv_rate_ue_len (
    input  wire [15:0] value,
    output wire [5:0]  length
);

    // Length is 2 * floor(log2(value + 1)) + 1
    wire [16:0] plus_one = {1'b0, value} + 17'd1;
    reg  [4:0]  top_bit;
    integer     k;

    always @(*) begin
        top_bit = 5'd0;
        for (k = 1; k < 17; k = k + 1) begin
            if (plus_one[k]) begin
                top_bit = k[4:0];
            end
        end
    end

    assign length = {top_bit, 1'b1};

endmodule
