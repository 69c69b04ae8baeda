// Luma rows of a refinement step, from the window for half steps and from a copy for quarter steps
`include "gv_defs.vh"

module gv_fme_rows (
    input  wire           clk,
    input  wire           rst_n,
    input  wire           flush,

    // issued row
    input  wire           issue,
    input  wire           issue_quarter,
    input  wire [1:0]     issue_job,
    input  wire           issue_base,
    input  wire [3:0]     issue_shift,
    input  wire [4:0]     issue_row,
    input  wire [2:0]     issue_tag,
    input  wire [255:0]   win_rd_data,

    // row to the lanes
    output wire           row_valid,
    output wire [4:0]     row_index,
    output wire [2:0]     row_tag,
    output wire [22*8-1:0] row_samples
);

    localparam ISSUE_LAT = `GV_WIN_FME_RD_LAT + 1;

    integer k;

    // REPLAY READ
    // The copy is read in step with the window, so its read waits out the window latency.
    reg [ISSUE_LAT-2:0] replay_en_reg;
    reg [6:0]           replay_addr_reg [0:ISSUE_LAT-2];

    always @(posedge clk) begin
        if (!rst_n || flush) begin
            replay_en_reg <= {(ISSUE_LAT-1){1'b0}};
        end else begin
            replay_en_reg <= {replay_en_reg[ISSUE_LAT-3:0], issue && issue_quarter};
        end
        replay_addr_reg[0] <= {issue_job, issue_row + {4'd0, issue_base}};
        for (k = 1; k < ISSUE_LAT - 1; k = k + 1) begin
            replay_addr_reg[k] <= replay_addr_reg[k-1];
        end
    end

    // TAGS OVER THE REQUEST REGISTER AND THE READ LATENCY
    reg [ISSUE_LAT-1:0] valid_reg;
    reg [ISSUE_LAT-1:0] quarter_reg;
    reg [1:0]           job_reg   [0:ISSUE_LAT-1];
    reg [3:0]           shift_reg [0:ISSUE_LAT-1];
    reg [4:0]           row_reg   [0:ISSUE_LAT-1];
    reg [2:0]           tag_reg   [0:ISSUE_LAT-1];

    always @(posedge clk) begin
        if (!rst_n || flush) begin
            valid_reg <= {ISSUE_LAT{1'b0}};
        end else begin
            valid_reg <= {valid_reg[ISSUE_LAT-2:0], issue};
        end
        quarter_reg  <= {quarter_reg[ISSUE_LAT-2:0], issue_quarter};
        job_reg[0]   <= issue_job;
        shift_reg[0] <= issue_shift;
        row_reg[0]   <= issue_row;
        tag_reg[0]   <= issue_tag;
        for (k = 1; k < ISSUE_LAT; k = k + 1) begin
            job_reg[k]   <= job_reg[k-1];
            shift_reg[k] <= shift_reg[k-1];
            row_reg[k]   <= row_reg[k-1];
            tag_reg[k]   <= tag_reg[k-1];
        end
    end

    wire       back_quarter;
    wire [3:0] back_shift;

    assign row_valid    = valid_reg[ISSUE_LAT-1];
    assign row_index    = row_reg[ISSUE_LAT-1];
    assign row_tag      = tag_reg[ISSUE_LAT-1];
    assign back_quarter = quarter_reg[ISSUE_LAT-1];
    assign back_shift   = shift_reg[ISSUE_LAT-1];

    // COPY OF THE HALF-STEP ROWS, FOUR PARTITIONS DEEP
    wire [255:0] replay_data;

    gv_ram_1r1w #(
        .WIDTH (256),
        .DEPTH (128)
    ) u_replay (
        .clk     (clk),
        .wr_en   (row_valid && !back_quarter),
        .wr_addr ({job_reg[ISSUE_LAT-1], row_index}),
        .wr_data (win_rd_data),
        .rd_en   (replay_en_reg[ISSUE_LAT-2]),
        .rd_addr (replay_addr_reg[ISSUE_LAT-2]),
        .rd_data (replay_data)
    );

    // ROW SELECTION
    // Rows are padded to the widest shift, so that every read is defined.
    wire [295:0] replay_padded;
    wire [295:0] window_padded;

    assign replay_padded = {40'd0, replay_data};
    assign window_padded = {40'd0, win_rd_data};
    assign row_samples   = back_quarter ? replay_padded[back_shift*8 +: 22*8] : window_padded[back_shift*8 +: 22*8];

endmodule
