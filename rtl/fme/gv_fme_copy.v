// Scratch rows of the quarter steps and the copy of the winning lane into the prediction buffer
module gv_fme_copy #(
    parameter LANES = 9
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,

    // lane rows of a quarter step
    input  wire                   row_en,
    input  wire                   row_parity,
    input  wire [3:0]             row_index,
    input  wire [LANES*128-1:0]   row_data,

    // winner
    input  wire                   start,
    input  wire [3:0]             start_lane,
    input  wire                   start_parity,
    input  wire [7:0]             start_geo,
    input  wire [1:0]             start_cand,

    // prediction rows
    output wire                   busy,
    output reg                    wr_en,
    output reg  [7:0]             wr_geo,
    output reg  [1:0]             wr_cand,
    output reg  [3:0]             wr_row,
    output wire [127:0]           wr_data
);

    // SCRATCH ROWS
    wire [LANES*128-1:0] scratch_rd_data;
    reg                  active_reg;
    reg  [3:0]           row_reg;
    reg  [3:0]           lane_reg;
    reg                  parity_reg;

    gv_ram_1r1w #(
        .WIDTH (LANES*128),
        .DEPTH (32)
    ) u_scratch (
        .clk     (clk),
        .wr_en   (row_en),
        .wr_addr ({row_parity, row_index}),
        .wr_data (row_data),
        .rd_en   (active_reg),
        .rd_addr ({parity_reg, row_reg}),
        .rd_data (scratch_rd_data)
    );

    assign wr_data = lane_reg[3] ? scratch_rd_data[(LANES-1)*128 +: 128]
                                 : scratch_rd_data[{1'b0, lane_reg[2:0]}*128 +: 128];

    // COPY
    wire [3:0] last_row;

    assign last_row = {wr_geo[1:0], 2'b11};
    assign busy     = active_reg || wr_en;

    always @(posedge clk) begin
        if (!rst_n || flush) begin
            active_reg <= 1'b0;
            wr_en      <= 1'b0;
        end else begin
            wr_en <= active_reg;
            if (start) begin
                active_reg <= 1'b1;
            end else if (active_reg && row_reg == last_row) begin
                active_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (start) begin
            row_reg    <= 4'd0;
            lane_reg   <= start_lane;
            parity_reg <= start_parity;
            wr_geo     <= start_geo;
            wr_cand    <= start_cand;
        end else if (active_reg) begin
            row_reg <= row_reg + 4'd1;
        end
        wr_row <= row_reg;
    end

endmodule
