// Source rows of the current macroblock and the odd multiples of lambda for the lanes
`include "gv_defs.vh"

module gv_fme_src #(
    parameter LB_W = 13
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire               run,
    input  wire [5:0]         qp,

    // source port
    output wire               src_rd_en,
    output wire [3:0]         src_rd_row,
    input  wire [127:0]       src_rd_data,

    // lanes
    input  wire [3:0]         row,
    input  wire [1:0]         column,
    output wire [127:0]       row_data,
    output reg  [12*LB_W-1:0] odd
);

    integer k;

    // SOURCE ROWS
    reg [4:0]   load_row_reg;
    reg         capture_reg;
    reg [3:0]   capture_row_reg;
    reg [127:0] rows_reg [0:15];

    assign src_rd_en  = run && !load_row_reg[4];
    assign src_rd_row = load_row_reg[3:0];

    always @(posedge clk) begin
        if (!rst_n || start) begin
            load_row_reg <= 5'd0;
        end else if (src_rd_en) begin
            load_row_reg <= load_row_reg + 5'd1;
        end
    end

    always @(posedge clk) begin
        capture_reg     <= src_rd_en;
        capture_row_reg <= load_row_reg[3:0];
        if (capture_reg) begin
            rows_reg[capture_row_reg] <= src_rd_data;
        end
    end

    assign row_data = rows_reg[row] >> {column, 5'd0};

    // LAMBDA
    wire [8:0] lambda;
    reg  [8:0] lambda_reg;
    reg  [LB_W-1:0] odd_reg [0:11];

    // The quantizer step is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    wire [11:0] qstep;
    /* verilator lint_on UNUSEDSIGNAL */

    gv_me_lambda u_lambda (
        .qp            (qp),
        .lambda_motion (lambda),
        .qstep         (qstep)
    );

    always @(posedge clk) begin
        if (start) begin
            lambda_reg <= lambda;
        end
    end

    genvar g;

    generate
        for (g = 0; g < 12; g = g + 1) begin : g_odd
            localparam [LB_W-1:0] LENGTH = 2 * g + 1;

            always @(posedge clk) begin
                if (run) begin
                    odd_reg[g] <= {{(LB_W-9){1'b0}}, lambda_reg} * LENGTH;
                end
            end
        end
    endgenerate

    always @(*) begin
        for (k = 0; k < 12; k = k + 1) begin
            odd[k*LB_W +: LB_W] = odd_reg[k];
        end
    end

endmodule
