// Full-search integer motion estimation over 65 x 33 offsets for all 41 partitions
`include "gv_defs.vh"

module gv_ime (
    input  wire                                clk,
    input  wire                                rst_in_n,
    input  wire [`GV_NUM_SLOTS*`GV_D_W-1:0]    desc_flat,
    input  wire [`GV_NUM_SLOTS-1:0]            slot_kill,
    output reg  [`GV_NUM_SLOTS-1:0]            busy,
    input  wire                                in_valid,
    output reg                                 in_ready,
    input  wire [`GV_TOK_W-1:0]                in_tok,
    input  wire [`GV_SRC_SLOT_W-1:0]           in_src_slot,
    output reg                                 src_rd_en,
    output reg  [`GV_SRC_SLOT_W-1:0]           src_rd_slot,
    output reg                                 src_rd_chroma,
    output reg  [3:0]                          src_rd_row,
    input  wire [127:0]                        src_rd_data,
    output reg                                 win_rd_en,
    output reg  [5:0]                          win_rd_dy,
    input  wire [639:0]                        win_rd_data,
    output reg                                 win_done,
    input  wire                                md_done_valid,
    input  wire [`GV_TOK_W-1:0]                md_done_tok,
    input  wire [`GV_MDI_W-1:0]                md_done_info,
    output reg                                 out_valid,
    input  wire                                out_ready,
    output reg  [`GV_TOK_W-1:0]                out_tok,
    output reg  [`GV_SRC_SLOT_W-1:0]           out_src_slot,
    output reg  [`GV_IR_W-1:0]                 out_res
);

    // UNIT RESET
    wire rst_n;

    gv_rst_pipe u_rst_pipe (
        .clk       (clk),
        .rst_in_n  (rst_in_n),
        .rst_out_n (rst_n)
    );

    localparam LANES       = 65;
    localparam MV_W        = `GV_MV_W;
    localparam COST_W      = 17;
    localparam LB_W        = 13;            // lambda times an Exp-Golomb length
    localparam NBR_W       = 4*MV_W + 1;
    localparam DRAIN_LAST  = 4'd12;         // cycles from the last window read to the last best update
    localparam ROWS_LAST   = 4'd15;
    localparam DY_LAST     = 6'd32;

    localparam [3:0] ST_IDLE   = 4'd0;
    localparam [3:0] ST_HOLD   = 4'd1;
    localparam [3:0] ST_NBR    = 4'd2;
    localparam [3:0] ST_PRED   = 4'd3;
    localparam [3:0] ST_TABLE  = 4'd4;
    localparam [3:0] ST_SEARCH = 4'd5;
    localparam [3:0] ST_DRAIN  = 4'd6;
    localparam [3:0] ST_DECIDE = 4'd7;
    localparam [3:0] ST_FINISH = 4'd8;
    localparam [3:0] ST_PASS   = 4'd9;

    // CURRENT MACROBLOCK
    reg [3:0]                  state_reg;
    reg [`GV_TOK_W-1:0]        tok_reg;
    reg [`GV_SRC_SLOT_W-1:0]   src_slot_reg;
    reg [`GV_MBX_W-1:0]        frame_wmb;
    reg [5:0]                  frame_qp;
    reg [7:0]                  frame_level;
    reg [15:0]                 frame_skip_thr;

    wire [`GV_SLOT_W-1:0] cur_slot;
    wire [`GV_MBX_W-1:0]  cur_mbx;
    wire [`GV_MBY_W-1:0]  cur_mby;
    wire [`GV_MBN_W-1:0]  cur_mbn;
    wire                  cur_killed;

    assign cur_slot       = tok_reg[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];
    assign cur_mbx        = tok_reg[`GV_TOK_MBX_LSB +: `GV_MBX_W];
    assign cur_mby        = tok_reg[`GV_TOK_MBY_LSB +: `GV_MBY_W];
    assign cur_mbn        = tok_reg[`GV_TOK_MBN_LSB +: `GV_MBN_W];
    assign cur_killed     = slot_kill[cur_slot];

    // INPUT
    wire [`GV_SLOT_W-1:0] in_slot;
    // The descriptor is read for a handful of fields
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`GV_D_W-1:0]    in_desc;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                  in_killed;
    wire                  in_take;

    assign in_slot   = in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];
    assign in_desc   = desc_flat[in_slot*`GV_D_W +: `GV_D_W];
    assign in_killed = slot_kill[in_slot];
    assign in_take   = in_valid && in_ready && !in_killed;

    always @(*) begin
        in_ready = (state_reg == ST_IDLE) || slot_kill[in_slot];
    end

    // MD PROGRESS PER SLOT
    reg [`GV_MBN_W:0] md_next_reg [0:`GV_NUM_SLOTS-1];   // MBs of the frame that MD has finished

    wire [`GV_SLOT_W-1:0] done_slot;
    wire [`GV_MBX_W-1:0]  done_mbx;
    wire                  done_parity;
    wire [`GV_MBN_W-1:0]  done_mbn;

    assign done_slot = md_done_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];
    assign done_mbx  = md_done_tok[`GV_TOK_MBX_LSB +: `GV_MBX_W];
    assign done_parity = md_done_tok[`GV_TOK_MBY_LSB];
    assign done_mbn  = md_done_tok[`GV_TOK_MBN_LSB +: `GV_MBN_W];

    // Only slot, position and number of a finished MB matter here, and blocks 12 and 15
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`GV_TOK_W-1:0] done_tok_unused;
    wire [`GV_MDI_W-1:0] done_info_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign done_tok_unused  = md_done_tok;
    assign done_info_unused = md_done_info;

    integer s;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (s = 0; s < `GV_NUM_SLOTS; s = s + 1) begin
                md_next_reg[s] <= {(`GV_MBN_W+1){1'b0}};
            end
        end else begin
            if (md_done_valid) begin
                md_next_reg[done_slot] <= {1'b0, done_mbn} + 1'b1;
            end
            // A new frame in a slot starts with nothing finished. MD has left the old frame by then.
            if (in_take && in_tok[`GV_TOK_FRM_FIRST]) begin
                md_next_reg[in_slot] <= {(`GV_MBN_W+1){1'b0}};
            end
        end
    end

    // HOLD ON THE ROW ABOVE
    reg [`GV_MBN_W:0] hold_need;
    reg               hold_clear;

    always @(*) begin
        if (cur_mbx == frame_wmb - 1'b1) begin
            hold_need = {1'b0, cur_mbn} + 15'd1 - {8'd0, frame_wmb};
        end else begin
            hold_need = {1'b0, cur_mbn} + 15'd2 - {8'd0, frame_wmb};
        end
        hold_clear = (cur_mby == {`GV_MBY_W{1'b0}}) || (md_next_reg[cur_slot] >= hold_need);
    end

    // NEIGHBOUR LINE BUFFER
    // Rows alternate by parity, so MD can write row r while row r-1 is still read.
    reg              nbr_rd_en;
    reg  [7:0]       nbr_rd_addr;
    wire [NBR_W-1:0] nbr_rd_data;
    reg  [2:0]       nbr_step_reg;
    reg  [NBR_W-1:0] nbr_b_reg;
    reg  [NBR_W-1:0] nbr_c_reg;
    reg  [NBR_W-1:0] nbr_d_reg;
    wire [NBR_W-1:0] nbr_wr_data;

    // Kept per MB: coded as P, vector of 4x4 block 12, vector of block 15
    assign nbr_wr_data = {md_done_info[`GV_MDI_INTER],
                          md_done_info[`GV_MDI_MV_LSB + 3*2*MV_W +: 2*MV_W],
                          md_done_info[`GV_MDI_MV_LSB +: 2*MV_W]};

    gv_ram_1r1w #(
        .WIDTH (NBR_W),
        .DEPTH (256)
    ) u_nbr_ram (
        .clk     (clk),
        .wr_en   (md_done_valid),
        .wr_addr ({done_parity, done_mbx}),
        .wr_data (nbr_wr_data),
        .rd_en   (nbr_rd_en),
        .rd_addr (nbr_rd_addr),
        .rd_data (nbr_rd_data)
    );

    always @(*) begin
        nbr_rd_en   = (state_reg == ST_NBR) && (nbr_step_reg < 3'd3);
        nbr_rd_addr = {~cur_mby[0], cur_mbx};
        if (nbr_step_reg == 3'd1) begin
            nbr_rd_addr = {~cur_mby[0], cur_mbx + 1'b1};
        end else if (nbr_step_reg == 3'd2) begin
            nbr_rd_addr = {~cur_mby[0], cur_mbx - 1'b1};
        end
    end

    always @(posedge clk) begin
        if (state_reg == ST_NBR) begin
            case (nbr_step_reg)
                3'd1: nbr_b_reg <= nbr_rd_data;
                3'd2: nbr_c_reg <= nbr_rd_data;
                3'd3: nbr_d_reg <= nbr_rd_data;
                default: ;
            endcase
        end
    end

    // ESTIMATED PREDICTOR AND SKIP VECTOR
    reg signed [MV_W-1:0] left_x_reg;
    reg signed [MV_W-1:0] left_y_reg;
    reg signed [MV_W-1:0] pred_x_reg;
    reg signed [MV_W-1:0] pred_y_reg;
    reg signed [MV_W-1:0] skip_x_reg;
    reg signed [MV_W-1:0] skip_y_reg;

    wire signed [MV_W-1:0] pred_x;
    wire signed [MV_W-1:0] pred_y;
    wire                   skip_zero;

    gv_ime_pred u_pred (
        .mb_x        (cur_mbx),
        .mb_y        (cur_mby),
        .width_mbs   (frame_wmb),
        .left_x      (left_x_reg),
        .left_y      (left_y_reg),
        .above       (nbr_b_reg),
        .above_right (nbr_c_reg),
        .above_left  (nbr_d_reg),
        .pred_x      (pred_x),
        .pred_y      (pred_y),
        .skip_zero   (skip_zero)
    );

    always @(posedge clk) begin
        if (state_reg == ST_PRED) begin
            pred_x_reg <= pred_x;
            pred_y_reg <= pred_y;
            skip_x_reg <= skip_zero ? {MV_W{1'b0}} : pred_x;
            skip_y_reg <= skip_zero ? {MV_W{1'b0}} : pred_y;
        end
    end

    // MOTION COST TABLES
    wire [8:0]  frame_lambda;
    wire [11:0] frame_qstep;

    gv_me_lambda u_lambda (
        .qp            (frame_qp),
        .lambda_motion (frame_lambda),
        .qstep         (frame_qstep)
    );

    // Lane costs, loaded before the search
    wire [65*12-1:0] feed_mcost;
    wire [5:0]       feed_dy;

    gv_ime_mcost #(
        .LANES (LANES),
        .MV_W  (MV_W),
        .LB_W  (LB_W)
    ) u_mcost (
        .clk         (clk),
        .load_lambda (state_reg == ST_NBR),
        .load_odd    (state_reg == ST_PRED),
        .load_table  (state_reg == ST_TABLE),
        .lambda      (frame_lambda),
        .pred_x      (pred_x_reg),
        .pred_y      (pred_y_reg),
        .feed_dy     (feed_dy),
        .feed_mcost  (feed_mcost)
    );

    // SEARCH ISSUE
    reg [5:0] issue_dy_reg;
    reg [3:0] issue_row_reg;
    reg [3:0] drain_reg;
    wire      issue;

    assign issue = (state_reg == ST_SEARCH);

    always @(*) begin
        win_rd_en     = issue;
        win_rd_dy     = issue_dy_reg + {2'd0, issue_row_reg};
        src_rd_chroma = 1'b0;
        src_rd_slot   = src_slot_reg;
    end

    // Source rows are read with the window rows and registered, so both land together and the
    // source buffer's read data does not feed the SAD lanes directly.
    reg [127:0] src_data_reg;

    always @(*) begin
        src_rd_en  = issue && (issue_dy_reg == 6'd0);
        src_rd_row = issue_row_reg;
    end

    always @(posedge clk) begin
        src_data_reg <= src_rd_data;
    end

    // Window data tags, GV_WIN_RD_LAT cycles
    reg [1:0] tag_valid_reg;
    reg [3:0] tag_row_reg [0:1];
    reg [5:0] tag_dy_reg  [0:1];

    always @(posedge clk) begin
        if (!rst_n || cur_killed) begin
            tag_valid_reg <= 2'b00;
        end else begin
            tag_valid_reg <= {tag_valid_reg[0], issue};
        end
        tag_row_reg[0] <= issue_row_reg;
        tag_dy_reg[0]  <= issue_dy_reg;
        tag_row_reg[1] <= tag_row_reg[0];
        tag_dy_reg[1]  <= tag_dy_reg[0];
    end

    reg [127:0] cur_rows_reg [0:15];
    reg [127:0] cur_row;

    always @(*) begin
        cur_row = (tag_dy_reg[1] == 6'd0) ? src_data_reg : cur_rows_reg[tag_row_reg[1]];
    end

    always @(posedge clk) begin
        if (tag_valid_reg[1] && tag_dy_reg[1] == 6'd0) begin
            cur_rows_reg[tag_row_reg[1]] <= src_data_reg;
        end
    end

    // SAD ENGINE AND MIN TREES
    wire [3:0]           feed_valid;
    wire [4*6-1:0]       feed_part;
    wire [4*65*16-1:0]   feed_sad;
    wire [65*16-1:0]     full_sad;
    wire                 full_valid;
    wire [5:0]           full_dy;
    wire                 flush;

    assign flush = (state_reg != ST_IDLE) && cur_killed;

    gv_ime_sad u_sad (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (flush),
        .row_valid  (tag_valid_reg[1]),
        .row_index  (tag_row_reg[1]),
        .row_dy     (tag_dy_reg[1]),
        .cur_row    (cur_row),
        .ref_row    (win_rd_data),
        .feed_valid (feed_valid),
        .feed_part  (feed_part),
        .feed_dy    (feed_dy),
        .feed_sad   (feed_sad),
        .full_sad   (full_sad),
        .full_valid (full_valid),
        .full_dy    (full_dy)
    );

    wire [3:0]   tree_valid;
    wire [5:0]   tree_part [0:3];
    wire [5:0]   tree_dy   [0:3];
    wire [6:0]   tree_dx   [0:3];
    wire [16:0]  tree_cost [0:3];

    genvar tree;

    generate
        for (tree = 0; tree < 4; tree = tree + 1) begin : g_tree
            gv_ime_min u_min (
                .clk       (clk),
                .rst_n     (rst_n),
                .flush     (flush),
                .in_valid  (feed_valid[tree]),
                .in_part   (feed_part[tree*6 +: 6]),
                .in_dy     (feed_dy),
                .in_sad    (feed_sad[tree*65*16 +: 65*16]),
                .in_mcost  (feed_mcost),
                .out_valid (tree_valid[tree]),
                .out_part  (tree_part[tree]),
                .out_dy    (tree_dy[tree]),
                .out_dx    (tree_dx[tree]),
                .out_cost  (tree_cost[tree])
            );
        end
    endgenerate

    // BEST PER PARTITION
    // Offsets arrive in increasing dy, so a strict compare keeps the smaller dy on a tie.
    reg [COST_W-1:0] best_cost_reg [0:`GV_NUM_PART-1];
    reg [6:0]        best_dx_reg   [0:`GV_NUM_PART-1];
    reg [5:0]        best_dy_reg   [0:`GV_NUM_PART-1];
    reg [COST_W-1:0] held_cost [0:3];

    integer t;
    integer p;

    // A partition number past the table reads its last entry, so the read is always defined
    always @(*) begin
        for (t = 0; t < 4; t = t + 1) begin
            held_cost[t] = best_cost_reg[(tree_part[t] > `GV_NUM_PART - 1) ? `GV_NUM_PART - 6'd1 : tree_part[t]];
        end
    end

    always @(posedge clk) begin
        if (state_reg == ST_TABLE) begin
            for (p = 0; p < `GV_NUM_PART; p = p + 1) begin
                best_cost_reg[p] <= {COST_W{1'b1}};
                best_dx_reg[p]   <= 7'd0;
                best_dy_reg[p]   <= 6'd0;
            end
        end else begin
            for (t = 0; t < 4; t = t + 1) begin
                if (tree_valid[t] && tree_cost[t] < held_cost[t]) begin
                    best_cost_reg[tree_part[t]] <= tree_cost[t];
                    best_dx_reg[tree_part[t]]   <= tree_dx[t];
                    best_dy_reg[tree_part[t]]   <= tree_dy[t];
                end
            end
        end
    end

    // EARLY SKIP
    reg        skip_fits;
    reg [5:0]  skip_dy;
    reg [6:0]  skip_dx;
    reg [15:0] skip_sad_reg;
    wire [128*16-1:0] full_sad_all;     // padded to 128 offsets
    reg        early_skip_reg;

    always @(*) begin
        skip_fits = (skip_x_reg[1:0] == 2'b00) && (skip_y_reg[1:0] == 2'b00)
                 && (skip_x_reg >= -10'sd128) && (skip_x_reg <= 10'sd128)
                 && (skip_y_reg >= -10'sd64) && (skip_y_reg <= 10'sd64);
        skip_dx = skip_x_reg[8:2] + 7'd32;
        skip_dy = skip_y_reg[7:2] + 6'd16;
    end

    // A skip vector outside the search range still indexes the row, whose value is then unused
    assign full_sad_all = {{(63*16){1'b0}}, full_sad};

    always @(posedge clk) begin
        if (full_valid && full_dy == skip_dy) begin
            skip_sad_reg <= full_sad_all[skip_dx*16 +: 16];
        end
        if (state_reg == ST_DECIDE) begin
            early_skip_reg <= (frame_skip_thr != 16'd0) && skip_fits
                           && ({skip_sad_reg, 4'd0} < frame_skip_thr * frame_qstep);
        end
    end

    // SUB-TYPES
    reg  [`GV_NUM_PART*COST_W-1:0] part_cost_flat;
    reg                           decide_start;
    wire                          decide_done;
    wire [7:0]                    sub_type;

    always @(*) begin
        for (p = 0; p < `GV_NUM_PART; p = p + 1) begin
            part_cost_flat[p*COST_W +: COST_W] = best_cost_reg[p];
        end
    end

    gv_ime_subtype u_subtype (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .start     (decide_start),
        .joint     (frame_level >= 8'd31),
        .part_cost (part_cost_flat),
        .done      (decide_done),
        .sub_type  (sub_type)
    );

    // RESULT
    reg [`GV_IR_W-1:0] result;
    reg [6:0]          off_x;
    reg [5:0]          off_y;

    always @(*) begin
        result = {`GV_IR_W{1'b0}};
        for (p = 0; p < `GV_NUM_PART; p = p + 1) begin
            off_x = best_dx_reg[p] - 7'd32;
            off_y = best_dy_reg[p] - 6'd16;
            result[`GV_IR_PART_LSB + p*`GV_IPART_W +: MV_W]        = {off_x[6], off_x, 2'b00};
            result[`GV_IR_PART_LSB + p*`GV_IPART_W + MV_W +: MV_W] = {{2{off_y[5]}}, off_y, 2'b00};
            result[`GV_IR_PART_LSB + p*`GV_IPART_W + 2*MV_W +: 16] =
                best_cost_reg[p][COST_W-1] ? 16'hffff : best_cost_reg[p][15:0];
        end
        result[`GV_IR_SUB_LSB +: 8]           = sub_type;
        result[`GV_IR_PRED_LSB +: 2*MV_W]     = {pred_y_reg, pred_x_reg};
        result[`GV_IR_ESKIP]                  = early_skip_reg;
        result[`GV_IR_SKIPMV_LSB +: 2*MV_W]   = {skip_y_reg, skip_x_reg};
    end

    // CONTROL
    reg  out_free;

    always @(*) begin
        out_free     = !out_valid || out_ready || slot_kill[out_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]];
        decide_start = (state_reg == ST_DRAIN) && (drain_reg == DRAIN_LAST);
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg     <= ST_IDLE;
            issue_dy_reg  <= 6'd0;
            issue_row_reg <= 4'd0;
            drain_reg     <= 4'd0;
            nbr_step_reg  <= 3'd0;
            win_done      <= 1'b0;
        end else begin
            win_done <= 1'b0;
            if (state_reg != ST_IDLE && cur_killed) begin
                state_reg <= ST_IDLE;
            end else begin
                case (state_reg)
                    ST_IDLE: begin
                        if (in_take) begin
                            state_reg <= in_desc[`GV_D_PFRAME] ? ST_HOLD : ST_PASS;
                        end
                    end
                    ST_HOLD: begin
                        nbr_step_reg <= 3'd0;
                        if (hold_clear) begin
                            state_reg <= ST_NBR;
                        end
                    end
                    ST_NBR: begin
                        nbr_step_reg <= nbr_step_reg + 3'd1;
                        if (nbr_step_reg == 3'd3) begin
                            state_reg <= ST_PRED;
                        end
                    end
                    ST_PRED: begin
                        state_reg <= ST_TABLE;
                    end
                    ST_TABLE: begin
                        issue_dy_reg  <= 6'd0;
                        issue_row_reg <= 4'd0;
                        state_reg     <= ST_SEARCH;
                    end
                    ST_SEARCH: begin
                        issue_row_reg <= issue_row_reg + 4'd1;
                        if (issue_row_reg == ROWS_LAST) begin
                            issue_dy_reg <= issue_dy_reg + 6'd1;
                            if (issue_dy_reg == DY_LAST) begin
                                drain_reg <= 4'd0;
                                state_reg <= ST_DRAIN;
                            end
                        end
                    end
                    ST_DRAIN: begin
                        drain_reg <= drain_reg + 4'd1;
                        if (drain_reg == DRAIN_LAST) begin
                            win_done    <= 1'b1;
                            state_reg   <= ST_DECIDE;
                        end
                    end
                    ST_DECIDE: begin
                        if (decide_done) begin
                            state_reg <= ST_FINISH;
                        end
                    end
                    ST_FINISH: begin
                        if (out_free) begin
                            state_reg <= ST_IDLE;
                        end
                    end
                    default: begin
                        if (out_free) begin
                            win_done  <= 1'b1;
                            state_reg <= ST_IDLE;
                        end
                    end
                endcase
            end
        end
    end

    always @(posedge clk) begin
        if (in_take) begin
            tok_reg      <= in_tok;
            src_slot_reg <= in_src_slot;
            frame_wmb      <= in_desc[`GV_D_WMB_LSB +: `GV_MBX_W];
            frame_qp       <= in_desc[`GV_D_QP_LSB +: `GV_QP_W];
            frame_level    <= in_desc[`GV_D_LEVEL_LSB +: 8];
            frame_skip_thr <= in_desc[`GV_D_SKIP_THR_LSB +: 16];
        end
        if (state_reg == ST_FINISH && out_free && !cur_killed) begin
            left_x_reg <= result[`GV_IR_PART_LSB +: MV_W];
            left_y_reg <= result[`GV_IR_PART_LSB + MV_W +: MV_W];
        end
    end

    // OUTPUT REGISTER
    wire load_p;
    wire load_i;

    assign load_p = (state_reg == ST_FINISH) && out_free && !cur_killed;
    assign load_i = (state_reg == ST_PASS) && out_free && !cur_killed;

    always @(posedge clk) begin
        if (!rst_n) begin
            out_valid <= 1'b0;
        end else if (load_p || load_i) begin
            out_valid <= 1'b1;
        end else if (out_ready || slot_kill[out_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]]) begin
            out_valid <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (load_p || load_i) begin
            out_tok      <= tok_reg;
            out_src_slot <= src_slot_reg;
            out_res      <= load_p ? result : {`GV_IR_W{1'b0}};
        end
    end

    // BUSY
    always @(*) begin
        for (s = 0; s < `GV_NUM_SLOTS; s = s + 1) begin
            busy[s] = ((state_reg != ST_IDLE) && (cur_slot == s[`GV_SLOT_W-1:0]))
                   || (out_valid && (out_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W] == s[`GV_SLOT_W-1:0]));
        end
    end

endmodule
