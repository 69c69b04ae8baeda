// CABAC arithmetic coder of the bitstream writer, from bin entries to a bit stream
module gv_bsw_cabac (
    input  wire         clk,
    input  wire         rst_n,

    input  wire         s_valid,
    output wire         s_ready,
    input  wire [2:0]   s_kind,      // context, bypass, terminate, slice start, pair, level, quad
    input  wire [8:0]   s_ctx,       // ctxIdx 0 to 275
    input  wire [26:0]  s_ctx_rest,  // ctxIdx of bins 1 to 3 of a quad, [8:0] alone for a pair or level
    input  wire [15:0]  s_bins,      // first bin in bit 0
    input  wire [3:0]   s_count,     // bins minus one
    input  wire [15:0]  s_tail,      // bypass tail of a level, first bin in bit 0
    input  wire [4:0]   s_tail_count, // 0 to 16
    input  wire [5:0]   s_qp,        // SliceQPY, at a slice start
    input  wire [1:0]   s_table,     // I, then P with cabac_init_idc 0, 1 and 2

    output wire         m_valid,
    input  wire         m_ready,
    output wire [63:0]  m_bits,
    output wire [6:0]   m_len,
    output wire         m_end,

    output wire         busy
);

    wire         go;

    wire         init_start;
    wire [5:0]   init_qp;
    wire [1:0]   init_table;
    wire         init_busy;
    wire [35:0]  rd_ctx;
    wire [27:0]  rd_state;
    wire [3:0]   wr_en;
    wire [35:0]  wr_ctx;
    wire [27:0]  wr_state;

    wire         step_valid;
    wire [1:0]   step_kind;
    wire [15:0]  step_bins;
    wire [4:0]   step_tail;
    wire [3:0]   step_used;
    wire [3:0]   step_lps;
    wire [127:0] step_range;
    wire [143:0] step_norm;
    wire [47:0]  step_shift;

    wire         add_valid;
    wire [5:0]   add_shift;
    wire [52:0]  add_value;
    wire         add_flush;
    wire         add_restart;
    wire         bin_busy;
    wire         range_busy;
    wire         low_busy;

    // Read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    wire [8:0]   range;
    wire [15:0]  outstanding;
    wire         pending_bit;
    wire         first_bit;
    wire         carry_in;
    /* verilator lint_on UNUSEDSIGNAL */

    gv_bsw_cabac_ctx u_ctx (
        .clk        (clk),
        .rst_n      (rst_n),
        .init_start (init_start),
        .init_qp    (init_qp),
        .init_table (init_table),
        .init_busy  (init_busy),
        .rd_ctx     (rd_ctx),
        .rd_state   (rd_state),
        .wr_en      (wr_en),
        .wr_ctx     (wr_ctx),
        .wr_state   (wr_state)
    );

    gv_bsw_cabac_bin u_bin (
        .clk        (clk),
        .rst_n      (rst_n),
        .go         (go),
        .s_valid    (s_valid),
        .s_ready    (s_ready),
        .s_kind     (s_kind),
        .s_ctx      (s_ctx),
        .s_ctx_rest (s_ctx_rest),
        .s_bins     (s_bins),
        .s_count    (s_count),
        .s_tail     (s_tail),
        .s_tail_count (s_tail_count),
        .s_qp       (s_qp),
        .s_table    (s_table),
        .init_start (init_start),
        .init_qp    (init_qp),
        .init_table (init_table),
        .init_busy  (init_busy),
        .rd_ctx     (rd_ctx),
        .rd_state   (rd_state),
        .wr_en      (wr_en),
        .wr_ctx     (wr_ctx),
        .wr_state   (wr_state),
        .step_valid (step_valid),
        .step_kind  (step_kind),
        .step_bins  (step_bins),
        .step_tail  (step_tail),
        .step_used  (step_used),
        .step_lps   (step_lps),
        .step_range (step_range),
        .step_norm  (step_norm),
        .step_shift (step_shift),
        .busy       (bin_busy)
    );

    gv_bsw_cabac_range u_range (
        .clk         (clk),
        .rst_n       (rst_n),
        .go          (go),
        .step_valid  (step_valid),
        .step_kind   (step_kind),
        .step_bins   (step_bins),
        .step_tail   (step_tail),
        .step_used   (step_used),
        .step_lps    (step_lps),
        .step_range  (step_range),
        .step_norm   (step_norm),
        .step_shift  (step_shift),
        .add_valid   (add_valid),
        .add_shift   (add_shift),
        .add_value   (add_value),
        .add_flush   (add_flush),
        .add_restart (add_restart),
        .range       (range),
        .busy        (range_busy)
    );

    gv_bsw_cabac_low u_low (
        .clk         (clk),
        .rst_n       (rst_n),
        .go          (go),
        .add_valid   (add_valid),
        .add_shift   (add_shift),
        .add_value   (add_value),
        .add_flush   (add_flush),
        .add_restart (add_restart),
        .m_valid     (m_valid),
        .m_ready     (m_ready),
        .m_bits      (m_bits),
        .m_len       (m_len),
        .m_end       (m_end),
        .outstanding (outstanding),
        .pending_bit (pending_bit),
        .first_bit   (first_bit),
        .carry_in    (carry_in),
        .busy        (low_busy)
    );

    assign busy = init_busy || bin_busy || range_busy || low_busy;

endmodule
