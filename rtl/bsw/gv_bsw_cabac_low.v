// CABAC codILow, outstanding bits and the output bit stream
module gv_bsw_cabac_low (
    input  wire         clk,
    input  wire         rst_n,
    output wire         go,

    input  wire         add_valid,
    input  wire [4:0]   add_shift,
    input  wire [36:0]  add_value,
    input  wire         add_flush,
    input  wire         add_restart,

    output wire         m_valid,
    input  wire         m_ready,
    output wire [63:0]  m_bits,      // first bit most significant, right-aligned
    output wire [6:0]   m_len,       // 1 to 63
    output wire         m_end,       // the last bit of a flush

    output wire [15:0]  outstanding,
    output wire         pending_bit,
    output wire         first_bit,
    output wire         carry_in,     // a carry out of the window this cycle
    output wire         busy
);

    // The code value is kept as codILow below bit 9 (low_reg) and, from bit 9 up, the bits not yet
    // sent: a pending bit and the run of ones after it, which a carry turns into a one and zeros.
    // The pending bit of a new engine is the bit that the standard's firstBitFlag drops.

    // LOW WINDOW
    reg [8:0] low_reg;

    wire [37:0] low_sum = ({29'd0, low_reg} << add_shift) + {1'b0, add_value};

    always @(posedge clk) begin
        if (!rst_n) begin
            low_reg <= 9'd0;
        end else if (go && add_valid) begin
            low_reg <= (add_flush || add_restart) ? 9'd0 : low_sum[8:0];
        end
    end

    reg        top_valid_reg;
    reg [28:0] top_bits_reg;      // carry, then the bits shifted out of the window
    reg [4:0]  top_count_reg;
    reg        top_flush_reg;
    reg        top_restart_reg;
    reg        top_low8_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            top_valid_reg <= 1'b0;
        end else if (go) begin
            top_valid_reg <= add_valid;
        end
    end

    always @(posedge clk) begin
        if (go) begin
            top_bits_reg    <= low_sum[37:9];
            top_count_reg   <= add_shift;
            top_flush_reg   <= add_flush;
            top_restart_reg <= add_restart;
            top_low8_reg    <= low_sum[8];
        end
    end

    // PENDING BITS
    reg        pend_bit_reg;
    reg [15:0] pend_ones_reg;
    reg        first_reg;

    wire        carry = |(top_bits_reg & (29'd1 << top_count_reg));
    wire [27:0] mask  = ~(28'hfffffff << top_count_reg);
    wire [27:0] chunk = top_bits_reg[27:0] & mask;

    reg [4:0] trailing;
    integer k;
    always @(*) begin
        trailing = 5'd28;
        for (k = 27; k >= 0; k = k - 1) begin
            if (!chunk[k]) begin
                trailing = k[4:0];
            end
        end
    end

    // Bits that are all ones join the run, unless a carry turns the run into zeros. Then every bit
    // but the last of those zeros is final, and that zero is the new pending bit.
    wire all_ones = (trailing >= top_count_reg);
    wire hold     = all_ones && (!carry || pend_ones_reg == 16'd0) && !top_flush_reg;
    wire settle   = all_ones && carry && pend_ones_reg != 16'd0 && !top_flush_reg;

    // Segment: the pending bit, a run of bits, then up to 30 tail bits
    wire        seg_head  = pend_bit_reg | carry;
    wire        seg_first = first_reg;
    wire [15:0] seg_run   = settle ? pend_ones_reg - 16'd1 : pend_ones_reg;
    wire [4:0]  seg_tail_len = top_flush_reg ? top_count_reg + 5'd2 :
                               settle ? 5'd0 : top_count_reg - trailing - 5'd1;
    wire [29:0] seg_tail  = top_flush_reg ? {chunk, top_low8_reg, 1'b1} :
                            settle ? 30'd0 : {2'b00, chunk >> (trailing + 5'd1)};
    wire        seg_some  = top_valid_reg && !top_restart_reg && !hold;

    always @(posedge clk) begin
        if (!rst_n) begin
            pend_bit_reg  <= 1'b0;
            pend_ones_reg <= 16'd0;
            first_reg     <= 1'b1;
        end else if (go && top_valid_reg) begin
            if (top_restart_reg || top_flush_reg) begin
                pend_bit_reg  <= 1'b0;
                pend_ones_reg <= 16'd0;
                first_reg     <= 1'b1;
            end else if (hold) begin
                pend_bit_reg  <= pend_bit_reg | carry;
                pend_ones_reg <= pend_ones_reg + {11'd0, top_count_reg};
            end else begin
                pend_bit_reg  <= 1'b0;
                pend_ones_reg <= settle ? {11'd0, top_count_reg} : {11'd0, trailing};
                first_reg     <= 1'b0;
            end
        end
    end

    assign carry_in    = go && top_valid_reg && !top_restart_reg && carry;
    assign outstanding = pend_ones_reg;
    assign pending_bit = pend_bit_reg;
    assign first_bit   = first_reg;

    // OUTPUT SEGMENT
    reg        out_valid_reg;
    reg        out_head_valid_reg;
    reg        out_head_reg;
    reg [15:0] out_run_reg;
    reg        out_run_bit_reg;
    reg [29:0] out_tail_reg;
    reg [4:0]  out_tail_len_reg;
    reg        out_end_reg;

    wire out_final = (out_run_reg <= 16'd32);
    wire out_empty = seg_first && (seg_run == 16'd0) && (seg_tail_len == 5'd0);

    assign go = !out_valid_reg || (m_ready && out_final);

    always @(posedge clk) begin
        if (!rst_n) begin
            out_valid_reg <= 1'b0;
        end else if (go) begin
            out_valid_reg <= seg_some && !out_empty;
        end
    end

    always @(posedge clk) begin
        if (go) begin
            out_head_valid_reg <= !seg_first;
            out_head_reg       <= seg_head;
            out_run_reg        <= seg_run;
            out_run_bit_reg    <= !carry;
            out_tail_reg       <= seg_tail;
            out_tail_len_reg   <= seg_tail_len;
            out_end_reg        <= top_flush_reg;
        end else if (m_ready) begin
            out_head_valid_reg <= 1'b0;
            out_run_reg        <= out_run_reg - 16'd32;
        end
    end

    // TRANSFER
    wire [5:0]  run_now  = out_final ? out_run_reg[5:0] : 6'd32;
    wire [4:0]  tail_now = out_final ? out_tail_len_reg : 5'd0;
    wire [63:0] run_ones = out_run_bit_reg ? ~(64'hffffffffffffffff << run_now) : 64'd0;
    wire [63:0] tail     = out_final ? {34'd0, out_tail_reg} : 64'd0;
    wire [63:0] head     = out_head_valid_reg ? ({63'd0, out_head_reg} << (run_now + tail_now)) : 64'd0;

    assign m_valid = out_valid_reg;
    assign m_bits  = head | (run_ones << tail_now) | tail;
    assign m_len   = {6'd0, out_head_valid_reg} + {1'b0, run_now} + {2'd0, tail_now};
    assign m_end   = out_end_reg && out_final;
    assign busy    = top_valid_reg || out_valid_reg;

endmodule
