// Nine intra 4x4 prediction lanes with SATD, mode cost and ranking
module gv_intra4 (
    input  wire                clk,
    input  wire                rst_n,

    input  wire                i4_valid,
    input  wire [13*8-1:0]     i4_nbr,
    input  wire                i4_avail_left,
    input  wire                i4_avail_top,
    input  wire                i4_avail_topleft,
    input  wire                i4_avail_topright,
    input  wire [16*8-1:0]     i4_src,
    input  wire [3:0]          i4_pred_mode,
    input  wire [8:0]          i4_lambda,

    output wire                i4_pred_valid,
    output wire [9*16*8-1:0]   i4_pred,
    output wire                i4_done,
    output wire [8:0]          i4_mode_avail,
    output wire [9*15-1:0]     i4_satd,
    output wire [9*16-1:0]     i4_cost,
    output wire [9*4-1:0]      i4_order,
    output wire [3:0]          i4_num_avail
);

    localparam STAGES = 8;

    integer k;
    integer m;
    integer n;
    genvar  lane;

    // VALID PIPELINE
    reg [STAGES:1] valid_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_reg <= {STAGES{1'b0}};
        end else begin
            valid_reg <= {valid_reg[STAGES-1:1], i4_valid};
        end
    end

    // STAGE 1 INPUT REGISTERS
    reg [13*8-1:0] nbr_1;
    reg [3:0]      avail_1;                  // left, top, topleft, topright
    reg [16*8-1:0] src_1;
    reg [3:0]      pred_mode_1;
    reg [8:0]      lambda_1;

    always @(posedge clk) begin
        if (i4_valid) begin
            nbr_1       <= i4_nbr;
            avail_1     <= {i4_avail_left, i4_avail_top, i4_avail_topleft, i4_avail_topright};
            src_1       <= i4_src;
            pred_mode_1 <= i4_pred_mode;
            lambda_1    <= i4_lambda;
        end
    end

    // STAGE 2 PREDICTION
    // Samples E to H copy D when the top-right block is not available
    wire [13*8-1:0] nbr_sub = (avail_1[0] || !avail_1[2]) ? nbr_1 :
                              {{4{nbr_1[8*8 +: 8]}}, nbr_1[0 +: 9*8]};
    wire avail_left    = avail_1[3];
    wire avail_top     = avail_1[2];
    wire avail_topleft = avail_1[1];

    reg [9*16*8-1:0] pred_next;
    reg [8:0]        mode_avail_next;

    always @(*) begin
        for (m = 0; m < 9; m = m + 1) begin
            for (k = 0; k < 16; k = k + 1) begin
                pred_next[128*m + 8*k +: 8] = predict(m, k % 4, k / 4, nbr_sub, avail_left, avail_top);
            end
        end
        mode_avail_next[0] = avail_top;
        mode_avail_next[1] = avail_left;
        mode_avail_next[2] = 1'b1;
        mode_avail_next[3] = avail_top;
        mode_avail_next[4] = avail_top && avail_left && avail_topleft;
        mode_avail_next[5] = avail_top && avail_left && avail_topleft;
        mode_avail_next[6] = avail_top && avail_left && avail_topleft;
        mode_avail_next[7] = avail_top;
        mode_avail_next[8] = avail_left;
    end

    reg [9*16*8-1:0] pred_2;
    reg [16*8-1:0]   src_2;
    reg [8:0]        mode_avail_2;
    reg [3:0]        pred_mode_2;
    reg [8:0]        lambda_2;

    always @(posedge clk) begin
        if (valid_reg[1]) begin
            pred_2       <= pred_next;
            src_2        <= src_1;
            mode_avail_2 <= mode_avail_next;
            pred_mode_2  <= pred_mode_1;
            lambda_2     <= lambda_1;
        end
    end

    assign i4_pred_valid = valid_reg[2];
    assign i4_pred       = pred_2;

    // STAGES 3 TO 5 SATD
    reg [9*16*9-1:0] diff;
    wire [14:0]      satd_5 [0:8];

    always @(*) begin
        for (m = 0; m < 9; m = m + 1) begin
            for (k = 0; k < 16; k = k + 1) begin
                diff[144*m + 9*k +: 9] = {1'b0, src_2[8*k +: 8]} - {1'b0, pred_2[128*m + 8*k +: 8]};
            end
        end
    end

    generate
        for (lane = 0; lane < 9; lane = lane + 1) begin : g_lane
            gv_satd4x4 u_satd (
                .clk  (clk),
                .diff (diff[144*lane +: 144]),
                .satd (satd_5[lane])
            );
        end
    endgenerate

    reg [8:0] mode_avail_d [3:7];
    reg [3:0] pred_mode_d [3:5];
    reg [8:0] lambda_d [3:5];

    always @(posedge clk) begin
        mode_avail_d[3] <= mode_avail_2;
        pred_mode_d[3]  <= pred_mode_2;
        lambda_d[3]     <= lambda_2;
        for (k = 4; k <= 7; k = k + 1) begin
            mode_avail_d[k] <= mode_avail_d[k-1];
        end
        for (k = 4; k <= 5; k = k + 1) begin
            pred_mode_d[k] <= pred_mode_d[k-1];
            lambda_d[k]    <= lambda_d[k-1];
        end
    end

    // STAGE 6 MODE COST
    reg [14:0] satd_6 [0:8];
    reg [15:0] cost_6 [0:8];

    always @(posedge clk) begin
        for (m = 0; m < 9; m = m + 1) begin
            satd_6[m] <= satd_5[m];
            if (m[3:0] == pred_mode_d[5]) begin
                cost_6[m] <= {1'b0, satd_5[m]} + {9'd0, lambda_d[5][8:2]};
            end else begin
                cost_6[m] <= {1'b0, satd_5[m]} + {7'd0, lambda_d[5]};
            end
        end
    end

    // STAGE 7 RANKS
    reg [3:0] rank_next [0:8];
    reg       beats;

    always @(*) begin
        for (m = 0; m < 9; m = m + 1) begin
            rank_next[m] = 4'd0;
            for (n = 0; n < 9; n = n + 1) begin
                if (n != m) begin
                    if (!mode_avail_d[6][n]) begin
                        beats = 1'b0;
                    end else if (!mode_avail_d[6][m]) begin
                        beats = 1'b1;
                    end else if (n < m) begin
                        beats = cost_6[n] <= cost_6[m];
                    end else begin
                        beats = cost_6[n] < cost_6[m];
                    end
                    rank_next[m] = rank_next[m] + {3'd0, beats};
                end
            end
        end
    end

    reg [3:0]  rank_7 [0:8];
    reg [14:0] satd_7 [0:8];
    reg [15:0] cost_7 [0:8];

    always @(posedge clk) begin
        for (m = 0; m < 9; m = m + 1) begin
            rank_7[m] <= rank_next[m];
            satd_7[m] <= satd_6[m];
            cost_7[m] <= cost_6[m];
        end
    end

    // STAGE 8 ORDER
    reg [9*4-1:0] order_next;
    reg [3:0]     count_next;

    always @(*) begin
        order_next = {9{4'd0}};
        count_next = 4'd0;
        for (m = 0; m < 9; m = m + 1) begin
            order_next[4*rank_7[m] +: 4] = m[3:0];
            count_next = count_next + {3'd0, mode_avail_d[7][m]};
        end
    end

    reg [8:0]     mode_avail_8;
    reg [9*15-1:0] satd_8;
    reg [9*16-1:0] cost_8;
    reg [9*4-1:0]  order_8;
    reg [3:0]      count_8;

    always @(posedge clk) begin
        if (valid_reg[7]) begin
            mode_avail_8 <= mode_avail_d[7];
            for (m = 0; m < 9; m = m + 1) begin
                satd_8[15*m +: 15] <= satd_7[m];
                cost_8[16*m +: 16] <= cost_7[m];
            end
            order_8 <= order_next;
            count_8 <= count_next;
        end
    end

    assign i4_done       = valid_reg[8];
    assign i4_mode_avail = mode_avail_8;
    assign i4_satd       = satd_8;
    assign i4_cost       = cost_8;
    assign i4_order      = order_8;
    assign i4_num_avail  = count_8;

    // NEIGHBOUR SAMPLES
    // Sample p[x, y] of the block with y = -1 for the top row and x = -1 for the left column
    function automatic [9:0] sample;
        input [13*8-1:0] nbr;
        input integer    x;
        input integer    y;
        begin
            if (y < 0) begin
                sample = {2'b00, nbr[8*(5+x) +: 8]};
            end else begin
                sample = {2'b00, nbr[8*y +: 8]};
            end
        end
    endfunction

    /* verilator lint_off UNUSEDSIGNAL */
    // The rounded averages drop the low bits of their sums
    function automatic [7:0] avg2;
        input [9:0] a;
        input [9:0] b;
        reg   [9:0] sum;
        begin
            sum  = a + b + 10'd1;
            avg2 = sum[8:1];
        end
    endfunction

    function automatic [7:0] avg3;
        input [9:0] a;
        input [9:0] b;
        input [9:0] c;
        reg   [9:0] sum;
        begin
            sum  = a + {b[8:0], 1'b0} + c + 10'd2;
            avg3 = sum[9:2];
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    // PREDICTION OF ONE SAMPLE
    function automatic [7:0] predict;
        input integer    mode;
        input integer    x;
        input integer    y;
        input [13*8-1:0] nbr;
        input            left_ok;
        input            top_ok;
        reg   [10:0]     sum;
        integer          z;
        begin
            predict = 8'd0;
            case (mode)
                0: predict = nbr[8*(5+x) +: 8];
                1: predict = nbr[8*y +: 8];
                2: begin
                    sum = 11'd0;
                    for (z = 0; z < 4; z = z + 1) begin
                        sum = sum + (left_ok ? {3'd0, nbr[8*z +: 8]} : 11'd0) + (top_ok ? {3'd0, nbr[8*(5+z) +: 8]} : 11'd0);
                    end
                    if (left_ok && top_ok) begin
                        sum     = sum + 11'd4;
                        predict = sum[10:3];
                    end else if (left_ok || top_ok) begin
                        sum     = sum + 11'd2;
                        predict = sum[9:2];
                    end else begin
                        predict = 8'd128;
                    end
                end
                3: begin
                    if (x == 3 && y == 3) begin
                        predict = avg3(sample(nbr, 6, -1), sample(nbr, 7, -1), sample(nbr, 7, -1));
                    end else begin
                        predict = avg3(sample(nbr, x+y, -1), sample(nbr, x+y+1, -1), sample(nbr, x+y+2, -1));
                    end
                end
                4: begin
                    if (x > y) begin
                        predict = avg3(sample(nbr, x-y-2, -1), sample(nbr, x-y-1, -1), sample(nbr, x-y, -1));
                    end else if (x < y) begin
                        predict = avg3(sample(nbr, -1, y-x-2), sample(nbr, -1, y-x-1), sample(nbr, -1, y-x));
                    end else begin
                        predict = avg3(sample(nbr, 0, -1), sample(nbr, -1, -1), sample(nbr, -1, 0));
                    end
                end
                5: begin
                    z = 2*x - y;
                    if (z >= 0 && z % 2 == 0) begin
                        predict = avg2(sample(nbr, x-(y>>1)-1, -1), sample(nbr, x-(y>>1), -1));
                    end else if (z >= 0) begin
                        predict = avg3(sample(nbr, x-(y>>1)-2, -1), sample(nbr, x-(y>>1)-1, -1), sample(nbr, x-(y>>1), -1));
                    end else if (z == -1) begin
                        predict = avg3(sample(nbr, -1, 0), sample(nbr, -1, -1), sample(nbr, 0, -1));
                    end else begin
                        predict = avg3(sample(nbr, -1, y-1), sample(nbr, -1, y-2), sample(nbr, -1, y-3));
                    end
                end
                6: begin
                    z = 2*y - x;
                    if (z >= 0 && z % 2 == 0) begin
                        predict = avg2(sample(nbr, -1, y-(x>>1)-1), sample(nbr, -1, y-(x>>1)));
                    end else if (z >= 0) begin
                        predict = avg3(sample(nbr, -1, y-(x>>1)-2), sample(nbr, -1, y-(x>>1)-1), sample(nbr, -1, y-(x>>1)));
                    end else if (z == -1) begin
                        predict = avg3(sample(nbr, -1, 0), sample(nbr, -1, -1), sample(nbr, 0, -1));
                    end else begin
                        predict = avg3(sample(nbr, x-1, -1), sample(nbr, x-2, -1), sample(nbr, x-3, -1));
                    end
                end
                7: begin
                    if (y % 2 == 0) begin
                        predict = avg2(sample(nbr, x+(y>>1), -1), sample(nbr, x+(y>>1)+1, -1));
                    end else begin
                        predict = avg3(sample(nbr, x+(y>>1), -1), sample(nbr, x+(y>>1)+1, -1), sample(nbr, x+(y>>1)+2, -1));
                    end
                end
                default: begin
                    z = x + 2*y;
                    if (z < 5 && z % 2 == 0) begin
                        predict = avg2(sample(nbr, -1, y+(x>>1)), sample(nbr, -1, y+(x>>1)+1));
                    end else if (z < 5) begin
                        predict = avg3(sample(nbr, -1, y+(x>>1)), sample(nbr, -1, y+(x>>1)+1), sample(nbr, -1, y+(x>>1)+2));
                    end else if (z == 5) begin
                        predict = avg3(sample(nbr, -1, 2), sample(nbr, -1, 3), sample(nbr, -1, 3));
                    end else begin
                        predict = nbr[8*3 +: 8];
                    end
                end
            endcase
        end
    endfunction

endmodule
