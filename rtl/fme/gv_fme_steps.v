// Setup of each refinement step and the table of steps in flight, read by tag
`include "gv_defs.vh"

module gv_fme_steps #(
    parameter MV_W  = 10,
    parameter LANES = 9,
    parameter TAGS  = 8
) (
    input  wire                                   clk,

    // STEP SETUP
    input  wire [4:0]                             step_job,
    input  wire                                   step_quarter,
    input  wire                                   step_parity,
    input  wire [32*6-1:0]                        job_parts,
    input  wire [`GV_NUM_PART*`GV_IPART_W-1:0]    ime_parts,
    input  wire [32*MV_W-1:0]                     half_x,
    input  wire [32*MV_W-1:0]                     half_y,
    input  wire [31:0]                            half_ready,
    input  wire [31:0]                            half_top,
    input  wire [32*4-1:0]                        half_dx,
    output reg                                    setup_ready,
    output wire                                   setup_top,       // row parity of the half step
    output wire [3:0]                             setup_dx,        // column offset of the half step
    input  wire                                   prep_fire,
    input  wire [2:0]                             prep_tag,

    // WINDOW ISSUE
    input  wire [2:0]                             issue_tag,
    output wire                                   issue_quarter,
    output wire [1:0]                             issue_job,
    output wire                                   issue_base,
    output wire [3:0]                             issue_shift,
    output wire [1:0]                             issue_height,
    output wire [6:0]                             issue_top,
    output wire [7:0]                             issue_start,

    // ROWS INTO THE LANES
    input  wire [2:0]                             row_tag,
    output wire [LANES-1:0]                       row_dx,
    output wire [LANES-1:0]                       row_dy,
    output wire [2*LANES-1:0]                     row_fx,
    output wire [2*LANES-1:0]                     row_fy,

    // LANE OUTPUT ROWS
    input  wire [2:0]                             out_tag,
    output wire [7:0]                             out_geo,
    output wire                                   out_quarter,
    output wire                                   out_parity,

    // VECTOR COSTS
    input  wire [2:0]                             cost_tag,
    output reg  [LANES*MV_W-1:0]                  cost_x,
    output reg  [LANES*MV_W-1:0]                  cost_y,

    // WINNER OF A STEP
    input  wire [2:0]                             pick_tag,
    input  wire [3:0]                             pick_lane,
    output wire [4:0]                             pick_job,
    output wire                                   pick_quarter,
    output wire                                   pick_parity,
    output wire [7:0]                             pick_geo,
    output wire signed [MV_W-1:0]                 pick_x,
    output wire signed [MV_W-1:0]                 pick_y
);

    integer k;

    // STEP SETUP
    wire [7:0]                setup_geo;
    wire [5:0]                setup_part;
    reg signed [MV_W-1:0]     setup_cx;
    reg signed [MV_W-1:0]     setup_cy;
    wire signed [MV_W-1:0]    setup_start;
    wire signed [MV_W-1:0]    setup_top_row;
    wire [LANES*MV_W-1:0]     setup_x;
    wire [LANES*MV_W-1:0]     setup_y;
    wire [LANES-1:0]          setup_lane_dx;
    wire [LANES-1:0]          setup_lane_dy;
    wire [64*`GV_IPART_W-1:0] ime_all;     // padded to 64 partitions

    assign ime_all    = {{((64-`GV_NUM_PART)*`GV_IPART_W){1'b0}}, ime_parts};
    assign setup_part = job_parts[step_job*6 +: 6];

    gv_fme_geometry u_setup_geometry (
        .part     (setup_part),
        .geometry (setup_geo)
    );

    always @(*) begin
        if (step_quarter) begin
            setup_cx = half_x[step_job*MV_W +: MV_W];
            setup_cy = half_y[step_job*MV_W +: MV_W];
        end else begin
            setup_cx = ime_all[setup_part*`GV_IPART_W +: MV_W];
            setup_cy = ime_all[setup_part*`GV_IPART_W + MV_W +: MV_W];
        end
        setup_ready = !step_quarter || half_ready[step_job];
    end

    gv_fme_setup u_setup (
        .quarter  (step_quarter),
        .position (setup_geo[7:4]),
        .centre_x (setup_cx),
        .centre_y (setup_cy),
        .start    (setup_start),
        .top      (setup_top_row),
        .lane_x   (setup_x),
        .lane_y   (setup_y),
        .lane_dx  (setup_lane_dx),
        .lane_dy  (setup_lane_dy)
    );

    assign setup_top = setup_top_row[0];
    assign setup_dx  = (setup_start > 10'sd32) ? 4'd0 : setup_start[3:0];

    // STEP TABLE
    reg [4:0]             tab_job     [0:TAGS-1];
    reg                   tab_base    [0:TAGS-1];      // quarter rows start one row lower
    reg                   tab_quarter [0:TAGS-1];
    reg                   tab_parity  [0:TAGS-1];
    reg [7:0]             tab_geo     [0:TAGS-1];
    reg signed [MV_W-1:0] tab_top     [0:TAGS-1];
    reg signed [MV_W-1:0] tab_start   [0:TAGS-1];
    reg [3:0]             tab_shift   [0:TAGS-1];
    reg [LANES-1:0]       tab_dx      [0:TAGS-1];
    reg [LANES-1:0]       tab_dy      [0:TAGS-1];
    reg [2*LANES-1:0]     tab_fx      [0:TAGS-1];
    reg [2*LANES-1:0]     tab_fy      [0:TAGS-1];
    reg signed [MV_W-1:0] tab_x       [0:TAGS-1][0:LANES-1];
    reg signed [MV_W-1:0] tab_y       [0:TAGS-1][0:LANES-1];

    // Quarter rows lie inside the rows of the half step, so they are replayed from a copy
    reg       setup_base;
    reg [3:0] setup_offset;

    // The row difference is 0 or 1 and the column difference 0 to 10, so low bits suffice
    always @(*) begin
        setup_base   = setup_top_row[0] ^ half_top[step_job];
        setup_offset = setup_start[3:0] - half_dx[step_job*4 +: 4];
    end

    always @(posedge clk) begin
        if (prep_fire) begin
            tab_job[prep_tag]     <= step_job;
            tab_quarter[prep_tag] <= step_quarter;
            tab_parity[prep_tag]  <= step_parity;
            tab_geo[prep_tag]     <= setup_geo;
            tab_top[prep_tag]     <= setup_top_row;
            tab_start[prep_tag]   <= (setup_start > 10'sd32) ? 10'sd32 : setup_start;
            tab_base[prep_tag]    <= setup_base;
            if (step_quarter) begin
                tab_shift[prep_tag] <= setup_offset;
            end else begin
                tab_shift[prep_tag] <= (setup_start > 10'sd32) ? setup_start[3:0] : 4'd0;
            end
            tab_dx[prep_tag]      <= setup_lane_dx;
            tab_dy[prep_tag]      <= setup_lane_dy;
            for (k = 0; k < LANES; k = k + 1) begin
                tab_fx[prep_tag][2*k +: 2] <= setup_x[k*MV_W +: 2];
                tab_fy[prep_tag][2*k +: 2] <= setup_y[k*MV_W +: 2];
                tab_x[prep_tag][k]         <= setup_x[k*MV_W +: MV_W];
                tab_y[prep_tag][k]         <= setup_y[k*MV_W +: MV_W];
            end
        end
    end

    // TABLE READS
    assign issue_quarter = tab_quarter[issue_tag];
    assign issue_job     = tab_job[issue_tag][1:0];
    assign issue_base    = tab_base[issue_tag];
    assign issue_shift   = tab_shift[issue_tag];
    assign issue_height  = tab_geo[issue_tag][1:0];
    assign issue_top     = tab_top[issue_tag][6:0];
    assign issue_start   = tab_start[issue_tag][7:0];

    assign row_dx = tab_dx[row_tag];
    assign row_dy = tab_dy[row_tag];
    assign row_fx = tab_fx[row_tag];
    assign row_fy = tab_fy[row_tag];

    assign out_geo     = tab_geo[out_tag];
    assign out_quarter = tab_quarter[out_tag];
    assign out_parity  = tab_parity[out_tag];

    always @(*) begin
        for (k = 0; k < LANES; k = k + 1) begin
            cost_x[k*MV_W +: MV_W] = tab_x[cost_tag][k];
            cost_y[k*MV_W +: MV_W] = tab_y[cost_tag][k];
        end
    end

    assign pick_job     = tab_job[pick_tag];
    assign pick_quarter = tab_quarter[pick_tag];
    assign pick_parity  = tab_parity[pick_tag];
    assign pick_geo     = tab_geo[pick_tag];
    assign pick_x       = pick_lane[3] ? tab_x[pick_tag][LANES-1] : tab_x[pick_tag][{1'b0, pick_lane[2:0]}];
    assign pick_y       = pick_lane[3] ? tab_y[pick_tag][LANES-1] : tab_y[pick_tag][{1'b0, pick_lane[2:0]}];

endmodule
