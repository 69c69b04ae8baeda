// Token order and kill checks bound into gv_ctrl_seq
`include "gv_defs.vh"

module gv_ctrl_seq_chk #(
    parameter DRAIN_LIMIT = 4000
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [`GV_NUM_SLOTS-1:0] slot_kill,
    input wire [`GV_NUM_SLOTS-1:0] busy,
    input wire                     tok_valid,
    input wire                     tok_ready,
    input wire [`GV_TOK_W-1:0]     tok_data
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

    wire [`GV_SLOT_W-1:0] tok_slot = tok_data[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];
    wire                  stalled  = tok_valid && !tok_ready;

    // NO NEW TOKEN OF A KILLED SLOT
    // Only a token shown before the kill may still be offered, because valid must hold.
    a_kill_no_token: assert property (tok_valid && !$past(stalled) |-> !slot_kill[tok_slot]);

    genvar s;
    generate
        for (s = 0; s < `GV_NUM_SLOTS; s = s + 1) begin : g_slot
            // KILLED FRAME LEAVES THE ORDER
            // A killed frame waits for no other frame. Only its own token held on a stall keeps it.
            a_kill_leaves: assert property (slot_kill[s] && busy[s] && !(stalled && (tok_slot == s)) |=> !busy[s]);

            // KILL DURATION
            // The completion record follows the end of the kill, so the kill alone must stay within the limit.
            reg [15:0] kill_cycles;

            always @(posedge clk) begin
                if (!rst_n || !slot_kill[s]) begin
                    kill_cycles <= 16'd0;
                end else if (kill_cycles != 16'hFFFF) begin
                    kill_cycles <= kill_cycles + 16'd1;
                end
            end

            a_kill_bound: assert property (kill_cycles < DRAIN_LIMIT);
        end
    endgenerate

endmodule

bind gv_ctrl_seq gv_ctrl_seq_chk u_gv_ctrl_seq_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .slot_kill (slot_kill),
    .busy      (busy),
    .tok_valid (tok_valid),
    .tok_ready (tok_ready),
    .tok_data  (tok_data)
);
