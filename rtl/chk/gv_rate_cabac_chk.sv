// Handshake, state range, order and count checks bound into gv_rate_cabac
module gv_rate_cabac_chk #(
    parameter TAG_W = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_valid,
    input wire             s_ready,
    input wire [TAG_W-1:0] s_tag,
    input wire [2:0]       s_cat,
    input wire [255:0]     s_levels,
    input wire             s_cbf_a,
    input wire             s_cbf_b,
    input wire             s_coded,
    input wire             s_chain,
    input wire [307:0]     s_states,
    input wire [31:0]      s_sig,
    input wire             m_valid,
    input wire [19:0]      m_rate,
    input wire [307:0]     m_states,
    input wire [8:0]       m_ctx_bins,
    input wire [8:0]       m_bypass_bins,
    input wire [7:0]       m_entries,
    input wire             c_valid,
    input wire             c_first,
    input wire             c_last,
    input wire [2:0]       c_count,
    input wire [55:0]      c_words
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

    localparam IN_FLIGHT_MAX = 8;     // input, two scan stages, the state stage, three sum stages and the result
    localparam SILENCE_MAX   = 90;    // 72 state cycles of the longest block and the stages around them

    // CONTEXTS OF A CATEGORY BY SLOT GROUP
    function automatic int sig_slots(input [2:0] cat);
        case (cat)
            3'd1, 3'd4: return 14;
            3'd3:       return 3;
            default:    return 15;
        endcase
    endfunction

    function automatic bit states_ok(input [2:0] cat, input [307:0] states);
        for (int s = 0; s < 44; s++) begin
            bit used;
            if (s < 4) used = 1;
            else if (s < 19) used = s - 4 < sig_slots(cat);
            else if (s < 34) used = s - 19 < sig_slots(cat);
            else used = s - 34 < (cat == 3'd3 ? 9 : 10);
            if (used && states[7*s+1 +: 6] > 6'd62) return 0;
        end
        return 1;
    endfunction

    // levels a held block must leave at zero
    function automatic bit held_ok(input [2:0] cat, input [255:0] levels);
        for (int i = 0; i < 16; i++) begin
            bit used;
            case (cat)
                3'd1, 3'd4: used = i != 0;
                3'd3:       used = i < 4;
                default:    used = 1;
            endcase
            if (used && levels[16*i +: 16] != 16'd0) return 0;
        end
        return 1;
    endfunction

    // HANDSHAKE AND INPUTS
    a_in_hold:   assert property (s_valid && !s_ready |=> s_valid && $stable(s_tag) && $stable(s_cat) &&
                                  $stable(s_levels) && $stable(s_cbf_a) && $stable(s_cbf_b) && $stable(s_coded) &&
                                  $stable(s_chain) && $stable(s_states) && $stable(s_sig))
        else begin failures++; $error("%m"); end
    a_in_cat:    assert property (s_valid |-> s_cat <= 3'd4)
        else begin failures++; $error("%m"); end
    a_in_states: assert property (s_valid && !s_chain |-> states_ok(s_cat, s_states))
        else begin failures++; $error("%m"); end
    a_in_held:   assert property (s_valid && !s_coded |-> held_ok(s_cat, s_levels))
        else begin failures++; $error("%m"); end

    // A chained block continues the category of the block before it
    reg       taken_reg;
    reg [2:0] cat_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            taken_reg <= 1'b0;
        end else if (s_valid && s_ready) begin
            taken_reg <= 1'b1;
            cat_reg   <= s_cat;
        end
    end

    a_in_chain:  assert property (s_valid && s_chain |-> taken_reg && s_cat == cat_reg)
        else begin failures++; $error("%m"); end

    // STATE STAGE
    reg open_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            open_reg <= 1'b0;
        end else if (c_valid) begin
            open_reg <= !c_last;
        end
    end

    a_bins_count: assert property (c_valid |-> c_count <= 3'd4)
        else begin failures++; $error("%m"); end
    a_bins_empty: assert property (c_valid && c_count == 3'd0 |-> c_first && c_last)
        else begin failures++; $error("%m"); end
    a_bins_order: assert property (c_valid |-> c_first == !open_reg)
        else begin failures++; $error("%m"); end
    a_bins_state: assert property (c_valid |-> (c_count < 3'd1 || c_words[7:2] <= 6'd62) &&
                                   (c_count < 3'd2 || c_words[21:16] <= 6'd62) &&
                                   (c_count < 3'd3 || c_words[35:30] <= 6'd62) &&
                                   (c_count < 3'd4 || c_words[49:44] <= 6'd62))
        else begin failures++; $error("%m"); end

    // RESULTS
    a_out_counts: assert property (m_valid |-> m_ctx_bins <= 9'd255 && m_bypass_bins <= 9'd480 && m_entries <= 8'd105 &&
                                   {m_entries, 2'b00} >= {1'b0, m_ctx_bins} &&
                                   {2'b00, m_entries} <= {1'b0, m_ctx_bins} + {1'b0, m_bypass_bins} &&
                                   (m_ctx_bins == 9'd0) == (m_entries == 8'd0) &&
                                   (m_ctx_bins == 9'd0) == (m_rate == 20'd0))
        else begin failures++; $error("%m"); end
    // every context-coded bin costs 7 to 1,469 and every bypass bin 256
    a_out_rate:   assert property (m_valid |-> 32'(m_rate) >= 32'(m_bypass_bins) * 256 + 32'(m_ctx_bins) * 7 &&
                                   32'(m_rate) <= 32'(m_bypass_bins) * 256 + 32'(m_ctx_bins) * 1469)
        else begin failures++; $error("%m"); end

    // The states a block gives back are those of the block it was given
    reg [2:0] out_cat_reg [0:IN_FLIGHT_MAX];
    int       in_flight = 0;
    int       silence = 0;

    always @(posedge clk) begin
        if (!rst_n) begin
            in_flight = 0;
            silence   = 0;
        end else begin
            if (m_valid) begin
                for (int i = 0; i < IN_FLIGHT_MAX; i++) begin
                    out_cat_reg[i] <= out_cat_reg[i+1];
                end
            end
            if (s_valid && s_ready) begin
                out_cat_reg[in_flight - (m_valid ? 1 : 0)] <= s_cat;
            end
            in_flight = in_flight + (s_valid && s_ready ? 1 : 0) - (m_valid ? 1 : 0);
            silence   = (m_valid || in_flight == 0) ? 0 : silence + 1;
        end
    end

    a_out_states:  assert property (m_valid |-> states_ok(out_cat_reg[0], m_states))
        else begin failures++; $error("%m"); end
    a_out_owed:    assert property (m_valid |-> in_flight > 0)
        else begin failures++; $error("%m"); end
    a_in_flight:   assert property (in_flight <= IN_FLIGHT_MAX)
        else begin failures++; $error("%m"); end
    a_progress:    assert property (silence <= SILENCE_MAX)
        else begin failures++; $error("%m"); end

endmodule

bind gv_rate_cabac gv_rate_cabac_chk #(
    .TAG_W (TAG_W)
) u_gv_rate_cabac_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_valid       (s_valid),
    .s_ready       (s_ready),
    .s_tag         (s_tag),
    .s_cat         (s_cat),
    .s_levels      (s_levels),
    .s_cbf_a       (s_cbf_a),
    .s_cbf_b       (s_cbf_b),
    .s_coded       (s_coded),
    .s_chain       (s_chain),
    .s_states      (s_states),
    .s_sig         (s_sig),
    .m_valid       (m_valid),
    .m_rate        (m_rate),
    .m_states      (m_states),
    .m_ctx_bins    (m_ctx_bins),
    .m_bypass_bins (m_bypass_bins),
    .m_entries     (m_entries),
    .c_valid       (c_valid),
    .c_first       (c_first),
    .c_last        (c_last),
    .c_count       (c_count),
    .c_words       (c_words)
);
