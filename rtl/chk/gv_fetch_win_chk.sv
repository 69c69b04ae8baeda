// Request stage and bank sharing checks of the FME and MD window ports, bound into gv_fetch_win
module gv_fetch_win_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       md_valid,
    input wire       md_ready,
    input wire       md_held,
    input wire       md_fire,
    input wire       md_rvalid,
    input wire       fme_read,
    input wire [6:0] md_row,
    input wire [3:0] md_bank0,
    input wire [3:0] md_bank1,
    input wire [3:0] md_bank2,
    input wire [3:0] fme_bank0,
    input wire [3:0] fme_bank1,
    input wire [3:0] fme_bank2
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

    wire overlap = (md_bank0 == fme_bank0) || (md_bank0 == fme_bank1) || (md_bank0 == fme_bank2)
                || (md_bank1 == fme_bank0) || (md_bank1 == fme_bank1) || (md_bank1 == fme_bank2)
                || (md_bank2 == fme_bank0) || (md_bank2 == fme_bank1) || (md_bank2 == fme_bank2);

    // A request held by a conflict keeps its stage, and no bank is read for both ports
    a_md_held:      assert property (md_held && !md_fire |=> md_held && $stable(md_row) && $stable(md_bank0));
    a_md_ready:     assert property (md_held && !md_fire |-> !md_ready);
    a_no_sharing:   assert property (md_fire && fme_read |-> !overlap);
    a_md_yields:    assert property (md_held && fme_read && overlap |-> !md_fire);
    a_md_return:    assert property (md_fire |-> ##2 md_rvalid);
    a_md_no_return: assert property (!md_fire |-> ##2 !md_rvalid);

    c_md_yield:     cover property (md_valid && !md_ready);

endmodule

bind gv_fetch_win gv_fetch_win_chk u_gv_fetch_win_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .md_valid  (md_valid),
    .md_ready  (md_ready),
    .md_held   (md_s1_valid_reg),
    .md_fire   (md_fire),
    .md_rvalid (md_rvalid),
    .fme_read  (fme_s1_en_reg),
    .md_row    (md_s1_row_reg),
    .md_bank0  (md_s1_bank_reg[0]),
    .md_bank1  (md_s1_bank_reg[1]),
    .md_bank2  (md_s1_bank_reg[2]),
    .fme_bank0 (fme_s1_bank_reg[0]),
    .fme_bank1 (fme_s1_bank_reg[1]),
    .fme_bank2 (fme_s1_bank_reg[2])
);
