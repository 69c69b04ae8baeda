// Per-class signatures and bin counts of the coder entries taken, for the bin bound checker
module gv_bsw_cabac_bins_sig (
    input  wire         clk,
    input  wire         rst_n,

    input  wire         e_valid,      // entry taken by the coder
    input  wire [2:0]   e_kind,
    input  wire [8:0]   e_ctx,
    input  wire [26:0]  e_ctx_rest,
    input  wire [3:0]   e_bins,      // context bins are at most four an entry
    input  wire [3:0]   e_count,
    input  wire [4:0]   e_tail_count,
    input  wire [5:0]   e_qp,
    input  wire [1:0]   e_table,
    input  wire [3:0]   e_class,
    input  wire         e_last,

    output reg          sig_valid,
    output reg  [383:0] sig_flat,
    output reg  [467:0] count_flat
);

    localparam [2:0] KIND_CTX    = 3'd0;
    localparam [2:0] KIND_BYPASS = 3'd1;
    localparam [2:0] KIND_TERM   = 3'd2;
    localparam [2:0] KIND_START  = 3'd3;
    localparam [2:0] KIND_LEVEL  = 3'd5;
    localparam [2:0] KIND_QUAD   = 3'd6;

    // ENTRY
    reg         valid1_reg;
    reg  [2:0]  kind1_reg;
    reg  [35:0] ctx1_reg;
    reg  [3:0]  bins1_reg;
    reg  [3:0]  used1_reg;
    reg  [4:0]  bypass1_reg;
    reg  [5:0]  qp1_reg;
    reg  [1:0]  table1_reg;
    reg  [3:0]  class1_reg;
    reg         last1_reg;

    reg  [35:0] lanes;
    reg  [3:0]  used;
    reg  [4:0]  bypass_bins;
    integer     i, j;

    always @(*) begin
        lanes       = {e_ctx_rest, e_ctx};
        used        = 4'd0;
        bypass_bins = 5'd0;
        case (e_kind)
            KIND_CTX: begin
                lanes = {4{e_ctx}};
                for (i = 0; i < 4; i = i + 1) used[i] = i <= e_count;
            end
            KIND_LEVEL: begin
                lanes = {{3{e_ctx_rest[8:0]}}, e_ctx};
                for (i = 0; i < 4; i = i + 1) used[i] = i <= e_count;
                bypass_bins = e_tail_count;
            end
            KIND_QUAD: begin
                for (i = 0; i < 4; i = i + 1) used[i] = i <= e_count;
            end
            KIND_BYPASS: begin
                bypass_bins = {1'b0, e_count} + 5'd1;
            end
            default: begin
            end
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            valid1_reg <= 1'b0;
        end else begin
            valid1_reg <= e_valid;
        end
    end

    always @(posedge clk) begin
        if (e_valid) begin
            kind1_reg   <= e_kind;
            ctx1_reg    <= lanes;
            bins1_reg   <= e_bins;
            used1_reg   <= used;
            bypass1_reg <= bypass_bins;
            qp1_reg     <= e_qp;
            table1_reg  <= e_table;
            class1_reg  <= e_class;
            last1_reg   <= e_last;
        end
    end

    // CONTEXT STATES
    // The states are read, run through the entry's bins and written back in one cycle, so the
    // next entry reads them without a bypass.
    wire [27:0] rd_state;
    reg  [3:0]  wr_en;
    reg  [27:0] wr_state;

    /* verilator lint_off PINCONNECTEMPTY */
    // The coder takes no entry during its own initialization, which lasts as long as this one
    gv_bsw_cabac_ctx u_ctx (
        .clk        (clk),
        .rst_n      (rst_n),
        .init_start (valid1_reg && kind1_reg == KIND_START),
        .init_qp    (qp1_reg),
        .init_table (table1_reg),
        .init_busy  (),
        .rd_ctx     (ctx1_reg),
        .rd_state   (rd_state),
        .wr_en      (wr_en),
        .wr_ctx     (ctx1_reg),
        .wr_state   (wr_state)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    reg  [6:0]  state_in [0:3];
    reg  [6:0]  state_out  [0:3];
    reg  [67:0] words;

    // transIdxLPS of Table 9-45
    function [5:0] less_likely;
        input [5:0] state;
        begin
            case (state)
                6'd0:  less_likely = 6'd0;
                6'd1:  less_likely = 6'd0;
                6'd2:  less_likely = 6'd1;
                6'd3:  less_likely = 6'd2;
                6'd4:  less_likely = 6'd2;
                6'd5:  less_likely = 6'd4;
                6'd6:  less_likely = 6'd4;
                6'd7:  less_likely = 6'd5;
                6'd8:  less_likely = 6'd6;
                6'd9:  less_likely = 6'd7;
                6'd10: less_likely = 6'd8;
                6'd11: less_likely = 6'd9;
                6'd12: less_likely = 6'd9;
                6'd13: less_likely = 6'd11;
                6'd14: less_likely = 6'd11;
                6'd15: less_likely = 6'd12;
                6'd16: less_likely = 6'd13;
                6'd17: less_likely = 6'd13;
                6'd18: less_likely = 6'd15;
                6'd19: less_likely = 6'd15;
                6'd20: less_likely = 6'd16;
                6'd21: less_likely = 6'd16;
                6'd22: less_likely = 6'd18;
                6'd23: less_likely = 6'd18;
                6'd24: less_likely = 6'd19;
                6'd25: less_likely = 6'd19;
                6'd26: less_likely = 6'd21;
                6'd27: less_likely = 6'd21;
                6'd28: less_likely = 6'd22;
                6'd29: less_likely = 6'd22;
                6'd30: less_likely = 6'd23;
                6'd31: less_likely = 6'd24;
                6'd32: less_likely = 6'd24;
                6'd33: less_likely = 6'd25;
                6'd34: less_likely = 6'd26;
                6'd35: less_likely = 6'd26;
                6'd36: less_likely = 6'd27;
                6'd37: less_likely = 6'd27;
                6'd38: less_likely = 6'd28;
                6'd39: less_likely = 6'd29;
                6'd40: less_likely = 6'd29;
                6'd41: less_likely = 6'd30;
                6'd42: less_likely = 6'd30;
                6'd43: less_likely = 6'd30;
                6'd44: less_likely = 6'd31;
                6'd45: less_likely = 6'd32;
                6'd46: less_likely = 6'd32;
                6'd47: less_likely = 6'd33;
                6'd48: less_likely = 6'd33;
                6'd49: less_likely = 6'd33;
                6'd50: less_likely = 6'd34;
                6'd51: less_likely = 6'd34;
                6'd52: less_likely = 6'd35;
                6'd53: less_likely = 6'd35;
                6'd54: less_likely = 6'd35;
                6'd55: less_likely = 6'd36;
                6'd56: less_likely = 6'd36;
                6'd57: less_likely = 6'd36;
                6'd58: less_likely = 6'd37;
                6'd59: less_likely = 6'd37;
                6'd60: less_likely = 6'd37;
                6'd61: less_likely = 6'd38;
                6'd62: less_likely = 6'd38;
                6'd63: less_likely = 6'd63;
                default: less_likely = 6'd63;
            endcase
        end
    endfunction

    always @(*) begin
        wr_en    = 4'd0;
        wr_state = 28'd0;
        words    = 68'd0;
        for (i = 0; i < 4; i = i + 1) begin
            state_in[i] = rd_state[7*i +: 7];
            for (j = 0; j < i; j = j + 1) begin
                if (used1_reg[j] && ctx1_reg[9*j +: 9] == ctx1_reg[9*i +: 9]) begin
                    state_in[i] = state_out[j];
                end
            end
            if (bins1_reg[i] == state_in[i][6]) begin
                state_out[i] = {state_in[i][6], (state_in[i][5:0] >= 6'd62) ? state_in[i][5:0] : state_in[i][5:0] + 6'd1};
            end else begin
                state_out[i] = {state_in[i][6] ^ (state_in[i][5:0] == 6'd0), less_likely(state_in[i][5:0])};
            end
            words[17*(3 - i) +: 17] = {ctx1_reg[9*i +: 9], state_in[i][5:0], state_in[i][6], bins1_reg[i]};
        end
        for (i = 0; i < 4; i = i + 1) begin
            wr_en[i] = valid1_reg && used1_reg[i];
            for (j = i + 1; j < 4; j = j + 1) begin
                if (used1_reg[j] && ctx1_reg[9*j +: 9] == ctx1_reg[9*i +: 9]) begin
                    wr_en[i] = 1'b0;
                end
            end
            wr_state[7*i +: 7] = state_out[i];
        end
    end

    // FOLD
    reg         valid2_reg;
    reg  [67:0] words2_reg;
    reg  [3:0]  used2_reg;
    reg  [4:0]  bypass2_reg;
    reg         term2_reg;
    reg  [3:0]  class2_reg;
    reg         last2_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            valid2_reg <= 1'b0;
        end else begin
            valid2_reg <= valid1_reg && kind1_reg != KIND_START;
        end
    end

    always @(posedge clk) begin
        if (valid1_reg) begin
            words2_reg  <= words;
            used2_reg   <= used1_reg;
            bypass2_reg <= bypass1_reg;
            term2_reg   <= kind1_reg == KIND_TERM;
            class2_reg  <= class1_reg;
            last2_reg   <= last1_reg;
        end
    end

    // CRC-32, polynomial 0x04C11DB7, most significant bit first, one 17-bit word per bin
    function [31:0] fold;
        input [31:0] crc;
        input [16:0] word;
        integer k;
        reg top;
        begin
            fold = crc;
            for (k = 16; k >= 0; k = k - 1) begin
                top  = fold[31] ^ word[k];
                fold = {fold[30:0], 1'b0} ^ (top ? 32'h04C11DB7 : 32'd0);
            end
        end
    endfunction

    reg  [31:0] sig_reg   [0:11];
    reg  [12:0] count_reg [0:35];
    reg  [31:0] crc;
    reg  [2:0]  ctx_bins;

    always @(*) begin
        crc      = sig_reg[class2_reg];
        ctx_bins = 3'd0;
        for (i = 0; i < 4; i = i + 1) begin
            if (used2_reg[i]) begin
                crc      = fold(crc, words2_reg[17*(3 - i) +: 17]);
                ctx_bins = ctx_bins + 3'd1;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            for (i = 0; i < 12; i = i + 1) begin
                sig_reg[i] <= 32'hFFFFFFFF;
            end
            for (i = 0; i < 36; i = i + 1) begin
                count_reg[i] <= 13'd0;
            end
            sig_valid <= 1'b0;
        end else begin
            sig_valid <= valid2_reg && last2_reg;
            if (valid2_reg && last2_reg) begin
                for (i = 0; i < 12; i = i + 1) begin
                    sig_reg[i] <= 32'hFFFFFFFF;
                end
                for (i = 0; i < 36; i = i + 1) begin
                    count_reg[i] <= 13'd0;
                end
            end else if (valid2_reg) begin
                sig_reg[class2_reg] <= crc;
                count_reg[3*class2_reg]     <= count_reg[3*class2_reg] + {10'd0, ctx_bins};
                count_reg[3*class2_reg + 1] <= count_reg[3*class2_reg + 1] + {8'd0, bypass2_reg};
                count_reg[3*class2_reg + 2] <= count_reg[3*class2_reg + 2] + {12'd0, term2_reg};
            end
        end
    end

    // The last entry of a macroblock is its end_of_slice_flag, a terminate bin of class 0
    always @(posedge clk) begin
        if (valid2_reg && last2_reg) begin
            for (i = 0; i < 12; i = i + 1) begin
                sig_flat[32*i +: 32] <= sig_reg[i];
            end
            for (i = 0; i < 36; i = i + 1) begin
                count_flat[13*i +: 13] <= count_reg[i] + ((i == 2) ? 13'd1 : 13'd0);
            end
        end
    end

endmodule
