// Record, deblocking parameters and neighbour context of the chosen macroblock
`include "gv_defs.vh"

module gv_md_rec (
    input  wire               final_pcm,
    input  wire               fin_skip,
    input  wire               fin_intra,
    input  wire               fin_dqp,
    input  wire [5:0]         fin_qp,
    input  wire [12:0]        fin_bits,
    input  wire               best_intra,
    input  wire               best_i16,
    input  wire [4:0]         best_mbtype,
    input  wire [4:0]         pcm_mbtype,
    input  wire [7:0]         best_sub,
    input  wire [63:0]        best_i4,        // record layout of the I4 modes
    input  wire [63:0]        best_i4_mode,   // actual I4 modes in decoding order
    input  wire [5:0]         best_cbp,
    input  wire [4:0]         best_nmvd,
    input  wire [351:0]       best_mvd,
    input  wire [319:0]       best_mv,
    input  wire [134:0]       best_tc,        // 27 x 5 bits by block index
    input  wire [161:0]       best_nc,
    input  wire [1:0]         cbest_mode,
    input  wire [1:0]         cbest_cbp,
    input  wire [49:0]        cbest_tc,       // chroma blocks 17..26 of the intra chroma choice
    input  wire [59:0]        cbest_nc,
    input  wire [6:0]         dqp,
    input  wire               slice_start,
    input  wire               slice_end,
    input  wire [13:0]        skip_run,
    input  wire [13:0]        end_run,
    input  wire [5:0]         end_bits,
    input  wire               oversize,
    input  wire [13:0]        slice_idx,
    input  wire [2047:0]      final_y,
    input  wire [1023:0]      final_c,
    output reg  [`GV_R_W-1:0] hdr,
    output reg  [`GV_F_W-1:0] par,
    output wire [255:0]       lb_pix,
    output wire [136:0]       lb_info,
    output wire [79:0]        mv_bottom,
    output reg  [127:0]       left_y,
    output reg  [63:0]        left_cb,
    output reg  [63:0]        left_cr,
    output reg  [79:0]        mv_right,
    output reg  [19:0]        tc_right,
    output reg  [19:0]        ctc_right,
    output reg  [15:0]        modes_right
);

    function [3:0] blk_of;
        input [1:0] x;
        input [1:0] y;
        begin
            blk_of = {y[1], x[1], y[0], x[0]};
        end
    endfunction

    integer k;
    reg [4:0]  fin_tc [0:26];
    reg [5:0]  fin_nc [0:26];
    reg        fin_i4;
    reg [19:0] tc_bottom;
    reg [19:0] ctc_bottom;
    reg [15:0] modes_bottom;

    // FINAL TOTAL_COEFF AND NC
    always @* begin
        fin_i4 = !final_pcm && best_intra && !best_i16;
        for (k = 0; k < 27; k = k + 1) begin
            fin_tc[k] = final_pcm ? 5'd16 : (fin_skip ? 5'd0 : best_tc[5*k +: 5]);
            fin_nc[k] = best_nc[6*k +: 6];
        end
        if (!final_pcm && best_intra) begin
            for (k = 17; k < 27; k = k + 1) begin
                fin_tc[k] = cbest_tc[5*(k - 17) +: 5];
                fin_nc[k] = cbest_nc[6*(k - 17) +: 6];
            end
        end
    end

    // RECORD
    always @* begin
        hdr = {`GV_R_W{1'b0}};
        hdr[`GV_R_SKIP]  = fin_skip;
        hdr[`GV_R_INTRA] = fin_intra;
        hdr[`GV_R_I16]   = !final_pcm && best_i16;
        hdr[`GV_R_PCM]   = final_pcm;
        hdr[`GV_R_MBTYPE_LSB +: 5]    = final_pcm ? pcm_mbtype : best_mbtype;
        hdr[`GV_R_SUBTYPE_LSB +: 8]   = best_sub;
        hdr[`GV_R_I4MODE_LSB +: 64]   = best_i4;
        hdr[`GV_R_CMODE_LSB +: 2]     = cbest_mode;
        hdr[`GV_R_CBP_LSB +: 6]       = final_pcm ? 6'd0 : best_cbp;
        hdr[`GV_R_DQP_LSB +: 7]       = fin_dqp ? dqp : 7'd0;
        hdr[`GV_R_QP_LSB +: 6]        = fin_qp;
        hdr[`GV_R_SLICE_START]        = slice_start;
        hdr[`GV_R_SLICE_END]          = slice_end;
        hdr[`GV_R_SKIP_RUN_LSB +: 14] = fin_skip ? 14'd0 : skip_run;
        hdr[`GV_R_END_RUN_LSB +: 14]  = end_run;
        hdr[`GV_R_OVERSIZE]           = oversize;
        hdr[`GV_R_EST_BITS_LSB +: 13] = fin_skip ? 13'd0 : fin_bits;
        hdr[`GV_R_END_BITS_LSB +: 8]  = {2'd0, end_bits};
        hdr[`GV_R_NMVD_LSB +: 5]      = best_nmvd;
        hdr[`GV_R_MVD_LSB +: 352]     = best_mvd;
        for (k = 0; k < 27; k = k + 1) begin
            hdr[`GV_R_TC_LSB + 5*k +: 5] = fin_tc[k];
            hdr[`GV_R_NC_LSB + 6*k +: 6] = fin_nc[k];
        end

        // DEBLOCKING PARAMETERS
        par = {`GV_F_W{1'b0}};
        par[`GV_F_QP_LSB +: 6]     = fin_qp;
        par[`GV_F_INTRA]           = fin_intra;
        par[`GV_F_MV_LSB +: 320]   = fin_intra ? 320'd0 : best_mv;
        par[`GV_F_SLICE_LSB +: 14] = slice_idx;
        par[`GV_F_PCM]             = final_pcm;
        for (k = 0; k < 16; k = k + 1) begin
            par[`GV_F_NZ_LSB + k] = fin_tc[{1'b0, blk_of(k[1:0], k[3:2])}] != 5'd0;
        end
    end

    // NEIGHBOUR CONTEXT
    assign mv_bottom = fin_intra ? 80'd0 : best_mv[240 +: 80];

    always @* begin
        for (k = 0; k < 4; k = k + 1) begin
            tc_bottom[5*k +: 5]    = fin_tc[{1'b0, blk_of(k[1:0], 2'd3)}];
            tc_right[5*k +: 5]     = fin_tc[{1'b0, blk_of(2'd3, k[1:0])}];
            modes_bottom[4*k +: 4] = fin_i4 ? best_i4_mode[4*blk_of(k[1:0], 2'd3) +: 4] : 4'd2;
            modes_right[4*k +: 4]  = fin_i4 ? best_i4_mode[4*blk_of(2'd3, k[1:0]) +: 4] : 4'd2;
            mv_right[20*k +: 20]   = fin_intra ? 20'd0 : best_mv[20*(4*k + 3) +: 20];
        end

        // Chroma AC blocks 19..22 Cb and 23..26 Cr, raster within each plane
        ctc_bottom = {fin_tc[26], fin_tc[25], fin_tc[22], fin_tc[21]};
        ctc_right  = {fin_tc[26], fin_tc[24], fin_tc[22], fin_tc[20]};
        if (!final_pcm && (best_intra ? (cbest_cbp != 2'd2) : (best_cbp[5:4] != 2'd2))) begin
            ctc_bottom = 20'd0;
            ctc_right  = 20'd0;
        end

        for (k = 0; k < 16; k = k + 1) begin
            left_y[8*k +: 8] = final_y[8*(16*k + 15) +: 8];
        end
        for (k = 0; k < 8; k = k + 1) begin
            left_cb[8*k +: 8] = final_c[8*(8*k + 7) +: 8];
            left_cr[8*k +: 8] = final_c[512 + 8*(8*k + 7) +: 8];
        end
    end

    assign lb_pix  = {final_c[512 + 8*56 +: 64], final_c[8*56 +: 64], final_y[8*240 +: 128]};
    assign lb_info = {modes_bottom, ctc_bottom, tc_bottom, !fin_intra, mv_bottom};

endmodule
