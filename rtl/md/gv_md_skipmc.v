// P_Skip motion compensation from the window through the luma and chroma interpolators
module gv_md_skipmc (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire         abort,
    input  wire [19:0]  mv,             // x in the low 10 bits, quarter pel
    output wire         idle,
    output reg          done,

    // WINDOW PORT
    output wire         win_rd_valid,
    input  wire         win_rd_ready,
    output wire         win_rd_chroma,
    output wire [6:0]   win_rd_dy,
    output wire [7:0]   win_rd_dx,
    input  wire         win_rd_rvalid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [255:0] win_rd_data,    // the interpolators take the first 21 or 18 bytes
    /* verilator lint_on UNUSEDSIGNAL */

    // PREDICTION ROWS
    output wire         luma_valid,
    output reg  [3:0]   luma_row,
    output wire [127:0] luma_data,
    output wire         chroma_valid,
    output reg  [2:0]   chroma_row,
    output wire [127:0] chroma_data
);

    localparam LUMA_READS   = 5'd21;
    localparam CHROMA_READS = 5'd9;
    localparam DRAIN        = 3'd6;

    reg        active_reg;
    reg        aborted_reg;
    reg [4:0]  issue_reg;        // reads issued, luma first
    reg [4:0]  return_reg;       // reads returned
    reg [2:0]  drain_reg;
    reg [19:0] mv_reg;
    reg        luma_done_reg;
    reg        chroma_done_reg;

    wire signed [9:0] mv_x = mv_reg[9:0];
    wire signed [9:0] mv_y = mv_reg[19:10];
    wire issue_chroma = (issue_reg >= LUMA_READS);
    wire [4:0] chroma_index = issue_reg - LUMA_READS;
    wire all_issued = (issue_reg == LUMA_READS + CHROMA_READS);

    // READ REQUESTS
    /* verilator lint_off UNUSEDSIGNAL */
    // Vectors stay inside the window, so the upper offset bits only repeat the sign
    wire signed [9:0] luma_dy   = (mv_y >>> 2) - 10'sd2 + $signed({5'd0, issue_reg});
    wire signed [9:0] luma_dx   = (mv_x >>> 2) - 10'sd2;
    wire signed [9:0] chroma_dy = (mv_y >>> 3) + $signed({5'd0, chroma_index});
    wire signed [9:0] chroma_dx = (mv_x >>> 3) <<< 1;

    /* verilator lint_on UNUSEDSIGNAL */

    assign win_rd_valid  = active_reg && !aborted_reg && !all_issued;
    assign win_rd_chroma = issue_chroma;
    assign win_rd_dy     = issue_chroma ? chroma_dy[6:0] : luma_dy[6:0];
    assign win_rd_dx     = issue_chroma ? chroma_dx[7:0] : luma_dx[7:0];

    wire ret_luma   = win_rd_rvalid && (return_reg < LUMA_READS);
    wire ret_chroma = win_rd_rvalid && (return_reg >= LUMA_READS);

    assign idle = !active_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg      <= 1'b0;
            aborted_reg     <= 1'b0;
            issue_reg       <= 5'd0;
            return_reg      <= 5'd0;
            drain_reg       <= 3'd0;
            luma_row        <= 4'd0;
            chroma_row      <= 3'd0;
            luma_done_reg   <= 1'b0;
            chroma_done_reg <= 1'b0;
            done            <= 1'b0;
        end else begin
            done <= 1'b0;
            if (start && !active_reg) begin
                active_reg      <= 1'b1;
                aborted_reg     <= 1'b0;
                issue_reg       <= 5'd0;
                return_reg      <= 5'd0;
                drain_reg       <= 3'd0;
                luma_row        <= 4'd0;
                chroma_row      <= 3'd0;
                luma_done_reg   <= 1'b0;
                chroma_done_reg <= 1'b0;
            end else if (active_reg) begin
                if (abort) begin
                    aborted_reg <= 1'b1;
                end
                if (win_rd_valid && win_rd_ready) begin
                    issue_reg <= issue_reg + 5'd1;
                end
                if (win_rd_rvalid) begin
                    return_reg <= return_reg + 5'd1;
                end
                if (luma_valid) begin
                    luma_row <= luma_row + 4'd1;
                    if (luma_row == 4'd15) begin
                        luma_done_reg <= 1'b1;
                    end
                end
                if (chroma_valid) begin
                    chroma_row <= chroma_row + 3'd1;
                    if (chroma_row == 3'd7) begin
                        chroma_done_reg <= 1'b1;
                    end
                end

                // An aborted request still waits for its reads and the interpolator pipelines to drain
                if (aborted_reg || abort) begin
                    if (return_reg == issue_reg && !win_rd_rvalid) begin
                        if (drain_reg == DRAIN) begin
                            active_reg <= 1'b0;
                        end else begin
                            drain_reg <= drain_reg + 3'd1;
                        end
                    end
                end else if (luma_done_reg && chroma_done_reg) begin
                    active_reg <= 1'b0;
                    done       <= 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (start && !active_reg) begin
            mv_reg <= mv;
        end
    end

    // INTERPOLATORS
    gv_interp_luma u_interp_luma (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (ret_luma),
        .in_first   (return_reg == 5'd0),
        .in_frac_x  (mv_reg[1:0]),
        .in_frac_y  (mv_reg[11:10]),
        .in_row     (win_rd_data[167:0]),
        .out_valid  (luma_valid),
        .out_row    (luma_data)
    );

    gv_interp_chroma u_interp_chroma (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (ret_chroma),
        .in_first   (return_reg == LUMA_READS),
        .in_frac_x  (mv_reg[2:0]),
        .in_frac_y  (mv_reg[12:10]),
        .in_row     (win_rd_data[143:0]),
        .out_valid  (chroma_valid),
        .out_row    (chroma_data)
    );

endmodule
