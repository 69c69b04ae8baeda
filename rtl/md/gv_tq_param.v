// Quantizer parameters of one block from the macroblock QP
module gv_tq_param (
    input  wire [5:0]        qp,
    input  wire              chroma,
    input  wire signed [4:0] chroma_qp_offset,
    input  wire              intra,
    output wire [3:0]        qp_div,        // QP / 6 of the luma or chroma QP
    output wire [13:0]       mf_even,       // both indices even
    output wire [13:0]       mf_odd,        // both indices odd
    output wire [13:0]       mf_mixed,
    output wire [4:0]        v_even,
    output wire [4:0]        v_odd,
    output wire [4:0]        v_mixed,
    output wire [21:0]       round_offset   // f = (1 << qbits) / 3 or / 6
);

    // CHROMA QP
    wire signed [7:0] qp_index_raw = $signed({2'b00, qp}) + {{3{chroma_qp_offset[4]}}, chroma_qp_offset};
    reg         [5:0] qp_index;
    reg         [5:0] qp_chroma;
    reg         [5:0] qp_used;

    always @(*) begin
        if (qp_index_raw < 0) begin
            qp_index = 6'd0;
        end else if (qp_index_raw > 8'sd51) begin
            qp_index = 6'd51;
        end else begin
            qp_index = qp_index_raw[5:0];
        end

        case (qp_index)
            6'd30:   qp_chroma = 6'd29;
            6'd31:   qp_chroma = 6'd30;
            6'd32:   qp_chroma = 6'd31;
            6'd33:   qp_chroma = 6'd32;
            6'd34:   qp_chroma = 6'd32;
            6'd35:   qp_chroma = 6'd33;
            6'd36:   qp_chroma = 6'd34;
            6'd37:   qp_chroma = 6'd34;
            6'd38:   qp_chroma = 6'd35;
            6'd39:   qp_chroma = 6'd35;
            6'd40:   qp_chroma = 6'd36;
            6'd41:   qp_chroma = 6'd36;
            6'd42:   qp_chroma = 6'd37;
            6'd43:   qp_chroma = 6'd37;
            6'd44:   qp_chroma = 6'd37;
            6'd45:   qp_chroma = 6'd38;
            6'd46:   qp_chroma = 6'd38;
            6'd47:   qp_chroma = 6'd38;
            6'd48:   qp_chroma = 6'd39;
            6'd49:   qp_chroma = 6'd39;
            6'd50:   qp_chroma = 6'd39;
            6'd51:   qp_chroma = 6'd39;
            default: qp_chroma = qp_index;
        endcase

        qp_used = chroma ? qp_chroma : qp;
    end

    // DIVIDE BY SIX
    reg [3:0] div;
    reg [2:0] base;          // low bits of 6 * div

    always @(*) begin
        if (qp_used >= 6'd48) begin
            div = 4'd8;
        end else if (qp_used >= 6'd42) begin
            div = 4'd7;
        end else if (qp_used >= 6'd36) begin
            div = 4'd6;
        end else if (qp_used >= 6'd30) begin
            div = 4'd5;
        end else if (qp_used >= 6'd24) begin
            div = 4'd4;
        end else if (qp_used >= 6'd18) begin
            div = 4'd3;
        end else if (qp_used >= 6'd12) begin
            div = 4'd2;
        end else if (qp_used >= 6'd6) begin
            div = 4'd1;
        end else begin
            div = 4'd0;
        end
        base = {div[0], 2'b00} + {div[1:0], 1'b0};
    end

    wire [2:0] rem = qp_used[2:0] - base;

    // SCALING TABLES
    reg [13:0] mf_e;
    reg [13:0] mf_o;
    reg [13:0] mf_m;
    reg [4:0]  ve;
    reg [4:0]  vo;
    reg [4:0]  vm;

    always @(*) begin
        case (rem)
            3'd0:    begin mf_e = 14'd13107; mf_o = 14'd5243; mf_m = 14'd8066; ve = 5'd10; vo = 5'd16; vm = 5'd13; end
            3'd1:    begin mf_e = 14'd11916; mf_o = 14'd4660; mf_m = 14'd7490; ve = 5'd11; vo = 5'd18; vm = 5'd14; end
            3'd2:    begin mf_e = 14'd10082; mf_o = 14'd4194; mf_m = 14'd6554; ve = 5'd13; vo = 5'd20; vm = 5'd16; end
            3'd3:    begin mf_e = 14'd9362;  mf_o = 14'd3647; mf_m = 14'd5825; ve = 5'd14; vo = 5'd23; vm = 5'd18; end
            3'd4:    begin mf_e = 14'd8192;  mf_o = 14'd3355; mf_m = 14'd5243; ve = 5'd16; vo = 5'd25; vm = 5'd20; end
            default: begin mf_e = 14'd7282;  mf_o = 14'd2893; mf_m = 14'd4559; ve = 5'd18; vo = 5'd29; vm = 5'd23; end
        endcase
    end

    // ROUNDING OFFSET
    reg [21:0] offset;

    always @(*) begin
        case ({intra, div})
            5'h10:   offset = 22'd10922;
            5'h11:   offset = 22'd21845;
            5'h12:   offset = 22'd43690;
            5'h13:   offset = 22'd87381;
            5'h14:   offset = 22'd174762;
            5'h15:   offset = 22'd349525;
            5'h16:   offset = 22'd699050;
            5'h17:   offset = 22'd1398101;
            5'h18:   offset = 22'd2796202;
            5'h00:   offset = 22'd5461;
            5'h01:   offset = 22'd10922;
            5'h02:   offset = 22'd21845;
            5'h03:   offset = 22'd43690;
            5'h04:   offset = 22'd87381;
            5'h05:   offset = 22'd174762;
            5'h06:   offset = 22'd349525;
            5'h07:   offset = 22'd699050;
            default: offset = 22'd1398101;
        endcase
    end

    assign qp_div       = div;
    assign mf_even      = mf_e;
    assign mf_odd       = mf_o;
    assign mf_mixed     = mf_m;
    assign v_even       = ve;
    assign v_odd        = vo;
    assign v_mixed      = vm;
    assign round_offset = offset;

endmodule
