// Handshake, range, outstanding bit and bin count checks bound into gv_bsw_cabac
module gv_bsw_cabac_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        s_valid,
    input wire        s_ready,
    input wire [2:0]  s_kind,
    input wire [8:0]  s_ctx,
    input wire [26:0] s_ctx_rest,
    input wire [15:0] s_bins,
    input wire [3:0]  s_count,
    input wire [15:0] s_tail,
    input wire [4:0]  s_tail_count,
    input wire [5:0]  s_qp,
    input wire [1:0]  s_table,
    input wire        m_valid,
    input wire        m_ready,
    input wire [63:0] m_bits,
    input wire [6:0]  m_len,
    input wire        m_end,
    input wire        busy,
    input wire        go,
    input wire        init_busy,
    input wire [3:0]  wr_en,
    input wire [35:0] wr_ctx,
    input wire [27:0] wr_state,
    input wire        step_valid,
    input wire [1:0]  step_kind,
    input wire [3:0]  step_used,
    input wire [4:0]  step_tail,
    input wire [8:0]  range,
    input wire [15:0] outstanding,
    input wire        pending_bit,
    input wire        first_bit,
    input wire        carry_in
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

    int failures = 0;     // read by the unit testbench

    localparam KIND_CTX    = 3'd0;
    localparam KIND_BYPASS = 3'd1;
    localparam KIND_TERM   = 3'd2;
    localparam KIND_START  = 3'd3;
    localparam KIND_PAIR   = 3'd4;
    localparam KIND_LEVEL  = 3'd5;
    localparam KIND_QUAD   = 3'd6;

    localparam STEP_TERM   = 2'd2;
    localparam STEP_START  = 2'd3;

    // HANDSHAKES
    a_in_hold:   assert property (s_valid && !s_ready |=> s_valid && $stable(s_kind) && $stable(s_ctx) && $stable(s_ctx_rest) &&
                                  $stable(s_bins) && $stable(s_count) && $stable(s_tail) && $stable(s_tail_count) &&
                                  $stable(s_qp) && $stable(s_table))
        else begin failures++; $error("%m"); end
    a_in_kind:   assert property (s_valid |-> s_kind <= KIND_QUAD)
        else begin failures++; $error("%m"); end
    a_in_ctx:    assert property (s_valid && (s_kind == KIND_CTX || s_kind >= KIND_PAIR) |-> s_ctx < 9'd276)
        else begin failures++; $error("%m"); end
    a_in_rest:   assert property (s_valid && (s_kind == KIND_PAIR || (s_kind == KIND_LEVEL && s_count != 4'd0)) |->
                                  s_ctx_rest[8:0] < 9'd276)
        else begin failures++; $error("%m"); end
    a_in_quad:   assert property (s_valid && s_kind == KIND_QUAD |-> s_count <= 4'd3 &&
                                  (s_count < 4'd1 || s_ctx_rest[8:0] < 9'd276) &&
                                  (s_count < 4'd2 || s_ctx_rest[17:9] < 9'd276) &&
                                  (s_count < 4'd3 || s_ctx_rest[26:18] < 9'd276))
        else begin failures++; $error("%m"); end

    // A level holds up to four prefix bins, and a tail only after a prefix that ends with a 0
    a_level:     assert property (s_valid && s_kind == KIND_LEVEL |-> s_count <= 4'd3 && s_tail_count <= 5'd16)
        else begin failures++; $error("%m"); end
    a_level_end: assert property (s_valid && s_kind == KIND_LEVEL && s_tail_count != 5'd0 |-> !s_bins[s_count[1:0]])
        else begin failures++; $error("%m"); end
    a_out_hold:  assert property (m_valid && !m_ready |=> m_valid && $stable(m_bits) && $stable(m_len) &&
                                  $stable(m_end))
        else begin failures++; $error("%m"); end
    a_out_len:   assert property (m_valid |-> m_len != 7'd0 && m_len <= 7'd63 && (m_bits >> m_len) == 64'd0)
        else begin failures++; $error("%m"); end

    // CODER INVARIANTS
    a_range:     assert property (range >= 9'd256 && range <= 9'd510)
        else begin failures++; $error("%m"); end
    a_pending:   assert property (outstanding < 16'hffc0)
        else begin failures++; $error("%m"); end
    // A carry reaches only a pending zero, and never the bit a new engine drops
    a_carry:     assert property (carry_in |-> !pending_bit && !first_bit)
        else begin failures++; $error("%m"); end
    // Each write port writes a state up to 62, and no two of them one context
    function automatic bit writes_ok(input [3:0] enable, input [35:0] ctx, input [27:0] state);
        for (int p = 0; p < 4; p++) begin
            if (enable[p] && state[7*p +: 6] > 6'd62) return 0;
            for (int r = p + 1; r < 4; r++) begin
                if (enable[p] && enable[r] && ctx[9*p +: 9] == ctx[9*r +: 9]) return 0;
            end
        end
        return 1;
    endfunction

    a_state:     assert property (writes_ok(wr_en, wr_ctx, wr_state))
        else begin failures++; $error("%m"); end
    a_init_port: assert property (!(init_busy && wr_en != 4'b0000))
        else begin failures++; $error("%m"); end

    // A SLICE START FIRST, AND THEN ONLY ON A FLUSHED ENGINE
    reg open_reg;
    reg started_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            open_reg    <= 1'b0;
            started_reg <= 1'b0;
        end else if (s_valid && s_ready) begin
            open_reg    <= !(s_kind == KIND_START || (s_kind == KIND_TERM && s_bins[0]));
            started_reg <= started_reg || (s_kind == KIND_START);
        end
    end

    a_start:     assert property (s_valid && s_kind == KIND_START |-> !open_reg)
        else begin failures++; $error("%m"); end
    a_started:   assert property (s_valid && s_kind != KIND_START |-> started_reg)
        else begin failures++; $error("%m"); end

    // BUSY
    // An idle coder stays idle until it takes a step of an entry, and sends nothing meanwhile.
    a_idle:      assert property (!busy && !(s_valid && go) |=> !busy)
        else begin failures++; $error("%m"); end
    a_idle_out:  assert property (!busy |-> !m_valid)
        else begin failures++; $error("%m"); end

    // NO BIN LOST
    // Every bin taken reaches the range stage, and none is left once the coder is idle. An entry
    // is taken with its last step, so up to 12 of its bins are coded before it is counted.
    longint taken_reg;
    longint coded_reg;

    function automatic int entry_bins(input [2:0] kind, input [3:0] count, input [4:0] tail);
        case (kind)
            KIND_START: return 0;
            KIND_TERM:  return 1;
            KIND_PAIR:  return 2;
            KIND_LEVEL: return int'(count) + 1 + int'(tail);
            KIND_QUAD:  return int'(count[1:0]) + 1;
            default:    return int'(count) + 1;
        endcase
    endfunction

    function automatic int step_bins(input [1:0] kind, input [3:0] used, input [4:0] tail);
        case (kind)
            STEP_START: return 0;
            STEP_TERM:  return 1;
            default:    return int'(used[0]) + int'(used[1]) + int'(used[2]) + int'(used[3]) + int'(tail);
        endcase
    endfunction

    always @(posedge clk) begin
        if (!rst_n) begin
            taken_reg <= 0;
            coded_reg <= 0;
        end else begin
            if (s_valid && s_ready) begin
                taken_reg <= taken_reg + entry_bins(s_kind, s_count, s_tail_count);
            end
            if (go && step_valid) begin
                coded_reg <= coded_reg + step_bins(step_kind, step_used, step_tail);
            end
        end
    end

    a_bins_order: assert property (coded_reg <= taken_reg + 12)
        else begin failures++; $error("%m"); end
    a_bins_idle:  assert property (!busy && !s_valid |-> coded_reg == taken_reg)
        else begin failures++; $error("%m"); end

endmodule

bind gv_bsw_cabac gv_bsw_cabac_chk u_gv_bsw_cabac_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_valid     (s_valid),
    .s_ready     (s_ready),
    .s_kind      (s_kind),
    .s_ctx       (s_ctx),
    .s_ctx_rest  (s_ctx_rest),
    .s_bins      (s_bins),
    .s_count     (s_count),
    .s_tail      (s_tail),
    .s_tail_count (s_tail_count),
    .s_qp        (s_qp),
    .s_table     (s_table),
    .m_valid     (m_valid),
    .m_ready     (m_ready),
    .m_bits      (m_bits),
    .m_len       (m_len),
    .m_end       (m_end),
    .busy        (busy),
    .go          (go),
    .init_busy   (init_busy),
    .wr_en       (wr_en),
    .wr_ctx      (wr_ctx),
    .wr_state    (wr_state),
    .step_valid  (step_valid),
    .step_kind   (step_kind),
    .step_used   (step_used),
    .step_tail   (step_tail),
    .range       (range),
    .outstanding (outstanding),
    .pending_bit (pending_bit),
    .first_bit   (first_bit),
    .carry_in    (carry_in)
);
