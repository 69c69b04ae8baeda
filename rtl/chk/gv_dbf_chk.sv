// Write-client and completion checks bound into gv_dbf
`include "gv_defs.vh"

module gv_dbf_chk (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     m_awvalid,
    input wire                     m_awready,
    input wire                     m_awgrant,
    input wire [`GV_ADDR_W-1:0]    m_awaddr,
    input wire [7:0]               m_awlen,
    input wire                     m_wvalid,
    input wire                     m_wready,
    input wire [127:0]             m_wdata,
    input wire [15:0]              m_wstrb,
    input wire                     m_wlast,
    input wire                     m_bvalid,
    input wire                     m_bready,
    input wire [1:0]               m_bresp,
    input wire                     err_valid,
    input wire                     done_valid,
    input wire [3:0]               done_status,
    input wire                     in_ready,
    input wire                     in_release,
    input wire [2:0]               work_writers,   // loads, line-buffer rows, filtered lines
    input wire [1:0]               work_readers    // filter, output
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

    // BEATS OF THE BURST
    // Beats go only while the address is granted or taken, and never into the next burst.
    reg aw_taken_reg;
    reg w_finished_reg;

    wire aw_taken_next   = aw_taken_reg || (m_awvalid && m_awready);
    wire w_finished_next = w_finished_reg || (m_wvalid && m_wready && m_wlast);

    always @(posedge clk) begin
        if (!rst_n || (aw_taken_next && w_finished_next)) begin
            aw_taken_reg   <= 1'b0;
            w_finished_reg <= 1'b0;
        end else begin
            aw_taken_reg   <= aw_taken_next;
            w_finished_reg <= w_finished_next;
        end
    end

    // an address of a killed frame is taken back only while the arbiter does not present it
    a_aw_stable:  assert property (m_awvalid && !m_awready |=> m_awvalid ? ($stable(m_awaddr) && $stable(m_awlen))
                                                                         : !$past(m_awgrant));
    a_aw_format:  assert property (m_awvalid |-> m_awlen == 8'd3 && m_awaddr[5:0] == 6'd0);
    a_w_stable:   assert property (m_wvalid && !m_wready |=> m_wvalid && $stable(m_wdata) && $stable(m_wstrb)
                                   && $stable(m_wlast));
    a_w_granted:  assert property (m_wvalid |-> !w_finished_reg && (aw_taken_reg || (m_awvalid && m_awgrant)));
    a_aw_hold:    assert property (m_awvalid && m_awgrant && !m_awready |=> m_awvalid);
    a_b_ready:    assert property (m_bvalid |-> m_bready);
    a_err_report: assert property (m_bvalid && m_bready && m_bresp[1] |=> err_valid);
    a_status:     assert property (done_valid |-> done_status == `GV_ST_DONE || done_status == `GV_ST_BUS_ERROR);
    a_release:    assert property (in_release |-> !in_ready);

    // LUMA WORKING ARRAY
    // Each bank has one write and one read port
    a_work_write: assert property ($onehot0(work_writers));
    a_work_read:  assert property ($onehot0(work_readers));

endmodule

bind gv_dbf gv_dbf_chk u_gv_dbf_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .m_awvalid   (m_awvalid),
    .m_awready   (m_awready),
    .m_awgrant   (m_awgrant),
    .m_awaddr    (m_awaddr),
    .m_awlen     (m_awlen),
    .m_wvalid    (m_wvalid),
    .m_wready    (m_wready),
    .m_wdata     (m_wdata),
    .m_wstrb     (m_wstrb),
    .m_wlast     (m_wlast),
    .m_bvalid    (m_bvalid),
    .m_bready    (m_bready),
    .m_bresp     (m_bresp),
    .err_valid   (err_valid),
    .done_valid  (done_valid),
    .done_status (done_status),
    .in_ready     (in_ready),
    .in_release   (in_release),
    .work_writers ({ld_luma, lb_luma, f_luma}),
    .work_readers ({filt_rd, out_rd})
);
