// Cost sum and class signature of the CABAC rate lane, three stages after the context states
module gv_rate_cabac_sum #(
    parameter TAG_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,

    // BINS OF ONE CYCLE
    input  wire             c_valid,
    input  wire             c_first,
    input  wire             c_last,
    input  wire [2:0]       c_count,
    input  wire [4*14-1:0]  c_words,
    input  wire [2:0]       c_cat,
    input  wire             c_chain,
    input  wire [31:0]      c_sig,
    input  wire [8:0]       c_bypass_bins,
    input  wire [TAG_W-1:0] c_tag,
    input  wire [44*7-1:0]  c_states,
    input  wire [8:0]       c_ctx_bins,
    input  wire [7:0]       c_entries,

    // BLOCK RESULT
    output reg              m_valid,
    output reg  [TAG_W-1:0] m_tag,
    output reg  [19:0]      m_rate,
    output reg  [44*7-1:0]  m_states,
    output reg  [31:0]      m_sig,
    output reg  [8:0]       m_ctx_bins,
    output reg  [8:0]       m_bypass_bins,
    output reg  [7:0]       m_entries
);

    localparam [31:0] POLY = 32'h04C11DB7;

    integer k;

    // CTXIDX OF A SLOT
    function [8:0] ctx_of(input [2:0] cat, input [5:0] slot);
        reg [8:0] base;
        begin
            if (slot < 6'd4) begin
                base = 9'd85 + {4'd0, cat, 2'd0};
            end else if (slot < 6'd19) begin
                case (cat)
                    3'd0:    base = 9'd101;
                    3'd1:    base = 9'd116;
                    3'd2:    base = 9'd130;
                    3'd3:    base = 9'd145;
                    default: base = 9'd148;
                endcase
            end else if (slot < 6'd34) begin
                case (cat)
                    3'd0:    base = 9'd147;
                    3'd1:    base = 9'd162;
                    3'd2:    base = 9'd176;
                    3'd3:    base = 9'd191;
                    default: base = 9'd194;
                endcase
            end else begin
                case (cat)
                    3'd0:    base = 9'd193;
                    3'd1:    base = 9'd203;
                    3'd2:    base = 9'd213;
                    3'd3:    base = 9'd223;
                    default: base = 9'd232;
                endcase
            end
            ctx_of = base + {3'd0, slot};
        end
    endfunction

    // one 17-bit word, most significant bit first
    function [31:0] crc_word(input [31:0] crc, input [16:0] word);
        integer n;
        reg [31:0] value;
        begin
            value = crc;
            for (n = 16; n >= 0; n = n - 1) begin
                value = {value[30:0], 1'b0} ^ ((value[31] ^ word[n]) ? POLY : 32'd0);
            end
            crc_word = value;
        end
    endfunction

    // STAGE 1 SIGNATURE AND COST LOOKUP
    reg  [31:0]     crc_reg;
    reg  [31:0]     crc_base;
    reg  [31:0]     crc_step [0:4];
    reg  [16:0]     word [0:3];
    wire [10:0]     cost [0:3];

    genvar g;
    generate
        for (g = 0; g < 4; g = g + 1) begin : g_cost
            always @(*) begin
                word[g] = {ctx_of(c_cat, c_words[14*g+8 +: 6]), c_words[14*g +: 8]};
            end

            gv_rate_cabac_cost u_cost (
                .index ({c_words[14*g+2 +: 6], c_words[14*g+1] ^ c_words[14*g]}),
                .cost  (cost[g])
            );
        end
    endgenerate

    always @(*) begin
        if (c_first) begin
            crc_base = c_chain ? crc_reg : c_sig;
        end else begin
            crc_base = crc_reg;
        end
        crc_step[0] = crc_base;
        for (k = 0; k < 4; k = k + 1) begin
            crc_step[k+1] = crc_word(crc_step[k], word[k]);
        end
    end

    always @(posedge clk) begin
        if (c_valid) begin
            case (c_count)
                3'd1:    crc_reg <= crc_step[1];
                3'd2:    crc_reg <= crc_step[2];
                3'd3:    crc_reg <= crc_step[3];
                3'd4:    crc_reg <= crc_step[4];
                default: crc_reg <= crc_step[0];
            endcase
        end
    end

    reg             valid_2;
    reg             first_2;
    reg             last_2;
    reg [4*11-1:0]  cost_2;
    reg [8:0]       bypass_bins_2;
    reg [TAG_W-1:0] tag_2;
    reg [44*7-1:0]  states_2;
    reg [8:0]       ctx_bins_2;
    reg [7:0]       entries_2;

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_2 <= 1'b0;
        end else begin
            valid_2 <= c_valid;
        end
    end

    always @(posedge clk) begin
        first_2       <= c_first;
        last_2        <= c_last;
        bypass_bins_2 <= c_bypass_bins;
        for (k = 0; k < 4; k = k + 1) begin
            cost_2[11*k +: 11] <= (k < c_count) ? cost[k] : 11'd0;
        end
        if (c_last) begin
            tag_2      <= c_tag;
            states_2   <= c_states;
            ctx_bins_2 <= c_ctx_bins;
            entries_2  <= c_entries;
        end
    end

    // STAGE 2 SUM OF FOUR
    reg             valid_3;
    reg             first_3;
    reg             last_3;
    reg [12:0]      cost_3;
    reg [8:0]       bypass_bins_3;
    reg [TAG_W-1:0] tag_3;
    reg [44*7-1:0]  states_3;
    reg [31:0]      sig_3;
    reg [8:0]       ctx_bins_3;
    reg [7:0]       entries_3;

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_3 <= 1'b0;
        end else begin
            valid_3 <= valid_2;
        end
    end

    always @(posedge clk) begin
        first_3       <= first_2;
        last_3        <= last_2;
        bypass_bins_3 <= bypass_bins_2;
        cost_3        <= ({2'd0, cost_2[10:0]} + {2'd0, cost_2[21:11]})
                       + ({2'd0, cost_2[32:22]} + {2'd0, cost_2[43:33]});
        if (last_2) begin
            tag_3      <= tag_2;
            states_3   <= states_2;
            sig_3      <= crc_reg;
            ctx_bins_3 <= ctx_bins_2;
            entries_3  <= entries_2;
        end
    end

    // STAGE 3 ACCUMULATION
    reg  [19:0] rate_reg;
    wire [19:0] rate_next = (first_3 ? {3'd0, bypass_bins_3, 8'd0} : rate_reg) + {7'd0, cost_3};

    always @(posedge clk) begin
        if (valid_3) begin
            rate_reg <= rate_next;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            m_valid <= 1'b0;
        end else begin
            m_valid <= valid_3 && last_3;
        end
    end

    always @(posedge clk) begin
        if (valid_3 && last_3) begin
            m_tag         <= tag_3;
            m_rate        <= rate_next;
            m_states      <= states_3;
            m_sig         <= sig_3;
            m_ctx_bins    <= ctx_bins_3;
            m_bypass_bins <= bypass_bins_3;
            m_entries     <= entries_3;
        end
    end

endmodule
