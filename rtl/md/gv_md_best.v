// Cost comparison of the mode decision candidates: best so far, kept chroma and I_PCM
`include "gv_defs.vh"

module gv_md_best (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [4:0]    state,
    input  wire [2:0]    phase,
    input  wire          killed,
    input  wire          i16_idle,
    input  wire          pframe,
    input  wire [16:0]   lambda_mode,

    // P_SKIP
    input  wire          skip_go,
    input  wire          smc_done,
    input  wire [24:0]   skip_ssd_l,
    input  wire [23:0]   skip_ssd_c,
    input  wire [19:0]   skip_vector,

    // CANDIDATE UNDER TEST
    input  wire [1:0]    cand_idx,
    input  wire [1:0]    cand_mode,
    input  wire [351:0]  cand_mvd,
    input  wire [4:0]    cand_nmvd,
    input  wire [319:0]  cur_mv,
    input  wire [7:0]    cur_sub,
    input  wire          ev_valid,
    input  wire [39:0]   ev_j,
    input  wire [4:0]    ev_mbtype,
    input  wire [5:0]    ev_cbp,
    input  wire          ev_dqp,
    input  wire [12:0]   ev_bits,
    input  wire [63:0]   i4_codes,
    input  wire [63:0]   i4_modes,
    input  wire [79:0]   i4_tc_flat,
    input  wire [95:0]   i4_nc_flat,
    input  wire [134:0]  cand_tc_flat,
    input  wire [161:0]  cand_nc_flat,
    input  wire          cdc_nz,
    input  wire          cac_nz,
    input  wire [9:0]    cdc_bits,
    input  wire [10:0]   cac_bits,
    input  wire [23:0]   chroma_ssd,
    input  wire [12:0]   pcm_bits,

    // REGIONS OF THE CANDIDATE BUFFERS
    output reg  [1:0]    lwork_reg,          // luma region and bank of the candidate being coded
    output reg  [1:0]    lbest_reg,
    output reg  [1:0]    cwork_reg,          // intra chroma region
    output reg  [1:0]    cbest_reg,
    output reg           skip_bank_reg,
    output wire          chroma_keep,

    // BEST CANDIDATE
    output reg           best_skip,
    output reg           best_intra,
    output reg           best_i16,
    output reg  [4:0]    best_mbtype,
    output reg  [7:0]    best_sub,
    output reg  [63:0]   best_i4,
    output reg  [63:0]   best_i4_mode,
    output reg  [5:0]    best_cbp,
    output reg           best_dqp,
    output reg  [4:0]    best_nmvd,
    output reg  [351:0]  best_mvd,
    output reg  [319:0]  best_mv,
    output wire [134:0]  best_tc_flat,
    output wire [161:0]  best_nc_flat,
    output reg  [12:0]   best_bits,          // skip run code and macroblock_layer
    output reg           best_from_i4,
    output reg  [1:0]    cbest_mode,
    output reg           pcm_pick_reg
);

    `include "gv_md_states.vh"

    localparam [39:0] J_NONE = 40'hFF_FFFF_FFFF;

    reg  [39:0] best_j;
    reg         best_valid;
    reg  [4:0]  best_tc [0:26];
    reg  [5:0]  best_nc [0:26];
    reg  [39:0] cbest_j;
    reg  [12:0] pcm_bits_reg;
    reg  [39:0] pcm_j_reg;
    wire        ev_i4 = (phase == PH_I4);

    integer k;

    // Chroma choice cost
    wire [1:0]  cc_cbpc = cac_nz ? 2'd2 : cdc_nz ? 2'd1 : 2'd0;
    wire [15:0] cc_mode_len = (cand_mode == 2'd0) ? 16'd1 : (cand_mode == 2'd3) ? 16'd5 : 16'd3;
    wire [15:0] cc_bits = cc_mode_len + ((cc_cbpc != 2'd0) ? {6'd0, cdc_bits} : 16'd0) +
                          ((cc_cbpc == 2'd2) ? {5'd0, cac_bits} : 16'd0);
    wire [39:0] cc_j = {12'd0, chroma_ssd, 4'd0} + ({23'd0, lambda_mode} * {24'd0, cc_bits});
    assign      chroma_keep = (state == S_CEVAL) && (cc_j < cbest_j);

    // COMPARISONS
    always @(posedge clk) begin
        if (!rst_n) begin
            lwork_reg    <= 2'd0;
            lbest_reg    <= 2'd1;
            cwork_reg    <= 2'd2;
            cbest_reg    <= 2'd3;
            best_valid   <= 1'b0;
            pcm_pick_reg <= 1'b0;
        end else begin
            // P_Skip cost, ahead of the first comparison
            if (skip_go) begin
                skip_bank_reg <= lwork_reg[0];
            end
            if (smc_done) begin
                best_j <= {11'd0, skip_ssd_l + {1'b0, skip_ssd_c}, 4'd0};
            end

            // A killed macroblock changes nothing here
            if (!killed) begin
                case (state)
                    S_PREP: if (i16_idle) begin
                        best_valid <= 1'b0;
                        cbest_j    <= J_NONE;
                        if (pframe) begin
                            // P_Skip is the first candidate and always valid. Its cost follows when the
                            // compensation ends.
                            best_valid    <= 1'b1;
                            best_skip     <= 1'b1;
                            best_intra    <= 1'b0;
                            best_i16      <= 1'b0;
                            best_mbtype   <= 5'd0;
                            best_cbp      <= 6'd0;
                            best_dqp      <= 1'b0;
                            best_nmvd     <= 5'd0;
                            best_bits     <= 13'd0;
                            best_from_i4  <= 1'b0;
                            best_mv       <= {16{skip_vector}};
                            for (k = 0; k < 27; k = k + 1) begin
                                best_tc[k] <= 5'd0;
                                best_nc[k] <= 6'd0;
                            end
                            lwork_reg     <= lbest_reg;
                            lbest_reg     <= lwork_reg;
                        end else begin
                            best_j <= J_NONE;
                        end
                    end

                    S_EVAL: begin
                        // I_PCM against the best so far, ties to the other candidate
                        if (ev_valid && ev_j < best_j) begin
                            pcm_pick_reg <= (pcm_j_reg < ev_j);
                        end else begin
                            pcm_pick_reg <= !best_valid || (pcm_j_reg < best_j);
                        end

                        if (ev_valid && ev_j < best_j) begin
                            best_valid   <= 1'b1;
                            best_j       <= ev_j;
                            best_skip    <= 1'b0;
                            best_intra   <= (phase != PH_INTER);
                            best_i16     <= (phase == PH_I16);
                            best_mbtype  <= ev_mbtype;
                            best_sub     <= (phase == PH_INTER && cand_idx == `GV_CAND_8X8) ? cur_sub : 8'd0;
                            best_i4      <= ev_i4 ? i4_codes : 64'd0;
                            best_i4_mode <= ev_i4 ? i4_modes : 64'd0;
                            best_from_i4 <= ev_i4;
                            best_cbp     <= ev_cbp;
                            best_dqp     <= ev_dqp;
                            best_nmvd    <= (phase == PH_INTER) ? cand_nmvd : 5'd0;
                            best_mvd     <= cand_mvd;
                            best_mv      <= (phase == PH_INTER) ? cur_mv : 320'd0;
                            best_bits    <= ev_bits;
                            for (k = 0; k < 27; k = k + 1) begin
                                if (ev_i4 && k < 16) begin
                                    best_tc[k] <= i4_tc_flat[5*k +: 5];
                                    best_nc[k] <= i4_nc_flat[6*k +: 6];
                                end else begin
                                    best_tc[k] <= cand_tc_flat[5*k +: 5];
                                    best_nc[k] <= cand_nc_flat[6*k +: 6];
                                end
                            end
                            // The 4x4 candidate keeps its levels and samples in its own unit
                            if (!ev_i4) begin
                                lwork_reg <= lbest_reg;
                                lbest_reg <= lwork_reg;
                            end
                        end
                    end

                    S_CEVAL: begin
                        if (cc_j < cbest_j) begin
                            cbest_j       <= cc_j;
                            cbest_mode    <= cand_mode;
                            cwork_reg <= cbest_reg;
                            cbest_reg <= cwork_reg;
                        end
                    end

                    default: begin
                    end
                endcase
            end
        end
    end

    // I_PCM cost at the current slice position
    always @(posedge clk) begin
        pcm_bits_reg <= pcm_bits;
        pcm_j_reg    <= {23'd0, lambda_mode} * {27'd0, pcm_bits_reg};
    end

    // FLAT VIEWS
    genvar gb;
    generate
        for (gb = 0; gb < 27; gb = gb + 1) begin : g_best_flat
            assign best_tc_flat[5*gb +: 5] = best_tc[gb];
            assign best_nc_flat[6*gb +: 6] = best_nc[gb];
        end
    endgenerate

endmodule
