// QP bound with its predictor held to the QP range

module gv_md_qpbound_legal (
    input  wire [5:0] qp_req,
    input  wire [5:0] qp_pred,
    input  wire [2:0] dqp_max,
    output wire [5:0] qp
);

    wire [5:0] legal_pred = (qp_pred > 6'd51) ? 6'd51 : qp_pred;

    gv_md_qpbound u_bound (
        .qp_req  (qp_req),
        .qp_pred (legal_pred),
        .dqp_max (dqp_max),
        .qp      (qp)
    );

endmodule
