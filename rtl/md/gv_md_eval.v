// Syntax, rate and cost of one macroblock candidate
module gv_md_eval (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    output reg                done,

    input  wire [2:0]         phase,         // PH_INTER, PH_I16 or PH_I4 of gv_md
    input  wire               pframe,
    input  wire [1:0]         cand_idx,
    input  wire [7:0]         cur_sub,
    input  wire [351:0]       cand_mvd,
    input  wire [4:0]         cand_nmvd,
    input  wire [1:0]         cand_mode,     // Intra 16x16 mode
    input  wire [1:0]         chroma_mode,
    input  wire [63:0]        i4_codes,
    input  wire [3:0]         l8_nz,
    input  wire               cdc_nz,
    input  wire               cac_nz,
    input  wire [269:0]       blk_bits,      // 10 bits per block, GV_BLK numbering
    input  wire               cand_bad,
    input  wire               chroma_bad,
    input  wire [24:0]        luma_ssd,
    input  wire [23:0]        chroma_ssd,
    input  wire [5:0]         qp,
    input  wire [5:0]         qp_pred,
    input  wire [13:0]        skip_run,
    input  wire [16:0]        lambda_mode,

    output reg  [5:0]         ev_cbp,
    output reg  [4:0]         ev_mbtype,
    output wire               ev_dqp,
    output wire signed [6:0]  dqp_value,
    output reg  [12:0]        ev_bits,       // skip run code and macroblock_layer
    output reg  [39:0]        ev_j,
    output reg                ev_valid
);

    localparam [2:0]  PH_INTER  = 3'd1;
    localparam [2:0]  PH_I16    = 3'd3;
    localparam [15:0] LAYER_MAX = 16'd3200;

    // SYNTAX FIELDS
    wire [1:0] cbp_chroma = cac_nz ? 2'd2 : cdc_nz ? 2'd1 : 2'd0;
    wire       i16 = (phase == PH_I16);

    always @* begin
        if (i16) begin
            ev_cbp = {cbp_chroma, (l8_nz != 4'd0) ? 4'hF : 4'h0};
        end else begin
            ev_cbp = {cbp_chroma, l8_nz};
        end
        if (phase == PH_INTER) begin
            ev_mbtype = {3'd0, cand_idx};
        end else if (i16) begin
            ev_mbtype = 5'd1 + {3'd0, cand_mode} + {1'b0, cbp_chroma, 2'd0} + ((ev_cbp[3:0] != 4'd0) ? 5'd12 : 5'd0) +
                        (pframe ? 5'd5 : 5'd0);
        end else begin
            ev_mbtype = pframe ? 5'd5 : 5'd0;
        end
    end

    assign dqp_value = $signed({1'b0, qp}) - $signed({1'b0, qp_pred});
    assign ev_dqp    = i16 || (ev_cbp != 6'd0);

    // MACROBLOCK RATE
    wire        rate_valid;
    wire [15:0] rate_bits;
    wire [15:0] rate_layer_bits;

    /* verilator lint_off PINCONNECTEMPTY */
    // One candidate is in flight at a time, so the tag is not needed
    gv_rate_mb #(
        .TAG_W (1)
    ) u_rate_mb (
        .clk            (clk),
        .rst_n          (rst_n),
        .in_valid       (start),
        .in_tag         (1'b0),
        .in_p_slice     (pframe),
        .in_skip_run    (skip_run),
        .in_mb_type     (ev_mbtype),
        .in_sub_types   (cur_sub),
        .in_i4_modes    (i4_codes),
        .in_chroma_mode (chroma_mode),
        .in_cbp         (ev_cbp),
        .in_qp_delta    (ev_dqp ? dqp_value : 7'sd0),
        .in_num_mvd     ((phase == PH_INTER) ? cand_nmvd : 5'd0),
        .in_mvd         (cand_mvd),
        .in_blk_bits    (blk_bits),
        .out_valid      (rate_valid),
        .out_tag        (),
        .out_bits       (rate_bits),
        .out_layer_bits (rate_layer_bits)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // COST
    wire [24:0] ssd = luma_ssd + {1'b0, chroma_ssd};

    always @(posedge clk) begin
        if (!rst_n) begin
            done <= 1'b0;
        end else begin
            done <= rate_valid;
        end
        if (rate_valid) begin
            ev_bits  <= rate_bits[12:0];
            ev_j     <= {11'd0, ssd, 4'd0} + ({23'd0, lambda_mode} * {24'd0, rate_bits});
            ev_valid <= !cand_bad && !chroma_bad && (rate_layer_bits <= LAYER_MAX);
        end
    end

endmodule
