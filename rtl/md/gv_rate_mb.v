// Bit count of one macroblock from its syntax fields and coded blocks
module gv_rate_mb #(
    parameter TAG_W = 8
) (
    input  wire                clk,
    input  wire                rst_n,

    input  wire                in_valid,
    input  wire [TAG_W-1:0]    in_tag,
    input  wire                in_p_slice,
    input  wire [13:0]         in_skip_run,  // skipped MBs before this one
    input  wire [4:0]          in_mb_type,   // as coded in this slice type
    input  wire [7:0]          in_sub_types, // 2 bits per 8x8
    input  wire [63:0]         in_i4_modes,  // 4 bits per block: 8 predicted, 0..7 rem_intra4x4_pred_mode
    input  wire [1:0]          in_chroma_mode,
    input  wire [5:0]          in_cbp,
    input  wire signed [6:0]   in_qp_delta,
    input  wire [4:0]          in_num_mvd,
    input  wire [16*22-1:0]    in_mvd,       // pairs of 11 bits, x first, syntax order
    input  wire [27*10-1:0]    in_blk_bits,  // by coefficient block index

    output wire                out_valid,
    output wire [TAG_W-1:0]    out_tag,
    output wire [15:0]         out_bits,     // skip run plus macroblock_layer
    output wire [15:0]         out_layer_bits
);

    integer k;
    genvar  g;

    // MACROBLOCK CLASS
    wire [4:0] intra_type = in_p_slice ? in_mb_type - 5'd5 : in_mb_type;
    wire       is_intra   = !in_p_slice || in_mb_type >= 5'd5;
    wire       is_i4      = is_intra && intra_type == 5'd0;
    wire       is_i16     = is_intra && intra_type != 5'd0;
    wire       is_p8x8    = in_p_slice && (in_mb_type == 5'd3 || in_mb_type == 5'd4);

    // EXP-GOLOMB LENGTHS
    wire [5:0] run_length;
    wire [5:0] type_length;
    wire [5:0] qp_length;
    wire [5:0] mvd_length [0:31];

    gv_rate_ue_len u_run_len (
        .value  ({2'd0, in_skip_run}),
        .length (run_length)
    );

    gv_rate_ue_len u_type_len (
        .value  ({11'd0, in_mb_type}),
        .length (type_length)
    );

    gv_rate_se_len u_qp_len (
        .value  ({{9{in_qp_delta[6]}}, in_qp_delta}),
        .length (qp_length)
    );

    generate
        for (g = 0; g < 32; g = g + 1) begin : g_mvd
            gv_rate_se_len u_mvd_len (
                .value  ({{5{in_mvd[11*g+10]}}, in_mvd[11*g +: 11]}),
                .length (mvd_length[g])
            );
        end
    endgenerate

    // STAGE 1 ELEMENT LENGTHS
    reg [7:0] header_next;                   // mb_type, sub types, modes, cbp, qp delta
    reg [5:0] cbp_length;
    reg [9:0] mvd_next [0:3];
    reg [9:0] block_next [0:26];
    reg       coded;

    always @(*) begin
        header_next = {2'd0, type_length};

        if (is_p8x8) begin
            for (k = 0; k < 4; k = k + 1) begin
                case (in_sub_types[2*k +: 2])
                    2'd0:    header_next = header_next + 8'd1;
                    2'd3:    header_next = header_next + 8'd5;
                    default: header_next = header_next + 8'd3;
                endcase
            end
        end

        if (is_i4) begin
            for (k = 0; k < 16; k = k + 1) begin
                header_next = header_next + (in_i4_modes[4*k+3] ? 8'd1 : 8'd4);
            end
        end

        if (is_intra) begin
            case (in_chroma_mode)
                2'd0:    header_next = header_next + 8'd1;
                2'd3:    header_next = header_next + 8'd5;
                default: header_next = header_next + 8'd3;
            endcase
        end

        cbp_length = is_intra ? cbp_intra_length(in_cbp) : cbp_inter_length(in_cbp);
        if (!is_i16) begin
            header_next = header_next + {2'd0, cbp_length};
        end
        if (is_i16 || in_cbp != 6'd0) begin
            header_next = header_next + {2'd0, qp_length};
        end

        for (k = 0; k < 4; k = k + 1) begin
            mvd_next[k] = 10'd0;
        end
        for (k = 0; k < 32; k = k + 1) begin
            if (!is_intra && k < 2 * in_num_mvd) begin
                mvd_next[k/8] = mvd_next[k/8] + {4'd0, mvd_length[k]};
            end
        end

        for (k = 0; k < 27; k = k + 1) begin
            if (k < 16) begin
                coded = is_i16 ? in_cbp[3:0] != 4'd0 : in_cbp[k/4];
            end else if (k == 16) begin
                coded = is_i16;
            end else if (k < 19) begin
                coded = in_cbp[5:4] != 2'd0;
            end else begin
                coded = in_cbp[5];
            end
            block_next[k] = coded ? in_blk_bits[10*k +: 10] : 10'd0;
        end
    end

    reg             valid_1;
    reg [TAG_W-1:0] tag_1;
    reg [5:0]       run_1;
    reg [7:0]       header_1;
    reg [9:0]       mvd_1 [0:3];
    reg [9:0]       block_1 [0:26];

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_1 <= 1'b0;
        end else begin
            valid_1 <= in_valid;
        end
    end

    always @(posedge clk) begin
        tag_1    <= in_tag;
        run_1    <= in_p_slice ? run_length : 6'd0;
        header_1 <= header_next;
        for (k = 0; k < 4; k = k + 1) begin
            mvd_1[k] <= mvd_next[k];
        end
        for (k = 0; k < 27; k = k + 1) begin
            block_1[k] <= block_next[k];
        end
    end

    // STAGE 2 PARTIAL SUMS
    reg [13:0] group_next [0:3];

    always @(*) begin
        for (k = 0; k < 4; k = k + 1) begin
            group_next[k] = {4'd0, mvd_1[k]};
        end
        for (k = 0; k < 27; k = k + 1) begin
            group_next[k%4] = group_next[k%4] + {4'd0, block_1[k]};
        end
    end

    reg             valid_2;
    reg [TAG_W-1:0] tag_2;
    reg [5:0]       run_2;
    reg [7:0]       header_2;
    reg [13:0]      group_2 [0:3];

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_2 <= 1'b0;
        end else begin
            valid_2 <= valid_1;
        end
    end

    always @(posedge clk) begin
        tag_2    <= tag_1;
        run_2    <= run_1;
        header_2 <= header_1;
        for (k = 0; k < 4; k = k + 1) begin
            group_2[k] <= group_next[k];
        end
    end

    // STAGE 3 TOTAL
    wire [15:0] layer_sum = {8'd0, header_2} + {2'd0, group_2[0]} + {2'd0, group_2[1]} +
                            {2'd0, group_2[2]} + {2'd0, group_2[3]};

    reg             valid_3;
    reg [TAG_W-1:0] tag_3;
    reg [15:0]      bits_3;
    reg [15:0]      layer_3;

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_3 <= 1'b0;
        end else begin
            valid_3 <= valid_2;
        end
    end

    always @(posedge clk) begin
        tag_3   <= tag_2;
        layer_3 <= layer_sum;
        bits_3  <= layer_sum + {10'd0, run_2};
    end

    assign out_valid      = valid_3;
    assign out_tag        = tag_3;
    assign out_bits       = bits_3;
    assign out_layer_bits = layer_3;

    // CODED_BLOCK_PATTERN CODE NUMBERS
    function automatic [5:0] cbp_intra_length;
        input [5:0] cbp;
        reg   [5:0] code_num;
        begin
            case (cbp)
                6'd47: code_num = 6'd0;
                6'd31: code_num = 6'd1;
                6'd15: code_num = 6'd2;
                6'd0:  code_num = 6'd3;
                6'd23: code_num = 6'd4;
                6'd27: code_num = 6'd5;
                6'd29: code_num = 6'd6;
                6'd30: code_num = 6'd7;
                6'd7:  code_num = 6'd8;
                6'd11: code_num = 6'd9;
                6'd13: code_num = 6'd10;
                6'd14: code_num = 6'd11;
                6'd39: code_num = 6'd12;
                6'd43: code_num = 6'd13;
                6'd45: code_num = 6'd14;
                6'd46: code_num = 6'd15;
                6'd16: code_num = 6'd16;
                6'd3:  code_num = 6'd17;
                6'd5:  code_num = 6'd18;
                6'd10: code_num = 6'd19;
                6'd12: code_num = 6'd20;
                6'd19: code_num = 6'd21;
                6'd21: code_num = 6'd22;
                6'd26: code_num = 6'd23;
                6'd28: code_num = 6'd24;
                6'd35: code_num = 6'd25;
                6'd37: code_num = 6'd26;
                6'd42: code_num = 6'd27;
                6'd44: code_num = 6'd28;
                6'd1:  code_num = 6'd29;
                6'd2:  code_num = 6'd30;
                6'd4:  code_num = 6'd31;
                6'd8:  code_num = 6'd32;
                6'd17: code_num = 6'd33;
                6'd18: code_num = 6'd34;
                6'd20: code_num = 6'd35;
                6'd24: code_num = 6'd36;
                6'd6:  code_num = 6'd37;
                6'd9:  code_num = 6'd38;
                6'd22: code_num = 6'd39;
                6'd25: code_num = 6'd40;
                6'd32: code_num = 6'd41;
                6'd33: code_num = 6'd42;
                6'd34: code_num = 6'd43;
                6'd36: code_num = 6'd44;
                6'd40: code_num = 6'd45;
                6'd38: code_num = 6'd46;
                default: code_num = 6'd47;
            endcase
            cbp_intra_length = ue_length(code_num);
        end
    endfunction

    function automatic [5:0] cbp_inter_length;
        input [5:0] cbp;
        reg   [5:0] code_num;
        begin
            case (cbp)
                6'd0:  code_num = 6'd0;
                6'd16: code_num = 6'd1;
                6'd1:  code_num = 6'd2;
                6'd2:  code_num = 6'd3;
                6'd4:  code_num = 6'd4;
                6'd8:  code_num = 6'd5;
                6'd32: code_num = 6'd6;
                6'd3:  code_num = 6'd7;
                6'd5:  code_num = 6'd8;
                6'd10: code_num = 6'd9;
                6'd12: code_num = 6'd10;
                6'd15: code_num = 6'd11;
                6'd47: code_num = 6'd12;
                6'd7:  code_num = 6'd13;
                6'd11: code_num = 6'd14;
                6'd13: code_num = 6'd15;
                6'd14: code_num = 6'd16;
                6'd6:  code_num = 6'd17;
                6'd9:  code_num = 6'd18;
                6'd31: code_num = 6'd19;
                6'd35: code_num = 6'd20;
                6'd37: code_num = 6'd21;
                6'd42: code_num = 6'd22;
                6'd44: code_num = 6'd23;
                6'd33: code_num = 6'd24;
                6'd34: code_num = 6'd25;
                6'd36: code_num = 6'd26;
                6'd40: code_num = 6'd27;
                6'd39: code_num = 6'd28;
                6'd43: code_num = 6'd29;
                6'd45: code_num = 6'd30;
                6'd46: code_num = 6'd31;
                6'd17: code_num = 6'd32;
                6'd18: code_num = 6'd33;
                6'd20: code_num = 6'd34;
                6'd24: code_num = 6'd35;
                6'd19: code_num = 6'd36;
                6'd21: code_num = 6'd37;
                6'd26: code_num = 6'd38;
                6'd28: code_num = 6'd39;
                6'd23: code_num = 6'd40;
                6'd27: code_num = 6'd41;
                6'd29: code_num = 6'd42;
                6'd30: code_num = 6'd43;
                6'd22: code_num = 6'd44;
                6'd25: code_num = 6'd45;
                6'd38: code_num = 6'd46;
                default: code_num = 6'd47;
            endcase
            cbp_inter_length = ue_length(code_num);
        end
    endfunction

    function automatic [5:0] ue_length;
        input [5:0] code_num;
        begin
            if (code_num == 6'd0) begin
                ue_length = 6'd1;
            end else if (code_num < 6'd3) begin
                ue_length = 6'd3;
            end else if (code_num < 6'd7) begin
                ue_length = 6'd5;
            end else if (code_num < 6'd15) begin
                ue_length = 6'd7;
            end else if (code_num < 6'd31) begin
                ue_length = 6'd9;
            end else begin
                ue_length = 6'd11;
            end
        end
    endfunction

endmodule
