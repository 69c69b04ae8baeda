// Position and size of a partition in 4x4 units
module gv_fme_geometry (
    input  wire [5:0] part,
    output reg  [7:0] geometry     // x, y, width - 1, height - 1, two bits each
);

    reg [3:0] q;

    always @(*) begin
        q = 4'd0;
        if (part == 6'd0) begin
            geometry = {2'd0, 2'd0, 2'd3, 2'd3};
        end else if (part <= 6'd2) begin
            geometry = {2'd0, part[1], 1'b0, 2'd3, 2'd1};
        end else if (part <= 6'd4) begin
            geometry = {part[2], 1'b0, 2'd0, 2'd1, 2'd3};
        end else if (part <= 6'd8) begin
            q        = part[3:0] - 4'd5;
            geometry = {q[0], 1'b0, q[1], 1'b0, 2'd1, 2'd1};
        end else if (part <= 6'd16) begin
            q        = part[3:0] - 4'd9;
            geometry = {q[1], 1'b0, q[2], q[0], 2'd1, 2'd0};
        end else if (part <= 6'd24) begin
            q        = part[3:0] - 4'd1;
            geometry = {q[1], q[0], q[2], 1'b0, 2'd0, 2'd1};
        end else begin
            q        = part[3:0] - 4'd9;
            geometry = {q[2], q[0], q[3], q[1], 2'd0, 2'd0};
        end
    end

endmodule
