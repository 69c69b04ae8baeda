// Cover points of neighbours that nC and prediction lose at picture edges and slice boundaries
module gv_md_ctx_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        load,
    input wire [5:0]  cnt,
    input wire [6:0]  mb_x,
    input wire [6:0]  mb_y,
    input wire [13:0] mbn,
    input wire [6:0]  wmb,
    input wire [13:0] slice_first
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

    wire neighbours = load && cnt == 6'd3;
    wire left_out   = mbn - 14'd1 < slice_first;
    wire top_out    = mbn - {7'd0, wmb} < slice_first;

    // LEFT AND TOP NEIGHBOURS
    c_left_edge:   cover property (neighbours && mb_x == 7'd0 && mb_y != 7'd0);
    c_left_slice:  cover property (neighbours && mb_x != 7'd0 && left_out);
    c_top_edge:    cover property (neighbours && mb_y == 7'd0 && mb_x != 7'd0);
    c_top_slice:   cover property (neighbours && mb_y != 7'd0 && top_out);
    c_both_inside: cover property (neighbours && mb_x != 7'd0 && mb_y != 7'd0 && !left_out && !top_out);

endmodule

bind gv_md_ctx gv_md_ctx_chk u_gv_md_ctx_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .load        (load),
    .cnt         (cnt),
    .mb_x        (mb_x),
    .mb_y        (mb_y),
    .mbn         (mbn),
    .wmb         (wmb),
    .slice_first (slice_first)
);
