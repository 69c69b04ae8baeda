// Handshake, window and kill checks bound into every gv_ime
`include "gv_defs.vh"

module gv_ime_chk (
    input wire                             clk,
    input wire                             rst_n,
    input wire [`GV_NUM_SLOTS-1:0]         slot_kill,
    input wire [`GV_NUM_SLOTS-1:0]         busy,
    input wire                             in_valid,
    input wire                             in_ready,
    input wire [`GV_TOK_W-1:0]             in_tok,
    input wire                             win_rd_en,
    input wire [5:0]                       win_rd_dy,
    input wire                             win_done,
    input wire                             out_valid,
    input wire                             out_ready,
    input wire [`GV_TOK_W-1:0]             out_tok,
    input wire [`GV_IR_W-1:0]              out_res,
    input wire [3:0]                       state,
    input wire [`GV_TOK_W-1:0]             cur_tok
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

    // KILLS OF THE CYCLE BEFORE
    reg [`GV_NUM_SLOTS-1:0] kill_prev_reg;

    always @(posedge clk) begin
        kill_prev_reg <= slot_kill;
    end

    wire [`GV_SLOT_W-1:0] out_slot;
    wire [`GV_SLOT_W-1:0] in_slot;
    wire [`GV_SLOT_W-1:0] cur_slot;

    assign out_slot = out_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];
    assign in_slot  = in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];
    assign cur_slot = cur_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];

    a_out_hold:     assert property (out_valid && !out_ready && !slot_kill[out_slot]
                                     |=> out_valid && $stable(out_tok) && $stable(out_res));
    a_out_busy:     assert property (out_valid |-> busy[out_slot]);
    a_kill_drop:    assert property (in_valid && slot_kill[in_slot] |-> in_ready);
    a_window_row:   assert property (win_rd_en |-> win_rd_dy <= 6'd47);
    a_window_owner: assert property (win_rd_en |-> state != 4'd0 && busy[cur_slot]);
    // A done can meet the first cycle of its slot's kill, because both are
    // registered at the same edge. The fetch window moves the reader past
    // the entry then exactly as the kill alone would.
    a_done_alive:   assert property (win_done |-> !slot_kill[cur_slot] || !kill_prev_reg[cur_slot]);

endmodule

bind gv_ime gv_ime_chk u_gv_ime_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .slot_kill (slot_kill),
    .busy      (busy),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_tok    (in_tok),
    .win_rd_en (win_rd_en),
    .win_rd_dy (win_rd_dy),
    .win_done  (win_done),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_tok   (out_tok),
    .out_res   (out_res),
    .state     (state_reg),
    .cur_tok   (tok_reg)
);
