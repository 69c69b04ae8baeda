// CABAC codILow, outstanding bits and the output bit stream
module gv_bsw_cabac_low (
    input  wire         clk,
    input  wire         rst_n,
    output wire         go,

    input  wire         add_valid,
    input  wire [5:0]   add_shift,
    input  wire [52:0]  add_value,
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

    wire [53:0] low_sum = ({45'd0, low_reg} << add_shift) + {1'b0, add_value};

    always @(posedge clk) begin
        if (!rst_n) begin
            low_reg <= 9'd0;
        end else if (go && add_valid) begin
            low_reg <= (add_flush || add_restart) ? 9'd0 : low_sum[8:0];
        end
    end

    reg        top_valid_reg;
    reg [44:0] top_bits_reg;      // carry, then the bits shifted out of the window
    reg [5:0]  top_count_reg;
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
            top_bits_reg    <= low_sum[53:9];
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

    wire        carry = |(top_bits_reg & (45'd1 << top_count_reg));
    wire [43:0] mask  = ~({44{1'b1}} << top_count_reg);
    wire [43:0] chunk = top_bits_reg[43:0] & mask;

    reg [5:0] trailing;
    integer k;
    always @(*) begin
        trailing = 6'd44;
        for (k = 43; k >= 0; k = k - 1) begin
            if (!chunk[k]) begin
                trailing = k[5:0];
            end
        end
    end

    // Bits that are all ones join the run, unless a carry turns the run into zeros. Then every bit
    // but the last of those zeros is final, and that zero is the new pending bit.
    wire all_ones = (trailing >= top_count_reg);
    wire hold     = all_ones && (!carry || pend_ones_reg == 16'd0) && !top_flush_reg;
    wire settle   = all_ones && carry && pend_ones_reg != 16'd0 && !top_flush_reg;

    // Segment: the pending bit, a run of bits, then up to 43 tail bits
    wire        seg_head  = pend_bit_reg | carry;
    wire        seg_first = first_reg;
    wire [15:0] seg_run   = settle ? pend_ones_reg - 16'd1 : pend_ones_reg;
    wire [5:0]  seg_tail_len = top_flush_reg ? top_count_reg + 6'd2 :
                               settle ? 6'd0 : top_count_reg - trailing - 6'd1;
    wire [45:0] seg_tail  = top_flush_reg ? {chunk, top_low8_reg, 1'b1} :
                            settle ? 46'd0 : {2'b00, chunk >> (trailing + 6'd1)};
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
                pend_ones_reg <= pend_ones_reg + {10'd0, top_count_reg};
            end else begin
                pend_bit_reg  <= 1'b0;
                pend_ones_reg <= settle ? {10'd0, top_count_reg} : {10'd0, trailing};
                first_reg     <= 1'b0;
            end
        end
    end

    assign carry_in    = go && top_valid_reg && !top_restart_reg && carry;
    assign outstanding = pend_ones_reg;
    assign pending_bit = pend_bit_reg;
    assign first_bit   = first_reg;

    // OUTPUT SEGMENT
    // A transfer takes at most 32 bits of the run. The segment's last transfer takes the rest of the
    // run and the tail, unless they come to more than 63 bits with the pending bit, which only a
    // level's bypass tail can bring about. The run then goes first, and the tail one cycle later.
    reg        out_valid_reg;
    reg        out_head_valid_reg;
    reg        out_head_reg;
    reg [15:0] out_run_reg;
    reg        out_run_bit_reg;
    reg [45:0] out_tail_reg;
    reg [5:0]  out_tail_len_reg;
    reg        out_end_reg;
    reg        out_final_reg;

    wire out_short = (out_run_reg <= 16'd32);
    wire out_empty = seg_first && (seg_run == 16'd0) && (seg_tail_len == 6'd0);

    wire [6:0]  seg_fill   = {6'd0, !seg_first} + {1'b0, seg_run[5:0]} + {1'b0, seg_tail_len};
    wire        seg_final  = (seg_run <= 16'd32) && (seg_fill <= 7'd63);
    wire [5:0]  run_now    = out_short ? out_run_reg[5:0] : 6'd32;
    wire [15:0] rest_run   = out_run_reg - {10'd0, run_now};
    wire [6:0]  rest_fill  = {1'b0, rest_run[5:0]} + {1'b0, out_tail_len_reg};
    wire        rest_final = (rest_run <= 16'd32) && (rest_fill <= 7'd63);

    assign go = !out_valid_reg || (m_ready && out_final_reg);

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
            out_final_reg      <= seg_final;
        end else if (m_ready) begin
            out_head_valid_reg <= 1'b0;
            out_run_reg        <= rest_run;
            out_final_reg      <= rest_final;
        end
    end

    // TRANSFER
    wire [5:0]  tail_now = out_final_reg ? out_tail_len_reg : 6'd0;
    wire [63:0] run_ones = out_run_bit_reg ? ~(64'hffffffffffffffff << run_now) : 64'd0;
    wire [63:0] tail     = out_final_reg ? {18'd0, out_tail_reg} : 64'd0;
    wire [63:0] head     = out_head_valid_reg ? ({63'd0, out_head_reg} << (run_now + tail_now)) : 64'd0;

    assign m_valid = out_valid_reg;
    assign m_bits  = head | (run_ones << tail_now) | tail;
    assign m_len   = {6'd0, out_head_valid_reg} + {1'b0, run_now} + {1'b0, tail_now};
    assign m_end   = out_end_reg && out_final_reg;
    assign busy    = top_valid_reg || out_valid_reg;

endmodule
