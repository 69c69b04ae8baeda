// The state stage of the CABAC rate lane with its block fields as the sum stages read them.
// c_valid and c_last leave only through the fields, so that they stay in the fields' partition.
module gv_rate_cabac_seq_read (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             take,
    output wire             free,
    input  wire [7:0]       in_tag,
    input  wire [2:0]       in_cat,
    input  wire             in_chain,
    input  wire [44*7-1:0]  in_states,
    input  wire [31:0]      in_sig,
    input  wire [31*7-1:0]  in_list,
    input  wire [4:0]       in_list_count,
    input  wire [16*11-1:0] in_levels,
    input  wire [4:0]       in_level_count,
    input  wire [8:0]       in_ctx_bins,
    input  wire [8:0]       in_bypass_bins,
    input  wire [7:0]       in_entries,
    output wire             c_first,
    output wire [2:0]       c_count,
    output wire [4*14-1:0]  c_words,
    output wire [2:0]       c_cat,
    output wire             c_chain,
    output wire [31:0]      c_sig,
    output wire [8:0]       c_bypass_bins,
    output wire [7+308+9+8:0] read_fields
);

    wire            c_valid;
    wire            c_last;
    wire [7:0]      c_tag;
    wire [44*7-1:0] c_states;
    wire [8:0]      c_ctx_bins;
    wire [7:0]      c_entries;

    gv_rate_cabac_seq #(
        .TAG_W (8)
    ) u_seq (
        .clk            (clk),
        .rst_n          (rst_n),
        .take           (take),
        .free           (free),
        .in_tag         (in_tag),
        .in_cat         (in_cat),
        .in_chain       (in_chain),
        .in_states      (in_states),
        .in_sig         (in_sig),
        .in_list        (in_list),
        .in_list_count  (in_list_count),
        .in_levels      (in_levels),
        .in_level_count (in_level_count),
        .in_ctx_bins    (in_ctx_bins),
        .in_bypass_bins (in_bypass_bins),
        .in_entries     (in_entries),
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

    assign read_fields = (c_valid && c_last) ? {c_tag, c_states, c_ctx_bins, c_entries} : {8+308+9+8{1'b0}};

endmodule
