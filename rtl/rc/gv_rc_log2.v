// Base-2 logarithm in sixteenths from the leading one and a four-bit fraction table
module gv_rc_log2 #(
    parameter WIDTH = 46
) (
    input  wire [WIDTH-1:0] value,
    output wire [9:0]       log2
);

    integer i;

    // LEADING ONE AND THE FOUR BITS BELOW IT
    // Bits below bit 0 read as zero, so a small value takes its fraction from a left shift
    wire [WIDTH+3:0] padded = {value, 4'd0};
    reg  [5:0]       position;
    reg  [3:0]       fraction;
    reg              nonzero;

    always @(*) begin
        position = 6'd0;
        fraction = 4'd0;
        nonzero  = 1'b0;
        for (i = 0; i < WIDTH; i = i + 1) begin
            if (value[i]) begin
                position = i[5:0];
                fraction = padded[i +: 4];
                nonzero  = 1'b1;
            end
        end
    end

    // FRACTION TABLE
    // Middle of each sixteenth, round(16 * log2(1 + (2f + 1) / 32))
    reg [4:0] frac_log;

    always @(*) begin
        case (fraction)
            4'd0:    frac_log = 5'd1;
            4'd1:    frac_log = 5'd2;
            4'd2:    frac_log = 5'd3;
            4'd3:    frac_log = 5'd5;
            4'd4:    frac_log = 5'd6;
            4'd5:    frac_log = 5'd7;
            4'd6:    frac_log = 5'd8;
            4'd7:    frac_log = 5'd9;
            4'd8:    frac_log = 5'd10;
            4'd9:    frac_log = 5'd11;
            4'd10:   frac_log = 5'd12;
            4'd11:   frac_log = 5'd13;
            4'd12:   frac_log = 5'd13;
            4'd13:   frac_log = 5'd14;
            4'd14:   frac_log = 5'd15;
            default: frac_log = 5'd16;
        endcase
    end

    assign log2 = nonzero ? ({position, 4'd0} + {5'd0, frac_log}) : 10'd0;

endmodule
