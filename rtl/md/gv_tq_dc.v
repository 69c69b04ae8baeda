// Luma DC and chroma DC transform, quantization and dequantization
module gv_tq_dc #(
    parameter TAG_W = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire signed [4:0]   chroma_qp_offset,

    input  wire                dc_valid,
    input  wire [TAG_W-1:0]    dc_tag,
    input  wire                dc_chroma,
    input  wire                dc_intra,
    input  wire [5:0]          dc_qp,
    input  wire [16*16-1:0]    dc_coef,

    output wire                dcq_valid,
    output wire [TAG_W-1:0]    dcq_tag,
    output wire [16*16-1:0]    dcq_levels,
    output wire [4:0]          dcq_total_coeff,
    output wire [16*16-1:0]    dcq_deq,
    output wire                dcq_range_err
);

    localparam STAGES = 8;

    integer k;
    integer row;
    integer col;

    // VALID PIPELINE
    reg [STAGES:1] valid_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_reg <= {STAGES{1'b0}};
        end else begin
            valid_reg <= {valid_reg[STAGES-1:1], dc_valid};
        end
    end

    // CONTROL PIPELINE
    reg [TAG_W-1:0] tag_reg [1:STAGES];
    reg             chroma_reg [1:STAGES];

    always @(posedge clk) begin
        tag_reg[1]    <= dc_tag;
        chroma_reg[1] <= dc_chroma;
        for (k = 2; k <= STAGES; k = k + 1) begin
            tag_reg[k]    <= tag_reg[k-1];
            chroma_reg[k] <= chroma_reg[k-1];
        end
    end

    // STAGE 1 INPUT REGISTERS
    reg signed [19:0] coef_1 [0:15];
    reg               intra_1;
    reg        [5:0]  qp_1;
    reg signed [4:0]  offset_1;

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            coef_1[k] <= {{4{dc_coef[16*k+15]}}, dc_coef[16*k +: 16]};
        end
        intra_1  <= dc_intra;
        qp_1     <= dc_qp;
        offset_1 <= chroma_qp_offset;
    end

    // STAGE 2 FIRST HADAMARD PASS
    wire [3:0]  param_div;
    wire [13:0] param_mf;
    wire [13:0] unused_mf_odd;
    wire [13:0] unused_mf_mixed;
    wire [4:0]  param_v;
    wire [4:0]  unused_v_odd;
    wire [4:0]  unused_v_mixed;
    wire [21:0] param_offset;

    gv_tq_param u_param (
        .qp               (qp_1),
        .chroma           (chroma_reg[1]),
        .chroma_qp_offset (offset_1),
        .intra            (intra_1),
        .qp_div           (param_div),
        .mf_even          (param_mf),
        .mf_odd           (unused_mf_odd),
        .mf_mixed         (unused_mf_mixed),
        .v_even           (param_v),
        .v_odd            (unused_v_odd),
        .v_mixed          (unused_v_mixed),
        .round_offset     (param_offset)
    );

    reg signed [19:0] pass_next [0:15];
    reg signed [19:0] hada [0:3];

    always @(*) begin
        for (row = 0; row < 4; row = row + 1) begin
            hada[0] = coef_1[4*row] + coef_1[4*row+1];
            hada[1] = coef_1[4*row+2] + coef_1[4*row+3];
            hada[2] = coef_1[4*row] - coef_1[4*row+1];
            hada[3] = coef_1[4*row+2] - coef_1[4*row+3];
            pass_next[4*row]   = hada[0] + hada[1];
            pass_next[4*row+1] = hada[0] - hada[1];
            pass_next[4*row+2] = hada[2] - hada[3];
            pass_next[4*row+3] = hada[2] + hada[3];
        end

        // The 2x2 chroma transform is done in this stage alone
        if (chroma_reg[1]) begin
            pass_next[0] = coef_1[0] + coef_1[1] + coef_1[2] + coef_1[3];
            pass_next[1] = coef_1[0] - coef_1[1] + coef_1[2] - coef_1[3];
            pass_next[2] = coef_1[0] + coef_1[1] - coef_1[2] - coef_1[3];
            pass_next[3] = coef_1[0] - coef_1[1] - coef_1[2] + coef_1[3];
        end
    end

    reg signed [19:0] pass_2 [0:15];
    reg        [3:0]  div_reg [2:4];
    reg        [13:0] mf_reg [2:3];
    reg        [4:0]  v_reg [2:4];
    reg        [21:0] offset_reg [2:4];

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            pass_2[k] <= pass_next[k];
        end
        div_reg[2]    <= param_div;
        mf_reg[2]     <= param_mf;
        v_reg[2]      <= param_v;
        offset_reg[2] <= param_offset;
        for (k = 3; k <= 4; k = k + 1) begin
            div_reg[k] <= div_reg[k-1];
        end
        mf_reg[3] <= mf_reg[2];
        for (k = 3; k <= 4; k = k + 1) begin
            v_reg[k] <= v_reg[k-1];
        end
        for (k = 3; k <= 4; k = k + 1) begin
            offset_reg[k] <= offset_reg[k-1];
        end
    end

    // STAGE 3 SECOND PASS AND HALVING
    reg signed [19:0] trans_next [0:15];
    reg signed [19:0] column [0:3];

    always @(*) begin
        for (col = 0; col < 4; col = col + 1) begin
            column[0] = pass_2[col] + pass_2[col+4];
            column[1] = pass_2[col+8] + pass_2[col+12];
            column[2] = pass_2[col] - pass_2[col+4];
            column[3] = pass_2[col+8] - pass_2[col+12];
            trans_next[col]    = (column[0] + column[1]) >>> 1;
            trans_next[col+4]  = (column[0] - column[1]) >>> 1;
            trans_next[col+8]  = (column[2] - column[3]) >>> 1;
            trans_next[col+12] = (column[2] + column[3]) >>> 1;
        end
        if (chroma_reg[2]) begin
            for (k = 0; k < 16; k = k + 1) begin
                trans_next[k] = (k < 4) ? pass_2[k] : 20'sd0;
            end
        end
    end

    reg signed [19:0] trans_3 [0:15];

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            trans_3[k] <= trans_next[k];
        end
    end

    // STAGE 4 SCALE
    reg [32:0]        prod_next [0:15];
    /* verilator lint_off UNUSEDSIGNAL */
    // DC terms stay within 19 bits of magnitude, and a level fits 15 bits at every QP
    reg signed [19:0] negated;
    reg        [18:0] magnitude;

    always @(*) begin
        for (k = 0; k < 16; k = k + 1) begin
            negated      = -trans_3[k];
            magnitude    = trans_3[k][19] ? negated[18:0] : trans_3[k][18:0];
            prod_next[k] = magnitude * mf_reg[3];
        end
    end

    reg [32:0] prod_4 [0:15];
    reg        neg_4 [0:15];

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            prod_4[k] <= prod_next[k];
            neg_4[k]  <= trans_3[k][19];
        end
    end

    // STAGE 5 QUANTIZE
    reg signed [15:0] level_next [0:15];
    reg [33:0]        rounded;
    reg [33:0]        shifted;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(*) begin
        for (k = 0; k < 16; k = k + 1) begin
            rounded = {1'b0, prod_4[k]} + {11'd0, offset_reg[4], 1'b0};
            shifted = rounded >> (5'd16 + {1'b0, div_reg[4]});
            if (neg_4[k]) begin
                level_next[k] = -$signed({1'b0, shifted[14:0]});
            end else begin
                level_next[k] = $signed({1'b0, shifted[14:0]});
            end
        end
    end

    // The scale already holds the factor 2^(QP / 6) of the dequantization. It passes through the linear inverse
    // transform, so the last stage shifts by a constant, and QP / 6 is at most 8, so the scale fits 17 bits.
    reg signed [15:0] level_5 [0:15];
    reg        [16:0] scale_5;

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            level_5[k] <= level_next[k];
        end
        scale_5 <= {8'd0, v_reg[4], 4'd0} << div_reg[4];
    end

    // STAGE 6 PRESCALE AND SCAN
    reg signed [37:0] scaled_next [0:15];
    reg [16*16-1:0]   levels_next;
    reg [4:0]         count_next;

    always @(*) begin
        count_next = 5'd0;
        for (k = 0; k < 16; k = k + 1) begin
            scaled_next[k] = level_5[k] * $signed({1'b0, scale_5});
            levels_next[16*k +: 16] = chroma_reg[5] ? level_5[k] : level_5[zigzag(k)];
            count_next = count_next + {4'd0, level_5[k] != 16'sd0};
        end

        // The luma rounding of the last stage rides on the first term, which enters every output with a plus sign
        if (!chroma_reg[5]) begin
            scaled_next[0] = scaled_next[0] + 38'sd32;
        end
    end

    reg signed [37:0] scaled_6 [0:15];
    reg [16*16-1:0]   levels_6;
    reg [4:0]         total_6;

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            scaled_6[k] <= scaled_next[k];
        end
        levels_6 <= levels_next;
        total_6  <= count_next;
    end

    // STAGE 7 INVERSE FIRST PASS AND FIRST COLUMN LEVEL
    // Entries 4 * col to 4 * col + 3 hold the sums and differences of rows 0 and 1 and of rows 2 and 3.
    // In chroma mode entry 4 * k holds output k.
    reg signed [37:0] inv_next [0:15];
    reg signed [37:0] inv [0:3];
    reg signed [37:0] row_out [0:15];

    always @(*) begin
        for (row = 0; row < 4; row = row + 1) begin
            inv[0] = scaled_6[4*row] + scaled_6[4*row+1];
            inv[1] = scaled_6[4*row+2] + scaled_6[4*row+3];
            inv[2] = scaled_6[4*row] - scaled_6[4*row+1];
            inv[3] = scaled_6[4*row+2] - scaled_6[4*row+3];
            row_out[4*row]   = inv[0] + inv[1];
            row_out[4*row+1] = inv[0] - inv[1];
            row_out[4*row+2] = inv[2] - inv[3];
            row_out[4*row+3] = inv[2] + inv[3];
        end

        for (col = 0; col < 4; col = col + 1) begin
            inv_next[4*col]   = row_out[col] + row_out[col+4];
            inv_next[4*col+1] = row_out[col+8] + row_out[col+12];
            inv_next[4*col+2] = row_out[col] - row_out[col+4];
            inv_next[4*col+3] = row_out[col+8] - row_out[col+12];
        end

        if (chroma_reg[6]) begin
            for (k = 0; k < 16; k = k + 1) begin
                inv_next[k] = 38'sd0;
            end
            inv_next[0]  = scaled_6[0] + scaled_6[1] + scaled_6[2] + scaled_6[3];
            inv_next[4]  = scaled_6[0] - scaled_6[1] + scaled_6[2] - scaled_6[3];
            inv_next[8]  = scaled_6[0] + scaled_6[1] - scaled_6[2] - scaled_6[3];
            inv_next[12] = scaled_6[0] - scaled_6[1] - scaled_6[2] + scaled_6[3];
        end
    end

    reg signed [37:0] inv_7 [0:15];
    reg [16*16-1:0]   levels_7;
    reg [4:0]         total_7;

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            inv_7[k] <= inv_next[k];
        end
        levels_7 <= levels_6;
        total_7  <= total_6;
    end

    // STAGE 8 SECOND COLUMN LEVEL AND SHIFT
    reg signed [37:0] product [0:15];
    reg signed [37:0] result;
    reg [16*16-1:0]   deq_next;
    reg               range_next;

    always @(*) begin
        for (col = 0; col < 4; col = col + 1) begin
            product[col]    = inv_7[4*col] + inv_7[4*col+1];
            product[col+4]  = inv_7[4*col] - inv_7[4*col+1];
            product[col+8]  = inv_7[4*col+2] - inv_7[4*col+3];
            product[col+12] = inv_7[4*col+2] + inv_7[4*col+3];
        end
        if (chroma_reg[7]) begin
            for (k = 0; k < 16; k = k + 1) begin
                product[k] = 38'sd0;
            end
            product[0] = inv_7[0];
            product[1] = inv_7[4];
            product[2] = inv_7[8];
            product[3] = inv_7[12];
        end

        range_next = 1'b0;
        for (k = 0; k < 16; k = k + 1) begin
            if (chroma_reg[7]) begin
                result = product[k] >>> 5;
            end else begin
                result = product[k] >>> 6;
            end
            deq_next[16*k +: 16] = result[15:0];
            range_next = range_next | (result > 38'sd32767) | (result < -38'sd32768);
        end
    end

    reg [16*16-1:0] levels_8;
    reg [4:0]       total_8;
    reg [16*16-1:0] deq_8;
    reg             range_8;

    always @(posedge clk) begin
        levels_8 <= levels_7;
        total_8  <= total_7;
        deq_8    <= deq_next;
        range_8  <= range_next;
    end

    assign dcq_valid       = valid_reg[8];
    assign dcq_tag         = tag_reg[8];
    assign dcq_levels      = levels_8;
    assign dcq_total_coeff = total_8;
    assign dcq_deq         = deq_8;
    assign dcq_range_err   = range_8;

    // TABLES
    function automatic [3:0] zigzag;
        input integer index;
        begin
            case (index)
                0:       zigzag = 4'd0;
                1:       zigzag = 4'd1;
                2:       zigzag = 4'd4;
                3:       zigzag = 4'd8;
                4:       zigzag = 4'd5;
                5:       zigzag = 4'd2;
                6:       zigzag = 4'd3;
                7:       zigzag = 4'd6;
                8:       zigzag = 4'd9;
                9:       zigzag = 4'd12;
                10:      zigzag = 4'd13;
                11:      zigzag = 4'd10;
                12:      zigzag = 4'd7;
                13:      zigzag = 4'd11;
                14:      zigzag = 4'd14;
                default: zigzag = 4'd15;
            endcase
        end
    endfunction

endmodule
