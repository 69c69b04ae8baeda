// Half and quarter-pel refinement of four partition modes with luma and chroma prediction
`include "gv_defs.vh"

module gv_fme (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [`GV_NUM_SLOTS*`GV_D_W-1:0]    desc_flat,
    input  wire [`GV_NUM_SLOTS-1:0]            slot_kill,
    output reg  [`GV_NUM_SLOTS-1:0]            busy,
    input  wire                                in_valid,
    output reg                                 in_ready,
    input  wire [`GV_TOK_W-1:0]                in_tok,
    input  wire [`GV_SRC_SLOT_W-1:0]           in_src_slot,
    input  wire [`GV_IR_W-1:0]                 in_res,
    output reg                                 src_rd_en,
    output reg  [`GV_SRC_SLOT_W-1:0]           src_rd_slot,
    output reg                                 src_rd_chroma,
    output reg  [3:0]                          src_rd_row,
    input  wire [127:0]                        src_rd_data,
    output reg                                 win_rd_en,
    output reg                                 win_rd_chroma,
    output reg  [6:0]                          win_rd_dy,
    output reg  [7:0]                          win_rd_dx,
    input  wire [255:0]                        win_rd_data,
    output reg                                 win_done,
    output reg                                 out_valid,
    input  wire                                out_ready,
    output reg  [`GV_TOK_W-1:0]                out_tok,
    output reg  [`GV_SRC_SLOT_W-1:0]           out_src_slot,
    output reg  [`GV_FR_W-1:0]                 out_res,
    output reg                                 out_buf,
    input  wire                                pred_rd_en,
    input  wire                                pred_rd_buf,
    input  wire [1:0]                          pred_rd_cand,
    input  wire                                pred_rd_chroma,
    input  wire [3:0]                          pred_rd_row,
    output wire [127:0]                        pred_rd_data,
    input  wire                                pred_release
);

    localparam MV_W    = `GV_MV_W;
    localparam LANES   = 9;
    localparam JOBS    = 21;
    localparam COST_W  = 18;
    localparam LB_W    = 13;
    localparam TAGS    = 8;

    localparam [2:0] ST_IDLE   = 3'd0;
    localparam [2:0] ST_RUN    = 3'd1;
    localparam [2:0] ST_WAIT   = 3'd4;
    localparam [2:0] ST_FINISH = 3'd6;
    localparam [2:0] ST_PASS   = 3'd7;

    // CURRENT MACROBLOCK
    reg [2:0]                 state_reg;
    reg [`GV_TOK_W-1:0]       tok_reg;
    reg [`GV_SRC_SLOT_W-1:0]  src_slot_reg;
    reg [`GV_IR_W-1:0]        ime_reg;
    reg                       wbuf_reg;

    wire [`GV_SLOT_W-1:0] cur_slot;
    wire                  load_p;              // result of a P MB goes out
    wire                  load_i;              // I MB passes
    wire                  cur_killed;
    wire                  flush;

    assign cur_slot   = tok_reg[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];
    assign cur_killed = slot_kill[cur_slot];
    assign flush      = (state_reg != ST_IDLE) && cur_killed;

    wire [`GV_SLOT_W-1:0] in_slot;
    wire                  in_killed;
    wire                  in_pframe;
    wire [5:0]            in_qp;
    wire                  in_take;

    assign in_slot   = in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];
    assign in_killed = slot_kill[in_slot];
    assign in_pframe = desc_flat[in_slot*`GV_D_W + `GV_D_PFRAME];
    assign in_qp     = desc_flat[in_slot*`GV_D_W + `GV_D_QP_LSB +: `GV_QP_W];
    assign in_take   = in_valid && in_ready && !in_killed;

    // PREDICTION BUFFERS
    // Each buffer is busy from the hand-out of its MB until MD releases it or its slot is killed.
    wire [1:0]            buf_busy;
    wire [`GV_SLOT_W-1:0] buf_slot [0:1];
    reg                   buf_free;
    reg                   buf_pick;

    always @(*) begin
        buf_free = !buf_busy[0] || !buf_busy[1];
        buf_pick = buf_busy[0] ? 1'b1 : 1'b0;
        in_ready = ((state_reg == ST_IDLE) && (buf_free || !in_pframe)) || in_killed;
    end

    // JOB LIST
    reg  [5:0]      job_part_reg [0:JOBS-1];
    reg  [4:0]      job_count_reg;
    wire [JOBS*6-1:0] list_parts;
    wire [4:0]      list_count;

    gv_fme_jobs u_jobs (
        .sub_type (in_res[`GV_IR_SUB_LSB +: 8]),
        .parts    (list_parts),
        .count    (list_count)
    );

    // Candidate of a job: 16x16 first, then two 16x8, two 8x16 and the rest 8x8
    function [1:0] cand_of;
        input [4:0] job;
        begin
            cand_of = (job == 5'd0) ? 2'd0 : ((job <= 5'd2) ? 2'd1 : ((job <= 5'd4) ? 2'd2 : 2'd3));
        end
    endfunction

    integer b;
    integer j;

    // STEP SEQUENCE
    // Steps are prepared in the order half 0, half 1, half 2, quarter 0, half 3, quarter 1 and so
    // on, so the half result of a partition is back before its quarter step is prepared.
    reg [4:0]      seq_index_reg;
    reg            seq_quarter_reg;
    reg [4:0]      step_job;
    reg            step_valid;
    reg            seq_done;
    reg [2:0]      prep_tag_reg;             // table entry prepared next
    reg [2:0]      issue_tag_reg;            // table entry being issued
    reg [TAGS-1:0] tab_busy_reg;             // prepared and not yet retired
    reg [TAGS-1:0] tab_ready_reg;            // prepared and not yet issued
    reg [4:0]      issue_row_reg;
    reg            quarter_parity_reg;
    wire           prep_fire;
    wire           prep_skip;

    always @(*) begin
        step_job   = seq_quarter_reg ? seq_index_reg - 5'd2 : seq_index_reg;
        step_valid = seq_quarter_reg ? (seq_index_reg >= 5'd2) : (seq_index_reg < job_count_reg);
        seq_done   = (seq_index_reg == job_count_reg + 5'd2);
    end

    // Per-job results
    reg signed [MV_W-1:0] half_x_reg   [0:JOBS-1];
    reg signed [MV_W-1:0] half_y_reg   [0:JOBS-1];
    reg [JOBS-1:0]        half_ready_reg;
    reg [JOBS-1:0]        final_ready_reg;
    reg [JOBS-1:0]        half_top_reg;                // first window row of the half step, bit 0
    reg [3:0]             half_dx_reg  [0:JOBS-1];     // window column of its reads, low bits
    reg signed [MV_W-1:0] final_px_reg [0:`GV_NUM_PART-1];
    reg signed [MV_W-1:0] final_py_reg [0:`GV_NUM_PART-1];
    reg [4:0]             final_count_reg;
    reg [COST_W-1:0]      cand_cost_reg [0:3];
    reg [`GV_NUM_PART*2*MV_W-1:0] final_flat;

    // Padded job tables
    // A job number runs past the list while no step or chroma job is valid, so the tables are
    // read through views of 32 entries whose spare entries are zero.
    reg [32*6-1:0]    job_part_all;
    reg [32*MV_W-1:0] half_x_all;
    reg [32*MV_W-1:0] half_y_all;
    reg [31:0]        half_ready_all;
    reg [31:0]        half_top_all;
    reg [32*4-1:0]    half_dx_all;
    reg [31:0]        final_ready_all;
    integer           v;

    always @(*) begin
        job_part_all    = {(32*6){1'b0}};
        half_x_all      = {(32*MV_W){1'b0}};
        half_y_all      = {(32*MV_W){1'b0}};
        half_dx_all     = {(32*4){1'b0}};
        half_ready_all  = {{(32-JOBS){1'b0}}, half_ready_reg};
        half_top_all    = {{(32-JOBS){1'b0}}, half_top_reg};
        final_ready_all = {{(32-JOBS){1'b0}}, final_ready_reg};
        for (v = 0; v < JOBS; v = v + 1) begin
            job_part_all[v*6 +: 6]       = job_part_reg[v];
            half_x_all[v*MV_W +: MV_W]   = half_x_reg[v];
            half_y_all[v*MV_W +: MV_W]   = half_y_reg[v];
            half_dx_all[v*4 +: 4]        = half_dx_reg[v];
        end
    end

    // STEP SETUP
    wire [7:0]             setup_geo;
    wire [5:0]             setup_part;
    reg signed [MV_W-1:0]  setup_cx;
    reg signed [MV_W-1:0]  setup_cy;
    wire signed [MV_W-1:0] setup_start;
    wire signed [MV_W-1:0] setup_top;
    wire [LANES*MV_W-1:0]  setup_x;
    wire [LANES*MV_W-1:0]  setup_y;
    wire [LANES-1:0]       setup_dx;
    wire [LANES-1:0]       setup_dy;
    reg                    setup_ready;

    wire [64*`GV_IPART_W-1:0] ime_parts;   // padded to 64 partitions

    integer k;

    assign ime_parts  = {{((64-`GV_NUM_PART)*`GV_IPART_W){1'b0}}, ime_reg[`GV_IR_PART_LSB +: `GV_NUM_PART*`GV_IPART_W]};
    assign setup_part = job_part_all[step_job*6 +: 6];

    gv_fme_geometry u_setup_geometry (
        .part     (setup_part),
        .geometry (setup_geo)
    );

    always @(*) begin
        if (seq_quarter_reg) begin
            setup_cx = half_x_all[step_job*MV_W +: MV_W];
            setup_cy = half_y_all[step_job*MV_W +: MV_W];
        end else begin
            setup_cx = ime_parts[setup_part*`GV_IPART_W +: MV_W];
            setup_cy = ime_parts[setup_part*`GV_IPART_W + MV_W +: MV_W];
        end
        setup_ready = !seq_quarter_reg || half_ready_all[step_job];
    end

    gv_fme_setup u_setup (
        .quarter  (seq_quarter_reg),
        .position (setup_geo[7:4]),
        .centre_x (setup_cx),
        .centre_y (setup_cy),
        .start    (setup_start),
        .top      (setup_top),
        .lane_x   (setup_x),
        .lane_y   (setup_y),
        .lane_dx  (setup_dx),
        .lane_dy  (setup_dy)
    );

    // Step table
    reg [4:0]             tab_job     [0:TAGS-1];
    reg                   tab_base    [0:TAGS-1];      // quarter rows start one row lower
    reg                   tab_quarter [0:TAGS-1];
    reg                   tab_parity  [0:TAGS-1];
    reg [7:0]             tab_geo     [0:TAGS-1];
    reg signed [MV_W-1:0] tab_top     [0:TAGS-1];
    reg signed [MV_W-1:0] tab_start   [0:TAGS-1];
    reg [3:0]             tab_shift   [0:TAGS-1];
    reg [LANES-1:0]       tab_dx      [0:TAGS-1];
    reg [LANES-1:0]       tab_dy      [0:TAGS-1];
    reg [2*LANES-1:0]     tab_fx      [0:TAGS-1];
    reg [2*LANES-1:0]     tab_fy      [0:TAGS-1];
    reg signed [MV_W-1:0] tab_x       [0:TAGS-1][0:LANES-1];
    reg signed [MV_W-1:0] tab_y       [0:TAGS-1][0:LANES-1];

    // Quarter rows lie inside the rows of the half step, so they are replayed from a copy
    reg       setup_base;
    reg [3:0] setup_offset;

    // The row difference is 0 or 1 and the column difference 0 to 10, so low bits suffice
    always @(*) begin
        setup_base   = setup_top[0] ^ half_top_all[step_job];
        setup_offset = setup_start[3:0] - half_dx_all[step_job*4 +: 4];
    end

    always @(posedge clk) begin
        if (prep_fire && !seq_quarter_reg) begin
            half_top_reg[step_job] <= setup_top[0];
            half_dx_reg[step_job]  <= (setup_start > 10'sd32) ? 4'd0 : setup_start[3:0];
        end
    end

    always @(posedge clk) begin
        if (prep_fire) begin
            tab_job[prep_tag_reg]     <= step_job;
            tab_quarter[prep_tag_reg] <= seq_quarter_reg;
            tab_parity[prep_tag_reg]  <= quarter_parity_reg;
            tab_geo[prep_tag_reg]     <= setup_geo;
            tab_top[prep_tag_reg]     <= setup_top;
            tab_start[prep_tag_reg]   <= (setup_start > 10'sd32) ? 10'sd32 : setup_start;
            tab_base[prep_tag_reg]    <= setup_base;
            if (seq_quarter_reg) begin
                tab_shift[prep_tag_reg] <= setup_offset;
            end else begin
                tab_shift[prep_tag_reg] <= (setup_start > 10'sd32) ? setup_start[3:0] : 4'd0;
            end
            tab_dx[prep_tag_reg]      <= setup_dx;
            tab_dy[prep_tag_reg]      <= setup_dy;
            for (k = 0; k < LANES; k = k + 1) begin
                tab_fx[prep_tag_reg][2*k +: 2] <= setup_x[k*MV_W +: 2];
                tab_fy[prep_tag_reg][2*k +: 2] <= setup_y[k*MV_W +: 2];
                tab_x[prep_tag_reg][k]         <= setup_x[k*MV_W +: MV_W];
                tab_y[prep_tag_reg][k]         <= setup_y[k*MV_W +: MV_W];
            end
        end
    end

    // WINDOW READS
    wire [4:0]  chroma_job;
    wire        chroma_busy;
    wire [6:0]  chroma_dy;
    wire [7:0]  chroma_dx;
    wire        chroma_wr_en;
    wire [7:0]  chroma_wr_geo;
    wire [4:0]  chroma_wr_job;
    wire [2:0]  chroma_wr_row;
    wire [127:0] chroma_wr_data;
    wire [64*2*MV_W-1:0] final_all;       // padded to 64 partitions
    reg        req_en;
    reg [6:0]  req_dy;
    reg [7:0]  req_dx;
    reg [4:0]  step_rows;
    wire       issue_luma;
    wire       issue_window;
    wire       issue_chroma;

    // Half steps read the window, quarter steps the copy, and chroma takes the free window cycles
    assign issue_luma   = (state_reg == ST_RUN) && tab_ready_reg[issue_tag_reg];
    assign issue_window = issue_luma && !tab_quarter[issue_tag_reg];
    assign final_all    = {{((64-`GV_NUM_PART)*2*MV_W){1'b0}}, final_flat};

    gv_fme_chroma #(
        .MV_W (MV_W)
    ) u_chroma (
        .clk         (clk),
        .rst_n       (rst_n),
        .flush       (flush),
        .start       (in_take),
        .enable      (state_reg == ST_RUN || state_reg == ST_WAIT),
        .window_busy (issue_window),
        .job_count   (job_count_reg),
        .final_ready (final_ready_all),
        .job_parts   (job_part_all),
        .final_mv    (final_all),
        .issue       (issue_chroma),
        .req_dy      (chroma_dy),
        .req_dx      (chroma_dx),
        .win_rd_data (win_rd_data),
        .job_reg     (chroma_job),
        .busy        (chroma_busy),
        .wr_en       (chroma_wr_en),
        .wr_geo      (chroma_wr_geo),
        .wr_job      (chroma_wr_job),
        .wr_row      (chroma_wr_row),
        .wr_data     (chroma_wr_data)
    );

    always @(*) begin
        step_rows = {1'b0, tab_geo[issue_tag_reg][1:0], 2'b11} + 5'd6;   // last row H + 5
        req_en    = issue_window || issue_chroma;
        if (issue_chroma) begin
            req_dy = chroma_dy;
            req_dx = chroma_dx;
        end else begin
            req_dy = tab_top[issue_tag_reg][6:0] + {2'd0, issue_row_reg};
            req_dx = tab_start[issue_tag_reg][7:0];
        end
    end

    // The request leaves from registers because the fetch unit's bank selection takes most of
    // the cycle. Data is back GV_WIN_FME_RD_LAT + 1 cycles after the issue.
    always @(posedge clk) begin
        if (!rst_n || flush) begin
            win_rd_en <= 1'b0;
        end else begin
            win_rd_en <= req_en;
        end
        win_rd_chroma <= issue_chroma;
        win_rd_dy     <= req_dy;
        win_rd_dx     <= req_dx;
    end

    // LUMA ROWS
    wire                 a_luma;
    wire [4:0]           a_row;
    wire [2:0]           a_tag;
    wire [22*8-1:0]      row_now;

    gv_fme_rows u_rows (
        .clk           (clk),
        .rst_n         (rst_n),
        .flush         (flush),
        .issue         (issue_luma),
        .issue_quarter (tab_quarter[issue_tag_reg]),
        .issue_job     (tab_job[issue_tag_reg][1:0]),
        .issue_base    (tab_base[issue_tag_reg]),
        .issue_shift   (tab_shift[issue_tag_reg]),
        .issue_row     (issue_row_reg),
        .issue_tag     (issue_tag_reg),
        .win_rd_data   (win_rd_data),
        .row_valid     (a_luma),
        .row_index     (a_row),
        .row_tag       (a_tag),
        .row_samples   (row_now)
    );

    // LANES
    wire                 o_valid;
    wire [3:0]           o_row;
    wire [2:0]           o_tag;
    wire [7:0]           o_geo;
    wire [3:0]           o_src_row;
    reg  [127:0]         src_rows_reg [0:15];
    wire [127:0]         o_src;
    wire [LANES*128-1:0] lane_rows;
    wire [LANES-1:0]     lane_out_valid;
    wire [LANES-1:0]     satd_valid;
    wire [2:0]           cost_tag;
    reg  [LANES*MV_W-1:0] cost_x;
    reg  [LANES*MV_W-1:0] cost_y;
    reg  [LB_W-1:0]      odd_reg [0:11];
    reg  [12*LB_W-1:0]   odd_flat;
    wire                 pick_valid;
    wire [2:0]           pick_tag;
    wire [COST_W-1:0]    win_cost;
    wire [3:0]           win_lane;

    always @(*) begin
        for (k = 0; k < LANES; k = k + 1) begin
            cost_x[k*MV_W +: MV_W] = tab_x[cost_tag][k];
            cost_y[k*MV_W +: MV_W] = tab_y[cost_tag][k];
        end
        for (k = 0; k < 12; k = k + 1) begin
            odd_flat[k*LB_W +: LB_W] = odd_reg[k];
        end
    end

    assign o_geo     = tab_geo[o_tag];
    assign o_src_row = {o_geo[5:4], 2'd0} + o_row;
    assign o_src     = src_rows_reg[o_src_row] >> {o_geo[7:6], 5'd0};

    gv_fme_lanes u_lanes (
        .clk            (clk),
        .rst_n          (rst_n),
        .flush          (flush),
        .in_valid       (a_luma),
        .in_row         (a_row),
        .in_tag         (a_tag),
        .in_samples     (row_now),
        .in_dx          (tab_dx[a_tag]),
        .in_dy          (tab_dy[a_tag]),
        .in_fx          (tab_fx[a_tag]),
        .in_fy          (tab_fy[a_tag]),
        .o_valid        (o_valid),
        .o_row          (o_row),
        .o_tag          (o_tag),
        .o_size         (o_geo[3:0]),
        .o_src          (o_src),
        .lane_rows      (lane_rows),
        .lane_out_valid (lane_out_valid),
        .satd_valid     (satd_valid),
        .cost_tag       (cost_tag),
        .cost_x         (cost_x),
        .cost_y         (cost_y),
        .pred_x         (ime_reg[`GV_IR_PRED_LSB +: MV_W]),
        .pred_y         (ime_reg[`GV_IR_PRED_LSB + MV_W +: MV_W]),
        .odd            (odd_flat),
        .pick_valid     (pick_valid),
        .pick_tag       (pick_tag),
        .win_cost       (win_cost),
        .win_lane       (win_lane)
    );

    // STEP RESULTS
    wire [4:0]            w_job;
    wire [5:0]            w_part;
    wire signed [MV_W-1:0] w_x;
    wire signed [MV_W-1:0] w_y;
    wire [1:0]            w_cand;
    wire                  w_quarter;
    wire [COST_W:0]       w_cand_sum;

    assign w_job      = tab_job[pick_tag];
    assign w_part     = job_part_all[w_job*6 +: 6];
    assign w_cand     = cand_of(w_job);
    assign w_quarter  = tab_quarter[pick_tag];
    assign w_x        = win_lane[3] ? tab_x[pick_tag][LANES-1] : tab_x[pick_tag][{1'b0, win_lane[2:0]}];
    assign w_y        = win_lane[3] ? tab_y[pick_tag][LANES-1] : tab_y[pick_tag][{1'b0, win_lane[2:0]}];
    assign w_cand_sum = {1'b0, cand_cost_reg[w_cand]} + {1'b0, win_cost};


    always @(posedge clk) begin
        if (in_take) begin
            half_ready_reg  <= {JOBS{1'b0}};
            final_ready_reg <= {JOBS{1'b0}};
            final_count_reg <= 5'd0;
            for (k = 0; k < 4; k = k + 1) begin
                cand_cost_reg[k] <= {COST_W{1'b0}};
            end
        end else if (pick_valid) begin
            if (w_quarter) begin
                final_ready_reg[w_job] <= 1'b1;
                final_px_reg[w_part]   <= w_x;
                final_py_reg[w_part]  <= w_y;
                final_count_reg       <= final_count_reg + 5'd1;
                cand_cost_reg[w_cand] <= w_cand_sum[COST_W] ? {COST_W{1'b1}} : w_cand_sum[COST_W-1:0];
            end else begin
                half_x_reg[w_job]     <= w_x;
                half_y_reg[w_job]     <= w_y;
                half_ready_reg[w_job] <= 1'b1;
            end
        end
    end

    // WINNER COPY INTO THE PREDICTION BUFFER
    wire         copy_busy;
    wire         copy_wr_en;
    wire [7:0]   copy_wr_geo;
    wire [1:0]   copy_wr_cand;
    wire [3:0]   copy_wr_row;
    wire [127:0] copy_wr_data;

    gv_fme_copy #(
        .LANES (LANES)
    ) u_copy (
        .clk          (clk),
        .rst_n        (rst_n),
        .flush        (flush),
        .row_en       (o_valid && tab_quarter[o_tag]),
        .row_parity   (tab_parity[o_tag]),
        .row_index    (o_row),
        .row_data     (lane_rows),
        .start        (pick_valid && w_quarter),
        .start_lane   (win_lane),
        .start_parity (tab_parity[pick_tag]),
        .start_geo    (tab_geo[pick_tag]),
        .start_cand   (w_cand),
        .busy         (copy_busy),
        .wr_en        (copy_wr_en),
        .wr_geo       (copy_wr_geo),
        .wr_cand      (copy_wr_cand),
        .wr_row       (copy_wr_row),
        .wr_data      (copy_wr_data)
    );

    // PREDICTION BUFFER
    function [3:0] groups;
        input [1:0] column;
        input [1:0] width_m1;
        reg   [3:0] width;
        begin
            case (width_m1)
                2'd3:    width = 4'b1111;
                2'd1:    width = 4'b0011;
                default: width = 4'b0001;
            endcase
            groups = width << column;
        end
    endfunction

    gv_fme_buf u_buf (
        .clk              (clk),
        .rst_n            (rst_n),
        .slot_kill        (slot_kill),
        .hand_out         (load_p),
        .hand_out_slot    (cur_slot),
        .release_oldest   (pred_release),
        .busy             (buf_busy),
        .slot0            (buf_slot[0]),
        .slot1            (buf_slot[1]),
        .wr_buf           (wbuf_reg),
        .luma_wr_en       (copy_wr_en),
        .luma_wr_groups   (groups(copy_wr_geo[7:6], copy_wr_geo[3:2])),
        .luma_wr_cand     (copy_wr_cand),
        .luma_wr_row      ({copy_wr_geo[5:4], 2'd0} + copy_wr_row),
        .luma_wr_data     (copy_wr_data << {copy_wr_geo[7:6], 5'd0}),
        .chroma_wr_en     (chroma_wr_en),
        .chroma_wr_groups (groups(chroma_wr_geo[7:6], chroma_wr_geo[3:2])),
        .chroma_wr_cand   (cand_of(chroma_wr_job)),
        .chroma_wr_row    ({chroma_wr_geo[5:4], 1'b0} + chroma_wr_row),
        .chroma_wr_data   (chroma_wr_data << {chroma_wr_geo[7:6], 5'd0}),
        .rd_en            (pred_rd_en),
        .rd_buf           (pred_rd_buf),
        .rd_cand          (pred_rd_cand),
        .rd_chroma        (pred_rd_chroma),
        .rd_row           (pred_rd_row),
        .rd_data          (pred_rd_data)
    );

    // SOURCE ROWS AND LAMBDA
    wire [8:0] in_lambda;

    // The quantizer step is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    wire [11:0] in_qstep;
    /* verilator lint_on UNUSEDSIGNAL */

    gv_me_lambda u_lambda (
        .qp            (in_qp),
        .lambda_motion (in_lambda),
        .qstep         (in_qstep)
    );

    reg [4:0] load_row_reg;
    reg       load_capture_reg;
    reg [3:0] load_capture_row_reg;
    reg [8:0] lambda_reg;

    always @(*) begin
        src_rd_en     = (state_reg == ST_RUN) && !load_row_reg[4];
        src_rd_slot   = src_slot_reg;
        src_rd_chroma = 1'b0;
        src_rd_row    = load_row_reg[3:0];
    end

    always @(posedge clk) begin
        load_capture_reg     <= src_rd_en;
        load_capture_row_reg <= load_row_reg[3:0];
        if (load_capture_reg) begin
            src_rows_reg[load_capture_row_reg] <= src_rd_data;
        end
        if (in_take) begin
            lambda_reg <= in_lambda;
        end
    end

    genvar odd;

    generate
        for (odd = 0; odd < 12; odd = odd + 1) begin : g_odd
            localparam [LB_W-1:0] LENGTH = 2 * odd + 1;

            always @(posedge clk) begin
                if (state_reg == ST_RUN) begin
                    odd_reg[odd] <= {{(LB_W-9){1'b0}}, lambda_reg} * LENGTH;
                end
            end
        end
    endgenerate

    // RESULT
    wire [`GV_FR_W-1:0]                 result;
    reg  [4*COST_W-1:0]                 cost_flat;

    always @(*) begin
        for (b = 0; b < `GV_NUM_PART; b = b + 1) begin
            final_flat[b*2*MV_W +: 2*MV_W] = {final_py_reg[b], final_px_reg[b]};
        end
        for (b = 0; b < 4; b = b + 1) begin
            cost_flat[b*COST_W +: COST_W] = cand_cost_reg[b];
        end
    end

    gv_fme_result u_result (
        .final_mv   (final_flat),
        .cand_cost  (cost_flat),
        .ime_result (ime_reg),
        .result     (result)
    );

    // CONTROL
    reg       out_free;
    reg [3:0] drain_reg;
    wire      out_killed;

    assign out_killed = slot_kill[out_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]];
    assign load_p     = (state_reg == ST_FINISH) && out_free && !cur_killed;
    assign load_i     = (state_reg == ST_PASS) && out_free && !cur_killed;

    always @(*) begin
        out_free = !out_valid || out_ready || out_killed;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg          <= ST_IDLE;
            load_row_reg       <= 5'd0;
            drain_reg          <= 4'd0;
            win_done           <= 1'b0;
        end else begin
            win_done <= 1'b0;
            if (flush) begin
                state_reg <= ST_IDLE;
            end else begin
                case (state_reg)
                    ST_IDLE: begin
                        if (in_take) begin
                            state_reg    <= in_pframe ? ST_RUN : ST_PASS;
                            load_row_reg <= 5'd0;
                        end
                    end
                    ST_RUN: begin
                        if (!load_row_reg[4]) begin
                            load_row_reg <= load_row_reg + 5'd1;
                        end
                        if (seq_done && tab_busy_reg == {TAGS{1'b0}}) begin
                            drain_reg <= 4'd0;
                            state_reg <= ST_WAIT;
                        end
                    end
                    ST_WAIT: begin
                        // At least eight cycles pass, and the last chroma row is written
                        if (final_count_reg == job_count_reg && !copy_busy
                            && chroma_job == job_count_reg) begin
                            if (drain_reg != 4'd7) begin
                                drain_reg <= drain_reg + 4'd1;
                            end else if (!chroma_busy) begin
                                win_done  <= 1'b1;
                                state_reg <= ST_FINISH;
                            end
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

    // Step preparation, issue and retirement
    assign prep_fire = (state_reg == ST_RUN) && !seq_done && step_valid && setup_ready
                    && !tab_busy_reg[prep_tag_reg];
    assign prep_skip = (state_reg == ST_RUN) && !seq_done && !step_valid;

    always @(posedge clk) begin
        if (!rst_n || flush) begin
            seq_index_reg      <= 5'd0;
            seq_quarter_reg    <= 1'b0;
            prep_tag_reg       <= 3'd0;
            issue_tag_reg      <= 3'd0;
            issue_row_reg      <= 5'd0;
            quarter_parity_reg <= 1'b0;
            tab_busy_reg       <= {TAGS{1'b0}};
            tab_ready_reg      <= {TAGS{1'b0}};
        end else begin
            if (in_take) begin
                seq_index_reg      <= 5'd0;
                seq_quarter_reg    <= 1'b0;
                prep_tag_reg       <= 3'd0;
                issue_tag_reg      <= 3'd0;
                issue_row_reg      <= 5'd0;
                quarter_parity_reg <= 1'b0;
            end
            if (prep_fire || prep_skip) begin
                seq_quarter_reg <= !seq_quarter_reg;
                if (seq_quarter_reg) begin
                    seq_index_reg <= seq_index_reg + 5'd1;
                end
            end
            if (prep_fire) begin
                prep_tag_reg                <= prep_tag_reg + 3'd1;
                tab_busy_reg[prep_tag_reg]  <= 1'b1;
                tab_ready_reg[prep_tag_reg] <= 1'b1;
                if (seq_quarter_reg) begin
                    quarter_parity_reg <= !quarter_parity_reg;
                end
            end
            if (issue_luma) begin
                issue_row_reg <= issue_row_reg + 5'd1;
                if (issue_row_reg == step_rows) begin
                    issue_row_reg                <= 5'd0;
                    issue_tag_reg                <= issue_tag_reg + 3'd1;
                    tab_ready_reg[issue_tag_reg] <= 1'b0;
                end
            end
            if (pick_valid) begin
                tab_busy_reg[pick_tag] <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (in_take) begin
            tok_reg      <= in_tok;
            src_slot_reg <= in_src_slot;
            ime_reg      <= in_res;
            wbuf_reg     <= buf_pick;
            for (j = 0; j < JOBS; j = j + 1) begin
                job_part_reg[j] <= list_parts[j*6 +: 6];
            end
            job_count_reg <= list_count;
        end
    end

    // OUTPUT REGISTER
    always @(posedge clk) begin
        if (!rst_n) begin
            out_valid <= 1'b0;
        end else if (load_p || load_i) begin
            out_valid <= 1'b1;
        end else if (out_ready || out_killed) begin
            out_valid <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (load_p || load_i) begin
            out_tok      <= tok_reg;
            out_src_slot <= src_slot_reg;
            out_res      <= load_p ? result : {`GV_FR_W{1'b0}};
            out_buf      <= load_p ? wbuf_reg : 1'b0;
        end
    end

    // Lane valids repeat the row tags and are checked by assertions. The other bits are
    // high bits of values whose range is known.
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_bits;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_bits = &{1'b0, lane_out_valid, satd_valid, chroma_wr_geo[1:0], copy_wr_geo[1:0]};

    // BUSY
    integer n;

    always @(*) begin
        for (n = 0; n < `GV_NUM_SLOTS; n = n + 1) begin
            busy[n] = ((state_reg != ST_IDLE) && (cur_slot == n[`GV_SLOT_W-1:0]))
                   || (out_valid && (out_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W] == n[`GV_SLOT_W-1:0]))
                   || (buf_busy[0] && (buf_slot[0] == n[`GV_SLOT_W-1:0]))
                   || (buf_busy[1] && (buf_slot[1] == n[`GV_SLOT_W-1:0]));
        end
    end

endmodule
