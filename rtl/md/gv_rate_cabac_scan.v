// Bin lists and totals of one residual block for the CABAC rate lane, two stages
module gv_rate_cabac_scan (
    input  wire             clk,

    input  wire             load1,       // stage 1 takes the block
    input  wire             load2,       // stage 2 takes stage 1
    input  wire [2:0]       in_cat,
    input  wire [16*16-1:0] in_levels,   // scan order, AC blocks at entries 1..15
    input  wire [1:0]       in_cbf_inc,  // a + 2b
    input  wire             in_coded,

    // STAGE 2
    output reg  [31*7-1:0]  list,        // flag and significance map bins, {slot, bin} each
    output reg  [4:0]       list_count,
    output reg  [16*11-1:0] levels,      // reverse scan order, {A, B, bins, closing zero} each
    output reg  [4:0]       level_count,
    output reg  [8:0]       ctx_bins,
    output reg  [8:0]       bypass_bins,
    output reg  [7:0]       entries
);

    localparam [5:0] SLOT_SIG  = 6'd4;
    localparam [5:0] SLOT_LAST = 6'd19;

    integer i;
    integer k;

    // STAGE 1 COEFFICIENTS
    reg signed [15:0] coef;
    reg        [14:0] value;          // coeff_abs_level_minus1
    reg        [14:0] suffix;         // value - 13, the Exp-Golomb argument plus one
    reg        [3:0]  order;
    reg        [4:0]  bypass;
    reg        [3:0]  context_bins;
    reg        [15:0] nonzero_next;
    reg        [16*4-1:0] cap_next;   // min(value, 14)
    reg        [16*5-1:0] bypass_next;
    reg        [16*3-1:0] entries_next;
    reg        [3:0]  last_next;
    reg        [3:0]  top_next;        // last position with a significance bin

    always @(*) begin
        nonzero_next = 16'd0;
        cap_next     = {16*4{1'b0}};
        bypass_next  = {16*5{1'b0}};
        entries_next = {16*3{1'b0}};
        last_next    = 4'd0;
        for (i = 0; i < 16; i = i + 1) begin
            case (in_cat)
                3'd1, 3'd4: coef = (i < 15) ? $signed(in_levels[16*(i+1) +: 16]) : 16'sd0;
                3'd3:       coef = (i < 4) ? $signed(in_levels[16*i +: 16]) : 16'sd0;
                default:    coef = $signed(in_levels[16*i +: 16]);
            endcase

            // A negative level gives ~level as its magnitude minus one
            value  = coef[15] ? ~coef[14:0] : coef[14:0] - 15'd1;
            suffix = value - 15'd13;
            order  = 4'd0;
            for (k = 1; k < 15; k = k + 1) begin
                if (suffix[k]) begin
                    order = k[3:0];
                end
            end
            bypass = (value >= 15'd14) ? {order, 1'b0} + 5'd2 : 5'd1;
            context_bins = (value >= 15'd13) ? 4'd14 : value[3:0] + 4'd1;

            if (coef != 16'sd0) begin
                nonzero_next[i]       = 1'b1;
                last_next             = i[3:0];
                cap_next[4*i +: 4]    = (value >= 15'd14) ? 4'd14 : value[3:0];
                bypass_next[5*i +: 5] = bypass;
                entries_next[3*i +: 3] = level_entries(context_bins, bypass);
            end
        end

        case (in_cat)
            3'd1, 3'd4: top_next = (last_next > 4'd13) ? 4'd13 : last_next;
            3'd3:       top_next = (last_next > 4'd2) ? 4'd2 : last_next;
            default:    top_next = (last_next > 4'd14) ? 4'd14 : last_next;
        endcase
    end

    // entries of one level: its context-coded bins by four, and its bypass bins by sixteen
    // once the prefix has left the level entry
    function [2:0] level_entries(input [3:0] count, input [4:0] suffix_bins);
        begin
            level_entries = {1'b0, count[3:2]} + {2'd0, count[1:0] != 2'd0}
                          + ((count > 4'd4) ? ((suffix_bins > 5'd16) ? 3'd2 : 3'd1) : 3'd0);
        end
    endfunction

    reg [2:0]      cat_1;
    reg [1:0]      cbf_inc_1;
    reg            coded_1;
    reg [15:0]     nonzero_1;
    reg [16*4-1:0] cap_1;
    reg [16*5-1:0] bypass_1;
    reg [16*3-1:0] entries_1;
    reg [3:0]      last_1;
    reg [3:0]      top_1;

    always @(posedge clk) begin
        if (load1) begin
            cat_1     <= in_cat;
            cbf_inc_1 <= in_cbf_inc;
            coded_1   <= in_coded;
            nonzero_1 <= nonzero_next;
            cap_1     <= cap_next;
            bypass_1  <= bypass_next;
            entries_1 <= entries_next;
            last_1    <= last_next;
            top_1     <= top_next;
        end
    end

    // STAGE 2 SIGNIFICANCE MAP LIST
    reg [31*7-1:0] list_next;
    reg [4:0]      list_count_next;
    reg [4:0]      earlier;
    reg [4:0]      place;
    reg            any;

    always @(*) begin
        any       = nonzero_1 != 16'd0;
        list_next = {31*7{1'b0}};
        list_next[6:0] = {4'd0, cbf_inc_1, any};
        earlier    = 5'd0;
        place     = 5'd1;
        for (i = 0; i < 15; i = i + 1) begin
            place = 5'd1 + i[4:0] + earlier;
            if (any && i[3:0] <= top_1) begin
                list_next[7*place +: 7] = {SLOT_SIG + i[5:0], nonzero_1[i]};
                if (nonzero_1[i]) begin
                    list_next[7*(place+5'd1) +: 7] = {SLOT_LAST + i[5:0], i[3:0] == last_1};
                end
            end
            earlier = earlier + {4'd0, nonzero_1[i]};
        end
        if (!coded_1) begin
            list_count_next = 5'd0;
        end else if (!any) begin
            list_count_next = 5'd1;
        end else begin
            list_count_next = 5'd2 + {1'b0, top_1} + count_to(nonzero_1, top_1);
        end
    end

    // nonzero positions up to and including the given one
    function [4:0] count_to(input [15:0] mask, input [3:0] upto);
        integer n;
        begin
            count_to = 5'd0;
            for (n = 0; n < 16; n = n + 1) begin
                if (n <= upto) begin
                    count_to = count_to + {4'd0, mask[n]};
                end
            end
        end
    endfunction

    // STAGE 2 LEVEL LIST
    reg [16*11-1:0] levels_next;
    reg [4:0]       rank;
    reg [4:0]       ones;
    reg [4:0]       greater;
    reg [2:0]       inc_a;
    reg [2:0]       inc_b;
    reg [3:0]       cap;

    always @(*) begin
        levels_next = {16*11{1'b0}};
        rank    = 5'd0;
        ones    = 5'd0;
        greater = 5'd0;
        for (i = 15; i >= 0; i = i - 1) begin
            cap   = cap_1[4*i +: 4];
            inc_a = (greater != 5'd0) ? 3'd0 : ((ones >= 5'd3) ? 3'd4 : ones[2:0] + 3'd1);
            if (cat_1 == 3'd3) begin
                inc_b = (greater >= 5'd3) ? 3'd3 : greater[2:0];
            end else begin
                inc_b = (greater >= 5'd4) ? 3'd4 : greater[2:0];
            end
            if (nonzero_1[i]) begin
                levels_next[11*rank[3:0] +: 11] = {inc_a, inc_b,
                                                   (cap >= 4'd13) ? 4'd14 : cap + 4'd1,
                                                   cap != 4'd0 && cap != 4'd14};
                rank = rank + 5'd1;
                if (cap == 4'd0) begin
                    ones = ones + 5'd1;
                end else begin
                    greater = greater + 5'd1;
                end
            end
        end
    end

    // STAGE 2 TOTALS
    reg [4:0] map_bins;
    reg [3:0] map_entries;            // entries of the significance map after the flag
    reg [8:0] bypass_sum;
    reg [8:0] level_sum;
    reg [7:0] entries_sum;

    always @(*) begin
        bypass_sum    = 9'd0;
        level_sum     = 9'd0;
        entries_sum   = 8'd0;
        map_bins      = list_count_next - 5'd1;
        map_entries   = {1'b0, map_bins[4:2]} + {3'd0, map_bins[1:0] != 2'd0};
        for (i = 0; i < 16; i = i + 1) begin
            bypass_sum    = bypass_sum + {4'd0, bypass_1[5*i +: 5]};
            entries_sum   = entries_sum + {5'd0, entries_1[3*i +: 3]};
            if (nonzero_1[i]) begin
                level_sum = level_sum + ((cap_1[4*i +: 4] >= 4'd13) ? 9'd14 : {5'd0, cap_1[4*i +: 4]} + 9'd1);
            end
        end
    end

    always @(posedge clk) begin
        if (load2) begin
            list        <= list_next;
            list_count  <= list_count_next;
            levels      <= levels_next;
            level_count <= coded_1 ? rank : 5'd0;
            ctx_bins    <= coded_1 ? {4'd0, list_count_next} + level_sum : 9'd0;
            bypass_bins <= coded_1 ? bypass_sum : 9'd0;
            entries     <= coded_1 ? 8'd1 + {4'd0, map_entries} + entries_sum : 8'd0;
        end
    end

endmodule
