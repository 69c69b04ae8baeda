// Context states of the CABAC rate lane, up to four bins of one block a cycle
module gv_rate_cabac_seq #(
    parameter TAG_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,

    // BLOCK FROM THE SCAN
    input  wire             take,
    output wire             free,        // a block can be taken this cycle
    input  wire [TAG_W-1:0] in_tag,
    input  wire [2:0]       in_cat,
    input  wire             in_chain,    // start from the states and signature of the previous block
    input  wire [44*7-1:0]  in_states,
    input  wire [31:0]      in_sig,
    input  wire [31*7-1:0]  in_list,
    input  wire [4:0]       in_list_count,
    input  wire [16*11-1:0] in_levels,
    input  wire [4:0]       in_level_count,
    input  wire [8:0]       in_ctx_bins,
    input  wire [8:0]       in_bypass_bins,
    input  wire [7:0]       in_entries,

    // BINS OF ONE CYCLE, {slot, state before, bin} each
    output reg              c_valid,
    output reg              c_first,
    output reg              c_last,
    output reg  [2:0]       c_count,
    output reg  [4*14-1:0]  c_words,
    output reg  [2:0]       c_cat,
    output reg              c_chain,
    output reg  [31:0]      c_sig,
    output reg  [8:0]       c_bypass_bins,
    output reg  [TAG_W-1:0] c_tag,       // last cycle of a block only
    output reg  [44*7-1:0]  c_states,
    output reg  [8:0]       c_ctx_bins,
    output reg  [7:0]       c_entries
);

    localparam [5:0] SLOT_LEVEL_A = 6'd34;
    localparam [5:0] SLOT_LEVEL_B = 6'd39;

    integer k;

    // BLOCK REGISTERS
    reg             busy_reg;
    reg             first_reg;
    reg [2:0]       cat_reg;
    reg             chain_reg;
    reg [31:0]      sig_reg;
    reg [TAG_W-1:0] tag_reg;
    reg [8:0]       ctx_bins_reg;
    reg [8:0]       bypass_bins_reg;
    reg [7:0]       entries_reg;
    reg [44*7-1:0]  states_reg;
    reg [31*7-1:0]  list_reg;
    reg [4:0]       list_left_reg;
    reg [16*11-1:0] levels_reg;
    reg [4:0]       levels_left_reg;
    reg [3:0]       done_reg;          // bins of the head level already coded

    // SIGNIFICANCE MAP CHUNK
    wire [6:0] head_state [0:3];
    wire [6:0] head_next [0:3];
    reg  [5:0] head_slot [0:3];
    reg        head_bin [0:3];
    wire       list_phase = list_left_reg != 5'd0;
    wire [2:0] list_take  = (list_left_reg >= 5'd4) ? 3'd4 : list_left_reg[2:0];

    // A list slot has six bits, so the states are read as 64 slots
    wire [64*7-1:0] states_wide = {{20*7{1'b0}}, states_reg};

    genvar g;
    generate
        for (g = 0; g < 4; g = g + 1) begin : g_head
            always @(*) begin
                head_slot[g] = list_reg[7*g+1 +: 6];
                head_bin[g]  = list_reg[7*g];
            end

            assign head_state[g] = states_wide[7*head_slot[g] +: 7];

            gv_rate_cabac_step u_step (
                .state (head_state[g]),
                .bin   (head_bin[g]),
                .next  (head_next[g])
            );
        end
    endgenerate

    // LEVEL CHUNK
    wire [2:0] inc_a      = levels_reg[10:8];
    wire [2:0] inc_b      = levels_reg[7:5];
    wire [3:0] level_bins = levels_reg[4:1];
    wire       level_zero = levels_reg[0];
    wire [3:0] remaining  = level_bins - done_reg;
    wire       level_end  = remaining <= 4'd4;
    wire       level_head = done_reg == 4'd0;
    wire [2:0] level_take = level_end ? remaining[2:0] : 3'd4;
    wire [2:0] b_count    = level_take - {2'd0, level_head};
    wire       zero_here  = level_zero && level_end;
    wire [2:0] b_ones     = b_count - {2'd0, zero_here};
    wire       a_bin      = level_bins != 4'd1;

    wire [5:0] slot_a  = SLOT_LEVEL_A + {3'd0, inc_a};
    wire [5:0] slot_b  = SLOT_LEVEL_B + {3'd0, inc_b};
    wire [6:0] a_state = states_wide[7*slot_a +: 7];
    wire [6:0] b_state = states_wide[7*slot_b +: 7];
    wire [6:0] a_next;
    wire [6:0] b_one1, b_one2, b_one3, b_one4;
    wire [6:0] b_zero0, b_zero1, b_zero2, b_zero3;
    reg  [6:0] b_next;

    gv_rate_cabac_step u_step_a (
        .state (a_state),
        .bin   (a_bin),
        .next  (a_next)
    );

    gv_rate_cabac_run u_run_b (
        .state (b_state),
        .one1  (b_one1),
        .one2  (b_one2),
        .one3  (b_one3),
        .one4  (b_one4),
        .zero0 (b_zero0),
        .zero1 (b_zero1),
        .zero2 (b_zero2),
        .zero3 (b_zero3)
    );

    always @(*) begin
        case ({zero_here, b_ones})
            4'b0_001: b_next = b_one1;
            4'b0_010: b_next = b_one2;
            4'b0_011: b_next = b_one3;
            4'b0_100: b_next = b_one4;
            4'b1_000: b_next = b_zero0;
            4'b1_001: b_next = b_zero1;
            4'b1_010: b_next = b_zero2;
            4'b1_011: b_next = b_zero3;
            default:  b_next = b_state;
        endcase
    end

    // WORDS AND NEXT STATES
    reg [4*14-1:0] words_next;
    reg [2:0]      count_next;
    reg            last_next;
    reg [44*7-1:0] states_next;
    reg [6:0]      b_before [0:3];
    reg [13:0]     b_word [0:3];

    always @(*) begin
        b_before[0] = b_state;
        b_before[1] = b_one1;
        b_before[2] = b_one2;
        b_before[3] = b_one3;
        for (k = 0; k < 4; k = k + 1) begin
            b_word[k] = {slot_b, b_before[k],
                         !(zero_here && k[2:0] == b_count - 3'd1)};
        end

        words_next  = {4*14{1'b0}};
        states_next = states_reg;
        if (list_phase) begin
            count_next = list_take;
            last_next  = list_left_reg <= 5'd4 && levels_left_reg == 5'd0;
            for (k = 0; k < 4; k = k + 1) begin
                if (k[2:0] < list_take) begin
                    words_next[14*k +: 14]            = {head_slot[k], head_state[k], head_bin[k]};
                    states_next[7*head_slot[k] +: 7] = head_next[k];
                end
            end
        end else if (levels_left_reg != 5'd0) begin
            count_next = level_take;
            last_next  = levels_left_reg == 5'd1 && level_end;
            if (level_head) begin
                words_next[13:0] = {slot_a, a_state, a_bin};
                for (k = 1; k < 4; k = k + 1) begin
                    words_next[14*k +: 14] = (k[2:0] <= b_count) ? b_word[k-1] : 14'd0;
                end
                states_next[7*slot_a +: 7] = a_next;
            end else begin
                for (k = 0; k < 4; k = k + 1) begin
                    words_next[14*k +: 14] = (k[2:0] < b_count) ? b_word[k] : 14'd0;
                end
            end
            states_next[7*slot_b +: 7] = b_next;
        end else begin
            count_next = 3'd0;
            last_next  = 1'b1;
        end
    end

    assign free = !busy_reg || last_next;

    // BLOCK CONTROL
    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg <= 1'b0;
        end else if (take) begin
            busy_reg <= 1'b1;
        end else if (last_next) begin
            busy_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (take) begin
            first_reg       <= 1'b1;
            cat_reg         <= in_cat;
            chain_reg       <= in_chain;
            sig_reg         <= in_sig;
            tag_reg         <= in_tag;
            ctx_bins_reg    <= in_ctx_bins;
            bypass_bins_reg <= in_bypass_bins;
            entries_reg     <= in_entries;
            states_reg      <= in_chain ? states_next : in_states;
            list_reg        <= in_list;
            list_left_reg   <= in_list_count;
            levels_reg      <= in_levels;
            levels_left_reg <= in_level_count;
            done_reg        <= 4'd0;
        end else if (busy_reg) begin
            first_reg  <= 1'b0;
            states_reg <= states_next;
            if (list_phase) begin
                list_reg      <= list_reg >> 28;
                list_left_reg <= list_left_reg - {2'd0, list_take};
            end else if (levels_left_reg != 5'd0) begin
                // Hold the count at zero after a block without levels. A chained block taken
                // into the idle lane takes the states of this cycle, which a wrapped count would change.
                if (level_end) begin
                    levels_reg      <= levels_reg >> 11;
                    levels_left_reg <= levels_left_reg - 5'd1;
                    done_reg        <= 4'd0;
                end else begin
                    done_reg <= done_reg + 4'd4;
                end
            end
        end
    end

    // OUTPUT REGISTERS
    always @(posedge clk) begin
        if (!rst_n) begin
            c_valid <= 1'b0;
        end else begin
            c_valid <= busy_reg;
        end
    end

    always @(posedge clk) begin
        c_first       <= first_reg;
        c_last        <= last_next;
        c_count       <= count_next;
        c_words       <= words_next;
        c_cat         <= cat_reg;
        c_chain       <= chain_reg;
        c_sig         <= sig_reg;
        c_bypass_bins <= bypass_bins_reg;
        if (busy_reg && last_next) begin
            c_tag      <= tag_reg;
            c_states   <= states_next;
            c_ctx_bins <= ctx_bins_reg;
            c_entries  <= entries_reg;
        end
    end

endmodule
