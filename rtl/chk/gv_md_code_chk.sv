// Block coding checks bound into gv_md_code
module gv_md_code_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        tq_rec_valid,
    input wire [7:0]  tq_rec_tag,
    input wire [1:0]  rt_out_valid,
    input wire [15:0] rt_out_tag,
    input wire        tq_dcq_valid,
    input wire        lv_main,
    input wire [6:0]  inflight_reg,
    input wire [6:0]  inflight_add,
    input wire [6:0]  inflight_sub,
    input wire        go_y_reg,
    input wire        go_cb_reg,
    input wire        go_cr_reg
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

    // A 4x4 trial's rate and reconstruction are judged in the same cycle
    a_trial_pair: assert property (tq_rec_valid && tq_rec_tag[7] |-> rt_out_valid[0] && rt_out_tag[7:0] == tq_rec_tag);

    // The work level RAM has one write port
    a_one_writer: assert property (!(tq_dcq_valid && lv_main));

    // RESULT COUNT
    a_no_underflow: assert property ({1'b0, inflight_reg} + {1'b0, inflight_add} >= {1'b0, inflight_sub});
    a_no_overflow:  assert property (inflight_reg < 7'd100);

    // DC operations wait their turn one at a time
    a_one_dc: assert property ($onehot0({go_y_reg, go_cb_reg, go_cr_reg}));

endmodule

bind gv_md_code gv_md_code_chk u_gv_md_code_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .tq_rec_valid (tq_rec_valid),
    .tq_rec_tag   (tq_rec_tag),
    .rt_out_valid (rt_out_valid),
    .rt_out_tag   (rt_out_tag),
    .tq_dcq_valid (tq_dcq_valid),
    .lv_main      (lv_main),
    .inflight_reg (inflight_reg),
    .inflight_add (inflight_add),
    .inflight_sub (inflight_sub),
    .go_y_reg     (go_y_reg),
    .go_cb_reg    (go_cb_reg),
    .go_cr_reg    (go_cr_reg)
);
