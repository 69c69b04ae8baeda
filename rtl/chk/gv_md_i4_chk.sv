// Intra 4x4 candidate checks bound into gv_md_i4
module gv_md_i4_chk (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] state_reg,
    input wire [8:0] trials_reg,
    input wire [2:0] slot_reg,
    input wire [2:0] judged_reg,
    input wire       cost_valid_reg,
    input wire       srch_done,
    input wire [3:0] srch_num_avail,
    input wire       srch_sent_reg,
    input wire       cancel
);

    localparam [2:0] E_IDLE = 3'd0;
    localparam [2:0] E_SRCH = 3'd1;
    localparam [2:0] E_TRY  = 3'd2;
    localparam [2:0] E_PUT  = 3'd4;
    localparam BLOCK_BUDGET = 36;
    localparam [3:0] TRIALS = 4'd4;

    default clocking cb @(posedge clk); endclocking

    // RESET AS THE UNIT TOOK IT
    // disable iff reads rst_n after the edge, when a one-cycle reset has
    // already ended. The copy taken at the edge turns that edge off as well.
    reg rst_sampled_reg;

    always @(posedge clk) begin
        rst_sampled_reg <= rst_n;
    end

    default disable iff (!rst_n || !rst_sampled_reg);

    // Every block codes one to four trial modes
    a_trial_due:   assert property (state_reg == E_TRY |-> trials_reg != 9'd0);
    a_four_most:   assert property (state_reg == E_TRY |-> slot_reg < 3'd4);

    // Every available mode up to four is tried
    wire [3:0] trials_due = (srch_num_avail > TRIALS) ? TRIALS : srch_num_avail;

    a_trial_count: assert property (state_reg == E_SRCH && srch_done && !cancel
                                    |=> $countones(trials_reg) == $past(trials_due));

    // Trials are judged only after they were issued
    a_judged:      assert property (cost_valid_reg |-> judged_reg < slot_reg);

    // A search result belongs to the block that was sent, unless the candidate was cancelled
    a_search_done: assert property (srch_done && state_reg != E_IDLE |-> state_reg == E_SRCH && srch_sent_reg);

    // Search, four trials and the choice of one block stay within the budget, unless cancelled
    a_block_time:  assert property ($rose(state_reg == E_SRCH) |->
                                    ##[1:BLOCK_BUDGET] (state_reg == E_PUT || state_reg == E_IDLE));
    a_idle_cancel: assert property (state_reg != E_IDLE ##1 state_reg == E_IDLE |-> $past(cancel));

endmodule

bind gv_md_i4 gv_md_i4_chk u_gv_md_i4_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .state_reg      (state_reg),
    .trials_reg     (trials_reg),
    .slot_reg       (slot_reg),
    .judged_reg     (judged_reg),
    .cost_valid_reg (cost_valid_reg),
    .srch_done      (srch_done),
    .srch_num_avail (srch_num_avail),
    .srch_sent_reg  (srch_sent_reg),
    .cancel         (cancel)
);
