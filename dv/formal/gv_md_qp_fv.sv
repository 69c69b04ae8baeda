// QP_pred range proof harness around gv_md with free token, data and unit inputs
`include "gv_defs.vh"

module gv_md_qp_fv #(
    parameter QP_TOP = 51     // largest QP_pred the assertion accepts
) (
    input wire                                clk,
    input wire                                rst_in_n,
    input wire [`GV_NUM_SLOTS*`GV_D_W-1:0]    desc_flat,
    input wire [`GV_NUM_SLOTS-1:0]            slot_kill,

    // TOKEN AND RATE CONTROL
    input wire                                in_valid,
    input wire [`GV_TOK_W-1:0]                in_tok,
    input wire [`GV_SRC_SLOT_W-1:0]           in_src_slot,
    input wire [`GV_FR_W-1:0]                 in_res,
    input wire                                in_buf,
    input wire [`GV_NUM_SLOTS*`GV_QP_W-1:0]   rc_mb_qp,

    // READ DATA AND HANDSHAKES
    input wire [127:0]                        pred_rd_data,
    input wire [127:0]                        src_rd_data,
    input wire                                win_rd_ready,
    input wire                                win_rd_rvalid,
    input wire [255:0]                        win_rd_data,
    input wire                                bsw_ready,
    input wire                                lvl_rd_en,
    input wire                                lvl_rd_buf,
    input wire [`GV_BLK_W-1:0]                lvl_rd_blk,
    input wire                                bsw_release,
    input wire                                dbf_ready,
    input wire                                rec_rd_en,
    input wire                                rec_rd_buf,
    input wire                                rec_rd_chroma,
    input wire [3:0]                          rec_rd_row,
    input wire                                dbf_release
);

    localparam NSL = `GV_NUM_SLOTS;

    gv_md #(
        .INTER_ENABLE (1)
    ) u_dut (
        .clk            (clk),
        .rst_in_n       (rst_in_n),
        .desc_flat      (desc_flat),
        .slot_kill      (slot_kill),
        .busy           (),
        .in_valid       (in_valid),
        .in_ready       (),
        .in_tok         (in_tok),
        .in_src_slot    (in_src_slot),
        .in_res         (in_res),
        .in_buf         (in_buf),
        .pred_rd_en     (),
        .pred_rd_buf    (),
        .pred_rd_cand   (),
        .pred_rd_chroma (),
        .pred_rd_row    (),
        .pred_rd_data   (pred_rd_data),
        .pred_release   (),
        .src_rd_en      (),
        .src_rd_slot    (),
        .src_rd_chroma  (),
        .src_rd_row     (),
        .src_rd_data    (src_rd_data),
        .src_release    (),
        .win_rd_valid   (),
        .win_rd_ready   (win_rd_ready),
        .win_rd_chroma  (),
        .win_rd_dy      (),
        .win_rd_dx      (),
        .win_rd_rvalid  (win_rd_rvalid),
        .win_rd_data    (win_rd_data),
        .win_done       (),
        .rc_mb_qp       (rc_mb_qp),
        .mb_bits_valid  (),
        .mb_bits_slot   (),
        .mb_bits        (),
        .mb_bits_qp     (),
        .done_valid     (),
        .done_tok       (),
        .done_info      (),
        .bsw_valid      (),
        .bsw_ready      (bsw_ready),
        .bsw_tok        (),
        .bsw_buf        (),
        .bsw_hdr        (),
        .lvl_rd_en      (lvl_rd_en),
        .lvl_rd_buf     (lvl_rd_buf),
        .lvl_rd_blk     (lvl_rd_blk),
        .lvl_rd_data    (),
        .bsw_release    (bsw_release),
        .dbf_valid      (),
        .dbf_ready      (dbf_ready),
        .dbf_tok        (),
        .dbf_buf        (),
        .dbf_par        (),
        .rec_rd_en      (rec_rd_en),
        .rec_rd_buf     (rec_rd_buf),
        .rec_rd_chroma  (rec_rd_chroma),
        .rec_rd_row     (rec_rd_row),
        .rec_rd_data    (),
        .dbf_release    (dbf_release)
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

    // FRAME QP OF EVERY SLOT
    // The control unit's proof asserts this on its slot table
    genvar g;
    generate
        for (g = 0; g < NSL; g = g + 1) begin : g_slot
            always @(*) begin
                if (reset_seen_reg) begin
                    assume (desc_flat[g*`GV_D_W + `GV_D_QP_LSB +: 6] <= 6'd51);
                end
            end
        end
    endgenerate

    // PREDICTOR AT THE QP BOUND
    always @(*) begin
        if (reset_seen_reg) begin
            a_pred_range: assert (u_dut.u_seq.u_qpbound.qp_pred <= QP_TOP);
        end
    end

endmodule
