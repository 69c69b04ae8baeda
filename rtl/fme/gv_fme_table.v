// Per-job results of the half and quarter steps, and the best cost of each candidate mode
`include "gv_defs.vh"

module gv_fme_table #(
    parameter MV_W   = 10,
    parameter JOBS   = 21,
    parameter COST_W = 18
) (
    input  wire                             clk,
    input  wire                             clear,

    // half step prepared
    input  wire                             half_wr,
    input  wire [4:0]                       half_wr_job,
    input  wire                             half_wr_top,
    input  wire [3:0]                       half_wr_dx,

    // step winner
    input  wire                             pick,
    input  wire                             pick_quarter,
    input  wire [4:0]                       pick_job,
    input  wire [5:0]                       pick_part,
    input  wire [1:0]                       pick_cand,
    input  wire signed [MV_W-1:0]           pick_x,
    input  wire signed [MV_W-1:0]           pick_y,
    input  wire [COST_W-1:0]                pick_cost,

    // views, padded to 32 jobs
    output reg  [32*MV_W-1:0]               half_x,
    output reg  [32*MV_W-1:0]               half_y,
    output wire [31:0]                      half_ready,
    output wire [31:0]                      half_top,
    output reg  [32*4-1:0]                  half_dx,
    output wire [31:0]                      final_ready,
    output reg  [4:0]                       final_count,
    output reg  [`GV_NUM_PART*2*MV_W-1:0]   final_mv,
    output reg  [4*COST_W-1:0]              cand_cost
);

    integer k;

    // HALF STEPS
    reg signed [MV_W-1:0] half_x_reg   [0:JOBS-1];
    reg signed [MV_W-1:0] half_y_reg   [0:JOBS-1];
    reg [JOBS-1:0]        half_ready_reg;
    reg [JOBS-1:0]        half_top_reg;                // first window row of the half step, bit 0
    reg [3:0]             half_dx_reg  [0:JOBS-1];     // window column of its reads, low bits

    always @(posedge clk) begin
        if (half_wr) begin
            half_top_reg[half_wr_job] <= half_wr_top;
            half_dx_reg[half_wr_job]  <= half_wr_dx;
        end
    end

    // QUARTER STEPS
    reg [JOBS-1:0]        final_ready_reg;
    reg signed [MV_W-1:0] final_px_reg [0:`GV_NUM_PART-1];
    reg signed [MV_W-1:0] final_py_reg [0:`GV_NUM_PART-1];
    reg [COST_W-1:0]      cand_cost_reg [0:3];
    wire [COST_W:0]       cand_sum;

    assign cand_sum = {1'b0, cand_cost_reg[pick_cand]} + {1'b0, pick_cost};

    always @(posedge clk) begin
        if (clear) begin
            half_ready_reg  <= {JOBS{1'b0}};
            final_ready_reg <= {JOBS{1'b0}};
            final_count     <= 5'd0;
            for (k = 0; k < 4; k = k + 1) begin
                cand_cost_reg[k] <= {COST_W{1'b0}};
            end
        end else if (pick) begin
            if (pick_quarter) begin
                final_ready_reg[pick_job] <= 1'b1;
                final_px_reg[pick_part]   <= pick_x;
                final_py_reg[pick_part]   <= pick_y;
                final_count               <= final_count + 5'd1;
                cand_cost_reg[pick_cand]  <= cand_sum[COST_W] ? {COST_W{1'b1}} : cand_sum[COST_W-1:0];
            end else begin
                half_x_reg[pick_job]     <= pick_x;
                half_y_reg[pick_job]     <= pick_y;
                half_ready_reg[pick_job] <= 1'b1;
            end
        end
    end

    // VIEWS
    // A job number runs past the list while no step or chroma job is valid, so the tables are
    // read through views of 32 entries whose spare entries are zero.
    assign half_ready  = {{(32-JOBS){1'b0}}, half_ready_reg};
    assign half_top    = {{(32-JOBS){1'b0}}, half_top_reg};
    assign final_ready = {{(32-JOBS){1'b0}}, final_ready_reg};

    always @(*) begin
        half_x  = {(32*MV_W){1'b0}};
        half_y  = {(32*MV_W){1'b0}};
        half_dx = {(32*4){1'b0}};
        for (k = 0; k < JOBS; k = k + 1) begin
            half_x[k*MV_W +: MV_W] = half_x_reg[k];
            half_y[k*MV_W +: MV_W] = half_y_reg[k];
            half_dx[k*4 +: 4]      = half_dx_reg[k];
        end
        for (k = 0; k < `GV_NUM_PART; k = k + 1) begin
            final_mv[k*2*MV_W +: 2*MV_W] = {final_py_reg[k], final_px_reg[k]};
        end
        for (k = 0; k < 4; k = k + 1) begin
            cand_cost[k*COST_W +: COST_W] = cand_cost_reg[k];
        end
    end

endmodule
