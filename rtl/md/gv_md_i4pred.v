// Intra 4x4 prediction of one mode from the 13 neighbouring samples
module gv_md_i4pred (
    input  wire [3:0]   mode,
    input  wire [63:0]  top,          // p[0..7,-1], top right already substituted
    input  wire [31:0]  left,         // p[-1,0..3]
    input  wire [7:0]   corner,       // p[-1,-1]
    input  wire         top_avail,
    input  wire         left_avail,
    input  wire         corner_avail,
    output reg  [127:0] pred,
    output reg          avail
);

    integer x;
    integer y;
    integer k;
    integer z;
    integer i;
    reg [9:0] pt [-1:7];
    reg [9:0] pl [-1:3];
    reg [11:0] sum_top;
    reg [11:0] sum_left;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [9:0]  value;       // sums of four samples need ten bits, the prediction itself eight
    reg [11:0] dc_value;
    reg [11:0] dc_left;
    reg [11:0] dc_top;
    /* verilator lint_on UNUSEDSIGNAL */

    always @* begin
        z = 0;
        i = 0;
        pt[-1] = {2'd0, corner};
        pl[-1] = {2'd0, corner};
        for (k = 0; k < 8; k = k + 1) begin
            pt[k] = {2'd0, top[8*k +: 8]};
        end
        for (k = 0; k < 4; k = k + 1) begin
            pl[k] = {2'd0, left[8*k +: 8]};
        end
        sum_top = {2'd0, pt[0]} + {2'd0, pt[1]} + {2'd0, pt[2]} + {2'd0, pt[3]};
        sum_left = {2'd0, pl[0]} + {2'd0, pl[1]} + {2'd0, pl[2]} + {2'd0, pl[3]};
        dc_value = (sum_top + sum_left + 12'd4) >> 3;
        dc_left = (sum_left + 12'd2) >> 2;
        dc_top = (sum_top + 12'd2) >> 2;

        case (mode)
            4'd0, 4'd3, 4'd7: avail = top_avail;
            4'd1, 4'd8:       avail = left_avail;
            4'd2:             avail = 1'b1;
            default:          avail = top_avail && left_avail && corner_avail;
        endcase

        pred = 128'd0;
        for (y = 0; y < 4; y = y + 1) begin
            for (x = 0; x < 4; x = x + 1) begin
                value = 10'd0;
                case (mode)
                    4'd0: value = pt[x];
                    4'd1: value = pl[y];
                    4'd2: begin
                        if (top_avail && left_avail) begin
                            value = dc_value[9:0];
                        end else if (left_avail) begin
                            value = dc_left[9:0];
                        end else if (top_avail) begin
                            value = dc_top[9:0];
                        end else begin
                            value = 10'd128;
                        end
                    end
                    4'd3: begin
                        if (x == 3 && y == 3) begin
                            value = (pt[6] + 3 * pt[7] + 10'd2) >> 2;
                        end else begin
                            value = (pt[x+y] + 2 * pt[x+y+1] + pt[x+y+2] + 10'd2) >> 2;
                        end
                    end
                    4'd4: begin
                        if (x > y) begin
                            value = (pt[x-y-2] + 2 * pt[x-y-1] + pt[x-y] + 10'd2) >> 2;
                        end else if (x < y) begin
                            value = (pl[y-x-2] + 2 * pl[y-x-1] + pl[y-x] + 10'd2) >> 2;
                        end else begin
                            value = (pt[0] + 2 * pt[-1] + pl[0] + 10'd2) >> 2;
                        end
                    end
                    4'd5: begin
                        z = 2 * x - y;
                        i = x - (y >> 1);
                        if (z >= 0 && z[0] == 1'b0) begin
                            value = (pt[i-1] + pt[i] + 10'd1) >> 1;
                        end else if (z > 0) begin
                            value = (pt[i-2] + 2 * pt[i-1] + pt[i] + 10'd2) >> 2;
                        end else if (z == -1) begin
                            value = (pl[0] + 2 * pl[-1] + pt[0] + 10'd2) >> 2;
                        end else begin
                            value = (pl[y-1] + 2 * pl[y-2] + pl[y-3] + 10'd2) >> 2;
                        end
                    end
                    4'd6: begin
                        z = 2 * y - x;
                        i = y - (x >> 1);
                        if (z >= 0 && z[0] == 1'b0) begin
                            value = (pl[i-1] + pl[i] + 10'd1) >> 1;
                        end else if (z > 0) begin
                            value = (pl[i-2] + 2 * pl[i-1] + pl[i] + 10'd2) >> 2;
                        end else if (z == -1) begin
                            value = (pl[0] + 2 * pl[-1] + pt[0] + 10'd2) >> 2;
                        end else begin
                            value = (pt[x-1] + 2 * pt[x-2] + pt[x-3] + 10'd2) >> 2;
                        end
                    end
                    4'd7: begin
                        i = x + (y >> 1);
                        if (y[0] == 1'b0) begin
                            value = (pt[i] + pt[i+1] + 10'd1) >> 1;
                        end else begin
                            value = (pt[i] + 2 * pt[i+1] + pt[i+2] + 10'd2) >> 2;
                        end
                    end
                    default: begin
                        z = x + 2 * y;
                        i = y + (x >> 1);
                        if (z > 5) begin
                            value = pl[3];
                        end else if (z == 5) begin
                            value = (pl[2] + 3 * pl[3] + 10'd2) >> 2;
                        end else if (z[0] == 1'b0) begin
                            value = (pl[i] + pl[i+1] + 10'd1) >> 1;
                        end else begin
                            value = (pl[i] + 2 * pl[i+1] + pl[i+2] + 10'd2) >> 2;
                        end
                    end
                endcase
                pred[8*(4*y + x) +: 8] = value[7:0];
            end
        end
    end

endmodule
