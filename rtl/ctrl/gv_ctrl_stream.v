// One stream context: registers, job pointers, stop sequencing and frame order
`include "gv_defs.vh"

module gv_ctrl_stream #(
    parameter STREAM_ID    = 0,
    parameter INTER_ENABLE = 1,
    parameter JOB_W        = 202,
    parameter REC_W        = 102,
    parameter ACT_W        = 246
) (
    input  wire                       clk,
    input  wire                       rst_n,

    // REGISTER ACCESS
    input  wire                       wr_en,
    input  wire [7:0]                 wr_offset,
    input  wire [31:0]                wr_data,
    input  wire [3:0]                 wr_strb,
    output reg                        wr_err,
    input  wire [7:0]                 rd_offset,
    output reg  [31:0]                rd_data,
    output reg                        rd_err,

    // DISPATCH
    output wire                       elig,
    output wire                       job_bad,
    output wire [`GV_D_W-1:0]         desc_next,
    output wire [127:0]               rc_cfg,
    input  wire                       disp_take,
    input  wire [`GV_SLOT_W-1:0]      disp_slot,
    input  wire                       disp_reject,

    // COMPLETION
    input  wire                       cpl_en,
    input  wire [3:0]                 cpl_status,
    input  wire [31:0]                cpl_bytes,
    input  wire [31:0]                cpl_offset,
    input  wire [`GV_QP_W-1:0]        cpl_avg_qp,
    input  wire [7:0]                 cpl_oversize,

    // STATE SEEN BY THE ENGINE
    output wire                       in_flight,
    output wire [`GV_SLOT_W-1:0]      flight_slot,
    output wire                       stopping,
    input  wire [`GV_MBN_W-1:0]       progress,
    output reg                        evt_cpl,
    output reg                        evt_err,
    output reg                        rc_clr,

    // CONTEXT TABLE
    // The read data of the shared RAMs, valid in the cycles the engine reads for this stream
    output wire [1:0]                 push_idx,
    output wire [1:0]                 disp_idx,
    output wire [1:0]                 cpl_idx,
    output wire [1:0]                 pop_idx,
    output wire                       rec_held,
    output wire                       rec_stored,
    output wire                       act_valid,
    output wire                       job_wr_en,
    output wire [JOB_W-1:0]           job_wr_data,
    input  wire [JOB_W-1:0]           job_rd_data,
    output reg                        rec_wr_en,
    output reg  [1:0]                 rec_wr_idx,
    output reg  [REC_W-1:0]           rec_wr_data,
    input  wire [REC_W-1:0]           rec_rd_data,
    output wire                       act_wr_en,
    output wire [ACT_W-1:0]           act_wr_data,
    input  wire [ACT_W-1:0]           act_rd_data,

    // RING
    output wire [`GV_ADDR_W-1:0]      ring_base,
    output wire [31:0]                ring_size,
    output wire [31:0]                ring_rd_ptr,
    input  wire [31:0]                ring_wr_ptr,
    output reg                        ring_clear
);

    // REGISTER OFFSETS
    localparam [7:0] R_ENABLE       = 8'h00;
    localparam [7:0] R_CMD          = 8'h04;
    localparam [7:0] R_STATUS       = 8'h08;
    localparam [7:0] R_PROGRESS     = 8'h0C;
    localparam [7:0] R_CFG_STATUS   = 8'h10;
    localparam [7:0] R_CFG_SIZE     = 8'h20;
    localparam [7:0] R_CFG_RING_SZ  = 8'h54;
    localparam [7:0] R_JOB_SRC_Y_LO = 8'h60;
    localparam [7:0] R_JOB_SRC_Y_HI = 8'h64;
    localparam [7:0] R_JOB_SRC_UV_LO = 8'h68;
    localparam [7:0] R_JOB_SRC_UV_HI = 8'h6C;
    localparam [7:0] R_JOB_SRC_STR  = 8'h70;
    localparam [7:0] R_JOB_REC_Y_LO = 8'h74;
    localparam [7:0] R_JOB_REC_Y_HI = 8'h78;
    localparam [7:0] R_JOB_REC_UV_LO = 8'h7C;
    localparam [7:0] R_JOB_REC_UV_HI = 8'h80;
    localparam [7:0] R_JOB_TAG      = 8'h84;
    localparam [7:0] R_JOB_PUSH     = 8'h88;
    localparam [7:0] R_CPL_HEAD     = 8'h90;
    localparam [7:0] R_CPL_BYTES    = 8'h94;
    localparam [7:0] R_CPL_OFFSET   = 8'h98;
    localparam [7:0] R_CPL_INFO     = 8'h9C;
    localparam [7:0] R_CPL_REF_TAG  = 8'hA0;
    localparam [7:0] R_CPL_POP      = 8'hA4;
    localparam [7:0] R_RING_RD      = 8'hB0;
    localparam [7:0] R_RING_WR      = 8'hB4;
    localparam [7:0] R_CNT_DONE     = 8'hC0;
    localparam [7:0] R_CNT_OVERFLOW = 8'hC4;
    localparam [7:0] R_CNT_ERROR    = 8'hC8;
    localparam [7:0] R_CNT_BYTES    = 8'hCC;
    localparam [7:0] R_REF          = 8'hD0;

    // STREAM STATES AS READ
    localparam [1:0] ST_STOPPED  = 2'd0;
    localparam [1:0] ST_RUNNING  = 2'd1;
    localparam [1:0] ST_DRAINING = 2'd2;
    localparam [1:0] ST_ABORTING = 2'd3;

    // JOB ENTRY FIELDS
    localparam J_SRC_Y   = 0;     // 40
    localparam J_SRC_UV  = 40;    // 40
    localparam J_SRC_STR = 80;    // 16
    localparam J_REC_Y   = 96;    // 40
    localparam J_REC_UV  = 136;   // 40
    localparam J_TAG     = 176;   // 16
    localparam J_GEN     = 192;   // 8
    localparam J_BAD     = 200;
    localparam J_NEWCFG  = 201;

    // RECORD FIELDS
    localparam K_STATUS  = 0;     // 4
    localparam K_PFRAME  = 4;
    localparam K_IDR     = 5;
    localparam K_BYTES   = 6;     // 32
    localparam K_OFFSET  = 38;    // 32
    localparam K_AVG_QP  = 70;    // 6
    localparam K_OVER    = 76;    // 8
    localparam K_OWN_REL = 84;
    localparam K_REF_REL = 85;
    localparam K_REF_TAG = 86;    // 16

    integer i;

    // CONTROL STATE
    reg                  enable_reg;
    reg                  stopping_reg;
    reg                  resetting_reg;
    reg  [3:0]           stop_cause_reg;
    reg                  stop_ref_pend_reg;
    reg  [15:0]          stop_ref_tag_reg;

    // CONFIGURATION
    wire [7:0]           gen;
    wire [7:0]           active_gen;
    wire [3:0]           cfg_result;
    wire                 commit_pend;
    wire                 gen_bad;
    wire                 chk_ok;
    wire                 push_new_cfg;
    wire                 apply;
    wire                 ring_changed;
    wire                 seq_change;
    wire [15:0]          idr_period;
    wire [31:0]          cfg_rd_data;

    // SEQUENCE STATE
    reg                  idr_req_reg;
    reg                  idr_pend_reg;
    reg                  ref_valid_reg;
    reg  [`GV_ADDR_W-1:0] ref_y_reg;
    reg  [`GV_ADDR_W-1:0] ref_uv_reg;
    reg  [15:0]          ref_tag_reg;
    reg  [15:0]          frame_num_reg;
    reg  [15:0]          idr_id_reg;
    reg  [15:0]          gop_count_reg;
    reg  [`GV_SLOT_W-1:0] flight_slot_reg;
    reg                  flight_idr_reg;
    reg                  flight_p_reg;
    reg  [15:0]          flight_fnum_reg;

    // JOB POINTERS
    reg  [2:0]           push_ptr_reg;
    reg  [2:0]           disp_ptr_reg;
    reg  [2:0]           cpl_ptr_reg;
    reg  [2:0]           pop_ptr_reg;
    reg  [3:0]           cancel_reg;         // records held as CANCELLED without a RAM word

    // STAGING, RING AND COUNTERS
    reg  [`GV_ADDR_W-1:0] stg_src_y_reg;
    reg  [`GV_ADDR_W-1:0] stg_src_uv_reg;
    reg  [15:0]          stg_src_str_reg;
    reg  [`GV_ADDR_W-1:0] stg_rec_y_reg;
    reg  [`GV_ADDR_W-1:0] stg_rec_uv_reg;
    reg  [15:0]          stg_tag_reg;
    reg  [31:0]          rd_ptr_reg;
    reg  [31:0]          cnt_done_reg;
    reg  [31:0]          cnt_overflow_reg;
    reg  [31:0]          cnt_error_reg;
    reg  [31:0]          cnt_bytes_reg;

    // POINTER VIEWS
    wire [2:0] held    = push_ptr_reg - pop_ptr_reg;
    wire [2:0] queued  = push_ptr_reg - disp_ptr_reg;
    wire [2:0] records = cpl_ptr_reg - pop_ptr_reg;
    wire       flight  = (disp_ptr_reg != cpl_ptr_reg);
    assign disp_idx = disp_ptr_reg[1:0];
    assign cpl_idx  = cpl_ptr_reg[1:0];
    assign pop_idx  = pop_ptr_reg[1:0];
    assign push_idx = push_ptr_reg[1:0];

    // The engine reads the head job for a dispatch, the job in flight for a completion and the
    // popped job for a register read, so this one word serves all three.
    wire [JOB_W-1:0] head_job = job_rd_data;

    assign rec_held   = (records != 3'd0);
    assign rec_stored = (records != 3'd0) && !cancel_reg[pop_idx];

    assign in_flight   = flight;
    assign flight_slot = flight_slot_reg;
    assign stopping    = stopping_reg;
    assign elig        = enable_reg && !stopping_reg && !flight && (queued != 3'd0);
    assign job_bad     = head_job[J_BAD];

    // FRAME TYPE OF THE NEXT FRAME
    wire        stream_idle = !enable_reg && !stopping_reg && (held == 3'd0);
    wire        period_due  = (idr_period != 16'd0) && (gop_count_reg >= idr_period);
    wire        next_idr    = idr_req_reg || idr_pend_reg || !ref_valid_reg || seq_change || period_due;
    wire        next_p      = (INTER_ENABLE != 0) && !next_idr;
    wire [15:0] next_fnum   = next_idr ? 16'd0 : frame_num_reg;

    // WRITE DECODE
    wire [31:0] strb_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
    wire [31:0] wr_bits   = wr_data & strb_mask;
    wire        is_cfg    = (wr_offset >= R_CFG_SIZE) && (wr_offset <= R_CFG_RING_SZ);
    wire        cmd_commit = wr_bits[0];
    wire        cmd_idr    = wr_bits[1];
    wire        cmd_abort  = wr_bits[2];
    wire        cmd_reset  = wr_bits[3];
    wire        push_ok = enable_reg && !stopping_reg && (held != 3'd4) &&
                          (stg_src_y_reg[5:0] == 6'd0) && (stg_src_uv_reg[5:0] == 6'd0) &&
                          (stg_rec_y_reg[5:0] == 6'd0) && (stg_rec_uv_reg[5:0] == 6'd0) &&
                          (stg_src_str_reg[5:0] == 6'd0) && (stg_src_str_reg != 16'd0);
    wire [31:0] stg_merge_src_y_lo  = (stg_src_y_reg[31:0] & ~strb_mask) | wr_bits;
    wire [31:0] stg_merge_src_uv_lo = (stg_src_uv_reg[31:0] & ~strb_mask) | wr_bits;
    wire [31:0] stg_merge_rec_y_lo  = (stg_rec_y_reg[31:0] & ~strb_mask) | wr_bits;
    wire [31:0] stg_merge_rec_uv_lo = (stg_rec_uv_reg[31:0] & ~strb_mask) | wr_bits;
    wire [31:0] rd_ptr_merge        = (rd_ptr_reg & ~strb_mask) | wr_bits;

    always @(*) begin
        wr_err = 1'b0;
        case (wr_offset)
            R_ENABLE:       wr_err = wr_bits[0] && stopping_reg;
            R_CMD:          wr_err = !cmd_reset && !cmd_abort && cmd_commit && commit_pend;
            R_JOB_SRC_Y_LO, R_JOB_SRC_Y_HI, R_JOB_SRC_UV_LO, R_JOB_SRC_UV_HI, R_JOB_SRC_STR,
            R_JOB_REC_Y_LO, R_JOB_REC_Y_HI, R_JOB_REC_UV_LO, R_JOB_REC_UV_HI, R_JOB_TAG:
                            wr_err = 1'b0;
            R_JOB_PUSH:     wr_err = !push_ok;
            R_CPL_POP:      wr_err = (records == 3'd0);
            R_RING_RD:      wr_err = (rd_ptr_merge >= ring_size);
            default: begin
                if (is_cfg && (wr_offset[1:0] == 2'd0)) begin
                    wr_err = commit_pend;
                end else begin
                    wr_err = 1'b1;
                end
            end
        endcase
    end

    wire do_wr      = wr_en && !wr_err;
    wire do_cfg_wr  = do_wr && is_cfg;
    wire do_push    = do_wr && (wr_offset == R_JOB_PUSH);
    wire do_pop     = do_wr && (wr_offset == R_CPL_POP);
    wire do_cmd     = do_wr && (wr_offset == R_CMD);
    wire do_reset   = do_cmd && cmd_reset && !resetting_reg;
    wire do_abort   = do_cmd && (cmd_abort || cmd_reset) && !stopping_reg;
    wire do_commit  = do_cmd && !cmd_abort && !cmd_reset && cmd_commit;
    wire do_idr     = do_cmd && !cmd_abort && !cmd_reset && cmd_idr;
    wire cpl_stop   = cpl_en && (cpl_status == `GV_ST_BUS_ERROR);
    wire stop_start = do_abort || cpl_stop;
    wire finalize   = stopping_reg && !flight && !cpl_en;

    // CONFIGURATION AND DESCRIPTOR
    gv_ctrl_cfg #(
        .STREAM_ID (STREAM_ID),
        .ACT_W     (ACT_W)
    ) u_cfg (
        .clk             (clk),
        .rst_n           (rst_n),
        .cfg_wr          (do_cfg_wr),
        .wr_offset       (wr_offset),
        .wr_data         (wr_data),
        .wr_strb         (wr_strb),
        .rd_offset       (rd_offset),
        .cfg_rd_data     (cfg_rd_data),
        .do_commit       (do_commit),
        .do_push         (do_push),
        .stream_idle     (stream_idle),
        .finalize        (finalize),
        .resetting       (resetting_reg),
        .gen             (gen),
        .active_gen      (active_gen),
        .result          (cfg_result),
        .commit_pend     (commit_pend),
        .gen_bad         (gen_bad),
        .chk_ok          (chk_ok),
        .push_new_cfg    (push_new_cfg),
        .head_new_cfg    (head_job[J_NEWCFG]),
        .head_gen        (head_job[J_GEN +: 8]),
        .disp_take       (disp_take),
        .apply           (apply),
        .ring_changed    (ring_changed),
        .seq_change      (seq_change),
        .idr_period      (idr_period),
        .next_idr        (next_idr),
        .next_p          (next_p),
        .next_fnum       (next_fnum),
        .idr_id          (idr_id_reg),
        .ref_valid       (ref_valid_reg),
        .ref_y           (ref_y_reg),
        .ref_uv          (ref_uv_reg),
        .src_y           (head_job[J_SRC_Y +: 40]),
        .src_uv          (head_job[J_SRC_UV +: 40]),
        .src_stride      (head_job[J_SRC_STR +: 16]),
        .rec_y           (head_job[J_REC_Y +: 40]),
        .rec_uv          (head_job[J_REC_UV +: 40]),
        .desc_next       (desc_next),
        .rc_cfg          (rc_cfg),
        .act_valid       (act_valid),
        .act_rd_data     (act_rd_data),
        .act_wr_en       (act_wr_en),
        .act_wr_data     (act_wr_data),
        .ring_base       (ring_base),
        .ring_size       (ring_size)
    );

    assign ring_rd_ptr = rd_ptr_reg;

    // COMPLETION RECORD OF THE FRAME IN FLIGHT
    wire        cpl_done = (cpl_status == `GV_ST_DONE);
    reg  [REC_W-1:0] cpl_rec;

    always @(*) begin
        cpl_rec = {REC_W{1'b0}};
        cpl_rec[K_STATUS +: 4] = cpl_status;
        cpl_rec[K_PFRAME]      = flight_p_reg;
        cpl_rec[K_IDR]         = flight_idr_reg;
        if (cpl_done) begin
            cpl_rec[K_BYTES +: 32]  = cpl_bytes;
            cpl_rec[K_OFFSET +: 32] = cpl_offset;
            cpl_rec[K_AVG_QP +: 6]  = cpl_avg_qp;
            cpl_rec[K_OVER +: 8]    = cpl_oversize;
            cpl_rec[K_REF_REL]      = ref_valid_reg;
            cpl_rec[K_REF_TAG +: 16] = ref_tag_reg;
        end else begin
            cpl_rec[K_OWN_REL] = 1'b1;
            if (cpl_stop && !stopping_reg) begin
                cpl_rec[K_REF_REL]       = ref_valid_reg;
                cpl_rec[K_REF_TAG +: 16] = ref_tag_reg;
            end else begin
                cpl_rec[K_REF_REL]       = stop_ref_pend_reg;
                cpl_rec[K_REF_TAG +: 16] = stop_ref_tag_reg;
            end
        end
    end

    // REJECTED AND CANCELLED JOB RECORDS
    wire [REC_W-1:0] reject_rec = {{(REC_W - K_OWN_REL - 1){1'b0}}, 1'b1, {(K_OWN_REL - 4){1'b0}}, `GV_ST_CONFIG_ERROR};
    wire [REC_W-1:0] cancel_rec = {{(REC_W - K_OWN_REL - 1){1'b0}}, 1'b1, {(K_OWN_REL - 4){1'b0}}, `GV_ST_CANCELLED};
    wire [REC_W-1:0] first_cancel_rec = {stop_ref_tag_reg, stop_ref_pend_reg, 1'b1, {(K_OWN_REL - 4){1'b0}},
                                         `GV_ST_CANCELLED};

    // RAM WRITES
    // Completion, rejection and the stop's end fall in different engine cycles, so one record
    // write port is enough. Only the first cancelled job of a stop carries a reference to release,
    // and it is written. The others are marked in cancel_reg.
    assign job_wr_en   = do_push;
    assign job_wr_data = {push_new_cfg, gen_bad, gen, stg_tag_reg, stg_rec_uv_reg, stg_rec_y_reg,
                          stg_src_str_reg, stg_src_uv_reg, stg_src_y_reg};

    always @(*) begin
        rec_wr_en   = 1'b0;
        rec_wr_idx  = 2'd0;
        rec_wr_data = {REC_W{1'b0}};
        if (cpl_en) begin
            rec_wr_en   = 1'b1;
            rec_wr_idx  = cpl_idx;
            rec_wr_data = cpl_rec;
        end else if (disp_reject) begin
            rec_wr_en   = 1'b1;
            rec_wr_idx  = disp_idx;
            rec_wr_data = reject_rec;
        end else if (finalize && (queued != 3'd0)) begin
            rec_wr_en   = 1'b1;
            rec_wr_idx  = disp_idx;
            rec_wr_data = first_cancel_rec;
        end
    end

    // CONTEXT UPDATE
    always @(posedge clk) begin
        if (!rst_n) begin
            enable_reg        <= 1'b0;
            stopping_reg      <= 1'b0;
            resetting_reg     <= 1'b0;
            stop_cause_reg    <= 4'd0;
            stop_ref_pend_reg <= 1'b0;
            stop_ref_tag_reg  <= 16'd0;
            idr_req_reg       <= 1'b0;
            idr_pend_reg      <= 1'b1;
            ref_valid_reg     <= 1'b0;
            ref_tag_reg       <= 16'd0;
            frame_num_reg     <= 16'd0;
            idr_id_reg        <= 16'd0;
            gop_count_reg     <= 16'd0;
            flight_slot_reg   <= {`GV_SLOT_W{1'b0}};
            flight_idr_reg    <= 1'b0;
            flight_p_reg      <= 1'b0;
            flight_fnum_reg   <= 16'd0;
            push_ptr_reg      <= 3'd0;
            disp_ptr_reg      <= 3'd0;
            cpl_ptr_reg       <= 3'd0;
            pop_ptr_reg       <= 3'd0;
            cancel_reg        <= 4'd0;
            stg_src_y_reg     <= {`GV_ADDR_W{1'b0}};
            stg_src_uv_reg    <= {`GV_ADDR_W{1'b0}};
            stg_src_str_reg   <= 16'd0;
            stg_rec_y_reg     <= {`GV_ADDR_W{1'b0}};
            stg_rec_uv_reg    <= {`GV_ADDR_W{1'b0}};
            stg_tag_reg       <= 16'd0;
            rd_ptr_reg        <= 32'd0;
            cnt_done_reg      <= 32'd0;
            cnt_overflow_reg  <= 32'd0;
            cnt_error_reg     <= 32'd0;
            cnt_bytes_reg     <= 32'd0;
            evt_cpl           <= 1'b0;
            evt_err           <= 1'b0;
            rc_clr            <= 1'b0;
            ring_clear        <= 1'b0;
        end else begin
            evt_cpl    <= 1'b0;
            evt_err    <= 1'b0;
            rc_clr     <= 1'b0;
            ring_clear <= 1'b0;

            // register writes
            if (do_wr && (wr_offset == R_ENABLE) && wr_strb[0]) begin
                enable_reg <= wr_bits[0];
            end
            if (do_wr) begin
                case (wr_offset)
                    R_JOB_SRC_Y_LO:  stg_src_y_reg[31:0]   <= stg_merge_src_y_lo;
                    R_JOB_SRC_Y_HI:  stg_src_y_reg[39:32]  <= wr_strb[0] ? wr_data[7:0] : stg_src_y_reg[39:32];
                    R_JOB_SRC_UV_LO: stg_src_uv_reg[31:0]  <= stg_merge_src_uv_lo;
                    R_JOB_SRC_UV_HI: stg_src_uv_reg[39:32] <= wr_strb[0] ? wr_data[7:0] : stg_src_uv_reg[39:32];
                    R_JOB_SRC_STR: begin
                        if (wr_strb[0]) stg_src_str_reg[7:0]  <= wr_data[7:0];
                        if (wr_strb[1]) stg_src_str_reg[15:8] <= wr_data[15:8];
                    end
                    R_JOB_REC_Y_LO:  stg_rec_y_reg[31:0]   <= stg_merge_rec_y_lo;
                    R_JOB_REC_Y_HI:  stg_rec_y_reg[39:32]  <= wr_strb[0] ? wr_data[7:0] : stg_rec_y_reg[39:32];
                    R_JOB_REC_UV_LO: stg_rec_uv_reg[31:0]  <= stg_merge_rec_uv_lo;
                    R_JOB_REC_UV_HI: stg_rec_uv_reg[39:32] <= wr_strb[0] ? wr_data[7:0] : stg_rec_uv_reg[39:32];
                    R_JOB_TAG: begin
                        if (wr_strb[0]) stg_tag_reg[7:0]  <= wr_data[7:0];
                        if (wr_strb[1]) stg_tag_reg[15:8] <= wr_data[15:8];
                    end
                    R_RING_RD:       rd_ptr_reg <= rd_ptr_merge;
                    default: begin
                    end
                endcase
            end

            // push and pop
            if (do_push) begin
                push_ptr_reg <= push_ptr_reg + 3'd1;
            end
            if (do_pop) begin
                pop_ptr_reg         <= pop_ptr_reg + 3'd1;
                cancel_reg[pop_idx] <= 1'b0;
            end

            // commit and force IDR
            if (do_commit && !chk_ok) begin
                evt_err <= 1'b1;
            end
            if (do_idr) begin
                idr_req_reg <= 1'b1;
            end

            // dispatch of the head job
            if (disp_take) begin
                disp_ptr_reg    <= disp_ptr_reg + 3'd1;
                flight_slot_reg <= disp_slot;
                flight_idr_reg  <= next_idr;
                flight_p_reg    <= next_p;
                flight_fnum_reg <= next_fnum;
                idr_req_reg     <= do_idr;
                if (next_idr) begin
                    idr_pend_reg <= 1'b1;
                end
                if (apply && ring_changed) begin
                    ring_clear <= 1'b1;
                    rd_ptr_reg <= 32'd0;
                end
            end
            if (disp_reject) begin
                disp_ptr_reg      <= disp_ptr_reg + 3'd1;
                cpl_ptr_reg       <= cpl_ptr_reg + 3'd1;
                evt_cpl           <= 1'b1;
            end

            // completion of the frame in flight
            if (cpl_en) begin
                cpl_ptr_reg      <= cpl_ptr_reg + 3'd1;
                evt_cpl          <= 1'b1;
                if (!cpl_done && stopping_reg) begin
                    stop_ref_pend_reg <= 1'b0;
                end
                case (cpl_status)
                    `GV_ST_DONE: begin
                        cnt_done_reg  <= cnt_done_reg + 32'd1;
                        cnt_bytes_reg <= cnt_bytes_reg + cpl_bytes;
                        ref_valid_reg <= 1'b1;
                        ref_y_reg     <= head_job[J_REC_Y +: 40];
                        ref_uv_reg    <= head_job[J_REC_UV +: 40];
                        ref_tag_reg   <= head_job[J_TAG +: 16];
                        frame_num_reg <= flight_fnum_reg + 16'd1;
                        if (flight_idr_reg) begin
                            idr_id_reg    <= idr_id_reg + 16'd1;
                            idr_pend_reg  <= 1'b0;
                            gop_count_reg <= 16'd1;
                        end else if (gop_count_reg != 16'hFFFF) begin
                            gop_count_reg <= gop_count_reg + 16'd1;
                        end
                    end
                    `GV_ST_OVERFLOW: begin
                        cnt_overflow_reg <= cnt_overflow_reg + 32'd1;
                    end
                    default: begin
                        cnt_error_reg <= cnt_error_reg + 32'd1;
                    end
                endcase
            end

            // stop: abort, reset or bus error
            if (stop_start) begin
                enable_reg     <= 1'b0;
                stopping_reg   <= 1'b1;
                stop_cause_reg <= cpl_stop ? `GV_ST_BUS_ERROR : `GV_ST_ABORTED;
                ref_valid_reg  <= 1'b0;
                idr_pend_reg   <= 1'b1;
                if (!cpl_stop) begin
                    stop_ref_pend_reg <= ref_valid_reg;
                    stop_ref_tag_reg  <= ref_tag_reg;
                end
                if (cpl_stop) begin
                    evt_err <= 1'b1;
                end
            end
            if (do_reset) begin
                resetting_reg <= 1'b1;
            end

            // cancel queued jobs once nothing is in flight
            if (finalize) begin
                for (i = 1; i < 4; i = i + 1) begin
                    if (i[2:0] < queued) begin
                        cancel_reg[disp_idx + i[1:0]] <= 1'b1;
                    end
                end
                if (queued != 3'd0) begin
                    evt_cpl <= 1'b1;
                end
                disp_ptr_reg      <= push_ptr_reg;
                cpl_ptr_reg       <= push_ptr_reg;
                stopping_reg      <= 1'b0;
                resetting_reg     <= 1'b0;
                stop_ref_pend_reg <= 1'b0;
                if (resetting_reg) begin
                    cnt_done_reg     <= 32'd0;
                    cnt_overflow_reg <= 32'd0;
                    cnt_error_reg    <= 32'd0;
                    cnt_bytes_reg    <= 32'd0;
                    rd_ptr_reg       <= 32'd0;
                    ring_clear       <= 1'b1;
                    rc_clr           <= 1'b1;
                end
            end
        end
    end

    // READ MUX
    wire is_cfg_rd = (rd_offset >= R_CFG_SIZE) && (rd_offset <= R_CFG_RING_SZ) && (rd_offset[1:0] == 2'd0);
    wire [REC_W-1:0] head_rec = (records == 3'd0)   ? {REC_W{1'b0}} :
                                cancel_reg[pop_idx] ? cancel_rec : rec_rd_data;
    wire [15:0]      head_tag = (records != 3'd0) ? head_job[J_TAG +: 16] : 16'd0;
    wire [7:0]       head_gen = (records != 3'd0) ? head_job[J_GEN +: 8] : 8'd0;
    wire [1:0]       state_code = stopping_reg ? ST_ABORTING :
                                  enable_reg   ? ST_RUNNING  :
                                  flight       ? ST_DRAINING : ST_STOPPED;

    always @(*) begin
        rd_err  = 1'b0;
        rd_data = 32'd0;
        case (rd_offset)
            R_ENABLE:       rd_data = {31'd0, enable_reg};
            R_CMD:          rd_data = {28'd0, resetting_reg, stopping_reg, idr_req_reg, commit_pend};
            R_STATUS:       rd_data = {12'd0, stop_cause_reg, 1'b0, records, 1'b0, queued, 1'b0, held,
                                       idr_req_reg || idr_pend_reg, flight, state_code};
            R_PROGRESS:     rd_data = {{(32 - `GV_MBN_W){1'b0}}, progress};
            R_CFG_STATUS:   rd_data = {10'd0, gen_bad, commit_pend, cfg_result, active_gen, gen};
            R_JOB_SRC_Y_LO: rd_data = stg_src_y_reg[31:0];
            R_JOB_SRC_Y_HI: rd_data = {24'd0, stg_src_y_reg[39:32]};
            R_JOB_SRC_UV_LO: rd_data = stg_src_uv_reg[31:0];
            R_JOB_SRC_UV_HI: rd_data = {24'd0, stg_src_uv_reg[39:32]};
            R_JOB_SRC_STR:  rd_data = {16'd0, stg_src_str_reg};
            R_JOB_REC_Y_LO: rd_data = stg_rec_y_reg[31:0];
            R_JOB_REC_Y_HI: rd_data = {24'd0, stg_rec_y_reg[39:32]};
            R_JOB_REC_UV_LO: rd_data = stg_rec_uv_reg[31:0];
            R_JOB_REC_UV_HI: rd_data = {24'd0, stg_rec_uv_reg[39:32]};
            R_JOB_TAG:      rd_data = {16'd0, stg_tag_reg};
            R_JOB_PUSH:     rd_data = 32'd0;
            R_CPL_HEAD:     rd_data = {head_gen, 1'b0, (records != 3'd0), head_rec[K_IDR], head_rec[K_PFRAME],
                                       head_rec[K_STATUS +: 4], head_tag};
            R_CPL_BYTES:    rd_data = head_rec[K_BYTES +: 32];
            R_CPL_OFFSET:   rd_data = head_rec[K_OFFSET +: 32];
            R_CPL_INFO:     rd_data = {14'd0, head_rec[K_REF_REL], head_rec[K_OWN_REL], head_rec[K_OVER +: 8],
                                       2'd0, head_rec[K_AVG_QP +: 6]};
            R_CPL_REF_TAG:  rd_data = {16'd0, head_rec[K_REF_TAG +: 16]};
            R_CPL_POP:      rd_data = 32'd0;
            R_RING_RD:      rd_data = rd_ptr_reg;
            R_RING_WR:      rd_data = ring_wr_ptr;
            R_CNT_DONE:     rd_data = cnt_done_reg;
            R_CNT_OVERFLOW: rd_data = cnt_overflow_reg;
            R_CNT_ERROR:    rd_data = cnt_error_reg;
            R_CNT_BYTES:    rd_data = cnt_bytes_reg;
            R_REF:          rd_data = ref_valid_reg ? {15'd0, 1'b1, ref_tag_reg} : 32'd0;
            default: begin
                if (is_cfg_rd) begin
                    rd_data = cfg_rd_data;
                end else begin
                    rd_err = 1'b1;
                end
            end
        endcase
    end

endmodule
