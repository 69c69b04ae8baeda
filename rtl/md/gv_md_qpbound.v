// Macroblock QP requested by rate control, bounded to DQP_MAX around QP_pred
module gv_md_qpbound (
    input  wire [5:0] qp_req,
    input  wire [5:0] qp_pred,
    input  wire [2:0] dqp_max,
    output wire [5:0] qp
);

    wire [6:0] low_raw  = {1'b0, qp_pred} - {4'd0, dqp_max};
    wire [6:0] high_raw = {1'b0, qp_pred} + {4'd0, dqp_max};
    wire [5:0] low      = low_raw[6] ? 6'd0 : low_raw[5:0];
    wire [5:0] high     = (high_raw > 7'd51) ? 6'd51 : high_raw[5:0];

    assign qp = (qp_req < low) ? low : (qp_req > high) ? high : qp_req;

endmodule
