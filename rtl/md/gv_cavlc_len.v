// CAVLC bit length of one residual block, one block a cycle
module gv_cavlc_len #(
    parameter TAG_W = 8
) (
    input  wire                clk,
    input  wire                rst_n,

    input  wire                in_valid,
    input  wire [TAG_W-1:0]    in_tag,
    input  wire [1:0]          in_kind,
    input  wire signed [5:0]   in_nc,
    input  wire [16*16-1:0]    in_levels,

    output wire                out_valid,
    output wire [TAG_W-1:0]    out_tag,
    output wire [9:0]          out_bits,
    output wire [4:0]          out_total_coeff,
    output wire                out_uncodable
);

    localparam KIND_AC        = 2'd1;
    localparam KIND_CHROMA_DC = 2'd2;
    localparam STAGES         = 6;

    integer i;
    integer s;

    // VALID AND TAG PIPELINE
    reg [STAGES:1]  valid_reg;
    reg [TAG_W-1:0] tag_reg [1:STAGES];

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_reg <= {STAGES{1'b0}};
        end else begin
            valid_reg <= {valid_reg[STAGES-1:1], in_valid};
        end
    end

    always @(posedge clk) begin
        tag_reg[1] <= in_tag;
        for (i = 2; i <= STAGES; i = i + 1) begin
            tag_reg[i] <= tag_reg[i-1];
        end
    end

    // STAGE 1 INPUT REGISTERS
    reg [16*16-1:0]  levels_1;
    reg [1:0]        kind_1;
    reg signed [5:0] nc_1;

    always @(posedge clk) begin
        levels_1 <= in_levels;
        kind_1   <= in_kind;
        nc_1     <= in_nc;
    end

    // STAGE 2 COEFFICIENT ANALYSIS
    reg signed [15:0] coef [0:15];
    reg        [15:0] nonzero_next;
    reg        [15:0] magnitude_next [0:15];
    reg        [15:0] negative_next;
    reg        [3:0]  above_next [0:15];     // nonzero coefficients above
    reg        [15:0] big_seen_next;         // some level above 1 at or above
    reg        [3:0]  run_next [0:15];       // zeros directly below
    reg        [3:0]  zeros_left_next [0:15];
    reg        [15:0] lowest_next;           // lowest nonzero coefficient
    reg        [4:0]  total_next;
    reg        [3:0]  last_next;             // last nonzero index
    reg        [4:0]  count;
    reg        [3:0]  zeros;
    reg               big;
    reg signed [15:0] negated;

    always @(*) begin
        for (i = 0; i < 16; i = i + 1) begin
            case (kind_1)
                KIND_AC:        coef[i] = (i < 15) ? $signed(levels_1[16*(i+1) +: 16]) : 16'sd0;
                KIND_CHROMA_DC: coef[i] = (i < 4) ? $signed(levels_1[16*i +: 16]) : 16'sd0;
                default:        coef[i] = $signed(levels_1[16*i +: 16]);
            endcase
            negated            = -coef[i];
            nonzero_next[i]    = coef[i] != 16'sd0;
            negative_next[i]   = coef[i][15];
            magnitude_next[i]  = coef[i][15] ? negated : coef[i];
        end

        count = 5'd0;
        big   = 1'b0;
        last_next = 4'd0;
        for (i = 15; i >= 0; i = i - 1) begin
            if (nonzero_next[i] && count == 5'd0) begin
                last_next = i[3:0];
            end
            above_next[i]    = count[3:0];
            count            = count + {4'd0, nonzero_next[i]};
            big              = big | (nonzero_next[i] && magnitude_next[i] != 16'd1);
            big_seen_next[i] = big;
        end
        total_next = count;

        zeros = 4'd0;
        count = 5'd0;
        for (i = 0; i < 16; i = i + 1) begin
            run_next[i]        = zeros;
            zeros_left_next[i] = i[3:0] - count[3:0];
            lowest_next[i]     = nonzero_next[i] && count == 5'd0;
            zeros              = nonzero_next[i] ? 4'd0 : zeros + 4'd1;
            count              = count + {4'd0, nonzero_next[i]};
        end
    end

    reg        [15:0] nonzero_2;
    reg        [15:0] magnitude_2 [0:15];
    reg        [15:0] negative_2;
    reg        [3:0]  above_2 [0:15];
    reg        [15:0] big_seen_2;
    reg        [3:0]  run_2 [0:15];
    reg        [3:0]  zeros_left_2 [0:15];
    reg        [15:0] lowest_2;
    reg        [4:0]  total_2;
    reg        [3:0]  last_2;
    reg        [1:0]  kind_2;
    reg signed [5:0]  nc_2;

    always @(posedge clk) begin
        for (i = 0; i < 16; i = i + 1) begin
            magnitude_2[i]  <= magnitude_next[i];
            above_2[i]      <= above_next[i];
            run_2[i]        <= run_next[i];
            zeros_left_2[i] <= zeros_left_next[i];
        end
        nonzero_2  <= nonzero_next;
        negative_2 <= negative_next;
        big_seen_2 <= big_seen_next;
        lowest_2   <= lowest_next;
        total_2    <= total_next;
        last_2     <= last_next;
        kind_2     <= kind_1;
        nc_2       <= nc_1;
    end

    // STAGE 3 TRAILING ONES, LEVEL CODES AND TABLES
    reg [15:0] trailing_next;
    reg [1:0]  trailing_count;
    reg [15:0] level_next;
    reg [4:0]  length_next [0:15][0:6];      // level length at each suffixLength
    reg [6:0]  bad_next [0:15];              // level not codable at each suffixLength
    reg [5:1]  grow_next [0:15];             // magnitude above 3 << (suffixLength - 1)
    reg [2:0]  start_next;
    reg [4:0]  token_next;
    reg [3:0]  zeros_len_next;
    reg [3:0]  run_len_next [0:15];
    reg [16:0] level_code;
    reg [16:0] prefix;
    reg [4:0]  max_coeff;
    reg [3:0]  total_zeros;

    always @(*) begin
        trailing_count = 2'd0;
        for (i = 0; i < 16; i = i + 1) begin
            trailing_next[i] = nonzero_2[i] && magnitude_2[i] == 16'd1 && above_2[i] < 4'd3 && !big_seen_2[i];
            trailing_count   = trailing_count + {1'b0, trailing_next[i]};
        end

        for (i = 0; i < 16; i = i + 1) begin
            level_next[i] = nonzero_2[i] && !trailing_next[i];
            level_code    = {magnitude_2[i] - 16'd1, negative_2[i]};
            if (above_2[i] == {2'b00, trailing_count} && trailing_count != 2'd3) begin
                level_code = level_code - 17'd2;
            end

            // suffixLength 0
            if (level_code < 17'd14) begin
                length_next[i][0] = level_code[4:0] + 5'd1;
                bad_next[i][0]    = 1'b0;
            end else if (level_code < 17'd30) begin
                length_next[i][0] = 5'd19;
                bad_next[i][0]    = 1'b0;
            end else begin
                length_next[i][0] = 5'd28;
                bad_next[i][0]    = level_code >= 17'd4126;
            end

            // suffixLength 1 to 6
            for (s = 1; s < 7; s = s + 1) begin
                prefix = level_code >> s;
                if (prefix < 17'd15) begin
                    length_next[i][s] = prefix[4:0] + 5'd1 + s[4:0];
                    bad_next[i][s]    = 1'b0;
                end else begin
                    length_next[i][s] = 5'd28;
                    bad_next[i][s]    = level_code >= (17'd15 << s) + 17'd4096;
                end
            end

            for (s = 1; s < 6; s = s + 1) begin
                grow_next[i][s] = magnitude_2[i] > (16'd3 << (s - 1));
            end
        end

        start_next = (total_2 > 5'd10 && trailing_count != 2'd3) ? 3'd1 : 3'd0;

        case (kind_2)
            KIND_AC:        max_coeff = 5'd15;
            KIND_CHROMA_DC: max_coeff = 5'd4;
            default:        max_coeff = 5'd16;
        endcase
        total_zeros = last_2 + 4'd1 - total_2[3:0];

        if (kind_2 == KIND_CHROMA_DC) begin
            token_next = chroma_dc_token_length(total_2[2:0], trailing_count);
        end else if (nc_2 >= 6'sd8) begin
            token_next = 5'd6;
        end else begin
            token_next = token_length(nc_2[2:1], total_2, trailing_count);
        end

        if (total_2 == 5'd0 || total_2 == max_coeff) begin
            zeros_len_next = 4'd0;
        end else if (kind_2 == KIND_CHROMA_DC) begin
            zeros_len_next = chroma_dc_zeros_length(total_2[1:0], total_zeros[1:0]);
        end else begin
            zeros_len_next = total_zeros_length(total_2[3:0], total_zeros);
        end

        for (i = 0; i < 16; i = i + 1) begin
            if (nonzero_2[i] && !lowest_2[i] && zeros_left_2[i] != 4'd0) begin
                run_len_next[i] = run_before_length(run_2[i], zeros_left_2[i]);
            end else begin
                run_len_next[i] = 4'd0;
            end
        end
    end

    reg [15:0] level_3;
    reg [4:0]  length_3 [0:15][0:6];
    reg [6:0]  bad_3 [0:15];
    reg [5:1]  grow_3 [0:15];
    reg [2:0]  start_3;
    reg [4:0]  token_3;
    reg [1:0]  trailing_3;
    reg [3:0]  zeros_len_3;
    reg [3:0]  run_len_3 [0:15];
    reg [4:0]  total_3;

    always @(posedge clk) begin
        for (i = 0; i < 16; i = i + 1) begin
            for (s = 0; s < 7; s = s + 1) begin
                length_3[i][s] <= length_next[i][s];
            end
            bad_3[i]     <= bad_next[i];
            grow_3[i]    <= grow_next[i];
            run_len_3[i] <= run_len_next[i];
        end
        level_3     <= level_next;
        start_3     <= start_next;
        token_3     <= token_next;
        trailing_3  <= trailing_count;
        zeros_len_3 <= zeros_len_next;
        total_3     <= total_2;
    end

    // STAGE 4 UPPER HALF OF THE SUFFIXLENGTH CHAIN
    // suffixLength stops at 6, so each coefficient's lengths are read through a
    // row of eight whose last entry is zero. The 3-bit index then never passes
    // the end of an array, and the checker asserts that entry 7 is never chosen.
    reg [2:0] suffix_upper;
    reg [8:0] upper_sum_next;
    reg       upper_bad_next;
    reg [7:0] run_sum_next;
    reg [4:0] upper_length [0:7];
    reg [7:0] upper_bad;

    always @(*) begin
        suffix_upper   = start_3;
        upper_sum_next = 9'd0;
        upper_bad_next = 1'b0;
        for (i = 15; i >= 8; i = i - 1) begin
            for (s = 0; s < 7; s = s + 1) begin
                upper_length[s] = length_3[i][s];
            end
            upper_length[7] = 5'd0;
            upper_bad       = {1'b0, bad_3[i]};

            if (level_3[i]) begin
                upper_sum_next = upper_sum_next + {4'd0, upper_length[suffix_upper]};
                upper_bad_next = upper_bad_next | upper_bad[suffix_upper];
                suffix_upper   = next_suffix(suffix_upper, grow_3[i]);
            end
        end

        run_sum_next = 8'd0;
        for (i = 0; i < 16; i = i + 1) begin
            run_sum_next = run_sum_next + {4'd0, run_len_3[i]};
        end
    end

    reg [7:0] level_4;
    reg [4:0] length_4 [0:7][0:6];
    reg [6:0] bad_4 [0:7];
    reg [5:1] grow_4 [0:7];
    reg [2:0] suffix_4;
    reg [8:0] upper_sum_4;
    reg       upper_bad_4;
    reg [7:0] fixed_4;                       // token, trailing ones, total_zeros
    reg [7:0] run_sum_4;
    reg [4:0] total_4;

    always @(posedge clk) begin
        for (i = 0; i < 8; i = i + 1) begin
            for (s = 0; s < 7; s = s + 1) begin
                length_4[i][s] <= length_3[i][s];
            end
            bad_4[i]  <= bad_3[i];
            grow_4[i] <= grow_3[i];
        end
        level_4     <= level_3[7:0];
        suffix_4    <= suffix_upper;
        upper_sum_4 <= upper_sum_next;
        upper_bad_4 <= upper_bad_next;
        fixed_4     <= {3'd0, token_3} + {6'd0, trailing_3} + {4'd0, zeros_len_3};
        run_sum_4   <= run_sum_next;
        total_4     <= total_3;
    end

    // STAGE 5 LOWER HALF OF THE SUFFIXLENGTH CHAIN
    reg [2:0] suffix_lower;
    reg [8:0] lower_sum_next;
    reg       lower_bad_next;
    reg [4:0] lower_length [0:7];
    reg [7:0] lower_bad;

    always @(*) begin
        suffix_lower   = suffix_4;
        lower_sum_next = 9'd0;
        lower_bad_next = 1'b0;
        for (i = 7; i >= 0; i = i - 1) begin
            for (s = 0; s < 7; s = s + 1) begin
                lower_length[s] = length_4[i][s];
            end
            lower_length[7] = 5'd0;
            lower_bad       = {1'b0, bad_4[i]};

            if (level_4[i]) begin
                lower_sum_next = lower_sum_next + {4'd0, lower_length[suffix_lower]};
                lower_bad_next = lower_bad_next | lower_bad[suffix_lower];
                suffix_lower   = next_suffix(suffix_lower, grow_4[i]);
            end
        end
    end

    reg [8:0] upper_sum_5;
    reg [8:0] lower_sum_5;
    reg       bad_5;
    reg [8:0] other_5;
    reg [4:0] total_5;

    always @(posedge clk) begin
        upper_sum_5 <= upper_sum_4;
        lower_sum_5 <= lower_sum_next;
        bad_5       <= upper_bad_4 | lower_bad_next;
        other_5     <= {1'b0, fixed_4} + {1'b0, run_sum_4};
        total_5     <= total_4;
    end

    // STAGE 6 TOTAL
    reg [9:0] bits_6;
    reg       bad_6;
    reg [4:0] total_6;

    always @(posedge clk) begin
        bits_6  <= {1'b0, upper_sum_5} + {1'b0, lower_sum_5} + {1'b0, other_5};
        bad_6   <= bad_5;
        total_6 <= total_5;
    end

    assign out_valid       = valid_reg[6];
    assign out_tag         = tag_reg[6];
    assign out_bits        = bits_6;
    assign out_total_coeff = total_6;
    assign out_uncodable   = bad_6;

    // SUFFIXLENGTH UPDATE
    function automatic [2:0] next_suffix;
        input [2:0] current;
        input [5:1] grow;
        reg   [2:0] raised;
        reg   [7:0] grow_row;               // grow at indexes 1 to 5
        begin
            grow_row = {2'b00, grow, 1'b0};
            raised   = (current == 3'd0) ? 3'd1 : current;
            if (raised < 3'd6 && grow_row[raised]) begin
                next_suffix = raised + 3'd1;
            end else begin
                next_suffix = raised;
            end
        end
    endfunction

    // COEFF_TOKEN LENGTHS, 0 <= nC < 8
    function automatic [4:0] token_length;
        input [1:0] nc_class;                // nC >> 1 of 0..7, 0 means 0..1
        input [4:0] total;
        input [1:0] ones;
        reg   [1:0] column;
        reg   [4:0] len [0:3];
        begin
            column = (nc_class == 2'd0) ? 2'd0 : (nc_class == 2'd1) ? 2'd1 : 2'd2;
            case (total)
                5'd0:  begin len[0] = 5'd1;  len[1] = 5'd0;  len[2] = 5'd0;  len[3] = 5'd0;  end
                5'd1:  begin len[0] = 5'd6;  len[1] = 5'd2;  len[2] = 5'd0;  len[3] = 5'd0;  end
                5'd2:  begin len[0] = 5'd8;  len[1] = 5'd6;  len[2] = 5'd3;  len[3] = 5'd0;  end
                5'd3:  begin len[0] = 5'd9;  len[1] = 5'd8;  len[2] = 5'd7;  len[3] = 5'd5;  end
                5'd4:  begin len[0] = 5'd10; len[1] = 5'd9;  len[2] = 5'd8;  len[3] = 5'd6;  end
                5'd5:  begin len[0] = 5'd11; len[1] = 5'd10; len[2] = 5'd9;  len[3] = 5'd7;  end
                5'd6:  begin len[0] = 5'd13; len[1] = 5'd11; len[2] = 5'd10; len[3] = 5'd8;  end
                5'd7:  begin len[0] = 5'd13; len[1] = 5'd13; len[2] = 5'd11; len[3] = 5'd9;  end
                5'd8:  begin len[0] = 5'd13; len[1] = 5'd13; len[2] = 5'd13; len[3] = 5'd10; end
                5'd9:  begin len[0] = 5'd14; len[1] = 5'd14; len[2] = 5'd13; len[3] = 5'd11; end
                5'd10: begin len[0] = 5'd14; len[1] = 5'd14; len[2] = 5'd14; len[3] = 5'd13; end
                5'd11: begin len[0] = 5'd15; len[1] = 5'd15; len[2] = 5'd14; len[3] = 5'd14; end
                5'd12: begin len[0] = 5'd15; len[1] = 5'd15; len[2] = 5'd15; len[3] = 5'd14; end
                5'd13: begin len[0] = 5'd16; len[1] = 5'd15; len[2] = 5'd15; len[3] = 5'd15; end
                5'd14: begin len[0] = 5'd16; len[1] = 5'd16; len[2] = 5'd16; len[3] = 5'd15; end
                default: begin len[0] = 5'd16; len[1] = 5'd16; len[2] = 5'd16; len[3] = 5'd16; end
            endcase
            if (column == 2'd1) begin
                case (total)
                    5'd0:  begin len[0] = 5'd2;  len[1] = 5'd0;  len[2] = 5'd0;  len[3] = 5'd0;  end
                    5'd1:  begin len[0] = 5'd6;  len[1] = 5'd2;  len[2] = 5'd0;  len[3] = 5'd0;  end
                    5'd2:  begin len[0] = 5'd6;  len[1] = 5'd5;  len[2] = 5'd3;  len[3] = 5'd0;  end
                    5'd3:  begin len[0] = 5'd7;  len[1] = 5'd6;  len[2] = 5'd6;  len[3] = 5'd4;  end
                    5'd4:  begin len[0] = 5'd8;  len[1] = 5'd6;  len[2] = 5'd6;  len[3] = 5'd4;  end
                    5'd5:  begin len[0] = 5'd8;  len[1] = 5'd7;  len[2] = 5'd7;  len[3] = 5'd5;  end
                    5'd6:  begin len[0] = 5'd9;  len[1] = 5'd8;  len[2] = 5'd8;  len[3] = 5'd6;  end
                    5'd7:  begin len[0] = 5'd11; len[1] = 5'd9;  len[2] = 5'd9;  len[3] = 5'd6;  end
                    5'd8:  begin len[0] = 5'd11; len[1] = 5'd11; len[2] = 5'd11; len[3] = 5'd7;  end
                    5'd9:  begin len[0] = 5'd12; len[1] = 5'd11; len[2] = 5'd11; len[3] = 5'd9;  end
                    5'd10: begin len[0] = 5'd12; len[1] = 5'd12; len[2] = 5'd12; len[3] = 5'd11; end
                    5'd11: begin len[0] = 5'd12; len[1] = 5'd12; len[2] = 5'd12; len[3] = 5'd11; end
                    5'd12: begin len[0] = 5'd13; len[1] = 5'd13; len[2] = 5'd13; len[3] = 5'd12; end
                    5'd13: begin len[0] = 5'd13; len[1] = 5'd13; len[2] = 5'd13; len[3] = 5'd13; end
                    5'd14: begin len[0] = 5'd13; len[1] = 5'd14; len[2] = 5'd13; len[3] = 5'd13; end
                    5'd15: begin len[0] = 5'd14; len[1] = 5'd14; len[2] = 5'd14; len[3] = 5'd13; end
                    default: begin len[0] = 5'd14; len[1] = 5'd14; len[2] = 5'd14; len[3] = 5'd14; end
                endcase
            end else if (column == 2'd2) begin
                case (total)
                    5'd0:  begin len[0] = 5'd4;  len[1] = 5'd0;  len[2] = 5'd0;  len[3] = 5'd0;  end
                    5'd1:  begin len[0] = 5'd6;  len[1] = 5'd4;  len[2] = 5'd0;  len[3] = 5'd0;  end
                    5'd2:  begin len[0] = 5'd6;  len[1] = 5'd5;  len[2] = 5'd4;  len[3] = 5'd0;  end
                    5'd3:  begin len[0] = 5'd6;  len[1] = 5'd5;  len[2] = 5'd5;  len[3] = 5'd4;  end
                    5'd4:  begin len[0] = 5'd7;  len[1] = 5'd5;  len[2] = 5'd5;  len[3] = 5'd4;  end
                    5'd5:  begin len[0] = 5'd7;  len[1] = 5'd5;  len[2] = 5'd5;  len[3] = 5'd4;  end
                    5'd6:  begin len[0] = 5'd7;  len[1] = 5'd6;  len[2] = 5'd6;  len[3] = 5'd4;  end
                    5'd7:  begin len[0] = 5'd7;  len[1] = 5'd6;  len[2] = 5'd6;  len[3] = 5'd4;  end
                    5'd8:  begin len[0] = 5'd8;  len[1] = 5'd7;  len[2] = 5'd7;  len[3] = 5'd5;  end
                    5'd9:  begin len[0] = 5'd8;  len[1] = 5'd8;  len[2] = 5'd7;  len[3] = 5'd6;  end
                    5'd10: begin len[0] = 5'd9;  len[1] = 5'd8;  len[2] = 5'd8;  len[3] = 5'd7;  end
                    5'd11: begin len[0] = 5'd9;  len[1] = 5'd9;  len[2] = 5'd8;  len[3] = 5'd8;  end
                    5'd12: begin len[0] = 5'd9;  len[1] = 5'd9;  len[2] = 5'd9;  len[3] = 5'd8;  end
                    5'd13: begin len[0] = 5'd10; len[1] = 5'd9;  len[2] = 5'd9;  len[3] = 5'd9;  end
                    default: begin len[0] = 5'd10; len[1] = 5'd10; len[2] = 5'd10; len[3] = 5'd10; end
                endcase
            end
            token_length = len[ones];
        end
    endfunction

    // COEFF_TOKEN LENGTHS, nC = -1
    function automatic [4:0] chroma_dc_token_length;
        input [2:0] total;
        input [1:0] ones;
        begin
            case ({total, ones})
                {3'd0, 2'd0}: chroma_dc_token_length = 5'd2;
                {3'd1, 2'd0}: chroma_dc_token_length = 5'd6;
                {3'd1, 2'd1}: chroma_dc_token_length = 5'd1;
                {3'd2, 2'd0}: chroma_dc_token_length = 5'd6;
                {3'd2, 2'd1}: chroma_dc_token_length = 5'd6;
                {3'd2, 2'd2}: chroma_dc_token_length = 5'd3;
                {3'd3, 2'd0}: chroma_dc_token_length = 5'd6;
                {3'd3, 2'd1}: chroma_dc_token_length = 5'd7;
                {3'd3, 2'd2}: chroma_dc_token_length = 5'd7;
                {3'd3, 2'd3}: chroma_dc_token_length = 5'd6;
                {3'd4, 2'd0}: chroma_dc_token_length = 5'd6;
                {3'd4, 2'd1}: chroma_dc_token_length = 5'd8;
                {3'd4, 2'd2}: chroma_dc_token_length = 5'd8;
                default:      chroma_dc_token_length = 5'd7;
            endcase
        end
    endfunction

    // TOTAL_ZEROS LENGTHS, 4x4 BLOCKS
    function automatic [3:0] total_zeros_length;
        input [3:0] total;
        input [3:0] zero_count;
        reg   [63:0] row;
        begin
            // One hex digit per total_zeros value, total_zeros 0 in the top digit
            case (total)
                4'd1:    row = 64'h1334_4556_6778_8999;
                4'd2:    row = 64'h3333_3444_4556_6660;
                4'd3:    row = 64'h4333_4433_4556_5600;
                4'd4:    row = 64'h5344_3334_3455_5000;
                4'd5:    row = 64'h4443_3333_4545_0000;
                4'd6:    row = 64'h6533_3333_4360_0000;
                4'd7:    row = 64'h6533_3234_3600_0000;
                4'd8:    row = 64'h6453_2233_6000_0000;
                4'd9:    row = 64'h6642_2325_0000_0000;
                4'd10:   row = 64'h5532_2240_0000_0000;
                4'd11:   row = 64'h4433_1300_0000_0000;
                4'd12:   row = 64'h4421_3000_0000_0000;
                4'd13:   row = 64'h3312_0000_0000_0000;
                4'd14:   row = 64'h2210_0000_0000_0000;
                default: row = 64'h1100_0000_0000_0000;
            endcase
            total_zeros_length = row[60 - 4*zero_count +: 4];
        end
    endfunction

    // TOTAL_ZEROS LENGTHS, 2x2 CHROMA DC
    function automatic [3:0] chroma_dc_zeros_length;
        input [1:0] total;
        input [1:0] zero_count;
        begin
            case ({total, zero_count})
                {2'd1, 2'd0}: chroma_dc_zeros_length = 4'd1;
                {2'd1, 2'd1}: chroma_dc_zeros_length = 4'd2;
                {2'd1, 2'd2}: chroma_dc_zeros_length = 4'd3;
                {2'd1, 2'd3}: chroma_dc_zeros_length = 4'd3;
                {2'd2, 2'd0}: chroma_dc_zeros_length = 4'd1;
                {2'd2, 2'd1}: chroma_dc_zeros_length = 4'd2;
                {2'd2, 2'd2}: chroma_dc_zeros_length = 4'd2;
                default:      chroma_dc_zeros_length = 4'd1;
            endcase
        end
    endfunction

    // RUN_BEFORE LENGTHS
    function automatic [3:0] run_before_length;
        input [3:0] run;
        input [3:0] zeros_left;
        begin
            case (zeros_left)
                4'd1:    run_before_length = 4'd1;
                4'd2:    run_before_length = (run == 4'd0) ? 4'd1 : 4'd2;
                4'd3:    run_before_length = 4'd2;
                4'd4:    run_before_length = (run < 4'd3) ? 4'd2 : 4'd3;
                4'd5:    run_before_length = (run < 4'd2) ? 4'd2 : 4'd3;
                4'd6:    run_before_length = (run == 4'd0) ? 4'd2 : 4'd3;
                default: run_before_length = (run < 4'd7) ? 4'd3 : run - 4'd3;
            endcase
        end
    endfunction

endmodule
