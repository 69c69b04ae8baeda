// Exact bits and mode cost of a coded candidate
`include "gv_defs.vh"

module gv_md_bits (
    input  wire [2:0]   phase,           // PH_INTER, PH_I16 or PH_I4 of gv_md
    input  wire         pframe,
    input  wire [1:0]   cand_idx,
    input  wire [7:0]   cur_sub,
    input  wire [351:0] cand_mvd,
    input  wire [4:0]   cand_nmvd,
    input  wire [1:0]   cand_mode,       // Intra 16x16 mode
    input  wire [1:0]   chroma_mode,
    input  wire [6:0]   i4_mode_bits,
    input  wire [3:0]   l8_nz,
    input  wire [39:0]  l8_bits,         // four 10-bit sums, first 8x8 in the low bits
    input  wire [9:0]   ldc_bits,
    input  wire [9:0]   cdc_bits,
    input  wire [10:0]  cac_bits,
    input  wire         cdc_nz,
    input  wire         cac_nz,
    input  wire         cand_bad,
    input  wire         chroma_bad,
    input  wire [24:0]  luma_ssd,
    input  wire [23:0]  chroma_ssd,
    input  wire [5:0]   qp,
    input  wire [5:0]   qp_pred,
    input  wire [13:0]  skip_run,
    input  wire [16:0]  lambda_mode,
    output reg  [5:0]   ev_cbp,
    output reg  [4:0]   ev_mbtype,
    output reg          ev_dqp,
    output reg  [15:0]  ev_bits,
    output reg  [39:0]  ev_j,
    output reg          ev_valid,
    output reg signed [7:0] dqp_value
);

    localparam [2:0] PH_INTER = 3'd1;
    localparam [2:0] PH_I16   = 3'd3;
    localparam [12:0] LAYER_MAX = 13'd3200;

    // BIT-LENGTH HELPERS
    function [5:0] ue_len;
        input [15:0] v;
        reg [16:0] w;
        integer k;
        begin
            w = {1'b0, v} + 17'd1;
            ue_len = 6'd1;
            for (k = 1; k < 17; k = k + 1) begin
                if (w >= (17'd1 << k)) begin
                    ue_len = {k[4:0], 1'b1};
                end
            end
        end
    endfunction

    function [5:0] se_len;
        input signed [15:0] v;
        begin
            if (v > 0) begin
                se_len = ue_len(2 * v - 1);
            end else begin
                se_len = ue_len(-2 * v);
            end
        end
    endfunction

    // coded_block_pattern code numbers, intra then inter
    function [5:0] cbp_code;
        input [5:0] cbp;
        input       intra;
        reg [11:0] pair;
        begin
            case (cbp)
                6'd0:  pair = {6'd3, 6'd0};    6'd1:  pair = {6'd29, 6'd2};   6'd2:  pair = {6'd30, 6'd3};
                6'd3:  pair = {6'd17, 6'd7};   6'd4:  pair = {6'd31, 6'd4};   6'd5:  pair = {6'd18, 6'd8};
                6'd6:  pair = {6'd37, 6'd17};  6'd7:  pair = {6'd8, 6'd13};   6'd8:  pair = {6'd32, 6'd5};
                6'd9:  pair = {6'd38, 6'd18};  6'd10: pair = {6'd19, 6'd9};   6'd11: pair = {6'd9, 6'd14};
                6'd12: pair = {6'd20, 6'd10};  6'd13: pair = {6'd10, 6'd15};  6'd14: pair = {6'd11, 6'd16};
                6'd15: pair = {6'd2, 6'd11};   6'd16: pair = {6'd16, 6'd1};   6'd17: pair = {6'd33, 6'd32};
                6'd18: pair = {6'd34, 6'd33};  6'd19: pair = {6'd21, 6'd36};  6'd20: pair = {6'd35, 6'd34};
                6'd21: pair = {6'd22, 6'd37};  6'd22: pair = {6'd39, 6'd44};  6'd23: pair = {6'd4, 6'd40};
                6'd24: pair = {6'd36, 6'd35};  6'd25: pair = {6'd40, 6'd45};  6'd26: pair = {6'd23, 6'd38};
                6'd27: pair = {6'd5, 6'd41};   6'd28: pair = {6'd24, 6'd39};  6'd29: pair = {6'd6, 6'd42};
                6'd30: pair = {6'd7, 6'd43};   6'd31: pair = {6'd1, 6'd19};   6'd32: pair = {6'd41, 6'd6};
                6'd33: pair = {6'd42, 6'd24};  6'd34: pair = {6'd43, 6'd25};  6'd35: pair = {6'd25, 6'd20};
                6'd36: pair = {6'd44, 6'd26};  6'd37: pair = {6'd26, 6'd21};  6'd38: pair = {6'd46, 6'd46};
                6'd39: pair = {6'd12, 6'd28};  6'd40: pair = {6'd45, 6'd27};  6'd41: pair = {6'd47, 6'd47};
                6'd42: pair = {6'd27, 6'd22};  6'd43: pair = {6'd13, 6'd29};  6'd44: pair = {6'd28, 6'd23};
                6'd45: pair = {6'd14, 6'd30};  6'd46: pair = {6'd15, 6'd31};  default: pair = {6'd0, 6'd12};
            endcase
            cbp_code = intra ? pair[11:6] : pair[5:0];
        end
    endfunction

    // SYNTAX AND RESIDUAL BITS
    reg [1:0]  ev_cbpc;
    reg [15:0] ev_layer;
    reg [24:0] ev_ssd;
    integer    k;

    always @* begin
        ev_cbpc = cac_nz ? 2'd2 : cdc_nz ? 2'd1 : 2'd0;
        dqp_value = $signed({2'd0, qp}) - $signed({2'd0, qp_pred});
        if (phase == PH_I16) begin
            ev_cbp = {ev_cbpc, (l8_nz != 4'd0) ? 4'hF : 4'h0};
        end else begin
            ev_cbp = {ev_cbpc, l8_nz};
        end
        ev_layer = 16'd0;
        case (phase)
            PH_INTER: begin
                ev_mbtype = {3'd0, cand_idx};
                ev_layer = ev_layer + {10'd0, ue_len({11'd0, ev_mbtype})};
                if (cand_idx == `GV_CAND_8X8) begin
                    for (k = 0; k < 4; k = k + 1) begin
                        ev_layer = ev_layer + {10'd0, ue_len({14'd0, cur_sub[2*k +: 2]})};
                    end
                end
                for (k = 0; k < 16; k = k + 1) begin
                    if (k < cand_nmvd) begin
                        ev_layer = ev_layer + {10'd0, se_len({{5{cand_mvd[22*k+10]}}, cand_mvd[22*k +: 11]})} +
                                   {10'd0, se_len({{5{cand_mvd[22*k+21]}}, cand_mvd[22*k+11 +: 11]})};
                    end
                end
            end
            PH_I16: begin
                ev_mbtype = 5'd1 + {3'd0, cand_mode} + {1'b0, ev_cbpc, 2'd0} + ((ev_cbp[3:0] != 4'd0) ? 5'd12 : 5'd0);
                if (pframe) begin
                    ev_mbtype = ev_mbtype + 5'd5;
                end
                ev_layer = ev_layer + {10'd0, ue_len({11'd0, ev_mbtype})} + {10'd0, ue_len({14'd0, chroma_mode})};
            end
            default: begin
                ev_mbtype = pframe ? 5'd5 : 5'd0;
                ev_layer = ev_layer + {10'd0, ue_len({11'd0, ev_mbtype})} + {9'd0, i4_mode_bits} +
                           {10'd0, ue_len({14'd0, chroma_mode})};
            end
        endcase
        if (phase != PH_I16) begin
            ev_layer = ev_layer + {10'd0, ue_len({10'd0, cbp_code(ev_cbp, phase != PH_INTER)})};
        end
        ev_dqp = (phase == PH_I16) || (ev_cbp != 6'd0);
        if (ev_dqp) begin
            ev_layer = ev_layer + {10'd0, se_len({{8{dqp_value[7]}}, dqp_value})};
        end

        // Residual
        if (phase == PH_I16) begin
            ev_layer = ev_layer + {6'd0, ldc_bits};
            if (ev_cbp[3:0] != 4'd0) begin
                for (k = 0; k < 4; k = k + 1) begin
                    ev_layer = ev_layer + {6'd0, l8_bits[10*k +: 10]};
                end
            end
        end else begin
            for (k = 0; k < 4; k = k + 1) begin
                if (l8_nz[k]) begin
                    ev_layer = ev_layer + {6'd0, l8_bits[10*k +: 10]};
                end
            end
        end
        if (ev_cbpc != 2'd0) begin
            ev_layer = ev_layer + {6'd0, cdc_bits};
        end
        if (ev_cbpc == 2'd2) begin
            ev_layer = ev_layer + {5'd0, cac_bits};
        end

        ev_bits = ev_layer + (pframe ? {10'd0, ue_len({2'd0, skip_run})} : 16'd0);
        ev_ssd = luma_ssd + {1'b0, chroma_ssd};
        ev_j = {11'd0, ev_ssd, 4'd0} + ({23'd0, lambda_mode} * {24'd0, ev_bits});
        ev_valid = !cand_bad && !chroma_bad && (ev_layer <= {3'd0, LAYER_MAX});
    end

endmodule
