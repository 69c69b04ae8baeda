// Read-channel, hand-off and slot bookkeeping checks bound into gv_fetch
`include "gv_defs.vh"

module gv_fetch_chk (
    input wire                          clk,
    input wire                          rst_n,
    input wire [`GV_NUM_SLOTS-1:0]      slot_kill,
    input wire                          m_axi_arvalid,
    input wire                          m_axi_arready,
    input wire [`GV_AXI_ID_W-1:0]       m_axi_arid,
    input wire [`GV_ADDR_W-1:0]         m_axi_araddr,
    input wire [7:0]                    m_axi_arlen,
    input wire [2:0]                    m_axi_arsize,
    input wire [1:0]                    m_axi_arburst,
    input wire                          m_axi_rvalid,
    input wire                          m_axi_rlast,
    input wire                          out_valid,
    input wire                          out_ready,
    input wire [`GV_TOK_W-1:0]          out_tok,
    input wire [`GV_SRC_SLOT_W-1:0]     out_src_slot,
    input wire                          src_release,
    input wire                          rel_found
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

    reg [5:0] reads_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            reads_reg <= 6'd0;
        end else begin
            reads_reg <= reads_reg + {5'd0, m_axi_arvalid && m_axi_arready} - {5'd0, m_axi_rvalid && m_axi_rlast};
        end
    end

    wire [`GV_SLOT_W-1:0] out_slot = out_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];

    a_ar_stable:   assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_araddr)
                                    && $stable(m_axi_arid) && $stable(m_axi_arlen));
    a_ar_format:   assert property (m_axi_arvalid |-> m_axi_arsize == 3'b100 && m_axi_arburst == 2'b01
                                    && m_axi_arlen <= 8'd3 && m_axi_araddr[5:0] == 6'd0);
    a_ar_id:       assert property (m_axi_arvalid |-> m_axi_arid == `GV_ARID_SRC || m_axi_arid == `GV_ARID_REF);
    a_outstanding: assert property (reads_reg <= 6'd16);
    a_out_stable:  assert property (out_valid && !out_ready && !slot_kill[out_slot] ##1 !slot_kill[out_slot]
                                    |-> out_valid && $stable(out_tok) && $stable(out_src_slot));
    a_release:     assert property (src_release |-> rel_found);
    a_out_live:    assert property (out_valid |-> !slot_kill[out_slot]);

endmodule

bind gv_fetch gv_fetch_chk u_gv_fetch_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot_kill     (slot_kill),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rlast   (m_axi_rlast),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_tok       (out_tok),
    .out_src_slot  (out_src_slot),
    .src_release   (src_release),
    .rel_found     (rel_found)
);
