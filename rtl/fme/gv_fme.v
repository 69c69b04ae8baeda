// Half and quarter-pel refinement of four partition modes with luma and chroma prediction
`include "gv_defs.vh"

module gv_fme (
    input  wire                                clk,
    input  wire                                rst_in_n,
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

    // UNIT RESET
    wire rst_n;

    gv_rst_pipe u_rst_pipe (
        .clk       (clk),
        .rst_in_n  (rst_in_n),
        .rst_out_n (rst_n)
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

    integer j;

    // STEP SEQUENCE
    wire [4:0] step_job;
    wire       seq_quarter;
    wire       seq_done;
    wire       seq_idle;
    wire       prep_fire;
    wire [2:0] prep_tag;
    wire       quarter_parity;
    wire [2:0] issue_tag;
    wire [4:0] issue_row;
    wire       issue_luma;
    reg  [4:0] step_rows;
    wire       setup_ready;
    wire       pick_valid;
    wire [2:0] pick_tag;

    gv_fme_seq #(
        .TAGS (TAGS)
    ) u_seq (
        .clk            (clk),
        .rst_n          (rst_n),
        .flush          (flush),
        .clear          (in_take),
        .run            (state_reg == ST_RUN),
        .job_count      (job_count_reg),
        .setup_ready    (setup_ready),
        .step_job       (step_job),
        .quarter        (seq_quarter),
        .done           (seq_done),
        .prep_fire      (prep_fire),
        .prep_tag       (prep_tag),
        .parity         (quarter_parity),
        .issue_last_row (step_rows),
        .issue          (issue_luma),
        .issue_tag      (issue_tag),
        .issue_row      (issue_row),
        .pick           (pick_valid),
        .pick_tag       (pick_tag),
        .idle           (seq_idle)
    );

    // PER-JOB RESULTS
    wire [32*MV_W-1:0]             half_x_all;
    wire [32*MV_W-1:0]             half_y_all;
    wire [31:0]                    half_ready_all;
    wire [31:0]                    half_top_all;
    wire [32*4-1:0]                half_dx_all;
    wire [31:0]                    final_ready_all;
    wire [4:0]                     final_count;
    wire [`GV_NUM_PART*2*MV_W-1:0] final_flat;
    wire [4*COST_W-1:0]            cost_flat;

    // The job list is read through a view of 32 entries, for the same reason as the results
    reg [32*6-1:0] job_part_all;
    integer        v;

    always @(*) begin
        job_part_all = {(32*6){1'b0}};
        for (v = 0; v < JOBS; v = v + 1) begin
            job_part_all[v*6 +: 6] = job_part_reg[v];
        end
    end

    // STEP SETUP AND TABLE
    wire                          setup_top;
    wire [3:0]                    setup_dx;
    wire                          issue_quarter;
    wire [1:0]                    issue_job;
    wire                          issue_base;
    wire [3:0]                    issue_shift;
    wire [1:0]                    issue_height;
    wire [6:0]                    issue_top;
    wire [7:0]                    issue_start;
    wire [2:0]                    a_tag;
    wire [LANES-1:0]              a_dx;
    wire [LANES-1:0]              a_dy;
    wire [2*LANES-1:0]            a_fx;
    wire [2*LANES-1:0]            a_fy;
    wire [2:0]                    o_tag;
    wire [7:0]                    o_geo;
    wire                          o_quarter;
    wire                          o_parity;
    wire [2:0]                    cost_tag;
    wire [LANES*MV_W-1:0]         cost_x;
    wire [LANES*MV_W-1:0]         cost_y;
    wire [3:0]                    win_lane;
    wire [4:0]                    w_job;
    wire                          w_quarter;
    wire                          w_parity;
    wire [7:0]                    w_geo;
    wire signed [MV_W-1:0]        w_x;
    wire signed [MV_W-1:0]        w_y;

    gv_fme_steps #(
        .MV_W  (MV_W),
        .LANES (LANES),
        .TAGS  (TAGS)
    ) u_steps (
        .clk           (clk),
        .step_job      (step_job),
        .step_quarter  (seq_quarter),
        .step_parity   (quarter_parity),
        .job_parts     (job_part_all),
        .ime_parts     (ime_reg[`GV_IR_PART_LSB +: `GV_NUM_PART*`GV_IPART_W]),
        .half_x        (half_x_all),
        .half_y        (half_y_all),
        .half_ready    (half_ready_all),
        .half_top      (half_top_all),
        .half_dx       (half_dx_all),
        .setup_ready   (setup_ready),
        .setup_top     (setup_top),
        .setup_dx      (setup_dx),
        .prep_fire     (prep_fire),
        .prep_tag      (prep_tag),
        .issue_tag     (issue_tag),
        .issue_quarter (issue_quarter),
        .issue_job     (issue_job),
        .issue_base    (issue_base),
        .issue_shift   (issue_shift),
        .issue_height  (issue_height),
        .issue_top     (issue_top),
        .issue_start   (issue_start),
        .row_tag       (a_tag),
        .row_dx        (a_dx),
        .row_dy        (a_dy),
        .row_fx        (a_fx),
        .row_fy        (a_fy),
        .out_tag       (o_tag),
        .out_geo       (o_geo),
        .out_quarter   (o_quarter),
        .out_parity    (o_parity),
        .cost_tag      (cost_tag),
        .cost_x        (cost_x),
        .cost_y        (cost_y),
        .pick_tag      (pick_tag),
        .pick_lane     (win_lane),
        .pick_job      (w_job),
        .pick_quarter  (w_quarter),
        .pick_parity   (w_parity),
        .pick_geo      (w_geo),
        .pick_x        (w_x),
        .pick_y        (w_y)
    );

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
    wire       issue_window;
    wire       issue_chroma;

    // Half steps read the window, quarter steps the copy, and chroma takes the free window cycles
    assign issue_window = issue_luma && !issue_quarter;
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
        step_rows = {1'b0, issue_height, 2'b11} + 5'd6;   // last row H + 5
        req_en    = issue_window || issue_chroma;
        if (issue_chroma) begin
            req_dy = chroma_dy;
            req_dx = chroma_dx;
        end else begin
            req_dy = issue_top + {2'd0, issue_row};
            req_dx = issue_start;
        end
    end

    // The request leaves from registers, so the chroma vector selection and the fetch unit's
    // column arithmetic do not share a cycle. Data is back GV_WIN_FME_RD_LAT + 1 cycles after
    // the issue.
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
    wire [22*8-1:0]      row_now;

    gv_fme_rows u_rows (
        .clk           (clk),
        .rst_n         (rst_n),
        .flush         (flush),
        .issue         (issue_luma),
        .issue_quarter (issue_quarter),
        .issue_job     (issue_job),
        .issue_base    (issue_base),
        .issue_shift   (issue_shift),
        .issue_row     (issue_row),
        .issue_tag     (issue_tag),
        .win_rd_data   (win_rd_data),
        .row_valid     (a_luma),
        .row_index     (a_row),
        .row_tag       (a_tag),
        .row_samples   (row_now)
    );

    // LANES
    wire                 o_valid;
    wire [3:0]           o_row;
    wire [3:0]           o_src_row;
    wire [127:0]         o_src;
    wire [LANES*128-1:0] lane_rows;
    wire [LANES-1:0]     lane_out_valid;
    wire [LANES-1:0]     satd_valid;
    wire [12*LB_W-1:0]   odd_flat;
    wire [COST_W-1:0]    win_cost;

    assign o_src_row = {o_geo[5:4], 2'd0} + o_row;

    // SOURCE ROWS AND LAMBDA
    wire       src_en;
    wire [3:0] src_row;

    gv_fme_src #(
        .LB_W (LB_W)
    ) u_src (
        .clk         (clk),
        .rst_n       (rst_n),
        .start       (in_take),
        .run         (state_reg == ST_RUN),
        .qp          (in_qp),
        .src_rd_en   (src_en),
        .src_rd_row  (src_row),
        .src_rd_data (src_rd_data),
        .row         (o_src_row),
        .column      (o_geo[7:6]),
        .row_data    (o_src),
        .odd         (odd_flat)
    );

    always @(*) begin
        src_rd_en     = src_en;
        src_rd_slot   = src_slot_reg;
        src_rd_chroma = 1'b0;
        src_rd_row    = src_row;
    end

    gv_fme_lanes u_lanes (
        .clk            (clk),
        .rst_n          (rst_n),
        .flush          (flush),
        .in_valid       (a_luma),
        .in_row         (a_row),
        .in_tag         (a_tag),
        .in_samples     (row_now),
        .in_dx          (a_dx),
        .in_dy          (a_dy),
        .in_fx          (a_fx),
        .in_fy          (a_fy),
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
    wire [5:0] w_part;
    wire [1:0] w_cand;

    assign w_part = job_part_all[w_job*6 +: 6];
    assign w_cand = cand_of(w_job);

    gv_fme_table #(
        .MV_W   (MV_W),
        .JOBS   (JOBS),
        .COST_W (COST_W)
    ) u_table (
        .clk          (clk),
        .clear        (in_take),
        .half_wr      (prep_fire && !seq_quarter),
        .half_wr_job  (step_job),
        .half_wr_top  (setup_top),
        .half_wr_dx   (setup_dx),
        .pick         (pick_valid),
        .pick_quarter (w_quarter),
        .pick_job     (w_job),
        .pick_part    (w_part),
        .pick_cand    (w_cand),
        .pick_x       (w_x),
        .pick_y       (w_y),
        .pick_cost    (win_cost),
        .half_x       (half_x_all),
        .half_y       (half_y_all),
        .half_ready   (half_ready_all),
        .half_top     (half_top_all),
        .half_dx      (half_dx_all),
        .final_ready  (final_ready_all),
        .final_count  (final_count),
        .final_mv     (final_flat),
        .cand_cost    (cost_flat)
    );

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
        .row_en       (o_valid && o_quarter),
        .row_parity   (o_parity),
        .row_index    (o_row),
        .row_data     (lane_rows),
        .start        (pick_valid && w_quarter),
        .start_lane   (win_lane),
        .start_parity (w_parity),
        .start_geo    (w_geo),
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

    // RESULT
    wire [`GV_FR_W-1:0] result;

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
                            state_reg <= in_pframe ? ST_RUN : ST_PASS;
                        end
                    end
                    ST_RUN: begin
                        if (seq_done && seq_idle) begin
                            drain_reg <= 4'd0;
                            state_reg <= ST_WAIT;
                        end
                    end
                    ST_WAIT: begin
                        // At least eight cycles pass, and the last chroma row is written
                        if (final_count == job_count_reg && !copy_busy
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
