// Handshake, window, lane alignment and buffer checks bound into every gv_fme
`include "gv_defs.vh"

module gv_fme_chk (
    input wire                             clk,
    input wire                             rst_n,
    input wire [`GV_NUM_SLOTS-1:0]         slot_kill,
    input wire [`GV_NUM_SLOTS-1:0]         busy,
    input wire                             in_valid,
    input wire                             in_ready,
    input wire [`GV_TOK_W-1:0]             in_tok,
    input wire                             win_rd_en,
    input wire                             win_rd_chroma,
    input wire [6:0]                       win_rd_dy,
    input wire [7:0]                       win_rd_dx,
    input wire                             out_valid,
    input wire                             out_ready,
    input wire [`GV_TOK_W-1:0]             out_tok,
    input wire [`GV_FR_W-1:0]              out_res,
    input wire                             out_buf,
    input wire                             pred_release,
    input wire [1:0]                       buf_busy,
    input wire [8:0]                       lane_valid,
    input wire                             lane_expected,
    input wire [8:0]                       satd_valid,
    input wire                             chroma_valid,
    input wire                             chroma_expected,
    input wire                             copy_start,
    input wire                             copy_active,
    input wire                             flush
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

    wire [`GV_SLOT_W-1:0] out_slot;
    wire [`GV_SLOT_W-1:0] in_slot;
    wire signed [6:0]     row;
    wire signed [7:0]     column;

    assign out_slot = out_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];
    assign in_slot  = in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];
    assign row      = win_rd_dy;
    assign column   = win_rd_dx;

    a_out_hold:      assert property (out_valid && !out_ready && !slot_kill[out_slot]
                                      |=> out_valid && $stable(out_tok) && $stable(out_res) && $stable(out_buf));
    a_out_busy:      assert property (out_valid |-> busy[out_slot]);
    a_kill_drop:     assert property (in_valid && slot_kill[in_slot] |-> in_ready);
    a_window_column: assert property (win_rd_en |-> column >= -8'sd48 && column <= 8'sd32);
    a_window_luma:   assert property (win_rd_en && !win_rd_chroma |-> row >= -7'sd20 && row <= 7'sd35);
    a_window_chroma: assert property (win_rd_en && win_rd_chroma |-> row >= -7'sd10 && row <= 7'sd17);
    a_release_owned: assert property (pred_release |-> buf_busy != 2'b00);
    // The interpolators have no flush, so rows already inside them come out after a kill
    reg [5:0] flush_history;

    always @(posedge clk) begin
        flush_history <= {flush_history[4:0], flush};
    end

    a_lanes_aligned: assert property (disable iff (!rst_n || !rst_sampled_reg || flush || flush_history != 6'd0)
                                      lane_valid == {9{lane_expected}});
    a_satd_aligned:  assert property (satd_valid == {9{satd_valid[0]}});
    a_chroma_rows:   assert property (disable iff (!rst_n || !rst_sampled_reg || flush || flush_history != 6'd0)
                                      chroma_valid == chroma_expected);
    a_copy_single:   assert property (copy_start |-> !copy_active);

endmodule

bind gv_fme gv_fme_chk u_gv_fme_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .slot_kill       (slot_kill),
    .busy            (busy),
    .in_valid        (in_valid),
    .in_ready        (in_ready),
    .in_tok          (in_tok),
    .win_rd_en       (win_rd_en),
    .win_rd_chroma   (win_rd_chroma),
    .win_rd_dy       (win_rd_dy),
    .win_rd_dx       (win_rd_dx),
    .out_valid       (out_valid),
    .out_ready       (out_ready),
    .out_tok         (out_tok),
    .out_res         (out_res),
    .out_buf         (out_buf),
    .pred_release    (pred_release),
    .buf_busy        (buf_busy),
    .lane_valid      (lane_out_valid),
    .lane_expected   (o_valid),
    .satd_valid      (satd_valid),
    .chroma_valid    (u_chroma.out_valid),
    .chroma_expected (u_chroma.wr_en),
    .copy_start      (pick_valid && w_quarter),
    .copy_active     (u_copy.active_reg),
    .flush           (flush)
);
