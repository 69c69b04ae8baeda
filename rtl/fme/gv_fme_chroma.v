// Chroma prediction of each refined partition, read from the window in the free read cycles
`include "gv_defs.vh"

module gv_fme_chroma #(
    parameter MV_W = 10
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  flush,
    input  wire                  start,
    input  wire                  enable,
    input  wire                  window_busy,
    input  wire [4:0]            job_count,
    input  wire [31:0]           final_ready,
    input  wire [32*6-1:0]       job_parts,
    input  wire [64*2*MV_W-1:0]  final_mv,

    // window read
    output wire                  issue,
    output reg  [6:0]            req_dy,
    output reg  [7:0]            req_dx,
    input  wire [255:0]          win_rd_data,
    output reg  [4:0]            job_reg,
    output wire                  busy,

    // prediction rows
    output wire                  wr_en,
    output wire [7:0]            wr_geo,
    output wire [4:0]            wr_job,
    output wire [2:0]            wr_row,
    output wire [127:0]          wr_data
);

    localparam ISSUE_LAT = `GV_WIN_FME_RD_LAT + 1;
    localparam OUT_LAT   = 4;

    integer k;

    // JOB AND ROW
    reg  [3:0]            row_reg;
    wire [5:0]            part;
    wire [7:0]            geo;
    reg signed [MV_W-1:0] mv_x;
    reg signed [MV_W-1:0] mv_y;
    reg signed [MV_W-1:0] start_column;
    reg signed [MV_W-1:0] top;
    reg [3:0]             last_row;

    assign issue = enable && !window_busy && (job_reg < job_count) && final_ready[job_reg];
    assign part  = job_parts[job_reg*6 +: 6];

    gv_fme_geometry u_geometry (
        .part     (part),
        .geometry (geo)
    );

    always @(*) begin
        mv_x         = final_mv[part*2*MV_W +: MV_W];
        mv_y         = final_mv[part*2*MV_W + MV_W +: MV_W];
        start_column = {6'd0, geo[7:6], 2'd0} + {{2{mv_x[MV_W-1]}}, mv_x[MV_W-1:3], 1'b0};
        top          = {7'd0, geo[5:4], 1'b0} + (mv_y >>> 3);
        last_row     = {1'b0, geo[1:0], 1'b1} + 4'd1;               // chroma height, rows 0..h
        req_dy       = top[6:0] + {3'd0, row_reg};
        req_dx       = (start_column > 10'sd32) ? 8'sd32 : start_column[7:0];
    end

    always @(posedge clk) begin
        if (!rst_n || flush || start) begin
            job_reg <= 5'd0;
            row_reg <= 4'd0;
        end else if (issue) begin
            row_reg <= row_reg + 4'd1;
            if (row_reg == last_row) begin
                row_reg <= 4'd0;
                job_reg <= job_reg + 5'd1;
            end
        end
    end

    // TAGS OVER THE REQUEST REGISTER AND THE READ LATENCY
    reg [ISSUE_LAT-1:0] tag_valid_reg;
    reg [3:0]           tag_row_reg   [0:ISSUE_LAT-1];
    reg [4:0]           tag_job_reg   [0:ISSUE_LAT-1];
    reg [3:0]           tag_shift_reg [0:ISSUE_LAT-1];
    reg [5:0]           tag_frac_reg  [0:ISSUE_LAT-1];

    always @(posedge clk) begin
        if (!rst_n || flush) begin
            tag_valid_reg <= {ISSUE_LAT{1'b0}};
        end else begin
            tag_valid_reg <= {tag_valid_reg[ISSUE_LAT-2:0], issue};
        end
        tag_row_reg[0]   <= row_reg;
        tag_job_reg[0]   <= job_reg;
        tag_shift_reg[0] <= (start_column > 10'sd32) ? start_column[3:0] : 4'd0;
        tag_frac_reg[0]  <= {mv_y[2:0], mv_x[2:0]};
        for (k = 1; k < ISSUE_LAT; k = k + 1) begin
            tag_row_reg[k]   <= tag_row_reg[k-1];
            tag_job_reg[k]   <= tag_job_reg[k-1];
            tag_shift_reg[k] <= tag_shift_reg[k-1];
            tag_frac_reg[k]  <= tag_frac_reg[k-1];
        end
    end

    wire       back_valid;
    wire [3:0] back_row;
    wire [3:0] back_shift;
    wire [5:0] back_frac;

    assign back_valid = tag_valid_reg[ISSUE_LAT-1];
    assign back_row   = tag_row_reg[ISSUE_LAT-1];
    assign back_shift = tag_shift_reg[ISSUE_LAT-1];
    assign back_frac  = tag_frac_reg[ISSUE_LAT-1];

    // INTERPOLATION
    wire         out_valid;
    wire [263:0] window_padded;     // padded to the widest shift
    wire [143:0] row_data;

    assign window_padded = {8'd0, win_rd_data};
    assign row_data      = window_padded[back_shift*8 +: 18*8];

    gv_interp_chroma u_interp (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (back_valid),
        .in_first  (back_row == 4'd0),
        .in_frac_x (back_frac[2:0]),
        .in_frac_y (back_frac[5:3]),
        .in_row    (row_data),
        .out_valid (out_valid),
        .out_row   (wr_data)
    );

    // ROW TAGS OVER THE INTERPOLATOR
    reg [OUT_LAT-1:0] out_valid_reg;
    reg [3:0]         out_row_reg [0:OUT_LAT-1];
    reg [4:0]         out_job_reg [0:OUT_LAT-1];

    always @(posedge clk) begin
        if (!rst_n || flush) begin
            out_valid_reg <= {OUT_LAT{1'b0}};
        end else begin
            out_valid_reg <= {out_valid_reg[OUT_LAT-2:0], back_valid && (back_row != 4'd0)};
        end
        out_row_reg[0] <= back_row - 4'd1;
        out_job_reg[0] <= tag_job_reg[ISSUE_LAT-1];
        for (k = 1; k < OUT_LAT; k = k + 1) begin
            out_row_reg[k] <= out_row_reg[k-1];
            out_job_reg[k] <= out_job_reg[k-1];
        end
    end

    assign busy   = (tag_valid_reg != {ISSUE_LAT{1'b0}}) || (out_valid_reg != {OUT_LAT{1'b0}});
    assign wr_en  = out_valid_reg[OUT_LAT-1];
    assign wr_job = out_job_reg[OUT_LAT-1];
    assign wr_row = out_row_reg[OUT_LAT-1][2:0];

    gv_fme_geometry u_write_geometry (
        .part     (job_parts[wr_job*6 +: 6]),
        .geometry (wr_geo)
    );

    // The interpolator valid repeats the row tags. The other bits are high bits of values
    // whose range is known.
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_bits;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_bits = &{1'b0, out_valid, geo[3:2], top[MV_W-1:7], out_row_reg[OUT_LAT-1][3]};

endmodule
