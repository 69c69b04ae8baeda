// Latency and result checks bound into every gv_tq
module gv_tq_chk #(
    parameter TAG_W = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire [TAG_W-1:0] in_tag,
    input wire             lvl_valid,
    input wire [TAG_W-1:0] lvl_tag,
    input wire [4:0]       lvl_total_coeff,
    input wire             rec_valid,
    input wire [TAG_W-1:0] rec_tag,
    input wire             dc_valid,
    input wire [TAG_W-1:0] dc_tag,
    input wire             dcq_valid,
    input wire [TAG_W-1:0] dcq_tag,
    input wire [4:0]       dcq_total_coeff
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

    // EDGES SINCE RESET
    // A look-back of N edges reaches values from before the reset until N
    // edges after it, however short the reset. The cause checks need that
    // many edges and otherwise require the output valid to be low, because
    // the unit's reset clears the pipeline.
    reg [3:0] since_reset_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            since_reset_reg <= 4'd0;
        end else if (since_reset_reg != 4'hf) begin
            since_reset_reg <= since_reset_reg + 4'd1;
        end
    end

    a_lvl_latency: assert property (in_valid |-> ##6 lvl_valid && lvl_tag == $past(in_tag, 6));
    a_rec_latency: assert property (in_valid |-> ##12 rec_valid && rec_tag == $past(in_tag, 12));
    a_dc_latency:  assert property (dc_valid |-> ##8 dcq_valid && dcq_tag == $past(dc_tag, 8));
    a_lvl_cause:   assert property (lvl_valid |-> since_reset_reg >= 4'd6 && $past(in_valid, 6));
    a_dc_cause:    assert property (dcq_valid |-> since_reset_reg >= 4'd8 && $past(dc_valid, 8));
    a_lvl_total:   assert property (lvl_valid |-> lvl_total_coeff <= 5'd16);
    a_dc_total:    assert property (dcq_valid |-> dcq_total_coeff <= 5'd16);

endmodule

bind gv_tq gv_tq_chk #(
    .TAG_W (TAG_W)
) u_gv_tq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in_valid),
    .in_tag          (in_tag),
    .lvl_valid       (lvl_valid),
    .lvl_tag         (lvl_tag),
    .lvl_total_coeff (lvl_total_coeff),
    .rec_valid       (rec_valid),
    .rec_tag         (rec_tag),
    .dc_valid        (dc_valid),
    .dc_tag          (dc_tag),
    .dcq_valid       (dcq_valid),
    .dcq_tag         (dcq_tag),
    .dcq_total_coeff (dcq_total_coeff)
);
