// Latency and range checks bound into every gv_cavlc_len
module gv_cavlc_len_chk #(
    parameter TAG_W = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire [TAG_W-1:0] in_tag,
    input wire [1:0]       in_kind,
    input wire signed [5:0] in_nc,
    input wire             out_valid,
    input wire [TAG_W-1:0] out_tag,
    input wire [4:0]       out_total_coeff,
    input wire [6:1]       valid_reg,
    input wire [2:0]       start_3,
    input wire [2:0]       suffix_4,
    input wire [2:0]       suffix_lower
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

    a_latency:   assert property (in_valid |-> ##6 out_valid && out_tag == $past(in_tag, 6));
    a_cause:     assert property (out_valid |-> since_reset_reg >= 4'd6 && $past(in_valid, 6));
    a_kind:      assert property (in_valid |-> in_kind != 2'd3);
    a_nc:        assert property (in_valid && in_kind != 2'd2 |-> in_nc >= 0 && in_nc <= 6'sd16);
    a_total:     assert property (out_valid |-> out_total_coeff <= 5'd16);
    a_ac_total:  assert property (in_valid && in_kind == 2'd1 |-> ##6 out_total_coeff <= 5'd15);
    a_cdc_total: assert property (in_valid && in_kind == 2'd2 |-> ##6 out_total_coeff <= 5'd4);

    // SUFFIXLENGTH RANGE
    // The chain never lowers suffixLength, so a start of 0 or 1 and a last
    // value of at most 6 in each half keep every table read inside entries 0 to 6.
    a_suffix_start: assert property (valid_reg[3] |-> start_3 <= 3'd1);
    a_suffix_upper: assert property (valid_reg[4] |-> suffix_4 <= 3'd6);
    a_suffix_lower: assert property (valid_reg[4] |-> suffix_lower <= 3'd6);

endmodule

bind gv_cavlc_len gv_cavlc_len_chk #(
    .TAG_W (TAG_W)
) u_gv_cavlc_len_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in_valid),
    .in_tag          (in_tag),
    .in_kind         (in_kind),
    .in_nc           (in_nc),
    .out_valid       (out_valid),
    .out_tag         (out_tag),
    .out_total_coeff (out_total_coeff),
    .valid_reg       (valid_reg),
    .start_3         (start_3),
    .suffix_4        (suffix_4),
    .suffix_lower    (suffix_lower)
);
