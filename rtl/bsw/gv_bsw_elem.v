// Syntax elements of headers and macroblock layers, one candidate per sequencer state and step
`include "gv_defs.vh"

module gv_bsw_elem (
    input  wire [4:0]          state,
    input  wire [4:0]          step,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each field is taken where it is coded
    input  wire [`GV_D_W-1:0]  desc,
    input  wire [`GV_R_W-1:0]  hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`GV_MBN_W-1:0] mbn,
    input  wire                frame_first,
    input  wire                final_slice,
    input  wire [2:0]          pos,
    input  wire [127:0]        pcm,
    input  wire [19:0]         qp_sum,

    output reg                 cand_valid,
    output reg  [63:0]         cand_bits,
    output reg  [6:0]          cand_len,
    output reg                 cand_raw,
    output reg                 cand_last,
    output reg  [1:0]          cand_class
);

    `include "gv_bsw_states.vh"

    // EXP-GOLOMB CODES
    function [70:0] ue_code;                 // length (7), code (64)
        input [16:0] value;
        reg   [17:0] plus;
        reg   [4:0]  width;
        integer      k;
        begin
            plus  = {1'b0, value} + 18'd1;
            width = 5'd0;
            for (k = 0; k < 18; k = k + 1) begin
                if (plus[k]) begin
                    width = k[4:0];
                end
            end
            ue_code = {{1'b0, width, 1'b0} + 7'd1, 46'd0, plus};
        end
    endfunction

    function [70:0] se_code;
        input signed [16:0] value;
        reg          [15:0] negated;
        begin
            negated = -value[15:0];
            if (value > 17'sd0) begin
                se_code = ue_code({value[15:0], 1'b0} - 17'd1);
            end else begin
                se_code = ue_code({negated[15:0], 1'b0});
            end
        end
    endfunction

    // DESCRIPTOR AND RECORD FIELDS
    wire        d_idr      = desc[`GV_D_IDR];
    wire        d_pframe   = desc[`GV_D_PFRAME];
    wire [15:0] d_frame_nm = desc[`GV_D_FRAME_NUM_LSB +: 16];
    wire [15:0] d_idr_id   = desc[`GV_D_IDR_ID_LSB +: 16];
    wire [10:0] d_width    = desc[`GV_D_WIDTH_LSB +: 11];
    wire [10:0] d_height   = desc[`GV_D_HEIGHT_LSB +: 11];
    wire [6:0]  d_wmb      = desc[`GV_D_WMB_LSB +: 7];
    wire [6:0]  d_hmb      = desc[`GV_D_HMB_LSB +: 7];
    wire [7:0]  d_level    = desc[`GV_D_LEVEL_LSB +: 8];
    wire [1:0]  d_dbf_idc  = desc[`GV_D_DBF_IDC_LSB +: 2];
    wire [3:0]  d_alpha    = desc[`GV_D_DBF_ALPHA_LSB +: 4];
    wire [3:0]  d_beta     = desc[`GV_D_DBF_BETA_LSB +: 4];
    wire [4:0]  d_cqp_ofs  = desc[`GV_D_CQP_OFS_LSB +: 5];

    wire        r_skip     = hdr[`GV_R_SKIP];
    wire        r_intra    = hdr[`GV_R_INTRA];
    wire        r_i16      = hdr[`GV_R_I16];
    wire        r_pcm      = hdr[`GV_R_PCM];
    wire [4:0]  r_mb_type  = hdr[`GV_R_MBTYPE_LSB +: 5];
    wire [5:0]  r_cbp      = hdr[`GV_R_CBP_LSB +: 6];
    wire [6:0]  r_dqp      = hdr[`GV_R_DQP_LSB +: 7];
    wire [5:0]  r_qp       = hdr[`GV_R_QP_LSB +: 6];
    wire        r_start    = hdr[`GV_R_SLICE_START];
    wire [13:0] r_skip_run = hdr[`GV_R_SKIP_RUN_LSB +: 14];
    wire [13:0] r_end_run  = hdr[`GV_R_END_RUN_LSB +: 14];
    wire [4:0]  r_nmvd     = hdr[`GV_R_NMVD_LSB +: 5];

    wire        is_i4   = r_intra && !r_i16 && !r_pcm;

    // CANDIDATE PER STATE
    wire [70:0] ue_first_mb  = ue_code({3'd0, mbn});
    wire [70:0] ue_idr_id    = ue_code({1'b0, d_idr_id});
    wire [70:0] ue_wmb       = ue_code({10'd0, d_wmb - 7'd1});
    wire [70:0] ue_hmb       = ue_code({10'd0, d_hmb - 7'd1});
    wire [10:0] crop_right   = ({d_wmb, 4'd0} - d_width) >> 1;
    wire [10:0] crop_bottom  = ({d_hmb, 4'd0} - d_height) >> 1;
    wire        crop         = (d_width[3:0] != 4'd0) || (d_height[3:0] != 4'd0);
    /* verilator lint_off UNUSEDSIGNAL */
    wire [70:0] ue_crop_r    = ue_code({6'd0, crop_right});     // at most 23 bits long
    /* verilator lint_on UNUSEDSIGNAL */
    wire [70:0] ue_crop_b    = ue_code({6'd0, crop_bottom});
    wire [62:0] crop_head    = (63'd1 << ue_crop_r[70:64]) | ue_crop_r[62:0];
    wire [70:0] se_cqp       = se_code({{12{d_cqp_ofs[4]}}, d_cqp_ofs});
    wire [70:0] ue_dbf_idc   = ue_code({15'd0, d_dbf_idc});
    wire [70:0] se_alpha     = se_code({{13{d_alpha[3]}}, d_alpha});
    wire [70:0] se_beta      = se_code({{13{d_beta[3]}}, d_beta});
    wire signed [8:0] slice_qp_delta = $signed({3'd0, r_qp}) - $signed({{2{r_dqp[6]}}, r_dqp}) - 9'sd26;
    wire [70:0] se_slice_qp  = se_code({{8{slice_qp_delta[8]}}, slice_qp_delta});
    wire [70:0] ue_skip_run  = ue_code({3'd0, r_skip_run});
    wire [13:0] close_run    = (final_slice && r_start && !frame_first) ? {13'd0, r_skip} : r_end_run;
    wire [70:0] ue_close_run = ue_code({3'd0, close_run});
    wire [4:0]  mb_type_val  = r_pcm ? (d_pframe ? 5'd30 : 5'd25) : r_mb_type;
    wire [70:0] ue_mb_type   = ue_code({12'd0, mb_type_val});
    wire [70:0] ue_sub       = ue_code({15'd0, hdr[`GV_R_SUBTYPE_LSB + 2*step[1:0] +: 2]});
    wire [3:0]  i4_mode      = hdr[`GV_R_I4MODE_LSB + 4*step[3:0] +: 4];
    wire [70:0] ue_chroma    = ue_code({15'd0, hdr[`GV_R_CMODE_LSB +: 2]});
    wire [21:0] mvd_pair     = hdr[`GV_R_MVD_LSB + 22*step[3:0] +: 22];
    wire [70:0] se_mvd_x     = se_code({{6{mvd_pair[10]}}, mvd_pair[10:0]});
    wire [70:0] se_mvd_y     = se_code({{6{mvd_pair[21]}}, mvd_pair[21:11]});
    wire [70:0] se_dqp       = se_code({{10{r_dqp[6]}}, r_dqp});
    wire [5:0]  cbp_code_num;
    wire [70:0] ue_cbp       = ue_code({11'd0, cbp_code_num});

    wire [2:0]  pad_trail    = 3'd0 - (pos + 3'd1);
    wire [2:0]  pad_sps      = 3'd0 - (pos + 3'd2);
    wire [2:0]  pad_pps      = 3'd0 - (pos + 3'd4);
    wire [2:0]  pad_pcm      = 3'd0 - pos;

    always @(*) begin
        cand_valid = 1'b0;
        cand_bits  = 64'd0;
        cand_len   = 7'd0;
        cand_raw   = 1'b0;
        cand_last  = 1'b0;
        cand_class = CL_NONE;
        case (state)
            ST_CLOSE: begin
                cand_valid = d_pframe && (close_run != 14'd0);
                cand_bits  = ue_close_run[63:0];
                cand_len   = ue_close_run[70:64];
                cand_class = CL_END;
            end
            ST_TRAIL: begin
                cand_valid = 1'b1;
                cand_bits  = 64'd1 << pad_trail;
                cand_len   = 7'd1 + {4'd0, pad_trail};
            end
            ST_SPS: begin
                cand_valid = 1'b1;
                case (step)
                    5'd0: begin
                        cand_bits = {24'd0, 32'h00000001, 8'h67};
                        cand_len  = 7'd40;
                        cand_raw  = 1'b1;
                    end
                    5'd1: begin
                        cand_bits = {40'd0, 8'd66, 8'hc0, d_level};
                        cand_len  = 7'd24;
                    end
                    5'd2: begin
                        // seq_parameter_set_id 0, log2_max_frame_num_minus4 12,
                        // pic_order_cnt_type 2, max_num_ref_frames 1, no gaps
                        cand_bits = {49'd0, 15'b1_0001101_011_010_0};
                        cand_len  = 7'd15;
                    end
                    5'd3: begin
                        cand_bits = ue_wmb[63:0];
                        cand_len  = ue_wmb[70:64];
                    end
                    5'd4: begin
                        cand_bits = ue_hmb[63:0];
                        cand_len  = ue_hmb[70:64];
                    end
                    5'd5: begin
                        cand_bits = {61'd0, 2'b11, crop};
                        cand_len  = 7'd3;
                    end
                    5'd6: begin
                        cand_valid = crop;
                        cand_bits  = ({crop_head, 1'b1} << ue_crop_b[70:64]) | ue_crop_b[63:0];
                        cand_len   = 7'd1 + ue_crop_r[70:64] + 7'd1 + ue_crop_b[70:64];
                    end
                    default: begin
                        cand_bits = 64'b01 << pad_sps;
                        cand_len  = 7'd2 + {4'd0, pad_sps};
                    end
                endcase
            end
            ST_PPS: begin
                cand_valid = 1'b1;
                case (step)
                    5'd0: begin
                        cand_bits = {24'd0, 32'h00000001, 8'h68};
                        cand_len  = 7'd40;
                        cand_raw  = 1'b1;
                    end
                    5'd1: begin
                        // ids 0 0, CAVLC, one slice group, one reference, no weighting,
                        // pic_init_qp_minus26 0, pic_init_qs_minus26 0
                        cand_bits = {52'd0, 12'b1_1_0_0_1_1_1_0_00_1_1};
                        cand_len  = 7'd12;
                    end
                    5'd2: begin
                        cand_bits = se_cqp[63:0];
                        cand_len  = se_cqp[70:64];
                    end
                    default: begin
                        cand_bits = 64'b1001 << pad_pps;
                        cand_len  = 7'd4 + {4'd0, pad_pps};
                    end
                endcase
            end
            ST_SLICE: begin
                cand_valid = 1'b1;
                case (step)
                    5'd0: begin
                        cand_bits = {24'd0, 32'h00000001, d_idr ? 8'h65 : 8'h61};
                        cand_len  = 7'd40;
                        cand_raw  = 1'b1;
                    end
                    5'd1: begin
                        cand_bits = ue_first_mb[63:0];
                        cand_len  = ue_first_mb[70:64];
                    end
                    5'd2: begin
                        // slice_type 5 or 7, then pic_parameter_set_id 0
                        cand_bits = d_pframe ? {58'd0, 6'b00110_1} : {56'd0, 8'b0001000_1};
                        cand_len  = d_pframe ? 7'd6 : 7'd8;
                    end
                    5'd3: begin
                        cand_bits = {48'd0, d_frame_nm};
                        cand_len  = 7'd16;
                    end
                    5'd4: begin
                        cand_valid = d_idr;
                        cand_bits  = ue_idr_id[63:0];
                        cand_len   = ue_idr_id[70:64];
                    end
                    5'd5: begin
                        // override and list modification flags of P, then dec_ref_pic_marking
                        cand_bits = 64'd0;
                        cand_len  = (d_pframe ? 7'd2 : 7'd0) + (d_idr ? 7'd2 : 7'd1);
                    end
                    5'd6: begin
                        cand_bits = se_slice_qp[63:0];
                        cand_len  = se_slice_qp[70:64];
                    end
                    5'd7: begin
                        cand_bits = ue_dbf_idc[63:0];
                        cand_len  = ue_dbf_idc[70:64];
                    end
                    default: begin
                        cand_valid = (d_dbf_idc != 2'd1);
                        cand_bits  = (se_alpha[63:0] << se_beta[70:64]) | se_beta[63:0];
                        cand_len   = se_alpha[70:64] + se_beta[70:64];
                    end
                endcase
            end
            ST_SKIP_RUN: begin
                cand_valid = 1'b1;
                cand_bits  = ue_skip_run[63:0];
                cand_len   = ue_skip_run[70:64];
                cand_class = CL_MB;
            end
            ST_MB_TYPE: begin
                cand_valid = 1'b1;
                cand_bits  = ue_mb_type[63:0];
                cand_len   = ue_mb_type[70:64];
                cand_class = CL_MB;
            end
            ST_PCM_PAD: begin
                cand_valid = (pad_pcm != 3'd0);
                cand_bits  = 64'd0;
                cand_len   = {4'd0, pad_pcm};
                cand_class = CL_MB;
            end
            ST_PCM_LOW: begin
                cand_valid = 1'b1;
                cand_bits  = {pcm[7:0], pcm[15:8], pcm[23:16], pcm[31:24],
                              pcm[39:32], pcm[47:40], pcm[55:48], pcm[63:56]};
                cand_len   = 7'd64;
                cand_class = CL_MB;
            end
            ST_PCM_HIGH: begin
                cand_valid = 1'b1;
                cand_bits  = {pcm[71:64], pcm[79:72], pcm[87:80], pcm[95:88],
                              pcm[103:96], pcm[111:104], pcm[119:112], pcm[127:120]};
                cand_len   = 7'd64;
                cand_class = CL_MB;
            end
            ST_SUB: begin
                cand_valid = 1'b1;
                cand_bits  = ue_sub[63:0];
                cand_len   = ue_sub[70:64];
                cand_class = CL_MB;
            end
            ST_I4: begin
                cand_valid = 1'b1;
                cand_bits  = (i4_mode[3]) ? 64'd1 : {61'd0, i4_mode[2:0]};
                cand_len   = (i4_mode[3]) ? 7'd1 : 7'd4;
                cand_class = CL_MB;
            end
            ST_CHROMA: begin
                cand_valid = 1'b1;
                cand_bits  = ue_chroma[63:0];
                cand_len   = ue_chroma[70:64];
                cand_class = CL_MB;
            end
            ST_MVD: begin
                cand_valid = (step < r_nmvd);
                cand_bits  = (se_mvd_x[63:0] << se_mvd_y[70:64]) | se_mvd_y[63:0];
                cand_len   = se_mvd_x[70:64] + se_mvd_y[70:64];
                cand_class = CL_MB;
            end
            ST_CBP: begin
                cand_valid = !r_i16;
                cand_bits  = ue_cbp[63:0];
                cand_len   = ue_cbp[70:64];
                cand_class = CL_MB;
            end
            ST_DQP: begin
                cand_valid = (r_cbp != 6'd0) || r_i16;
                cand_bits  = se_dqp[63:0];
                cand_len   = se_dqp[70:64];
                cand_class = CL_MB;
            end
            ST_END: begin
                cand_valid = 1'b1;
                cand_bits  = {44'd0, qp_sum};
                cand_last  = 1'b1;
            end
            default: begin
                cand_valid = 1'b0;
            end
        endcase
    end

    gv_bsw_cbp u_cbp_map (
        .cbp_intra    (is_i4),
        .cbp_value    (r_cbp),
        .cbp_code_num (cbp_code_num)
    );

endmodule
