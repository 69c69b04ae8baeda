// Output buffer fill checks bound into gv_md_out
module gv_md_out_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       lvl_wr_en,
    input wire       rec_wr_en,
    input wire       commit,
    input wire       fill_buf,
    input wire [1:0] full_reg
);

    default clocking cb @(posedge clk); endclocking

    // RESET AS THE UNIT TOOK IT
    // disable iff reads rst_n after the edge, when a one-cycle reset has
    // already ended. The copy taken at the edge turns that edge off as well.
    reg rst_sampled_reg;

    always @(posedge clk) begin
        rst_sampled_reg <= rst_n;
    end

    default disable iff (!rst_n || !rst_sampled_reg);

    wire fill_write = lvl_wr_en || rec_wr_en;

    // BUFFER OF THE OPEN FILL
    reg open_reg;
    reg open_buf_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            open_reg <= 1'b0;
        end else if (commit) begin
            open_reg <= 1'b0;
        end else if (fill_write) begin
            open_reg <= 1'b1;
        end
        if (fill_write) begin
            open_buf_reg <= fill_buf;
        end
    end

    // Writes and the commit go to a free buffer
    a_fill_free:   assert property ((fill_write || commit) |-> !full_reg[fill_buf]);

    // A release during the copy must not split one macroblock over both buffers
    a_fill_steady: assert property (open_reg && (fill_write || commit) |-> fill_buf == open_buf_reg);

endmodule

bind gv_md_out gv_md_out_chk u_gv_md_out_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .lvl_wr_en (lvl_wr_en),
    .rec_wr_en (rec_wr_en),
    .commit    (commit),
    .fill_buf  (fill_buf),
    .full_reg  (full_reg)
);
