// Handshake, entry rate and bin bound checks bound into gv_bsw_cabac_bins
module gv_bsw_cabac_bins_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        bound_on,      // mode decision applies the bin bound to every candidate
    input wire        in_valid,
    input wire        in_ready,
    input wire        m_valid,
    input wire        m_ready,
    input wire [2:0]  m_kind,
    input wire [8:0]  m_ctx,
    input wire [26:0] m_ctx_rest,
    input wire [15:0] m_bins,
    input wire [3:0]  m_count,
    input wire [15:0] m_tail,
    input wire [4:0]  m_tail_count,
    input wire [3:0]  m_class,
    input wire        m_last,
    input wire        mb_done,
    input wire [11:0] mb_w,
    input wire        sig_valid
);

    default clocking cb @(posedge clk); endclocking

    // RESET AS THE UNIT TOOK IT
    reg rst_sampled_reg;

    always @(posedge clk) begin
        rst_sampled_reg <= rst_n;
    end

    default disable iff (!rst_n || !rst_sampled_reg);

    int failures = 0;     // read by the unit testbench

    localparam KIND_CTX    = 3'd0;
    localparam KIND_BYPASS = 3'd1;
    localparam KIND_TERM   = 3'd2;
    localparam KIND_START  = 3'd3;
    localparam KIND_LEVEL  = 3'd5;
    localparam KIND_QUAD   = 3'd6;

    // HANDSHAKES
    a_hold:     assert property (m_valid && !m_ready |=> m_valid && $stable(m_kind) && $stable(m_ctx) &&
                                 $stable(m_ctx_rest) && $stable(m_bins) && $stable(m_count) && $stable(m_tail) &&
                                 $stable(m_tail_count) && $stable(m_class) && $stable(m_last))
        else begin failures++; $error("%m"); end
    a_kind:     assert property (m_valid |-> m_kind != 3'd4 && m_kind != 3'd7)
        else begin failures++; $error("%m"); end
    a_ctx:      assert property (m_valid && (m_kind == KIND_CTX || m_kind == KIND_LEVEL || m_kind == KIND_QUAD) |->
                                 m_ctx < 9'd276 && m_class <= 4'd11)
        else begin failures++; $error("%m"); end
    a_run:      assert property (m_valid && (m_kind == KIND_CTX || m_kind == KIND_LEVEL || m_kind == KIND_QUAD) |->
                                 m_count <= 4'd3)
        else begin failures++; $error("%m"); end
    a_tail:     assert property (m_valid && m_kind == KIND_LEVEL && m_tail_count != 5'd0 |->
                                 m_bins[m_count] == 1'b0 && m_tail_count <= 5'd16)
        else begin failures++; $error("%m"); end
    a_last:     assert property (m_valid && m_last |-> m_kind == KIND_TERM && m_class == 4'd0)
        else begin failures++; $error("%m"); end
    a_record:   assert property (in_valid && in_ready |-> !m_valid || m_ready)
        else begin failures++; $error("%m"); end

    // ENTRY RATE
    // Inside a macroblock the next entry is there in the cycle after one is taken. A slice
    // start is followed by the coder's initialization, and the last entry by the record gap.
    a_rate:     assert property (m_valid && m_ready && !m_last && m_kind != KIND_START |=> m_valid)
        else begin failures++; $error("%m"); end

    // BIN BOUND AND SIGNATURES
    a_done:     assert property (mb_done |-> m_valid && m_last)
        else begin failures++; $error("%m"); end
    a_bound:    assert property (mb_done && bound_on |-> mb_w <= 12'd640)
        else begin failures++; $error("%m"); end
    a_sig:      assert property (m_valid && m_ready && m_last |-> ##3 sig_valid)
        else begin failures++; $error("%m"); end

    // The signature's own contexts are initialized for 23 cycles after a slice start is taken,
    // as the coder's are, and the coder takes no entry in that time.
    a_start:    assert property (m_valid && m_ready && m_kind == KIND_START |=> !(m_valid && m_ready) [*23])
        else begin failures++; $error("%m"); end

endmodule

bind gv_bsw_cabac_bins gv_bsw_cabac_bins_chk u_gv_bsw_cabac_bins_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .bound_on     (1'b1),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .m_valid      (m_valid),
    .m_ready      (m_ready),
    .m_kind       (m_kind),
    .m_ctx        (m_ctx),
    .m_ctx_rest   (m_ctx_rest),
    .m_bins       (m_bins),
    .m_count      (m_count),
    .m_tail       (m_tail),
    .m_tail_count (m_tail_count),
    .m_class      (m_class),
    .m_last       (m_last),
    .mb_done      (mb_done),
    .mb_w         (mb_w),
    .sig_valid    (sig_valid)
);
