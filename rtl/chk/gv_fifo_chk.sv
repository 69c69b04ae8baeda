// Handshake and occupancy checks bound into every gv_fifo
module gv_fifo_chk #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter PTR_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             clear,
    input wire             in_valid,
    input wire             in_ready,
    input wire [WIDTH-1:0] in_data,
    input wire             out_valid,
    input wire             out_ready,
    input wire [WIDTH-1:0] out_data,
    input wire [PTR_W:0]   count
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

    a_count_range: assert property (count <= DEPTH);
    a_no_overflow: assert property (in_valid && !in_ready |-> count == DEPTH);
    a_out_stable:  assert property (out_valid && !out_ready && !clear |=> out_valid && $stable(out_data));
    a_count_step:  assert property (!clear |=> count == $past(count) + ($past(in_valid && in_ready) ? 1 : 0)
                                                       - ($past(out_valid && out_ready) ? 1 : 0));

endmodule

bind gv_fifo gv_fifo_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .PTR_W (PTR_W)
) u_gv_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .count     (count)
);
