// Prediction of the candidate under test, and the P_Skip motion compensation beside it
module gv_md_pred #(
    parameter INTER_ENABLE = 1
) (
    input  wire          clk,
    input  wire          rst_n,

    // P_SKIP
    input  wire          skip_start,
    input  wire          skip_abort,
    input  wire          skip_take,      // skip rows are taken
    input  wire [19:0]   skip_vector,
    output wire          skip_idle,
    output wire          skip_done,
    output reg  [24:0]   skip_ssd_l,
    output reg  [23:0]   skip_ssd_c,
    output wire          skip_luma_valid,
    output wire [3:0]    skip_luma_row,
    output wire [127:0]  skip_luma_data,
    output wire          skip_chroma_valid,
    output wire [2:0]    skip_chroma_row,
    output wire [127:0]  skip_chroma_data,   // Cb and Cr bytes interleaved
    output wire          win_rd_valid,
    input  wire          win_rd_ready,
    output wire          win_rd_chroma,
    output wire [6:0]    win_rd_dy,
    output wire [7:0]    win_rd_dx,
    input  wire          win_rd_rvalid,
    input  wire [255:0]  win_rd_data,

    // FME AND INTRA ROWS
    input  wire          fme_en,         // FME row read last cycle
    input  wire [4:0]    fme_row,        // luma 0..15, chroma 16..23
    input  wire [127:0]  fme_data,
    input  wire          intra_luma_en,
    input  wire          intra_chroma_en,
    input  wire [3:0]    intra_row,
    input  wire [127:0]  intra_data,     // chroma: Cb x0..7, then Cr x0..7

    // SOURCE AND PREDICTION
    input  wire [2047:0] src_y,
    input  wire [1023:0] src_c,
    output reg  [2047:0] pred_y,
    output reg  [1023:0] pred_c          // Cb at 0..511, Cr at 512..1023
);

    integer k;

    // SKIP COMPENSATION
    wire        smc_luma_valid;
    wire [3:0]  smc_luma_row;
    wire [127:0] smc_luma_data;
    wire        smc_chroma_valid;
    wire [2:0]  smc_chroma_row;
    wire [127:0] smc_chroma_data;
    wire        smc_start = skip_start;
    wire        smc_abort = skip_abort;

    generate
        if (INTER_ENABLE != 0) begin : g_skipmc
            gv_md_skipmc u_skipmc (
                .clk           (clk),
                .rst_n         (rst_n),
                .start         (smc_start),
                .abort         (smc_abort),
                .mv            (skip_vector),
                .idle          (skip_idle),
                .done          (skip_done),
                .win_rd_valid  (win_rd_valid),
                .win_rd_ready  (win_rd_ready),
                .win_rd_chroma (win_rd_chroma),
                .win_rd_dy     (win_rd_dy),
                .win_rd_dx     (win_rd_dx),
                .win_rd_rvalid (win_rd_rvalid),
                .win_rd_data   (win_rd_data),
                .luma_valid    (smc_luma_valid),
                .luma_row      (smc_luma_row),
                .luma_data     (smc_luma_data),
                .chroma_valid  (smc_chroma_valid),
                .chroma_row    (smc_chroma_row),
                .chroma_data   (smc_chroma_data)
            );
        end else begin : g_no_skipmc
            /* verilator lint_off UNUSEDSIGNAL */
            // Without the inter path the window port is tied off
            wire unused_window = &{1'b0, rst_n, win_rd_ready, win_rd_rvalid, win_rd_data, skip_vector, smc_start, smc_abort};
            /* verilator lint_on UNUSEDSIGNAL */
            assign skip_idle        = 1'b1;
            assign skip_done        = 1'b0;
            assign win_rd_valid     = 1'b0;
            assign win_rd_chroma    = 1'b0;
            assign win_rd_dy        = 7'd0;
            assign win_rd_dx        = 8'd0;
            assign smc_luma_valid   = 1'b0;
            assign smc_luma_row     = 4'd0;
            assign smc_luma_data    = 128'd0;
            assign smc_chroma_valid = 1'b0;
            assign smc_chroma_row   = 3'd0;
            assign smc_chroma_data  = 128'd0;
        end
    endgenerate

    // The skip rows go straight to the reconstruction banks, so the prediction rows stay free for FME
    assign skip_luma_valid   = skip_take && smc_luma_valid;
    assign skip_luma_row     = smc_luma_row;
    assign skip_luma_data    = smc_luma_data;
    assign skip_chroma_valid = skip_take && smc_chroma_valid;
    assign skip_chroma_row   = smc_chroma_row;
    assign skip_chroma_data  = smc_chroma_data;

    // SKIP DISTORTION
    // The absolute differences of a row are registered, and their squares are summed in the next cycle. The
    // sums are final in the cycle that skip_done is asserted, which comes two cycles after the last row.
    reg [127:0] row_diff_l;
    reg [127:0] row_diff_c;
    reg [127:0] diff_l_reg;
    reg [127:0] diff_c_reg;
    reg         diff_l_valid_reg;
    reg         diff_c_valid_reg;
    reg [8:0]   row_diff;

    always @* begin
        for (k = 0; k < 16; k = k + 1) begin
            row_diff = {1'b0, src_y[8*(16*smc_luma_row + k) +: 8]} - {1'b0, smc_luma_data[8*k +: 8]};
            row_diff_l[8*k +: 8] = row_diff[8] ? -row_diff[7:0] : row_diff[7:0];
            row_diff = {1'b0, src_c[512*k[0] + 8*(8*smc_chroma_row + k/2) +: 8]} - {1'b0, smc_chroma_data[8*k +: 8]};
            row_diff_c[8*k +: 8] = row_diff[8] ? -row_diff[7:0] : row_diff[7:0];
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            diff_l_valid_reg <= 1'b0;
            diff_c_valid_reg <= 1'b0;
        end else begin
            diff_l_valid_reg <= skip_luma_valid;
            diff_c_valid_reg <= skip_chroma_valid;
        end
        diff_l_reg <= row_diff_l;
        diff_c_reg <= row_diff_c;
    end

    reg [19:0] row_ssd_l;
    reg [19:0] row_ssd_c;
    reg [15:0] row_square;

    always @* begin
        row_ssd_l = 20'd0;
        row_ssd_c = 20'd0;
        for (k = 0; k < 16; k = k + 1) begin
            row_square = diff_l_reg[8*k +: 8] * diff_l_reg[8*k +: 8];
            row_ssd_l  = row_ssd_l + {4'd0, row_square};
            row_square = diff_c_reg[8*k +: 8] * diff_c_reg[8*k +: 8];
            row_ssd_c  = row_ssd_c + {4'd0, row_square};
        end
    end

    // PREDICTION ROWS
    always @(posedge clk) begin
        if (intra_chroma_en) begin
            pred_c[64*intra_row[2:0] +: 64]       <= intra_data[63:0];
            pred_c[512 + 64*intra_row[2:0] +: 64] <= intra_data[127:64];
        end
        if (intra_luma_en) begin
            pred_y[128*intra_row +: 128] <= intra_data;
        end

        if (skip_start) begin
            skip_ssd_l <= 25'd0;
            skip_ssd_c <= 24'd0;
        end
        if (diff_l_valid_reg) begin
            skip_ssd_l <= skip_ssd_l + {5'd0, row_ssd_l};
        end
        if (diff_c_valid_reg) begin
            skip_ssd_c <= skip_ssd_c + {4'd0, row_ssd_c};
        end

        if (fme_en) begin
            if (fme_row < 5'd16) begin
                pred_y[128*fme_row[3:0] +: 128] <= fme_data;
            end else begin
                for (k = 0; k < 8; k = k + 1) begin
                    pred_c[8*(8*fme_row[2:0] + k) +: 8]       <= fme_data[16*k +: 8];
                    pred_c[512 + 8*(8*fme_row[2:0] + k) +: 8] <= fme_data[16*k + 8 +: 8];
                end
            end
        end
    end

endmodule
