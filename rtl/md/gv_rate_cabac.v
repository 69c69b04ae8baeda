// CABAC rate of one residual block from the context states of its category
module gv_rate_cabac #(
    parameter TAG_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,

    // BLOCK
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [TAG_W-1:0] s_tag,
    input  wire [2:0]       s_cat,       // ctxBlockCat
    input  wire [16*16-1:0] s_levels,    // scan order, AC blocks at entries 1..15
    input  wire             s_cbf_a,
    input  wire             s_cbf_b,
    input  wire             s_coded,     // 0 holds the block, which codes nothing
    input  wire             s_chain,     // continue from the previous block's states and signature
    input  wire [44*7-1:0]  s_states,    // {pStateIdx, valMPS} by slot
    input  wire [31:0]      s_sig,       // class signature

    // RESULT
    output wire             m_valid,
    output wire [TAG_W-1:0] m_tag,
    output wire [19:0]      m_rate,      // R8, 1/256 bit
    output wire [44*7-1:0]  m_states,
    output wire [31:0]      m_sig,
    output wire [8:0]       m_ctx_bins,
    output wire [8:0]       m_bypass_bins,
    output wire [7:0]       m_entries
);

    // PIPELINE CONTROL
    reg  valid_0_reg;
    reg  valid_1_reg;
    reg  valid_2_reg;
    wire seq_free;
    wire take_2 = valid_2_reg && seq_free;
    wire load_2 = valid_1_reg && (!valid_2_reg || take_2);
    wire load_1 = valid_0_reg && (!valid_1_reg || load_2);
    wire load_0 = s_valid && s_ready;

    assign s_ready = !valid_0_reg || load_1;

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_0_reg <= 1'b0;
            valid_1_reg <= 1'b0;
            valid_2_reg <= 1'b0;
        end else begin
            valid_0_reg <= load_0 || (valid_0_reg && !load_1);
            valid_1_reg <= load_1 || (valid_1_reg && !load_2);
            valid_2_reg <= load_2 || (valid_2_reg && !take_2);
        end
    end

    // INPUT REGISTERS
    reg [TAG_W-1:0] tag_0;
    reg [2:0]       cat_0;
    reg [16*16-1:0] levels_0;
    reg [1:0]       cbf_inc_0;
    reg             coded_0;
    reg             chain_0;
    reg [44*7-1:0]  states_0;
    reg [31:0]      sig_0;

    always @(posedge clk) begin
        if (load_0) begin
            tag_0     <= s_tag;
            cat_0     <= s_cat;
            levels_0  <= s_levels;
            cbf_inc_0 <= {s_cbf_b, s_cbf_a};
            coded_0   <= s_coded;
            chain_0   <= s_chain;
            states_0  <= s_states;
            sig_0     <= s_sig;
        end
    end

    // BLOCK DATA BESIDE THE SCAN
    reg [TAG_W-1:0] tag_1, tag_2;
    reg [2:0]       cat_1, cat_2;
    reg             chain_1, chain_2;
    reg [44*7-1:0]  states_1, states_2;
    reg [31:0]      sig_1, sig_2;

    always @(posedge clk) begin
        if (load_1) begin
            tag_1    <= tag_0;
            cat_1    <= cat_0;
            chain_1  <= chain_0;
            states_1 <= states_0;
            sig_1    <= sig_0;
        end
        if (load_2) begin
            tag_2    <= tag_1;
            cat_2    <= cat_1;
            chain_2  <= chain_1;
            states_2 <= states_1;
            sig_2    <= sig_1;
        end
    end

    // SCAN
    wire [31*7-1:0]  list;
    wire [4:0]       list_count;
    wire [16*11-1:0] levels;
    wire [4:0]       level_count;
    wire [8:0]       ctx_bins;
    wire [8:0]       bypass_bins;
    wire [7:0]       entries;

    gv_rate_cabac_scan u_scan (
        .clk         (clk),
        .load1       (load_1),
        .load2       (load_2),
        .in_cat      (cat_0),
        .in_levels   (levels_0),
        .in_cbf_inc  (cbf_inc_0),
        .in_coded    (coded_0),
        .list        (list),
        .list_count  (list_count),
        .levels      (levels),
        .level_count (level_count),
        .ctx_bins    (ctx_bins),
        .bypass_bins (bypass_bins),
        .entries     (entries)
    );

    // CONTEXT STATES
    wire             c_valid;
    wire             c_first;
    wire             c_last;
    wire [2:0]       c_count;
    wire [4*14-1:0]  c_words;
    wire [2:0]       c_cat;
    wire             c_chain;
    wire [31:0]      c_sig;
    wire [8:0]       c_bypass_bins;
    wire [TAG_W-1:0] c_tag;
    wire [44*7-1:0]  c_states;
    wire [8:0]       c_ctx_bins;
    wire [7:0]       c_entries;

    gv_rate_cabac_seq #(
        .TAG_W (TAG_W)
    ) u_seq (
        .clk            (clk),
        .rst_n          (rst_n),
        .take           (take_2),
        .free           (seq_free),
        .in_tag         (tag_2),
        .in_cat         (cat_2),
        .in_chain       (chain_2),
        .in_states      (states_2),
        .in_sig         (sig_2),
        .in_list        (list),
        .in_list_count  (list_count),
        .in_levels      (levels),
        .in_level_count (level_count),
        .in_ctx_bins    (ctx_bins),
        .in_bypass_bins (bypass_bins),
        .in_entries     (entries),
        .c_valid        (c_valid),
        .c_first        (c_first),
        .c_last         (c_last),
        .c_count        (c_count),
        .c_words        (c_words),
        .c_cat          (c_cat),
        .c_chain        (c_chain),
        .c_sig          (c_sig),
        .c_bypass_bins  (c_bypass_bins),
        .c_tag          (c_tag),
        .c_states       (c_states),
        .c_ctx_bins     (c_ctx_bins),
        .c_entries      (c_entries)
    );

    // COST AND SIGNATURE
    gv_rate_cabac_sum #(
        .TAG_W (TAG_W)
    ) u_sum (
        .clk           (clk),
        .rst_n         (rst_n),
        .c_valid       (c_valid),
        .c_first       (c_first),
        .c_last        (c_last),
        .c_count       (c_count),
        .c_words       (c_words),
        .c_cat         (c_cat),
        .c_chain       (c_chain),
        .c_sig         (c_sig),
        .c_bypass_bins (c_bypass_bins),
        .c_tag         (c_tag),
        .c_states      (c_states),
        .c_ctx_bins    (c_ctx_bins),
        .c_entries     (c_entries),
        .m_valid       (m_valid),
        .m_tag         (m_tag),
        .m_rate        (m_rate),
        .m_states      (m_states),
        .m_sig         (m_sig),
        .m_ctx_bins    (m_ctx_bins),
        .m_bypass_bins (m_bypass_bins),
        .m_entries     (m_entries)
    );

endmodule
