// Slice state, slice header length and slice fit of the macroblock under decision
`include "gv_defs.vh"

module gv_md_fit (
    input  wire               clk,
    input  wire               rst_n,

    // SEQUENCE
    input  wire               frame_start,    // first MB of a frame accepted
    input  wire [5:0]         frame_qp,
    input  wire               header_load,    // first MB of a frame loaded
    input  wire               refit_take,     // the MB opens a new slice and is decided again
    input  wire               commit,

    // MACROBLOCK
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`GV_D_W-1:0] desc,           // most descriptor fields belong to other units
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire               pframe,
    input  wire [13:0]        mbn,
    input  wire               frame_last,
    input  wire [5:0]         qp,
    input  wire               pcm_pick,       // I_PCM has the lowest cost or is the only valid candidate
    input  wire               best_skip,
    input  wire               best_dqp,
    input  wire [12:0]        best_bits,

    // SLICE STATE
    output reg  [5:0]         qp_pred,
    output reg  [13:0]        skip_run,
    output reg  [13:0]        slice_first,
    output reg  [13:0]        slice_idx,

    // FINAL RECORD VALUES
    output wire               fin_pcm,
    output wire               fin_skip,
    output wire               fin_dqp,
    output wire [5:0]         fin_qp,
    output wire [12:0]        fin_bits,
    output wire [4:0]         pcm_mbtype,
    output wire [12:0]        pcm_bits,
    output wire [13:0]        end_run,
    output wire [5:0]         end_bits,
    output wire [5:0]         own_bits,
    output wire               slice_over,
    output wire               refit
);

    reg [23:0] slice_bits;               // RBSP bits of the open slice
    reg [13:0] end_run_reg;              // closing run of the previous slice

    // SLICE HEADER LENGTH
    // Every slice QP is the frame QP, which is also QP_pred of the first MB of the slice
    wire [5:0]  slice_qp = desc[`GV_D_QP_LSB +: 6];
    wire [1:0]  dbf_idc = desc[`GV_D_DBF_IDC_LSB +: 2];
    wire [5:0]  first_len;
    wire [5:0]  idr_len;
    wire [5:0]  qp_len;
    wire [5:0]  idc_len;
    wire [5:0]  alpha_len;
    wire [5:0]  beta_len;
    reg  [15:0] hdr_len;

    gv_rate_ue_len u_first_len (
        .value  ({2'd0, mbn}),
        .length (first_len)
    );

    gv_rate_ue_len u_idr_len (
        .value  (desc[`GV_D_IDR_ID_LSB +: 16]),
        .length (idr_len)
    );

    gv_rate_se_len u_qp_len (
        .value  ({10'd0, slice_qp} - 16'd26),
        .length (qp_len)
    );

    gv_rate_ue_len u_idc_len (
        .value  ({14'd0, dbf_idc}),
        .length (idc_len)
    );

    gv_rate_se_len u_alpha_len (
        .value  ({{12{desc[`GV_D_DBF_ALPHA_LSB+3]}}, desc[`GV_D_DBF_ALPHA_LSB +: 4]}),
        .length (alpha_len)
    );

    gv_rate_se_len u_beta_len (
        .value  ({{12{desc[`GV_D_DBF_BETA_LSB+3]}}, desc[`GV_D_DBF_BETA_LSB +: 4]}),
        .length (beta_len)
    );

    // slice_type 5 and 7 both take as many bits as their value
    always @* begin
        hdr_len = {10'd0, first_len} + (pframe ? 16'd5 : 16'd7) + 16'd1 + 16'd16;
        if (desc[`GV_D_IDR]) begin
            hdr_len = hdr_len + {10'd0, idr_len} + 16'd2;
        end else begin
            hdr_len = hdr_len + 16'd1;
        end
        if (pframe) begin
            hdr_len = hdr_len + 16'd2;
        end
        hdr_len = hdr_len + {10'd0, qp_len} + {10'd0, idc_len};
        if (dbf_idc != 2'd1) begin
            hdr_len = hdr_len + {10'd0, alpha_len} + {10'd0, beta_len};
        end
    end

    // I_PCM BITS AT THE CURRENT POSITION
    // mb_type 25 and 30 both take 9 bits
    wire [5:0]  run_len;
    wire [5:0]  pcm_run_len = pframe ? run_len : 6'd0;
    wire [2:0]  pcm_pos     = slice_bits[2:0] + pcm_run_len[2:0] + 3'd1;
    wire [2:0]  pcm_align   = 3'd0 - pcm_pos;
    assign pcm_bits         = {7'd0, pcm_run_len} + 13'd9 + {10'd0, pcm_align} + 13'd3072;

    gv_rate_ue_len u_run_len (
        .value  ({2'd0, skip_run}),
        .length (run_len)
    );

    assign pcm_mbtype = pframe ? 5'd30 : 5'd25;

    // FINAL RECORD VALUES
    wire [13:0] run_after = fin_skip ? skip_run + 14'd1 : 14'd0;
    wire        new_slice = (mbn == slice_first) && (mbn != 14'd0);
    wire [5:0]  end_len;
    wire [5:0]  close_len;

    assign fin_pcm  = pcm_pick;
    assign fin_skip = !fin_pcm && best_skip;
    assign fin_dqp  = !fin_pcm && best_dqp;
    assign fin_qp   = fin_dqp ? qp : qp_pred;
    assign fin_bits = fin_pcm ? pcm_bits : best_bits;

    // A skipped last MB alone in its slice keeps the previous slice's run in the record, and the
    // writer closes its own slice with mb_skip_run 1, which is counted here as 3 more bits
    assign end_run  = new_slice ? end_run_reg : (frame_last && pframe) ? run_after : 14'd0;
    assign end_bits = (end_run != 14'd0) ? end_len : 6'd0;
    assign own_bits = (frame_last && new_slice && fin_skip) ? 6'd3 : 6'd0;

    gv_rate_ue_len u_end_len (
        .value  ({2'd0, end_run}),
        .length (end_len)
    );

    gv_rate_ue_len u_close_len (
        .value  ({2'd0, run_after}),
        .length (close_len)
    );

    // SLICE FIT
    wire [15:0] slice_max   = desc[`GV_D_SLICE_MAX_LSB +: 16];
    wire [15:0] slice_limit = slice_max - {8'd0, desc[`GV_D_EP_RES_LSB +: 8]};
    wire [23:0] close_bits  = slice_bits + {11'd0, fin_skip ? 13'd0 : fin_bits} +
                              {18'd0, (run_after != 14'd0) ? close_len : 6'd0} + 24'd1;
    wire [23:0] close_bytes = 24'd1 + ((close_bits + 24'd7) >> 3);

    assign slice_over = (slice_max != 16'd0) && (close_bytes > {8'd0, slice_limit});
    assign refit      = slice_over && (mbn != slice_first);

    // SLICE STATE
    always @(posedge clk) begin
        if (!rst_n) begin
            qp_pred     <= 6'd0;
            skip_run    <= 14'd0;
            slice_first <= 14'd0;
            slice_idx   <= 14'd0;
            slice_bits  <= 24'd0;
            end_run_reg <= 14'd0;
        end else if (frame_start) begin
            qp_pred     <= frame_qp;
            skip_run    <= 14'd0;
            slice_first <= 14'd0;
            slice_idx   <= 14'd0;
        end else if (header_load) begin
            slice_bits <= {8'd0, hdr_len};
        end else if (refit_take) begin
            qp_pred     <= slice_qp;
            end_run_reg <= skip_run;
            skip_run    <= 14'd0;
            slice_first <= mbn;
            slice_idx   <= slice_idx + 14'd1;
            slice_bits  <= {8'd0, hdr_len};
        end else if (commit) begin
            qp_pred    <= fin_qp;
            skip_run   <= run_after;
            slice_bits <= slice_bits + {11'd0, fin_bits};
        end
    end

endmodule
