// Exact CAVLC length of one residual block
module gv_md_cavlc (
    input  wire [255:0]      levels,      // scan order, first in the low bits
    input  wire [4:0]        max_coeff,   // 16, 15 or 4
    input  wire signed [5:0] nc,          // -1 for chroma DC
    output reg  [9:0]        bits,
    output reg               invalid      // a level needs level_prefix above 15
);

    // COEFF_TOKEN LENGTHS
    function [4:0] token_len;
        input [2:0] column;     // 0..3 by nC range, 4 chroma DC
        input [1:0] t1;
        input [4:0] tc;
        reg [4:0] len;
        begin
            len = 5'd0;
            case (column)
                3'd0: begin
                    case (t1)
                        2'd0: case (tc)
                            5'd0: len = 1;  5'd1: len = 6;  5'd2: len = 8;  5'd3: len = 9;
                            5'd4: len = 10; 5'd5: len = 11; 5'd6: len = 13; 5'd7: len = 13;
                            5'd8: len = 13; 5'd9: len = 14; 5'd10: len = 14; 5'd11: len = 15;
                            5'd12: len = 15; default: len = 16;
                        endcase
                        2'd1: case (tc)
                            5'd1: len = 2;  5'd2: len = 6;  5'd3: len = 8;  5'd4: len = 9;
                            5'd5: len = 10; 5'd6: len = 11; 5'd7: len = 13; 5'd8: len = 13;
                            5'd9: len = 14; 5'd10: len = 14; 5'd11: len = 15; 5'd12: len = 15;
                            5'd13: len = 15; default: len = 16;
                        endcase
                        2'd2: case (tc)
                            5'd2: len = 3;  5'd3: len = 7;  5'd4: len = 8;  5'd5: len = 9;
                            5'd6: len = 10; 5'd7: len = 11; 5'd8: len = 13; 5'd9: len = 13;
                            5'd10: len = 14; 5'd11: len = 14; 5'd12: len = 15; 5'd13: len = 15;
                            default: len = 16;
                        endcase
                        default: case (tc)
                            5'd3: len = 5;  5'd4: len = 6;  5'd5: len = 7;  5'd6: len = 8;
                            5'd7: len = 9;  5'd8: len = 10; 5'd9: len = 11; 5'd10: len = 13;
                            5'd11: len = 14; 5'd12: len = 14; 5'd13: len = 15; 5'd14: len = 15;
                            default: len = 16;
                        endcase
                    endcase
                end
                3'd1: begin
                    case (t1)
                        2'd0: case (tc)
                            5'd0: len = 2;  5'd1: len = 6;  5'd2: len = 6;  5'd3: len = 7;
                            5'd4: len = 8;  5'd5: len = 8;  5'd6: len = 9;  5'd7: len = 11;
                            5'd8: len = 11; 5'd9: len = 12; 5'd10: len = 12; 5'd11: len = 12;
                            5'd12: len = 13; 5'd13: len = 13; 5'd14: len = 13; default: len = 14;
                        endcase
                        2'd1: case (tc)
                            5'd1: len = 2;  5'd2: len = 5;  5'd3: len = 6;  5'd4: len = 6;
                            5'd5: len = 7;  5'd6: len = 8;  5'd7: len = 9;  5'd8: len = 11;
                            5'd9: len = 11; 5'd10: len = 12; 5'd11: len = 12; 5'd12: len = 13;
                            5'd13: len = 13; default: len = 14;
                        endcase
                        2'd2: case (tc)
                            5'd2: len = 3;  5'd3: len = 6;  5'd4: len = 6;  5'd5: len = 7;
                            5'd6: len = 8;  5'd7: len = 9;  5'd8: len = 11; 5'd9: len = 11;
                            5'd10: len = 12; 5'd11: len = 12; 5'd12: len = 13; 5'd13: len = 13;
                            5'd14: len = 13; default: len = 14;
                        endcase
                        default: case (tc)
                            5'd3: len = 4;  5'd4: len = 4;  5'd5: len = 5;  5'd6: len = 6;
                            5'd7: len = 6;  5'd8: len = 7;  5'd9: len = 9;  5'd10: len = 11;
                            5'd11: len = 11; 5'd12: len = 12; 5'd13: len = 13; 5'd14: len = 13;
                            5'd15: len = 13; default: len = 14;
                        endcase
                    endcase
                end
                3'd2: begin
                    case (t1)
                        2'd0: case (tc)
                            5'd0: len = 4;  5'd1: len = 6;  5'd2: len = 6;  5'd3: len = 6;
                            5'd4: len = 7;  5'd5: len = 7;  5'd6: len = 7;  5'd7: len = 7;
                            5'd8: len = 8;  5'd9: len = 8;  5'd10: len = 9; 5'd11: len = 9;
                            5'd12: len = 9; default: len = 10;
                        endcase
                        2'd1: case (tc)
                            5'd1: len = 4;  5'd2: len = 5;  5'd3: len = 5;  5'd4: len = 5;
                            5'd5: len = 5;  5'd6: len = 6;  5'd7: len = 6;  5'd8: len = 7;
                            5'd9: len = 8;  5'd10: len = 8; 5'd11: len = 9; 5'd12: len = 9;
                            5'd13: len = 9; default: len = 10;
                        endcase
                        2'd2: case (tc)
                            5'd2: len = 4;  5'd3: len = 5;  5'd4: len = 5;  5'd5: len = 5;
                            5'd6: len = 6;  5'd7: len = 6;  5'd8: len = 7;  5'd9: len = 7;
                            5'd10: len = 8; 5'd11: len = 8; 5'd12: len = 9; 5'd13: len = 9;
                            default: len = 10;
                        endcase
                        default: case (tc)
                            5'd3: len = 4;  5'd4: len = 4;  5'd5: len = 4;  5'd6: len = 4;
                            5'd7: len = 4;  5'd8: len = 5;  5'd9: len = 6;  5'd10: len = 7;
                            5'd11: len = 8; 5'd12: len = 8; 5'd13: len = 9; default: len = 10;
                        endcase
                    endcase
                end
                3'd3: begin
                    len = 6;
                end
                default: begin
                    case ({t1, tc[2:0]})
                        {2'd0, 3'd0}: len = 2;  {2'd0, 3'd1}: len = 6;  {2'd0, 3'd2}: len = 6;
                        {2'd0, 3'd3}: len = 6;  {2'd0, 3'd4}: len = 6;
                        {2'd1, 3'd1}: len = 1;  {2'd1, 3'd2}: len = 6;  {2'd1, 3'd3}: len = 7;
                        {2'd1, 3'd4}: len = 8;
                        {2'd2, 3'd2}: len = 3;  {2'd2, 3'd3}: len = 7;  {2'd2, 3'd4}: len = 8;
                        {2'd3, 3'd3}: len = 6;  {2'd3, 3'd4}: len = 7;
                        default: len = 0;
                    endcase
                end
            endcase
            token_len = len;
        end
    endfunction

    // TOTAL_ZEROS LENGTHS
    function [3:0] zeros_len;
        input       chroma_dc;
        input [4:0] tc;
        input [3:0] tz;
        reg [3:0] len;
        begin
            len = 4'd0;
            if (chroma_dc) begin
                case (tc[1:0])
                    2'd1: case (tz) 4'd0: len = 1; 4'd1: len = 2; default: len = 3; endcase
                    2'd2: case (tz) 4'd0: len = 1; 4'd1: len = 2; default: len = 2; endcase
                    default: len = 1;
                endcase
            end else begin
                case (tc)
                    5'd1: case (tz)
                        4'd0: len = 1; 4'd1: len = 3; 4'd2: len = 3; 4'd3: len = 4; 4'd4: len = 4;
                        4'd5: len = 5; 4'd6: len = 5; 4'd7: len = 6; 4'd8: len = 6; 4'd9: len = 7;
                        4'd10: len = 7; 4'd11: len = 8; 4'd12: len = 8; default: len = 9;
                    endcase
                    5'd2: case (tz)
                        4'd0: len = 3; 4'd1: len = 3; 4'd2: len = 3; 4'd3: len = 3; 4'd4: len = 3;
                        4'd5: len = 4; 4'd6: len = 4; 4'd7: len = 4; 4'd8: len = 4; 4'd9: len = 5;
                        4'd10: len = 5; default: len = 6;
                    endcase
                    5'd3: case (tz)
                        4'd0: len = 4; 4'd1: len = 3; 4'd2: len = 3; 4'd3: len = 3; 4'd4: len = 4;
                        4'd5: len = 4; 4'd6: len = 3; 4'd7: len = 3; 4'd8: len = 4; 4'd9: len = 5;
                        4'd10: len = 5; 4'd11: len = 6; 4'd12: len = 5; default: len = 6;
                    endcase
                    5'd4: case (tz)
                        4'd0: len = 5; 4'd1: len = 3; 4'd2: len = 4; 4'd3: len = 4; 4'd4: len = 3;
                        4'd5: len = 3; 4'd6: len = 3; 4'd7: len = 4; 4'd8: len = 3; 4'd9: len = 4;
                        default: len = 5;
                    endcase
                    5'd5: case (tz)
                        4'd0: len = 4; 4'd1: len = 4; 4'd2: len = 4; 4'd3: len = 3; 4'd4: len = 3;
                        4'd5: len = 3; 4'd6: len = 3; 4'd7: len = 3; 4'd8: len = 4; 4'd9: len = 5;
                        4'd10: len = 4; default: len = 5;
                    endcase
                    5'd6: case (tz)
                        4'd0: len = 6; 4'd1: len = 5; 4'd8: len = 4; 4'd10: len = 6;
                        default: len = 3;
                    endcase
                    5'd7: case (tz)
                        4'd0: len = 6; 4'd1: len = 5; 4'd5: len = 2; 4'd7: len = 4; 4'd9: len = 6;
                        default: len = 3;
                    endcase
                    5'd8: case (tz)
                        4'd0: len = 6; 4'd1: len = 4; 4'd2: len = 5; 4'd4: len = 2; 4'd5: len = 2;
                        4'd8: len = 6; default: len = 3;
                    endcase
                    5'd9: case (tz)
                        4'd0: len = 6; 4'd1: len = 6; 4'd2: len = 4; 4'd5: len = 3; 4'd7: len = 5;
                        default: len = 2;
                    endcase
                    5'd10: case (tz)
                        4'd0: len = 5; 4'd1: len = 5; 4'd2: len = 3; 4'd6: len = 4;
                        default: len = 2;
                    endcase
                    5'd11: case (tz)
                        4'd0: len = 4; 4'd1: len = 4; 4'd4: len = 1; default: len = 3;
                    endcase
                    5'd12: case (tz)
                        4'd0: len = 4; 4'd1: len = 4; 4'd2: len = 2; 4'd3: len = 1; default: len = 3;
                    endcase
                    5'd13: case (tz)
                        4'd0: len = 3; 4'd1: len = 3; 4'd2: len = 1; default: len = 2;
                    endcase
                    5'd14: case (tz)
                        4'd2: len = 1; default: len = 2;
                    endcase
                    default: len = 1;
                endcase
            end
            zeros_len = len;
        end
    endfunction

    // RUN_BEFORE LENGTHS
    function [3:0] run_len;
        input [3:0] zeros_left;
        input [3:0] run;
        reg [3:0] len;
        begin
            case (zeros_left)
                4'd1: len = 4'd1;
                4'd2: len = (run == 4'd0) ? 4'd1 : 4'd2;
                4'd3: len = 4'd2;
                4'd4: len = (run < 4'd3) ? 4'd2 : 4'd3;
                4'd5: len = (run < 4'd2) ? 4'd2 : 4'd3;
                4'd6: len = (run == 4'd0) ? 4'd2 : 4'd3;
                default: len = (run < 4'd7) ? 4'd3 : run - 4'd3;
            endcase
            run_len = len;
        end
    endfunction

    integer k;
    reg signed [15:0] lv [0:15];
    reg [4:0]  tc;
    reg [1:0]  t1;
    reg        t1_open;
    reg [4:0]  last_plus1;
    reg [2:0]  column;
    reg [9:0]  total;
    reg [2:0]  suffix_len;
    reg [4:0]  done_count;
    reg        first_level;
    reg [16:0] mag;
    reg [17:0] code;
    reg [4:0]  prefix;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [17:0] shifted;     // a prefix below 15 fits in the low five bits
    /* verilator lint_on UNUSEDSIGNAL */
    reg [3:0]  zeros_left;
    reg [3:0]  run;
    reg        bad;
    reg        in_run;

    always @* begin
        mag = 17'd0;
        code = 18'd0;
        prefix = 5'd0;
        shifted = 18'd0;
        zeros_left = 4'd0;
        run = 4'd0;
        in_run = 1'b0;
        bits = 10'd0;
        invalid = 1'b0;
        for (k = 0; k < 16; k = k + 1) begin
            lv[k] = (k < max_coeff) ? $signed(levels[16*k +: 16]) : 16'sd0;
        end

        // COUNTS
        tc = 5'd0;
        last_plus1 = 5'd0;
        for (k = 0; k < 16; k = k + 1) begin
            if (lv[k] != 16'sd0) begin
                tc = tc + 5'd1;
                last_plus1 = k[4:0] + 5'd1;
            end
        end
        t1 = 2'd0;
        t1_open = 1'b1;
        for (k = 15; k >= 0; k = k - 1) begin
            if (lv[k] != 16'sd0 && t1_open) begin
                if ((lv[k] == 16'sd1 || lv[k] == -16'sd1) && t1 != 2'd3) begin
                    t1 = t1 + 2'd1;
                end else begin
                    t1_open = 1'b0;
                end
            end
        end

        // COEFF_TOKEN AND SIGNS
        if (nc < 0) begin
            column = 3'd4;
        end else if (nc < 2) begin
            column = 3'd0;
        end else if (nc < 4) begin
            column = 3'd1;
        end else if (nc < 8) begin
            column = 3'd2;
        end else begin
            column = 3'd3;
        end
        total = {5'd0, token_len(column, t1, tc)} + {8'd0, t1};

        // LEVELS
        suffix_len = (tc > 5'd10 && t1 < 2'd3) ? 3'd1 : 3'd0;
        done_count = 5'd0;
        first_level = 1'b1;
        bad = 1'b0;
        for (k = 15; k >= 0; k = k - 1) begin
            if (lv[k] != 16'sd0) begin
                done_count = done_count + 5'd1;
                if (done_count > {3'd0, t1}) begin
                    mag = (lv[k] < 0) ? {1'b0, -lv[k]} : {1'b0, lv[k]};
                    code = {mag, 1'b0} - 18'd2 + ((lv[k] < 0) ? 18'd1 : 18'd0);
                    if (first_level && t1 < 2'd3) begin
                        code = code - 18'd2;
                    end
                    if (suffix_len == 3'd0) begin
                        if (code < 18'd14) begin
                            total = total + code[9:0] + 10'd1;
                        end else if (code < 18'd30) begin
                            total = total + 10'd19;
                        end else begin
                            total = total + 10'd28;
                            if (code - 18'd30 >= 18'd4096) begin
                                bad = 1'b1;
                            end
                        end
                    end else begin
                        if (code < (18'd15 << suffix_len)) begin
                            shifted = code >> suffix_len;
                            prefix = shifted[4:0];
                            total = total + {5'd0, prefix} + {7'd0, suffix_len} + 10'd1;
                        end else begin
                            total = total + 10'd28;
                            if (code - (18'd15 << suffix_len) >= 18'd4096) begin
                                bad = 1'b1;
                            end
                        end
                    end
                    if (suffix_len == 3'd0) begin
                        suffix_len = 3'd1;
                    end
                    if (mag > (17'd3 << (suffix_len - 3'd1)) && suffix_len < 3'd6) begin
                        suffix_len = suffix_len + 3'd1;
                    end
                    first_level = 1'b0;
                end
            end
        end

        // TOTAL_ZEROS AND RUN_BEFORE
        if (tc != 5'd0 && tc < max_coeff) begin
            total = total + {6'd0, zeros_len(column == 3'd4, tc, last_plus1[3:0] - tc[3:0])};
        end
        // The lowest-frequency coefficient takes no run_before, so each run is charged when the next one is found
        zeros_left = (tc == 5'd0) ? 4'd0 : (last_plus1[3:0] - tc[3:0]);
        run = 4'd0;
        in_run = 1'b0;
        for (k = 15; k >= 0; k = k - 1) begin
            if (k < last_plus1) begin
                if (lv[k] != 16'sd0) begin
                    if (in_run && zeros_left != 4'd0) begin
                        total = total + {6'd0, run_len(zeros_left, run)};
                        zeros_left = zeros_left - run;
                    end
                    in_run = 1'b1;
                    run = 4'd0;
                end else begin
                    run = run + 4'd1;
                end
            end
        end
        bits = total;
        invalid = bad;
    end

endmodule
