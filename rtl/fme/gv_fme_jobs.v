// Partitions that FME refines for the sub-types of one macroblock, in refinement order
module gv_fme_jobs (
    input  wire [7:0]     sub_type,
    output reg  [21*6-1:0] parts,
    output reg  [4:0]     count
);

    localparam JOBS = 21;

    reg [5:0] list_part [0:JOBS-1];
    reg [4:0] list_count;
    reg [1:0] sub_of;

    integer b;
    integer j;

    always @(*) begin
        for (j = 0; j < JOBS; j = j + 1) begin
            list_part[j] = 6'd0;
        end
        list_part[0] = 6'd0;
        list_part[1] = 6'd1;
        list_part[2] = 6'd2;
        list_part[3] = 6'd3;
        list_part[4] = 6'd4;
        list_count   = 5'd5;
        for (b = 0; b < 4; b = b + 1) begin
            sub_of = sub_type[2*b +: 2];
            case (sub_of)
                2'd0: begin
                    list_part[list_count] = 6'd5 + b[5:0];
                    list_count            = list_count + 5'd1;
                end
                2'd1: begin
                    list_part[list_count]        = 6'd9 + 6'd2 * b[5:0];
                    list_part[list_count + 5'd1] = 6'd10 + 6'd2 * b[5:0];
                    list_count                   = list_count + 5'd2;
                end
                2'd2: begin
                    list_part[list_count]        = 6'd17 + 6'd2 * b[5:0];
                    list_part[list_count + 5'd1] = 6'd18 + 6'd2 * b[5:0];
                    list_count                   = list_count + 5'd2;
                end
                default: begin
                    list_part[list_count]        = 6'd25 + 6'd4 * b[5:0];
                    list_part[list_count + 5'd1] = 6'd26 + 6'd4 * b[5:0];
                    list_part[list_count + 5'd2] = 6'd27 + 6'd4 * b[5:0];
                    list_part[list_count + 5'd3] = 6'd28 + 6'd4 * b[5:0];
                    list_count                   = list_count + 5'd4;
                end
            endcase
        end
    end

    always @(*) begin
        for (j = 0; j < JOBS; j = j + 1) begin
            parts[j*6 +: 6] = list_part[j];
        end
        count = list_count;
    end

endmodule
