// Forward transform, quantization and reconstruction of 4x4 residual blocks
module gv_tq #(
    parameter TAG_W = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire signed [4:0]   chroma_qp_offset,

    // BLOCK INPUT
    input  wire                in_valid,
    input  wire [TAG_W-1:0]    in_tag,
    input  wire [1:0]          in_kind,      // 0 luma 4x4, 1 Intra 16x16 luma AC, 2 chroma AC
    input  wire                in_intra,
    input  wire [5:0]          in_qp,        // luma QP of the macroblock
    input  wire [16*9-1:0]     in_residual,  // source minus prediction, raster
    input  wire [16*8-1:0]     in_pred,      // prediction, raster
    input  wire signed [15:0]  in_dc,        // dequantized DC of AC blocks

    // LEVELS
    output wire                lvl_valid,
    output wire [TAG_W-1:0]    lvl_tag,
    output wire [16*16-1:0]    lvl_levels,   // zigzag scan order
    output wire [4:0]          lvl_total_coeff,
    output wire signed [15:0]  lvl_dc_coef,  // unquantized DC for the DC paths

    // RECONSTRUCTION
    output wire                rec_valid,
    output wire [TAG_W-1:0]    rec_tag,
    output wire [16*8-1:0]     rec_pixels,   // raster
    output wire [19:0]         rec_ssd,
    output wire                rec_range_err,

    // DC INPUT
    input  wire                dc_valid,
    input  wire [TAG_W-1:0]    dc_tag,
    input  wire                dc_chroma,    // 2x2 chroma DC in elements 0..3
    input  wire                dc_intra,
    input  wire [5:0]          dc_qp,        // luma QP of the macroblock
    input  wire [16*16-1:0]    dc_coef,      // raster by block position

    // DC RESULT
    output wire                dcq_valid,
    output wire [TAG_W-1:0]    dcq_tag,
    output wire [16*16-1:0]    dcq_levels,   // scan order
    output wire [4:0]          dcq_total_coeff,
    output wire [16*16-1:0]    dcq_deq,      // raster by block position
    output wire                dcq_range_err
);

    localparam KIND_LUMA4X4 = 2'd0;
    localparam REC_STAGES   = 12;

    integer k;
    integer row;
    integer col;

    // VALID PIPELINE
    reg [REC_STAGES:1] valid_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_reg <= {REC_STAGES{1'b0}};
        end else begin
            valid_reg <= {valid_reg[REC_STAGES-1:1], in_valid};
        end
    end

    // TAG AND KIND PIPELINE
    reg [TAG_W-1:0] tag_reg [1:REC_STAGES];
    reg [1:0]       kind_reg [1:5];
    reg signed [15:0] dc_in_reg [1:5];

    always @(posedge clk) begin
        tag_reg[1]   <= in_tag;
        kind_reg[1]  <= in_kind;
        dc_in_reg[1] <= in_dc;
        for (k = 2; k <= REC_STAGES; k = k + 1) begin
            tag_reg[k] <= tag_reg[k-1];
        end
        for (k = 2; k <= 5; k = k + 1) begin
            kind_reg[k] <= kind_reg[k-1];
        end
        for (k = 2; k <= 5; k = k + 1) begin
            dc_in_reg[k] <= dc_in_reg[k-1];
        end
    end

    // STAGE 1 INPUT REGISTERS
    reg signed [11:0] res_1 [0:15];
    reg        [7:0] pred_1 [0:15];
    reg              intra_1;
    reg        [5:0] qp_1;
    reg signed [4:0] offset_1;

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            res_1[k]  <= {{3{in_residual[9*k+8]}}, in_residual[9*k +: 9]};
            pred_1[k] <= in_pred[8*k +: 8];
        end
        intra_1  <= in_intra;
        qp_1     <= in_qp;
        offset_1 <= chroma_qp_offset;
    end

    // STAGE 2 ROW TRANSFORM AND PARAMETERS
    wire [3:0]  param_div;
    wire [13:0] param_mf_even;
    wire [13:0] param_mf_odd;
    wire [13:0] param_mf_mixed;
    wire [4:0]  param_v_even;
    wire [4:0]  param_v_odd;
    wire [4:0]  param_v_mixed;
    wire [21:0] param_offset;

    gv_tq_param u_param (
        .qp               (qp_1),
        .chroma           (kind_reg[1] == 2'd2),
        .chroma_qp_offset (offset_1),
        .intra            (intra_1),
        .qp_div           (param_div),
        .mf_even          (param_mf_even),
        .mf_odd           (param_mf_odd),
        .mf_mixed         (param_mf_mixed),
        .v_even           (param_v_even),
        .v_odd            (param_v_odd),
        .v_mixed          (param_v_mixed),
        .round_offset     (param_offset)
    );

    reg signed [15:0] rowt_next [0:15];
    reg        [7:0]  src_next [0:15];
    reg signed [11:0] row_a;
    reg signed [11:0] row_b;
    reg signed [11:0] row_c;
    reg signed [11:0] row_d;
    reg signed [11:0] row_t [0:3];
    /* verilator lint_off UNUSEDSIGNAL */
    // The source sum of a legal block is 0..255, so its carry is dropped
    reg        [8:0]  src_sum;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(*) begin
        for (row = 0; row < 4; row = row + 1) begin
            row_a    = res_1[4*row] + res_1[4*row+3];
            row_b    = res_1[4*row+1] + res_1[4*row+2];
            row_c    = res_1[4*row+1] - res_1[4*row+2];
            row_d    = res_1[4*row] - res_1[4*row+3];
            row_t[0] = row_a + row_b;
            row_t[1] = (row_d <<< 1) + row_c;
            row_t[2] = row_a - row_b;
            row_t[3] = row_d - (row_c <<< 1);
            for (col = 0; col < 4; col = col + 1) begin
                rowt_next[4*row+col] = {{4{row_t[col][11]}}, row_t[col]};
            end
        end
        for (k = 0; k < 16; k = k + 1) begin
            src_sum     = {1'b0, pred_1[k]} + res_1[k][8:0];
            src_next[k] = src_sum[7:0];
        end
    end

    reg signed [15:0] rowt_2 [0:15];
    reg        [7:0]  pred_2 [0:15];
    reg        [7:0]  src_2 [0:15];
    reg        [3:0]  div_reg [2:4];
    reg        [13:0] mf_2 [0:2];
    reg        [4:0]  v_reg [2:4][0:2];
    reg        [21:0] offset_reg [2:4];

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            rowt_2[k] <= rowt_next[k];
            src_2[k]  <= src_next[k];
            pred_2[k] <= pred_1[k];
        end
        div_reg[2]    <= param_div;
        mf_2[0]       <= param_mf_even;
        mf_2[1]       <= param_mf_odd;
        mf_2[2]       <= param_mf_mixed;
        v_reg[2][0]   <= param_v_even;
        v_reg[2][1]   <= param_v_odd;
        v_reg[2][2]   <= param_v_mixed;
        offset_reg[2] <= param_offset;
        for (k = 3; k <= 4; k = k + 1) begin
            div_reg[k] <= div_reg[k-1];
        end
        for (k = 3; k <= 4; k = k + 1) begin
            v_reg[k][0] <= v_reg[k-1][0];
            v_reg[k][1] <= v_reg[k-1][1];
            v_reg[k][2] <= v_reg[k-1][2];
        end
        for (k = 3; k <= 4; k = k + 1) begin
            offset_reg[k] <= offset_reg[k-1];
        end
    end

    // STAGE 3 COLUMN TRANSFORM
    reg signed [15:0] coef_next [0:15];
    reg signed [15:0] col_a;
    reg signed [15:0] col_b;
    reg signed [15:0] col_c;
    reg signed [15:0] col_d;

    always @(*) begin
        for (col = 0; col < 4; col = col + 1) begin
            col_a = rowt_2[col] + rowt_2[col+12];
            col_b = rowt_2[col+4] + rowt_2[col+8];
            col_c = rowt_2[col+4] - rowt_2[col+8];
            col_d = rowt_2[col] - rowt_2[col+12];
            coef_next[col]    = col_a + col_b;
            coef_next[col+4]  = (col_d <<< 1) + col_c;
            coef_next[col+8]  = col_a - col_b;
            coef_next[col+12] = col_d - (col_c <<< 1);
        end
    end

    reg signed [15:0] coef_3 [0:15];
    reg        [13:0] mf_3 [0:15];

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            coef_3[k] <= coef_next[k];
            mf_3[k]   <= mf_2[position_class(k[2], k[0])];
        end
    end

    // STAGE 4 SCALE
    reg [28:0]        prod_next [0:15];
    reg [14:0]        magnitude;
    /* verilator lint_off UNUSEDSIGNAL */
    // Coefficients stay within 15 bits of magnitude, so the sign bit of the negation is dropped
    reg signed [15:0] negated;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(*) begin
        for (k = 0; k < 16; k = k + 1) begin
            negated      = -coef_3[k];
            magnitude    = coef_3[k][15] ? negated[14:0] : coef_3[k][14:0];
            prod_next[k] = magnitude * mf_3[k];
        end
    end

    reg [28:0]        prod_4 [0:15];
    reg               neg_4 [0:15];
    reg signed [15:0] dc_coef_4;

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            prod_4[k] <= prod_next[k];
            neg_4[k]  <= coef_3[k][15];
        end
        dc_coef_4 <= coef_3[0];
    end

    // STAGE 5 QUANTIZE
    reg signed [15:0] level_next [0:15];
    reg [29:0]        rounded;
    /* verilator lint_off UNUSEDSIGNAL */
    // A level of a 9-bit residual fits 15 bits at every QP
    reg [29:0]        shifted;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(*) begin
        for (k = 0; k < 16; k = k + 1) begin
            rounded = {1'b0, prod_4[k]} + {8'd0, offset_reg[4]};
            shifted = rounded >> (5'd15 + {1'b0, div_reg[4]});
            if (k == 0 && kind_reg[4] != KIND_LUMA4X4) begin
                level_next[k] = 16'sd0;
            end else if (neg_4[k]) begin
                level_next[k] = -$signed({1'b0, shifted[14:0]});
            end else begin
                level_next[k] = $signed({1'b0, shifted[14:0]});
            end
        end
    end

    // The dequantization scales carry their shift by QP / 6, which is at most 8
    reg signed [15:0] level_5 [0:15];
    reg signed [15:0] dc_coef_5;
    reg        [12:0] scale_5 [0:2];

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            level_5[k] <= level_next[k];
        end
        dc_coef_5 <= dc_coef_4;
        for (k = 0; k < 3; k = k + 1) begin
            scale_5[k] <= {8'd0, v_reg[4][k]} << div_reg[4];
        end
    end

    // STAGE 6 SCAN AND COUNT
    reg [16*16-1:0] levels_next;
    reg [4:0]       count_next;

    always @(*) begin
        count_next = 5'd0;
        for (k = 0; k < 16; k = k + 1) begin
            levels_next[16*k +: 16] = level_5[zigzag(k)];
            count_next = count_next + {4'd0, level_5[k] != 16'sd0};
        end
    end

    reg [16*16-1:0]   levels_6;
    reg [4:0]         total_6;
    reg signed [15:0] dc_coef_6;

    always @(posedge clk) begin
        levels_6  <= levels_next;
        total_6   <= count_next;
        dc_coef_6 <= dc_coef_5;
    end

    assign lvl_valid       = valid_reg[6];
    assign lvl_tag         = tag_reg[6];
    assign lvl_levels      = levels_6;
    assign lvl_total_coeff = total_6;
    assign lvl_dc_coef     = dc_coef_6;

    // STAGE 6 DEQUANTIZE
    reg signed [17:0] deq_next [0:15];
    reg        [15:0] deq_range_next;
    reg signed [28:0] scaled;

    always @(*) begin
        deq_range_next = 16'd0;
        for (k = 0; k < 16; k = k + 1) begin
            scaled = level_5[k] * $signed({1'b0, scale_5[position_class(k[2], k[0])]});
            if (k == 0 && kind_reg[5] != KIND_LUMA4X4) begin
                deq_next[k] = {{2{dc_in_reg[5][15]}}, dc_in_reg[5]};
            end else begin
                deq_next[k]       = {{2{scaled[15]}}, scaled[15:0]};
                deq_range_next[k] = out_of_range(scaled);
            end
        end
    end

    // Range flags are kept per coefficient and joined in the next stage
    reg signed [17:0] deq_6 [0:15];
    reg        [15:0] range_6;

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            deq_6[k] <= deq_next[k];
        end
        range_6 <= deq_range_next;
    end

    // STAGE 7 INVERSE ROWS
    reg signed [19:0] irow_next [0:15];
    reg               irow_range_next;
    reg signed [17:0] inv_e [0:3];
    reg signed [17:0] inv_f [0:3];

    always @(*) begin
        irow_range_next = |range_6;
        for (row = 0; row < 4; row = row + 1) begin
            inv_e[0] = deq_6[4*row] + deq_6[4*row+2];
            inv_e[1] = deq_6[4*row] - deq_6[4*row+2];
            inv_e[2] = (deq_6[4*row+1] >>> 1) - deq_6[4*row+3];
            inv_e[3] = deq_6[4*row+1] + (deq_6[4*row+3] >>> 1);
            inv_f[0] = inv_e[0] + inv_e[3];
            inv_f[1] = inv_e[1] + inv_e[2];
            inv_f[2] = inv_e[1] - inv_e[2];
            inv_f[3] = inv_e[0] - inv_e[3];
            for (col = 0; col < 4; col = col + 1) begin
                irow_next[4*row+col] = {{2{inv_f[col][17]}}, inv_f[col]};
                irow_range_next = irow_range_next | out_of_range({{11{inv_e[col][17]}}, inv_e[col]});
            end
        end
    end

    reg signed [19:0] irow_7 [0:15];
    reg               range_7;

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            irow_7[k] <= irow_next[k];
        end
        range_7 <= irow_range_next;
    end

    // STAGE 8 INVERSE COLUMNS
    reg signed [19:0] icol_next [0:15];
    reg               icol_range_next;
    reg signed [19:0] inv_g [0:3];

    always @(*) begin
        icol_range_next = range_7;
        for (k = 0; k < 16; k = k + 1) begin
            icol_range_next = icol_range_next | out_of_range({{9{irow_7[k][19]}}, irow_7[k]});
        end
        for (col = 0; col < 4; col = col + 1) begin
            inv_g[0] = irow_7[col] + irow_7[col+8];
            inv_g[1] = irow_7[col] - irow_7[col+8];
            inv_g[2] = (irow_7[col+4] >>> 1) - irow_7[col+12];
            inv_g[3] = irow_7[col+4] + (irow_7[col+12] >>> 1);
            icol_next[col]    = inv_g[0] + inv_g[3];
            icol_next[col+4]  = inv_g[1] + inv_g[2];
            icol_next[col+8]  = inv_g[1] - inv_g[2];
            icol_next[col+12] = inv_g[0] - inv_g[3];
            for (row = 0; row < 4; row = row + 1) begin
                icol_range_next = icol_range_next | out_of_range({{9{inv_g[row][19]}}, inv_g[row]});
            end
        end
    end

    reg signed [19:0] icol_8 [0:15];
    reg               range_8;

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            icol_8[k] <= icol_next[k];
        end
        range_8 <= icol_range_next;
    end

    // PIXEL PIPELINE
    reg [7:0] pred_d [3:8][0:15];
    reg [7:0] src_d [3:9][0:15];

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            pred_d[3][k] <= pred_2[k];
            src_d[3][k]  <= src_2[k];
        end
        for (row = 4; row <= 8; row = row + 1) begin
            for (k = 0; k < 16; k = k + 1) begin
                pred_d[row][k] <= pred_d[row-1][k];
            end
        end
        for (row = 4; row <= 9; row = row + 1) begin
            for (k = 0; k < 16; k = k + 1) begin
                src_d[row][k] <= src_d[row-1][k];
            end
        end
    end

    // STAGE 9 RECONSTRUCT
    reg [7:0]         rec_next [0:15];
    reg               rec_range_next;
    reg signed [19:0] residual_rec;
    reg signed [20:0] sum_rec;

    always @(*) begin
        rec_range_next = range_8;
        for (k = 0; k < 16; k = k + 1) begin
            rec_range_next = rec_range_next | out_of_range({{9{icol_8[k][19]}}, icol_8[k]});
            residual_rec   = (icol_8[k] + 20'sd32) >>> 6;
            sum_rec        = $signed({13'd0, pred_d[8][k]}) + {residual_rec[19], residual_rec};
            if (sum_rec < 0) begin
                rec_next[k] = 8'd0;
            end else if (sum_rec > 21'sd255) begin
                rec_next[k] = 8'd255;
            end else begin
                rec_next[k] = sum_rec[7:0];
            end
        end
    end

    reg [7:0] rec_9 [0:15];
    reg       range_9;

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            rec_9[k] <= rec_next[k];
        end
        range_9 <= rec_range_next;
    end

    // STAGE 10 SQUARED ERROR
    reg [15:0]        square_next [0:15];
    reg signed [8:0]  error;
    /* verilator lint_off UNUSEDSIGNAL */
    // The square of a 9-bit difference fits 16 bits
    reg signed [17:0] square;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(*) begin
        for (k = 0; k < 16; k = k + 1) begin
            error          = $signed({1'b0, src_d[9][k]}) - $signed({1'b0, rec_9[k]});
            square         = error * error;
            square_next[k] = square[15:0];
        end
    end

    reg [7:0]  rec_10 [0:15];
    reg [15:0] square_10 [0:15];
    reg        range_10;

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            square_10[k] <= square_next[k];
            rec_10[k]    <= rec_9[k];
        end
        range_10 <= range_9;
    end

    // STAGE 11 PARTIAL SUMS
    reg [18:0] half_next [0:1];

    always @(*) begin
        for (row = 0; row < 2; row = row + 1) begin
            half_next[row] = 19'd0;
            for (k = 0; k < 8; k = k + 1) begin
                half_next[row] = half_next[row] + {3'd0, square_10[8*row+k]};
            end
        end
    end

    reg [7:0]  rec_11 [0:15];
    reg [18:0] half_11 [0:1];
    reg        range_11;

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            rec_11[k] <= rec_10[k];
        end
        half_11[0] <= half_next[0];
        half_11[1] <= half_next[1];
        range_11   <= range_10;
    end

    // STAGE 12 OUTPUT
    reg [16*8-1:0] rec_12;
    reg [19:0]     ssd_12;
    reg            range_12;

    always @(posedge clk) begin
        for (k = 0; k < 16; k = k + 1) begin
            rec_12[8*k +: 8] <= rec_11[k];
        end
        ssd_12   <= {1'b0, half_11[0]} + {1'b0, half_11[1]};
        range_12 <= range_11;
    end

    assign rec_valid     = valid_reg[12];
    assign rec_tag       = tag_reg[12];
    assign rec_pixels    = rec_12;
    assign rec_ssd       = ssd_12;
    assign rec_range_err = range_12;

    // DC PATH
    gv_tq_dc #(
        .TAG_W (TAG_W)
    ) u_dc (
        .clk              (clk),
        .rst_n            (rst_n),
        .chroma_qp_offset (chroma_qp_offset),
        .dc_valid         (dc_valid),
        .dc_tag           (dc_tag),
        .dc_chroma        (dc_chroma),
        .dc_intra         (dc_intra),
        .dc_qp            (dc_qp),
        .dc_coef          (dc_coef),
        .dcq_valid        (dcq_valid),
        .dcq_tag          (dcq_tag),
        .dcq_levels       (dcq_levels),
        .dcq_total_coeff  (dcq_total_coeff),
        .dcq_deq          (dcq_deq),
        .dcq_range_err    (dcq_range_err)
    );

    // TABLES
    function automatic [1:0] position_class;
        input row_odd;
        input col_odd;
        begin
            if (!row_odd && !col_odd) begin
                position_class = 2'd0;
            end else if (row_odd && col_odd) begin
                position_class = 2'd1;
            end else begin
                position_class = 2'd2;
            end
        end
    endfunction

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

    // True when a value leaves the signed 16-bit range of clause 8.5.12
    function automatic out_of_range;
        input signed [28:0] value;
        begin
            out_of_range = (value > 29'sd32767) || (value < -29'sd32768);
        end
    endfunction

endmodule
