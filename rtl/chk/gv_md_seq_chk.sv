// QP range checks bound into the mode decision sequencer
module gv_md_seq_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       accept,
    input wire       refit_take,
    input wire [5:0] bound_pred,
    input wire [5:0] bound_qp
);

    localparam [5:0] QP_TOP = 6'd51;

    default clocking cb @(posedge clk); endclocking

    // RESET AS THE UNIT TOOK IT
    // disable iff reads rst_n after the edge, when a one-cycle reset has
    // already ended. The copy taken at the edge turns that edge off as well.
    reg rst_sampled_reg;

    always @(posedge clk) begin
        rst_sampled_reg <= rst_n;
    end

    default disable iff (!rst_n || !rst_sampled_reg);

    // The QP bound is only exact for a predictor in the QP range, and the mutant proofs assume it
    a_pred_range: assert property (accept || refit_take |-> bound_pred <= QP_TOP);
    a_qp_range:   assert property (accept || refit_take |-> bound_qp <= QP_TOP);

endmodule

bind gv_md_seq gv_md_seq_chk u_gv_md_seq_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .accept     (accept),
    .refit_take (refit_take),
    .bound_pred (u_qpbound.qp_pred),
    .bound_qp   (qp_bounded)
);
