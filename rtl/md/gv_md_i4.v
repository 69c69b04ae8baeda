// Intra 4x4 candidate: block-serial search, four trials a block, winner reconstruction
module gv_md_i4 (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          start,
    input  wire          cancel,
    output wire          done,

    // MACROBLOCK CONTEXT
    input  wire [2047:0] src,
    input  wire [127:0]  top_y,          // bottom row of the MB above
    input  wire [31:0]   ar_y,           // first samples of the MB above right
    input  wire [127:0]  left_y,         // right column of the MB to the left
    input  wire [7:0]    al_y,           // corner sample of the MB above left
    input  wire          avail_a,
    input  wire          avail_b,
    input  wire          avail_c,
    input  wire          avail_d,
    input  wire [15:0]   left_modes,
    input  wire [15:0]   top_modes,
    input  wire [19:0]   left_tc,
    input  wire [19:0]   top_tc,
    input  wire [16:0]   lambda_mode,

    // SEARCH LANES
    output wire          srch_valid,
    output wire [103:0]  srch_nbr,       // L0..L3, M, A..H
    output wire          srch_left,
    output wire          srch_top,
    output wire          srch_corner,
    output wire          srch_topright,
    output reg  [127:0]  srch_src,
    output reg  [3:0]    srch_pred_mode, // predIntra4x4PredMode
    input  wire          srch_done,
    input  wire [35:0]   srch_order,
    input  wire [3:0]    srch_num_avail,
    input  wire [1151:0] srch_pred,

    // BLOCK CODER ISSUE AND RESULTS
    output wire          tq_valid,
    output wire [5:0]    tq_tag,         // trial slot and mode
    output wire [127:0]  tq_src,
    output wire [127:0]  tq_pred,
    output wire [5:0]    blk_nc,
    input  wire          lvl_valid,
    input  wire [1:0]    lvl_slot,
    input  wire [255:0]  lvl_levels,
    input  wire [4:0]    lvl_total_coeff,
    input  wire          res_valid,      // reconstruction and rate of one trial
    input  wire [5:0]    res_tag,
    input  wire [127:0]  res_pixels,
    input  wire [19:0]   res_ssd,
    input  wire          res_range_err,
    input  wire [9:0]    res_bits,
    input  wire          res_uncodable,

    // CANDIDATE
    output wire [159:0]  blk_bits,       // residual bits by block
    output reg  [3:0]    l8_nz,
    output reg  [24:0]   ssd,
    output reg           bad,
    output reg  [63:0]   i4_codes,       // record layout, 8 for the predicted mode
    output reg  [63:0]   i4_modes,
    output wire [79:0]   tc_flat,
    output wire [95:0]   nc_flat,
    output reg  [2047:0] rec,
    input  wire          lvl_rd_en,
    input  wire [3:0]    lvl_rd_blk,
    output wire [255:0]  lvl_rd_data
);

    localparam [2:0] E_IDLE = 3'd0;
    localparam [2:0] E_SRCH = 3'd1;
    localparam [2:0] E_TRY  = 3'd2;
    localparam [2:0] E_WAIT = 3'd3;
    localparam [2:0] E_PUT  = 3'd4;
    localparam [2:0] E_DONE = 3'd5;

    localparam [39:0] J_NONE = 40'hFF_FFFF_FFFF;
    localparam        TRIALS = 4;                // K_I4

    function [3:0] blk_of;
        input [1:0] x;
        input [1:0] y;
        begin
            blk_of = {y[1], x[1], y[0], x[0]};
        end
    endfunction

    reg  [2:0]   state_reg;
    reg  [3:0]   blk_reg;
    reg          srch_sent_reg;
    reg  [8:0]   trials_reg;
    reg  [2:0]   slot_reg;           // trials issued for this block
    reg  [2:0]   judged_reg;         // trials compared for this block
    reg  [3:0]   pm_reg;
    reg  [4:0]   tc_reg [0:15];
    reg  [5:0]   nc_reg [0:15];
    reg  [9:0]   bits_reg [0:15];
    reg  [255:0] trial_levels [0:3];
    reg  [4:0]   trial_tc [0:3];

    wire [1:0] bx = {blk_reg[2], blk_reg[0]};
    wire [1:0] by = {blk_reg[3], blk_reg[1]};

    // Sample row and columns next to the block, wrapping where the neighbour lies outside
    wire [3:0] row_above = {by, 2'b00} - 4'd1;
    wire [3:0] col_left  = {bx, 2'b00} - 4'd1;
    wire [1:0] bx_right  = bx + 2'd1;
    reg  [63:0] top_samples;
    reg  [31:0] left_samples;
    reg  [7:0]  corner_sample;
    reg  [3:0]  mode_a;
    reg  [3:0]  mode_b;
    integer r;

    // NEIGHBOURS
    gv_intra4_avail u_avail (
        .blk_idx           (blk_reg),
        .mb_avail_left     (avail_a),
        .mb_avail_top      (avail_b),
        .mb_avail_topleft  (avail_d),
        .mb_avail_topright (avail_c),
        .avail_left        (srch_left),
        .avail_top         (srch_top),
        .avail_topleft     (srch_corner),
        .avail_topright    (srch_topright)
    );

    assign srch_nbr = {top_samples, corner_sample, left_samples};

    always @* begin
        for (r = 0; r < 4; r = r + 1) begin
            if (by != 2'd0) begin
                top_samples[8*r +: 8] = rec[8*{row_above, bx, r[1:0]} +: 8];
            end else begin
                top_samples[8*r +: 8] = top_y[8*{bx, r[1:0]} +: 8];
            end
            if (bx != 2'd0) begin
                left_samples[8*r +: 8] = rec[8*{by, r[1:0], col_left} +: 8];
            end else begin
                left_samples[8*r +: 8] = left_y[8*{by, r[1:0]} +: 8];
            end
        end

        // Samples E to H are don't-care when the top right is unavailable
        for (r = 0; r < 4; r = r + 1) begin
            if (by != 2'd0) begin
                top_samples[32 + 8*r +: 8] = rec[8*{row_above, bx_right, r[1:0]} +: 8];
            end else if (bx == 2'd3) begin
                top_samples[32 + 8*r +: 8] = ar_y[8*r +: 8];
            end else begin
                top_samples[32 + 8*r +: 8] = top_y[8*{bx_right, r[1:0]} +: 8];
            end
        end

        if (bx != 2'd0 && by != 2'd0) begin
            corner_sample = rec[8*{row_above, col_left} +: 8];
        end else if (bx != 2'd0) begin
            corner_sample = top_y[8*col_left +: 8];
        end else if (by != 2'd0) begin
            corner_sample = left_y[8*row_above +: 8];
        end else begin
            corner_sample = al_y;
        end

        for (r = 0; r < 4; r = r + 1) begin
            srch_src[32*r +: 32] = src[8*{by, r[1:0], bx, 2'b00} +: 32];
        end

        mode_a = (bx != 2'd0) ? i4_modes[4*blk_of(bx - 2'd1, by) +: 4] : left_modes[4*by +: 4];
        mode_b = (by != 2'd0) ? i4_modes[4*blk_of(bx, by - 2'd1) +: 4] : top_modes[4*bx +: 4];
        if (!srch_left || !srch_top) begin
            srch_pred_mode = 4'd2;
        end else begin
            srch_pred_mode = (mode_a < mode_b) ? mode_a : mode_b;
        end
    end

    // NC OF THE BLOCK
    wire [4:0] tc_left = (bx != 2'd0) ? tc_reg[blk_of(bx - 2'd1, by)] : left_tc[5*by +: 5];
    wire [4:0] tc_top  = (by != 2'd0) ? tc_reg[blk_of(bx, by - 2'd1)] : top_tc[5*bx +: 5];

    gv_rate_nc u_nc (
        .avail_left (srch_left),
        .avail_top  (srch_top),
        .total_left (tc_left),
        .total_top  (tc_top),
        .chroma_dc  (1'b0),
        .nc         (blk_nc)
    );

    // TRIAL ISSUE
    // The four trials leave back to back in mode order, so ties go to the lower mode
    reg [8:0] pick;
    reg [3:0] try_mode;
    wire [2047:0] pred_all = {896'd0, srch_pred};    // padded to sixteen modes for the mode index
    integer t;
    integer q;
    integer w;

    always @* begin
        pick = 9'd0;
        for (t = 0; t < TRIALS; t = t + 1) begin
            if (t < srch_num_avail) begin
                pick[srch_order[4*t +: 4]] = 1'b1;
            end
        end
        try_mode = 4'd8;
        for (t = 8; t >= 0; t = t - 1) begin
            if (trials_reg[t]) begin
                try_mode = t[3:0];
            end
        end
    end

    // Nothing is issued in the cycle of a cancel, which ends this candidate at the next edge
    assign srch_valid = (state_reg == E_SRCH) && !srch_sent_reg && !cancel;
    assign tq_valid   = (state_reg == E_TRY) && !cancel;
    assign tq_tag     = {slot_reg[1:0], try_mode};
    assign tq_src     = srch_src;
    assign tq_pred    = pred_all[128*try_mode +: 128];

    // TRIAL COST
    reg          cost_valid_reg;
    reg  [39:0]  cost_j_reg;
    reg  [3:0]   cost_mode_reg;
    reg  [1:0]   cost_slot_reg;
    reg  [127:0] cost_pixels_reg;
    reg  [19:0]  cost_ssd_reg;
    reg  [9:0]   cost_bits_reg;
    reg          cost_bad_reg;
    wire [9:0]   res_mode_bits = (res_tag[3:0] == pm_reg) ? 10'd1 : 10'd4;

    always @(posedge clk) begin
        if (!rst_n) begin
            cost_valid_reg <= 1'b0;
        end else begin
            cost_valid_reg <= res_valid && (state_reg == E_WAIT || state_reg == E_TRY);
        end
        cost_j_reg      <= {16'd0, res_ssd, 4'd0} + ({23'd0, lambda_mode} * {30'd0, res_bits + res_mode_bits});
        cost_mode_reg   <= res_tag[3:0];
        cost_slot_reg   <= res_tag[5:4];
        cost_pixels_reg <= res_pixels;
        cost_ssd_reg    <= res_ssd;
        cost_bits_reg   <= res_bits;
        cost_bad_reg    <= res_range_err || res_uncodable;
    end

    // BEST TRIAL
    reg  [39:0]  best_j;
    reg  [3:0]   best_mode;
    reg  [1:0]   best_slot;
    reg  [127:0] best_pixels;
    reg  [19:0]  best_ssd;
    reg  [9:0]   best_bits;
    reg          best_bad;
    wire [255:0] best_levels = trial_levels[best_slot];
    wire [4:0]   best_tc = trial_tc[best_slot];

    // LEVELS OF THE CHOSEN MODES
    gv_ram_1r1w #(
        .WIDTH (256),
        .DEPTH (16)
    ) u_levels (
        .clk     (clk),
        .wr_en   (state_reg == E_PUT),
        .wr_addr (blk_reg),
        .wr_data (best_levels),
        .rd_en   (lvl_rd_en),
        .rd_addr (lvl_rd_blk),
        .rd_data (lvl_rd_data)
    );

    // SEQUENCE
    wire last_trial = (trials_reg & ~(9'd1 << try_mode)) == 9'd0;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg     <= E_IDLE;
            srch_sent_reg <= 1'b0;
        end else if (cancel) begin
            state_reg     <= E_IDLE;
            srch_sent_reg <= 1'b0;
        end else begin
            case (state_reg)
                E_IDLE: begin
                    if (start) begin
                        state_reg <= E_SRCH;
                        blk_reg   <= 4'd0;
                    end
                end

                E_SRCH: begin
                    srch_sent_reg <= !srch_done;
                    pm_reg        <= srch_pred_mode;
                    slot_reg      <= 3'd0;
                    if (srch_done) begin
                        trials_reg <= pick;
                        state_reg  <= E_TRY;
                    end
                end

                E_TRY: begin
                    trials_reg[try_mode] <= 1'b0;
                    slot_reg <= slot_reg + 3'd1;
                    if (last_trial) begin
                        state_reg <= E_WAIT;
                    end
                end

                E_WAIT: begin
                    if (judged_reg == slot_reg) begin
                        state_reg <= E_PUT;
                    end
                end

                E_PUT: begin
                    blk_reg <= blk_reg + 4'd1;
                    if (blk_reg == 4'd15) begin
                        state_reg <= E_DONE;
                    end else begin
                        state_reg <= E_SRCH;
                    end
                end

                default: begin
                    if (start) begin
                        state_reg <= E_SRCH;
                        blk_reg   <= 4'd0;
                    end
                end
            endcase
        end
    end

    assign done = (state_reg == E_DONE);

    // TRIAL RESULTS
    always @(posedge clk) begin
        if (lvl_valid) begin
            trial_levels[lvl_slot] <= lvl_levels;
            trial_tc[lvl_slot]     <= lvl_total_coeff;
        end

        if (cost_valid_reg) begin
            judged_reg <= judged_reg + 3'd1;
            if (cost_j_reg < best_j) begin
                best_j      <= cost_j_reg;
                best_mode   <= cost_mode_reg;
                best_slot   <= cost_slot_reg;
                best_pixels <= cost_pixels_reg;
                best_ssd    <= cost_ssd_reg;
                best_bits   <= cost_bits_reg;
                best_bad    <= cost_bad_reg;
            end
        end
        if (state_reg == E_SRCH) begin
            judged_reg <= 3'd0;
            best_j     <= J_NONE;
        end

        // Candidate accumulators
        if (start && (state_reg == E_IDLE || state_reg == E_DONE)) begin
            l8_nz     <= 4'd0;
            ssd       <= 25'd0;
            bad       <= 1'b0;
            i4_codes  <= 64'd0;
            i4_modes  <= 64'd0;
        end

        if (state_reg == E_PUT) begin
            tc_reg[blk_reg] <= best_tc;
            nc_reg[blk_reg] <= blk_nc;
            bits_reg[blk_reg] <= best_bits;
            if (best_tc != 5'd0) begin
                l8_nz[blk_reg[3:2]] <= 1'b1;
            end
            if (best_bad) begin
                bad <= 1'b1;
            end
            ssd <= ssd + {5'd0, best_ssd};
            i4_modes[4*blk_reg +: 4] <= best_mode;
            if (best_mode == pm_reg) begin
                i4_codes[4*blk_reg +: 4] <= 4'd8;
            end else begin
                i4_codes[4*blk_reg +: 4] <= (best_mode < pm_reg) ? best_mode : best_mode - 4'd1;
            end
        end

        // Each block position has its own write, which keeps wide shifters out of the sample array
        for (q = 0; q < 16; q = q + 1) begin
            if (state_reg == E_PUT && blk_reg == blk_of(q[1:0], q[3:2])) begin
                for (w = 0; w < 4; w = w + 1) begin
                    rec[8*(16*(4*q[3:2] + w) + 4*q[1:0]) +: 32] <= best_pixels[32*w +: 32];
                end
            end
        end
    end

    genvar gb;
    generate
        for (gb = 0; gb < 16; gb = gb + 1) begin : g_flat
            assign tc_flat[5*gb +: 5] = tc_reg[gb];
            assign nc_flat[6*gb +: 6] = nc_reg[gb];
            assign blk_bits[10*gb +: 10] = bits_reg[gb];
        end
    endgenerate

endmodule
