// Frame QP range proof harness around gv_ctrl with free register accesses and unit reports
`include "gv_defs.vh"

module gv_ctrl_qp_fv #(
    parameter NUM_STREAMS = 16,
    parameter QP_TOP      = 51     // largest QP the assertions accept
) (
    input wire                           clk,
    input wire                           rst_in_n,

    // HOST
    input wire                           s_axil_awvalid,
    input wire [`GV_AXIL_ADDR_W-1:0]     s_axil_awaddr,
    input wire [2:0]                     s_axil_awprot,
    input wire                           s_axil_wvalid,
    input wire [31:0]                    s_axil_wdata,
    input wire [3:0]                     s_axil_wstrb,
    input wire                           s_axil_bready,
    input wire                           s_axil_arvalid,
    input wire [`GV_AXIL_ADDR_W-1:0]     s_axil_araddr,
    input wire [2:0]                     s_axil_arprot,
    input wire                           s_axil_rready,

    // UNITS
    input wire [`GV_NUM_SLOTS-1:0]       slot_busy,
    input wire                           tok_ready,
    input wire                           md_done_valid,
    input wire [`GV_TOK_W-1:0]           md_done_tok,
    input wire                           rc_rsp_valid,
    input wire [`GV_QP_W-1:0]            rc_rsp_qp,
    input wire [23:0]                    rc_rsp_target,
    input wire                           fetch_err_valid,
    input wire [`GV_SLOT_W-1:0]          fetch_err_slot,
    input wire                           bsw_done_valid,
    input wire [`GV_SLOT_W-1:0]          bsw_done_slot,
    input wire [31:0]                    bsw_done_bits,
    input wire [7:0]                     bsw_done_oversize,
    input wire [19:0]                    bsw_done_qp_sum,
    input wire                           odma_done_valid,
    input wire [`GV_SLOT_W-1:0]          odma_done_slot,
    input wire [3:0]                     odma_done_status,
    input wire [31:0]                    odma_done_bytes,
    input wire [31:0]                    odma_done_offset,
    input wire                           dbf_done_valid,
    input wire [`GV_SLOT_W-1:0]          dbf_done_slot,
    input wire [3:0]                     dbf_done_status,
    input wire [NUM_STREAMS*32-1:0]      ring_wr_ptr_flat
);

    localparam NS  = NUM_STREAMS;
    localparam NSL = `GV_NUM_SLOTS;

    // DUT
    wire                              s_axil_awready;
    wire                              s_axil_wready;
    wire                              s_axil_bvalid;
    wire [1:0]                        s_axil_bresp;
    wire                              s_axil_arready;
    wire                              s_axil_rvalid;
    wire [31:0]                       s_axil_rdata;
    wire [1:0]                        s_axil_rresp;
    wire                              irq;
    wire [NSL*`GV_D_W-1:0]            desc_flat;
    wire [NSL-1:0]                    slot_kill;
    wire                              tok_valid;
    wire [`GV_TOK_W-1:0]              tok_data;
    wire                              rc_req_valid;
    wire [`GV_STREAM_W-1:0]           rc_req_stream;
    wire                              rc_req_intra;
    wire [127:0]                      rc_req_cfg;
    wire [`GV_MBN_W-1:0]              rc_req_nmb;
    wire                              rc_upd_valid;
    wire [`GV_STREAM_W-1:0]           rc_upd_stream;
    wire [`GV_SLOT_W-1:0]             rc_upd_slot;
    wire [31:0]                       rc_upd_bits;
    wire                              rc_upd_intra;
    wire                              rc_clr_valid;
    wire [`GV_STREAM_W-1:0]           rc_clr_stream;
    wire                              rc_frame_start;
    wire [`GV_SLOT_W-1:0]             rc_frame_slot;
    wire [NS*`GV_ADDR_W-1:0]          ring_base_flat;
    wire [NS*32-1:0]                  ring_size_flat;
    wire [NS*32-1:0]                  ring_rd_ptr_flat;
    wire [NS-1:0]                     ring_clear;

    gv_ctrl #(
        .NUM_STREAMS  (NS),
        .INTER_ENABLE (1)
    ) u_dut (
        .clk               (clk),
        .rst_in_n          (rst_in_n),
        .init_done         (),
        .s_axil_awvalid    (s_axil_awvalid),
        .s_axil_awready    (s_axil_awready),
        .s_axil_awaddr     (s_axil_awaddr),
        .s_axil_awprot     (s_axil_awprot),
        .s_axil_wvalid     (s_axil_wvalid),
        .s_axil_wready     (s_axil_wready),
        .s_axil_wdata      (s_axil_wdata),
        .s_axil_wstrb      (s_axil_wstrb),
        .s_axil_bvalid     (s_axil_bvalid),
        .s_axil_bready     (s_axil_bready),
        .s_axil_bresp      (s_axil_bresp),
        .s_axil_arvalid    (s_axil_arvalid),
        .s_axil_arready    (s_axil_arready),
        .s_axil_araddr     (s_axil_araddr),
        .s_axil_arprot     (s_axil_arprot),
        .s_axil_rvalid     (s_axil_rvalid),
        .s_axil_rready     (s_axil_rready),
        .s_axil_rdata      (s_axil_rdata),
        .s_axil_rresp      (s_axil_rresp),
        .irq               (irq),
        .desc_flat         (desc_flat),
        .slot_kill         (slot_kill),
        .slot_busy         (slot_busy),
        .tok_valid         (tok_valid),
        .tok_ready         (tok_ready),
        .tok_data          (tok_data),
        .md_done_valid     (md_done_valid),
        .md_done_tok       (md_done_tok),
        .rc_req_valid      (rc_req_valid),
        .rc_req_stream     (rc_req_stream),
        .rc_req_intra      (rc_req_intra),
        .rc_req_cfg        (rc_req_cfg),
        .rc_req_nmb        (rc_req_nmb),
        .rc_rsp_valid      (rc_rsp_valid),
        .rc_rsp_qp         (rc_rsp_qp),
        .rc_rsp_target     (rc_rsp_target),
        .rc_upd_valid      (rc_upd_valid),
        .rc_upd_stream     (rc_upd_stream),
        .rc_upd_slot       (rc_upd_slot),
        .rc_upd_bits       (rc_upd_bits),
        .rc_upd_intra      (rc_upd_intra),
        .rc_clr_valid      (rc_clr_valid),
        .rc_clr_stream     (rc_clr_stream),
        .rc_frame_start    (rc_frame_start),
        .rc_frame_slot     (rc_frame_slot),
        .fetch_err_valid   (fetch_err_valid),
        .fetch_err_slot    (fetch_err_slot),
        // the slot table takes the three error reports alike, so the free fetch report stands for all
        .dbf_err_valid     (1'b0),
        .dbf_err_slot      ({`GV_SLOT_W{1'b0}}),
        .odma_err_valid    (1'b0),
        .odma_err_slot     ({`GV_SLOT_W{1'b0}}),
        .bsw_done_valid    (bsw_done_valid),
        .bsw_done_slot     (bsw_done_slot),
        .bsw_done_bits     (bsw_done_bits),
        .bsw_done_oversize (bsw_done_oversize),
        .bsw_done_qp_sum   (bsw_done_qp_sum),
        .odma_done_valid   (odma_done_valid),
        .odma_done_slot    (odma_done_slot),
        .odma_done_status  (odma_done_status),
        .odma_done_bytes   (odma_done_bytes),
        .odma_done_offset  (odma_done_offset),
        .dbf_done_valid    (dbf_done_valid),
        .dbf_done_slot     (dbf_done_slot),
        .dbf_done_status   (dbf_done_status),
        .ring_base_flat    (ring_base_flat),
        .ring_size_flat    (ring_size_flat),
        .ring_rd_ptr_flat  (ring_rd_ptr_flat),
        .ring_wr_ptr_flat  (ring_wr_ptr_flat),
        .ring_clear        (ring_clear)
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

`ifdef CHECK_QP_REQUEST
    // RATE-CONTROL REQUEST
    // The request layout holds QP, QP_MIN and QP_MAX in its low 18 bits
    always @(*) begin
        if (reset_seen_reg) begin
            a_req_qp_range: assert ((rc_req_cfg[5:0] <= QP_TOP) && (rc_req_cfg[11:6] <= QP_TOP) &&
                                    (rc_req_cfg[17:12] <= QP_TOP));
        end
    end

    // INDUCTION INVARIANTS
    // A pending commit holds a checked shadow, every active word written is one, and so is the active
    // word last read. A write waits between one and five cycles, and a stopping stream is disabled.
    localparam       C_QP      = 47;
    localparam       ACT_W     = 218 + `GV_MBX_W + `GV_MBY_W + `GV_MBN_W;
    localparam [3:0] E_WR_WAIT = 4'd1;

    function qp_ok;
        input [17:0] fields;
        begin
            qp_ok = (fields[5:0] <= 6'd51) && (fields[11:6] <= 6'd51) && (fields[17:12] <= 6'd51);
        end
    endfunction

    reg act_read_reg;   // the active word has been read since reset

    always @(posedge clk) begin
        if (!u_dut.rst_n) begin
            act_read_reg <= 1'b0;
        end else if (u_dut.u_act_ram.rd_en) begin
            act_read_reg <= 1'b1;
        end
    end

    always @(*) begin
        if (reset_seen_reg) begin
            a_inv_act_read: assert (!act_read_reg || qp_ok(u_dut.act_rd_data[C_QP +: 18]));
            a_inv_wait:     assert ((u_dut.eng_state_reg != E_WR_WAIT) ||
                                    ((u_dut.wait_reg != 3'd0) && (u_dut.wait_reg <= 3'd5)));
        end
    end

    genvar s;
    generate
        for (s = 0; s < NS; s = s + 1) begin : g_stream
            wire [289:0]     shadow = u_dut.g_stream[s].u_stream.u_cfg.shadow_reg;
            wire [ACT_W-1:0] word   = u_dut.u_act_ram.g_flops.mem[s];

            always @(*) begin
                if (reset_seen_reg) begin
                    a_inv_pend:   assert (!u_dut.g_stream[s].u_stream.u_cfg.commit_pend_reg || qp_ok(shadow[C_QP +: 18]));
                    a_inv_active: assert (!u_dut.g_stream[s].u_stream.u_cfg.active_valid_reg || qp_ok(word[C_QP +: 18]));
                    a_inv_stop:   assert (!u_dut.g_stream[s].u_stream.stopping_reg || !u_dut.g_stream[s].u_stream.enable_reg);
                end
            end
        end
    endgenerate
`endif

`ifdef CHECK_QP_SLOTS
    // FRAME SLOTS
    // The rate control's answer is in range, as its own proof asserts
    always @(*) begin
        if (reset_seen_reg && rc_rsp_valid) begin
            assume (rc_rsp_qp <= 6'd51);
        end
    end

    genvar g;
    generate
        for (g = 0; g < NSL; g = g + 1) begin : g_slot
            always @(*) begin
                if (reset_seen_reg) begin
                    a_desc_qp_range: assert (desc_flat[g*`GV_D_W + `GV_D_QP_LSB +: 6] <= QP_TOP);
                end
            end
        end
    endgenerate
`endif

endmodule
