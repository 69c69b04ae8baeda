// Frame QP range proof harness around gv_rc with free requests, completions and MB reports
`include "gv_defs.vh"

module gv_rc_qp_fv #(
    parameter NUM_STREAMS = 16,
    parameter QP_TOP      = 51     // largest QP the assertion accepts
) (
    input wire                                clk,
    input wire                                rst_in_n,
    input wire [`GV_NUM_SLOTS*`GV_D_W-1:0]    desc_flat,
    input wire [`GV_NUM_SLOTS-1:0]            slot_kill,
    input wire                                req_valid,
    input wire [`GV_STREAM_W-1:0]             req_stream,
    input wire                                req_intra,
    input wire [127:0]                        req_cfg,
    input wire [`GV_MBN_W-1:0]                req_nmb,
    input wire                                upd_valid,
    input wire [`GV_STREAM_W-1:0]             upd_stream,
    input wire [`GV_SLOT_W-1:0]               upd_slot,
    input wire [31:0]                         upd_bits,
    input wire                                upd_intra,
    input wire                                clr_valid,
    input wire [`GV_STREAM_W-1:0]             clr_stream,
    input wire                                frame_start,
    input wire [`GV_SLOT_W-1:0]               frame_slot,
    input wire                                mb_bits_valid,
    input wire [`GV_SLOT_W-1:0]               mb_bits_slot,
    input wire [12:0]                         mb_bits,
    input wire [5:0]                          mb_bits_qp
);

    wire                              rsp_valid;
    wire [`GV_QP_W-1:0]               rsp_qp;
    wire [23:0]                       rsp_target;
    wire [`GV_NUM_SLOTS*`GV_QP_W-1:0] mb_qp;

    gv_rc #(
        .NUM_STREAMS (NUM_STREAMS)
    ) u_dut (
        .clk           (clk),
        .rst_in_n      (rst_in_n),
        .desc_flat     (desc_flat),
        .slot_kill     (slot_kill),
        .req_valid     (req_valid),
        .req_stream    (req_stream),
        .req_intra     (req_intra),
        .req_cfg       (req_cfg),
        .req_nmb       (req_nmb),
        .rsp_valid     (rsp_valid),
        .rsp_qp        (rsp_qp),
        .rsp_target    (rsp_target),
        .upd_valid     (upd_valid),
        .upd_stream    (upd_stream),
        .upd_slot      (upd_slot),
        .upd_bits      (upd_bits),
        .upd_intra     (upd_intra),
        .clr_valid     (clr_valid),
        .clr_stream    (clr_stream),
        .frame_start   (frame_start),
        .frame_slot    (frame_slot),
        .mb_bits_valid (mb_bits_valid),
        .mb_bits_slot  (mb_bits_slot),
        .mb_bits       (mb_bits),
        .mb_bits_qp    (mb_bits_qp),
        .mb_qp         (mb_qp)
    );

    // CYCLE ZERO IS RESET
    // The reset input is free after the first cycle. The properties hold from the second cycle after
    // the input was low, when the unit's registered reset has taken effect. The count starts at the
    // input, which every unit of the top takes from the same net, so the chain's proofs start together.
    reg first_reg      = 1'b1;
    reg rst_low_reg    = 1'b0;   // the reset input was low in the cycle before
    reg reset_seen_reg = 1'b0;

    always @(posedge clk) begin
        first_reg   <= 1'b0;
        rst_low_reg <= !rst_in_n;
        if (rst_low_reg) begin
            reset_seen_reg <= 1'b1;
        end
    end

    always @(*) begin
        if (first_reg) begin
            assume (!rst_in_n);
        end
    end

    // QP LIMITS OF A REQUEST
    // The control unit's proof asserts these on its request register
    always @(*) begin
        if (reset_seen_reg && req_valid) begin
            assume ((req_cfg[11:6] <= 6'd51) && (req_cfg[17:12] <= 6'd51));
        end
    end

    // FRAME QP ANSWER
    always @(*) begin
        if (reset_seen_reg) begin
            a_rsp_qp_range: assert (rsp_qp <= QP_TOP);
        end
    end

endmodule
