// Latency and ranking checks bound into every gv_intra4
module gv_intra4_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       i4_valid,
    input wire       i4_pred_valid,
    input wire       i4_done,
    input wire [8:0] i4_mode_avail,
    input wire [3:0] i4_num_avail,
    input wire [3:0] i4_order_first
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

    a_pred_latency: assert property (i4_valid |-> ##2 i4_pred_valid);
    a_done_latency: assert property (i4_valid |-> ##8 i4_done);
    a_done_cause:   assert property (i4_done |-> since_reset_reg >= 4'd8 && $past(i4_valid, 8));
    a_dc_always:    assert property (i4_done |-> i4_mode_avail[2] && i4_num_avail >= 4'd1);
    a_count:        assert property (i4_done |-> i4_num_avail == $countones(i4_mode_avail));
    a_first_avail:  assert property (i4_done |-> i4_mode_avail[i4_order_first]);

endmodule

bind gv_intra4 gv_intra4_chk u_gv_intra4_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .i4_valid       (i4_valid),
    .i4_pred_valid  (i4_pred_valid),
    .i4_done        (i4_done),
    .i4_mode_avail  (i4_mode_avail),
    .i4_num_avail   (i4_num_avail),
    .i4_order_first (i4_order[3:0])
);
