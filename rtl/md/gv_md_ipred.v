// Intra 16x16 luma or 8x8 chroma prediction of one mode
module gv_md_ipred #(
    parameter CHROMA = 0,
    parameter N      = CHROMA ? 8 : 16
) (
    input  wire [1:0]       mode,        // luma numbering: 0 vertical, 1 horizontal, 2 DC, 3 plane
    input  wire [8*N-1:0]   top,
    input  wire [8*N-1:0]   left,
    input  wire [7:0]       corner,
    input  wire             top_avail,
    input  wire             left_avail,
    input  wire             corner_avail,
    output reg  [8*N*N-1:0] pred,        // raster
    output reg              avail        // mode usable with these neighbours
);

    integer x;
    integer y;
    integer k;
    reg [12:0] sum_top;
    reg [12:0] sum_left;
    reg [7:0]  value;
    reg signed [31:0] h;
    reg signed [31:0] v;
    reg signed [31:0] a;
    reg signed [31:0] b;
    reg signed [31:0] c;
    reg signed [31:0] p;
    reg signed [31:0] pt [-1:N-1];
    reg signed [31:0] pl [-1:N-1];
    /* verilator lint_off UNUSEDSIGNAL */
    reg [12:0] dc_tmp;      // a mean of eight-bit samples, the upper bits stay zero
    /* verilator lint_on UNUSEDSIGNAL */
    reg [1:0] bx;
    reg [1:0] by;

    always @* begin
        pt[-1] = {24'd0, corner};
        pl[-1] = {24'd0, corner};
        for (k = 0; k < N; k = k + 1) begin
            pt[k] = {24'd0, top[8*k +: 8]};
            pl[k] = {24'd0, left[8*k +: 8]};
        end

        case (mode)
            2'd0:    avail = top_avail;
            2'd1:    avail = left_avail;
            2'd2:    avail = 1'b1;
            default: avail = top_avail && left_avail && corner_avail;
        endcase

        // PLANE PARAMETERS
        h = 32'sd0;
        v = 32'sd0;
        for (k = 0; k < N / 2; k = k + 1) begin
            h = h + (k + 1) * (pt[N/2 + k] - pt[N/2 - 2 - k]);
            v = v + (k + 1) * (pl[N/2 + k] - pl[N/2 - 2 - k]);
        end
        a = 16 * (pl[N-1] + pt[N-1]);
        b = CHROMA ? ((34 * h + 32) >>> 6) : ((5 * h + 32) >>> 6);
        c = CHROMA ? ((34 * v + 32) >>> 6) : ((5 * v + 32) >>> 6);

        pred = {8*N*N{1'b0}};
        for (y = 0; y < N; y = y + 1) begin
            for (x = 0; x < N; x = x + 1) begin
                case (mode)
                    2'd0: begin
                        value = pt[x][7:0];
                    end
                    2'd1: begin
                        value = pl[y][7:0];
                    end
                    2'd2: begin
                        // DC
                        if (CHROMA) begin
                            bx = x[3:2];
                            by = y[3:2];
                            sum_top = 13'd0;
                            sum_left = 13'd0;
                            for (k = 0; k < 4; k = k + 1) begin
                                sum_top = sum_top + pt[4*bx + k][12:0];
                                sum_left = sum_left + pl[4*by + k][12:0];
                            end
                            if (bx == by) begin
                                if (top_avail && left_avail) begin
                                    dc_tmp = (sum_top + sum_left + 13'd4) >> 3;
                                    value = dc_tmp[7:0];
                                end else if (left_avail) begin
                                    dc_tmp = (sum_left + 13'd2) >> 2;
                                    value = dc_tmp[7:0];
                                end else if (top_avail) begin
                                    dc_tmp = (sum_top + 13'd2) >> 2;
                                    value = dc_tmp[7:0];
                                end else begin
                                    value = 8'd128;
                                end
                            end else if (bx == 2'd1) begin
                                if (top_avail) begin
                                    dc_tmp = (sum_top + 13'd2) >> 2;
                                    value = dc_tmp[7:0];
                                end else if (left_avail) begin
                                    dc_tmp = (sum_left + 13'd2) >> 2;
                                    value = dc_tmp[7:0];
                                end else begin
                                    value = 8'd128;
                                end
                            end else begin
                                if (left_avail) begin
                                    dc_tmp = (sum_left + 13'd2) >> 2;
                                    value = dc_tmp[7:0];
                                end else if (top_avail) begin
                                    dc_tmp = (sum_top + 13'd2) >> 2;
                                    value = dc_tmp[7:0];
                                end else begin
                                    value = 8'd128;
                                end
                            end
                        end else begin
                            sum_top = 13'd0;
                            sum_left = 13'd0;
                            for (k = 0; k < 16; k = k + 1) begin
                                sum_top = sum_top + pt[k][12:0];
                                sum_left = sum_left + pl[k][12:0];
                            end
                            if (top_avail && left_avail) begin
                                dc_tmp = (sum_top + sum_left + 13'd16) >> 5;
                                value = dc_tmp[7:0];
                            end else if (left_avail) begin
                                dc_tmp = (sum_left + 13'd8) >> 4;
                                value = dc_tmp[7:0];
                            end else if (top_avail) begin
                                dc_tmp = (sum_top + 13'd8) >> 4;
                                value = dc_tmp[7:0];
                            end else begin
                                value = 8'd128;
                            end
                        end
                    end
                    default: begin
                        p = (a + b * (x - (N/2 - 1)) + c * (y - (N/2 - 1)) + 16) >>> 5;
                        value = (p < 0) ? 8'd0 : (p > 255) ? 8'd255 : p[7:0];
                    end
                endcase
                pred[8*(N*y + x) +: 8] = value;
            end
        end
    end

endmodule
