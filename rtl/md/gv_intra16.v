// Intra 16x16 and chroma mode search over a stream of source rows
module gv_intra16 (
    input  wire                clk,
    input  wire                rst_n,

    output wire                i16_idle,
    input  wire                i16_start,
    input  wire                i16_avail_left,
    input  wire                i16_avail_top,
    input  wire                i16_avail_topleft,
    input  wire [16*8-1:0]     i16_top,
    input  wire [16*8-1:0]     i16_left,
    input  wire [7:0]          i16_topleft,
    input  wire [16*8-1:0]     c_top,
    input  wire [16*8-1:0]     c_left,
    input  wire [15:0]         c_topleft,

    input  wire                i16_src_valid,
    output wire                i16_src_ready,
    input  wire [16*8-1:0]     i16_src_row,

    output wire                i16_done,
    output wire [3:0]          i16_mode_avail,
    output wire [4*19-1:0]     i16_satd,
    output wire [4*2-1:0]      i16_order,
    output wire [2:0]          i16_num_avail,
    output wire [3:0]          c_mode_avail,
    output wire [4*19-1:0]     c_satd,
    output wire [4*2-1:0]      c_order,
    output wire [2:0]          c_num_avail,

    input  wire                pred_rd_en,
    input  wire                pred_rd_chroma,
    input  wire [1:0]          pred_rd_mode,
    input  wire [3:0]          pred_rd_row,
    output wire [16*8-1:0]     pred_rd_data
);

    localparam ST_IDLE   = 3'd0;
    localparam ST_SETUP1 = 3'd1;
    localparam ST_SETUP2 = 3'd2;
    localparam ST_ROWS   = 3'd3;
    localparam ST_DRAIN  = 3'd4;
    localparam ST_RANK   = 3'd5;
    localparam LAST_ROW  = 5'd23;
    localparam DRAIN_CYCLES = 3'd4;

    integer k;
    integer m;
    integer n;
    genvar  g;

    // CONTROL
    reg [2:0] state_reg;
    reg [2:0] state_next;
    reg [4:0] row_reg;
    reg [2:0] drain_reg;

    wire row_fire = state_reg == ST_ROWS && i16_src_valid;

    always @(*) begin
        state_next = state_reg;
        case (state_reg)
            ST_IDLE:   state_next = i16_start ? ST_SETUP1 : ST_IDLE;
            ST_SETUP1: state_next = ST_SETUP2;
            ST_SETUP2: state_next = ST_ROWS;
            ST_ROWS:   state_next = (row_fire && row_reg == LAST_ROW) ? ST_DRAIN : ST_ROWS;
            ST_DRAIN:  state_next = (drain_reg == DRAIN_CYCLES) ? ST_RANK : ST_DRAIN;
            default:   state_next = ST_IDLE;
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= ST_IDLE;
            row_reg   <= 5'd0;
            drain_reg <= 3'd0;
        end else begin
            state_reg <= state_next;
            if (state_reg == ST_IDLE) begin
                row_reg <= 5'd0;
            end else if (row_fire) begin
                row_reg <= row_reg + 5'd1;
            end
            drain_reg <= (state_reg == ST_DRAIN) ? drain_reg + 3'd1 : 3'd0;
        end
    end

    assign i16_idle      = state_reg == ST_IDLE;
    assign i16_src_ready = state_reg == ST_ROWS;

    // NEIGHBOUR REGISTERS
    reg [16*8-1:0] top_reg;
    reg [16*8-1:0] left_reg;
    reg [7:0]      topleft_reg;
    reg [16*8-1:0] c_top_reg;
    reg [16*8-1:0] c_left_reg;
    reg [15:0]     c_topleft_reg;
    reg            avail_left_reg;
    reg            avail_top_reg;
    reg            avail_topleft_reg;

    always @(posedge clk) begin
        if (state_reg == ST_IDLE && i16_start) begin
            top_reg           <= i16_top;
            left_reg          <= i16_left;
            topleft_reg       <= i16_topleft;
            c_top_reg         <= c_top;
            c_left_reg        <= c_left;
            c_topleft_reg     <= c_topleft;
            avail_left_reg    <= i16_avail_left;
            avail_top_reg     <= i16_avail_top;
            avail_topleft_reg <= i16_avail_topleft;
        end
    end

    // SETUP 1 SUMS AND GRADIENTS
    reg [11:0]        sum_top_next;
    reg [11:0]        sum_left_next;
    reg signed [15:0] grad_h_next;
    reg signed [15:0] grad_v_next;
    reg [9:0]         c_sum_top_next [0:3];  // Cb x 0..3, Cb x 4..7, Cr x 0..3, Cr x 4..7
    reg [9:0]         c_sum_left_next [0:3];
    reg signed [12:0] c_grad_h_next [0:1];
    reg signed [12:0] c_grad_v_next [0:1];
    reg signed [15:0] weight;
    reg signed [15:0] delta;
    reg signed [12:0] c_weight;
    reg signed [12:0] c_delta;

    always @(*) begin
        sum_top_next  = 12'd0;
        sum_left_next = 12'd0;
        for (k = 0; k < 16; k = k + 1) begin
            sum_top_next  = sum_top_next + {4'd0, top_reg[8*k +: 8]};
            sum_left_next = sum_left_next + {4'd0, left_reg[8*k +: 8]};
        end

        grad_h_next = 16'sd0;
        grad_v_next = 16'sd0;
        for (k = 0; k < 8; k = k + 1) begin
            weight      = k[15:0] + 16'sd1;
            delta       = $signed({8'd0, top_reg[8*(8+k) +: 8]}) - $signed({8'd0, (k == 7) ? topleft_reg : top_reg[8*(6-k) +: 8]});
            grad_h_next = grad_h_next + weight * delta;
            delta       = $signed({8'd0, left_reg[8*(8+k) +: 8]}) - $signed({8'd0, (k == 7) ? topleft_reg : left_reg[8*(6-k) +: 8]});
            grad_v_next = grad_v_next + weight * delta;
        end

        for (n = 0; n < 4; n = n + 1) begin
            c_sum_top_next[n]  = 10'd0;
            c_sum_left_next[n] = 10'd0;
            for (k = 0; k < 4; k = k + 1) begin
                c_sum_top_next[n]  = c_sum_top_next[n] + {2'd0, c_top_reg[8*(4*n+k) +: 8]};
                c_sum_left_next[n] = c_sum_left_next[n] + {2'd0, c_left_reg[8*(4*n+k) +: 8]};
            end
        end

        for (n = 0; n < 2; n = n + 1) begin
            c_grad_h_next[n] = 13'sd0;
            c_grad_v_next[n] = 13'sd0;
            for (k = 0; k < 4; k = k + 1) begin
                c_weight = k[12:0] + 13'sd1;
                c_delta  = $signed({5'd0, c_top_reg[8*(8*n+4+k) +: 8]}) -
                           $signed({5'd0, (k == 3) ? c_topleft_reg[8*n +: 8] : c_top_reg[8*(8*n+2-k) +: 8]});
                c_grad_h_next[n] = c_grad_h_next[n] + c_weight * c_delta;
                c_delta  = $signed({5'd0, c_left_reg[8*(8*n+4+k) +: 8]}) -
                           $signed({5'd0, (k == 3) ? c_topleft_reg[8*n +: 8] : c_left_reg[8*(8*n+2-k) +: 8]});
                c_grad_v_next[n] = c_grad_v_next[n] + c_weight * c_delta;
            end
        end
    end

    reg [11:0]        sum_top_reg;
    reg [11:0]        sum_left_reg;
    reg signed [15:0] grad_h_reg;
    reg signed [15:0] grad_v_reg;
    reg [9:0]         c_sum_top_reg [0:3];
    reg [9:0]         c_sum_left_reg [0:3];
    reg signed [12:0] c_grad_h_reg [0:1];
    reg signed [12:0] c_grad_v_reg [0:1];

    always @(posedge clk) begin
        if (state_reg == ST_SETUP1) begin
            sum_top_reg  <= sum_top_next;
            sum_left_reg <= sum_left_next;
            grad_h_reg   <= grad_h_next;
            grad_v_reg   <= grad_v_next;
            for (n = 0; n < 4; n = n + 1) begin
                c_sum_top_reg[n]  <= c_sum_top_next[n];
                c_sum_left_reg[n] <= c_sum_left_next[n];
            end
            for (n = 0; n < 2; n = n + 1) begin
                c_grad_h_reg[n] <= c_grad_h_next[n];
                c_grad_v_reg[n] <= c_grad_v_next[n];
            end
        end
    end

    // SETUP 2 DC VALUES AND PLANE PARAMETERS
    reg [7:0]         dc_next;
    reg [8*8-1:0]     c_dc_next;
    /* verilator lint_off UNUSEDSIGNAL */
    // DC sums drop their rounding bits, and plane terms fit 13 bits for 8-bit samples
    reg [12:0]        dc_sum;
    reg [10:0]        c_sum;
    reg [2:0]         block;
    reg signed [14:0] a_next [0:2];          // luma, Cb, Cr
    reg signed [12:0] b_next [0:2];
    reg signed [12:0] c_next [0:2];
    reg signed [19:0] scaled;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(*) begin
        if (avail_left_reg && avail_top_reg) begin
            dc_sum  = {1'b0, sum_top_reg} + {1'b0, sum_left_reg} + 13'd16;
            dc_next = dc_sum[12:5];
        end else if (avail_left_reg || avail_top_reg) begin
            dc_sum  = {1'b0, avail_left_reg ? sum_left_reg : sum_top_reg} + 13'd8;
            dc_next = dc_sum[11:4];
        end else begin
            dc_sum  = 13'd0;
            dc_next = 8'd128;
        end

        // Chroma DC per 4x4 block, clause 8.3.4.1 to 8.3.4.3
        for (n = 0; n < 8; n = n + 1) begin
            block = n[2:0];
            c_sum = 11'd0;
            if ((block[1:0] == 2'd0 || block[1:0] == 2'd3) && avail_left_reg && avail_top_reg) begin
                c_sum = {1'b0, c_sum_top_reg[2*block[2]+block[0]]} + {1'b0, c_sum_left_reg[2*block[2]+block[1]]} + 11'd4;
                c_dc_next[8*n +: 8] = c_sum[10:3];
            end else if (avail_top_reg && (block[1:0] != 2'd2 || !avail_left_reg)) begin
                c_sum = {1'b0, c_sum_top_reg[2*block[2]+block[0]]} + 11'd2;
                c_dc_next[8*n +: 8] = c_sum[9:2];
            end else if (avail_left_reg) begin
                c_sum = {1'b0, c_sum_left_reg[2*block[2]+block[1]]} + 11'd2;
                c_dc_next[8*n +: 8] = c_sum[9:2];
            end else begin
                c_dc_next[8*n +: 8] = 8'd128;
            end
        end

        a_next[0] = $signed({2'd0, ({1'b0, left_reg[8*15 +: 8]} + {1'b0, top_reg[8*15 +: 8]}), 4'd0});
        scaled    = (grad_h_reg * 20'sd5 + 20'sd32) >>> 6;
        b_next[0] = scaled[12:0];
        scaled    = (grad_v_reg * 20'sd5 + 20'sd32) >>> 6;
        c_next[0] = scaled[12:0];
        for (n = 0; n < 2; n = n + 1) begin
            a_next[n+1] = $signed({2'd0, ({1'b0, c_left_reg[8*(8*n+7) +: 8]} + {1'b0, c_top_reg[8*(8*n+7) +: 8]}), 4'd0});
            scaled      = (c_grad_h_reg[n] * 20'sd34 + 20'sd32) >>> 6;
            b_next[n+1] = scaled[12:0];
            scaled      = (c_grad_v_reg[n] * 20'sd34 + 20'sd32) >>> 6;
            c_next[n+1] = scaled[12:0];
        end
    end

    reg [7:0]         dc_reg;
    reg [8*8-1:0]     c_dc_reg;
    reg signed [14:0] a_reg [0:2];
    reg signed [12:0] b_reg [0:2];
    reg signed [12:0] c_reg [0:2];

    always @(posedge clk) begin
        if (state_reg == ST_SETUP2) begin
            dc_reg   <= dc_next;
            c_dc_reg <= c_dc_next;
            for (n = 0; n < 3; n = n + 1) begin
                a_reg[n] <= a_next[n];
                b_reg[n] <= b_next[n];
                c_reg[n] <= c_next[n];
            end
        end
    end

    // GENERATOR INPUTS
    wire [2*15-1:0] luma_a = {15'd0, a_reg[0]};
    wire [2*13-1:0] luma_b = {13'd0, b_reg[0]};
    wire [2*13-1:0] luma_c = {13'd0, c_reg[0]};
    wire [2*15-1:0] chroma_a = {a_reg[2], a_reg[1]};
    wire [2*13-1:0] chroma_b = {b_reg[2], b_reg[1]};
    wire [2*13-1:0] chroma_c = {c_reg[2], c_reg[1]};

    // ROW PREDICTION AND DIFFERENCE
    wire            row_chroma = row_reg[4];
    wire [3:0]      row_index  = row_chroma ? {1'b0, row_reg[2:0]} : row_reg[3:0];
    wire [16*8-1:0] mode_row [0:3];

    generate
        for (g = 0; g < 4; g = g + 1) begin : g_mode
            gv_intra16_row u_row (
                .chroma   (row_chroma),
                .mode     (g[1:0]),
                .row      (row_index),
                .top      (row_chroma ? c_top_reg : top_reg),
                .left     (row_chroma ? c_left_reg : left_reg),
                .dc       (row_chroma ? c_dc_reg : {56'd0, dc_reg}),
                .plane_a  (row_chroma ? chroma_a : luma_a),
                .plane_b  (row_chroma ? chroma_b : luma_b),
                .plane_c  (row_chroma ? chroma_c : luma_c),
                .row_data (mode_row[g])
            );
        end
    endgenerate

    reg [16*9-1:0] diff_now [0:3];

    always @(*) begin
        for (m = 0; m < 4; m = m + 1) begin
            for (k = 0; k < 16; k = k + 1) begin
                diff_now[m][9*k +: 9] = {1'b0, i16_src_row[8*k +: 8]} - {1'b0, mode_row[m][8*k +: 8]};
            end
        end
    end

    // The rows of a band are registered, and the band enters the SATD a cycle after its fourth row, to keep
    // the prediction and the difference out of the transform's first stage. The next band's first row is
    // written a cycle later, so the buffer still holds the band then.
    reg [16*9-1:0] diff_buf [0:3][0:3];

    always @(posedge clk) begin
        if (row_fire) begin
            for (m = 0; m < 4; m = m + 1) begin
                diff_buf[row_reg[1:0]][m] <= diff_now[m];
            end
        end
    end

    // BLOCK SATD
    wire           band_fire = row_fire && row_reg[1:0] == 2'd3;
    reg [16*9-1:0] block_diff [0:15];        // mode * 4 + block column
    wire [14:0]    block_satd [0:15];

    always @(*) begin
        for (m = 0; m < 4; m = m + 1) begin
            for (n = 0; n < 4; n = n + 1) begin
                for (k = 0; k < 4; k = k + 1) begin
                    block_diff[4*m+n][36*k +: 36] = diff_buf[k][m][36*n +: 36];
                end
            end
        end
    end

    generate
        for (g = 0; g < 16; g = g + 1) begin : g_satd
            gv_satd4x4 u_satd (
                .clk  (clk),
                .diff (block_diff[g]),
                .satd (block_satd[g])
            );
        end
    endgenerate

    reg [4:1] band_valid_reg;
    reg [4:1] band_chroma_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            band_valid_reg <= 4'd0;
        end else begin
            band_valid_reg <= {band_valid_reg[3:1], band_fire};
        end
        band_chroma_reg <= {band_chroma_reg[3:1], row_chroma};
    end

    // ACCUMULATION
    reg [18:0] luma_sum_reg [0:3];
    reg [18:0] chroma_sum_reg [0:3];
    reg [18:0] band_sum [0:3];

    always @(*) begin
        for (m = 0; m < 4; m = m + 1) begin
            band_sum[m] = {4'd0, block_satd[4*m]} + {4'd0, block_satd[4*m+1]} +
                          {4'd0, block_satd[4*m+2]} + {4'd0, block_satd[4*m+3]};
        end
    end

    always @(posedge clk) begin
        for (m = 0; m < 4; m = m + 1) begin
            if (state_reg == ST_SETUP1) begin
                luma_sum_reg[m]   <= 19'd0;
                chroma_sum_reg[m] <= 19'd0;
            end else if (band_valid_reg[4] && band_chroma_reg[4]) begin
                chroma_sum_reg[m] <= chroma_sum_reg[m] + band_sum[m];
            end else if (band_valid_reg[4]) begin
                luma_sum_reg[m] <= luma_sum_reg[m] + band_sum[m];
            end
        end
    end

    // RANKING
    wire [3:0] luma_avail   = {avail_top_reg && avail_left_reg && avail_topleft_reg, 1'b1, avail_left_reg, avail_top_reg};
    wire [3:0] chroma_avail = {avail_top_reg && avail_left_reg && avail_topleft_reg, avail_top_reg, avail_left_reg, 1'b1};

    reg [4*2-1:0] luma_order_next;
    reg [4*2-1:0] chroma_order_next;
    reg [2:0]     luma_count_next;
    reg [2:0]     chroma_count_next;
    reg [1:0]     luma_rank;
    reg [1:0]     chroma_rank;

    always @(*) begin
        luma_order_next   = 8'd0;
        chroma_order_next = 8'd0;
        luma_count_next   = 3'd0;
        chroma_count_next = 3'd0;
        for (m = 0; m < 4; m = m + 1) begin
            luma_rank   = 2'd0;
            chroma_rank = 2'd0;
            for (n = 0; n < 4; n = n + 1) begin
                if (n != m) begin
                    luma_rank   = luma_rank + {1'b0, ranks_before(n, m, luma_avail, luma_sum_reg[n], luma_sum_reg[m])};
                    chroma_rank = chroma_rank + {1'b0, ranks_before(n, m, chroma_avail, chroma_sum_reg[n], chroma_sum_reg[m])};
                end
            end
            luma_order_next[2*luma_rank +: 2]     = m[1:0];
            chroma_order_next[2*chroma_rank +: 2] = m[1:0];
            luma_count_next   = luma_count_next + {2'd0, luma_avail[m]};
            chroma_count_next = chroma_count_next + {2'd0, chroma_avail[m]};
        end
    end

    reg           done_reg;
    reg [3:0]     luma_avail_out;
    reg [4*19-1:0] luma_satd_out;
    reg [4*2-1:0] luma_order_out;
    reg [2:0]     luma_count_out;
    reg [3:0]     chroma_avail_out;
    reg [4*19-1:0] chroma_satd_out;
    reg [4*2-1:0] chroma_order_out;
    reg [2:0]     chroma_count_out;

    always @(posedge clk) begin
        if (!rst_n) begin
            done_reg <= 1'b0;
        end else begin
            done_reg <= state_reg == ST_RANK;
        end
    end

    always @(posedge clk) begin
        if (state_reg == ST_RANK) begin
            luma_avail_out   <= luma_avail;
            luma_order_out   <= luma_order_next;
            luma_count_out   <= luma_count_next;
            chroma_avail_out <= chroma_avail;
            chroma_order_out <= chroma_order_next;
            chroma_count_out <= chroma_count_next;
            for (m = 0; m < 4; m = m + 1) begin
                luma_satd_out[19*m +: 19]   <= luma_sum_reg[m];
                chroma_satd_out[19*m +: 19] <= chroma_sum_reg[m];
            end
        end
    end

    assign i16_done       = done_reg;
    assign i16_mode_avail = luma_avail_out;
    assign i16_satd       = luma_satd_out;
    assign i16_order      = luma_order_out;
    assign i16_num_avail  = luma_count_out;
    assign c_mode_avail   = chroma_avail_out;
    assign c_satd         = chroma_satd_out;
    assign c_order        = chroma_order_out;
    assign c_num_avail    = chroma_count_out;

    // PREDICTION READ PORT
    reg        rd_chroma_reg;
    reg [1:0]  rd_mode_reg;
    reg [3:0]  rd_row_reg;
    wire [16*8-1:0] rd_row_data;
    reg [16*8-1:0]  rd_data_reg;
    reg        rd_valid_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            rd_valid_reg <= 1'b0;
        end else begin
            rd_valid_reg <= pred_rd_en;
        end
        if (pred_rd_en) begin
            rd_chroma_reg <= pred_rd_chroma;
            rd_mode_reg   <= pred_rd_mode;
            rd_row_reg    <= pred_rd_row;
        end
        if (rd_valid_reg) begin
            rd_data_reg <= rd_row_data;
        end
    end

    gv_intra16_row u_read_row (
        .chroma   (rd_chroma_reg),
        .mode     (rd_mode_reg),
        .row      (rd_row_reg),
        .top      (rd_chroma_reg ? c_top_reg : top_reg),
        .left     (rd_chroma_reg ? c_left_reg : left_reg),
        .dc       (rd_chroma_reg ? c_dc_reg : {56'd0, dc_reg}),
        .plane_a  (rd_chroma_reg ? chroma_a : luma_a),
        .plane_b  (rd_chroma_reg ? chroma_b : luma_b),
        .plane_c  (rd_chroma_reg ? chroma_c : luma_c),
        .row_data (rd_row_data)
    );

    assign pred_rd_data = rd_data_reg;

    // True when mode n is ranked ahead of mode m
    function automatic ranks_before;
        input integer    n_mode;
        input integer    m_mode;
        input [3:0]      avail;
        input [18:0]     cost_n;
        input [18:0]     cost_m;
        begin
            if (!avail[n_mode]) begin
                ranks_before = 1'b0;
            end else if (!avail[m_mode]) begin
                ranks_before = 1'b1;
            end else if (n_mode < m_mode) begin
                ranks_before = cost_n <= cost_m;
            end else begin
                ranks_before = cost_n < cost_m;
            end
        end
    endfunction

endmodule
