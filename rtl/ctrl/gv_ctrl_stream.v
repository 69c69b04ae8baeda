// One stream context: registers, shadow and active configuration, job slots and records
`include "gv_defs.vh"

module gv_ctrl_stream #(
    parameter STREAM_ID    = 0,
    parameter INTER_ENABLE = 1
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
    localparam [7:0] R_CFG_SEQ      = 8'h24;
    localparam [7:0] R_CFG_DBF      = 8'h28;
    localparam [7:0] R_CFG_RC       = 8'h2C;
    localparam [7:0] R_CFG_RC_LIMIT = 8'h30;
    localparam [7:0] R_CFG_TARGET   = 8'h34;
    localparam [7:0] R_CFG_BUCKET   = 8'h38;
    localparam [7:0] R_CFG_FULLNESS = 8'h3C;
    localparam [7:0] R_CFG_SLICE    = 8'h40;
    localparam [7:0] R_CFG_SKIP     = 8'h44;
    localparam [7:0] R_CFG_IDR_PER  = 8'h48;
    localparam [7:0] R_CFG_RING_LO  = 8'h4C;
    localparam [7:0] R_CFG_RING_HI  = 8'h50;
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

    // CONFIGURATION VECTOR FIELDS
    localparam C_WIDTH   = 0;     // 11
    localparam C_HEIGHT  = 11;    // 11
    localparam C_LEVEL   = 22;    // 8
    localparam C_CQP     = 30;    // 5
    localparam C_IDC     = 35;    // 2
    localparam C_ALPHA   = 37;    // 4
    localparam C_BETA    = 41;    // 4
    localparam C_CBR     = 45;
    localparam C_MBRC    = 46;
    localparam C_QP      = 47;    // 6
    localparam C_QP_MIN  = 53;    // 6
    localparam C_QP_MAX  = 59;    // 6
    localparam C_IOFS    = 65;    // 6
    localparam C_DQP     = 71;    // 3
    localparam C_TARGET  = 74;    // 24
    localparam C_BUCKET  = 98;    // 32
    localparam C_FULL    = 130;   // 32
    localparam C_SLICE   = 162;   // 16
    localparam C_EPRES   = 178;   // 8
    localparam C_SKIP    = 186;   // 16
    localparam C_IDRP    = 202;   // 16
    localparam C_RBASE   = 218;   // 40
    localparam C_RSIZE   = 258;   // 32
    localparam CFG_W     = 290;

    // CHECK RESULTS
    localparam [3:0] CHK_OK        = 4'd0;
    localparam [3:0] CHK_SIZE      = 4'd1;
    localparam [3:0] CHK_LEVEL     = 4'd2;
    localparam [3:0] CHK_QP        = 4'd3;
    localparam [3:0] CHK_RC        = 4'd4;
    localparam [3:0] CHK_DBF       = 4'd5;
    localparam [3:0] CHK_CQP       = 4'd6;
    localparam [3:0] CHK_SLICE     = 4'd7;
    localparam [3:0] CHK_RING      = 4'd8;
    localparam [3:0] CHK_RING_BUSY = 4'd9;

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
    localparam JOB_W     = 202;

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
    localparam REC_W     = 102;

    localparam [`GV_STREAM_W-1:0] SID = STREAM_ID;

    integer i;

    // CONTROL STATE
    reg                  enable_reg;
    reg                  stopping_reg;
    reg                  resetting_reg;
    reg  [3:0]           stop_cause_reg;
    reg                  stop_ref_pend_reg;
    reg  [15:0]          stop_ref_tag_reg;

    // CONFIGURATION
    reg  [CFG_W-1:0]     shadow_reg;
    reg  [CFG_W-1:0]     active_reg;
    reg  [7:0]           gen_reg;
    reg  [7:0]           active_gen_reg;
    reg  [3:0]           result_reg;
    reg                  commit_pend_reg;
    reg                  commit_taken_reg;   // a job pushed since the pending COMMIT
    reg                  gen_bad_reg;
    reg                  active_valid_reg;
    reg  [`GV_MBX_W-1:0] sh_wmb_reg;
    reg  [`GV_MBY_W-1:0] sh_hmb_reg;
    reg  [`GV_MBN_W-1:0] sh_nmb_reg;
    reg  [`GV_MBX_W-1:0] act_wmb_reg;
    reg  [`GV_MBY_W-1:0] act_hmb_reg;
    reg  [`GV_MBN_W-1:0] act_nmb_reg;
    reg  [9:1]           chk_err_reg;
    reg  [3:0]           chk_result_reg;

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

    // JOBS AND RECORDS
    reg  [JOB_W-1:0]     job_mem [0:3];
    reg  [REC_W-1:0]     rec_mem [0:3];
    reg  [2:0]           push_ptr_reg;
    reg  [2:0]           disp_ptr_reg;
    reg  [2:0]           cpl_ptr_reg;
    reg  [2:0]           pop_ptr_reg;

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
    wire [1:0] disp_idx = disp_ptr_reg[1:0];
    wire [1:0] cpl_idx  = cpl_ptr_reg[1:0];
    wire [1:0] pop_idx  = pop_ptr_reg[1:0];
    wire [1:0] push_idx = push_ptr_reg[1:0];

    wire [JOB_W-1:0] head_job   = job_mem[disp_idx];
    wire [REC_W-1:0] pop_rec    = rec_mem[pop_idx];

    assign in_flight   = flight;
    assign flight_slot = flight_slot_reg;
    assign stopping    = stopping_reg;
    assign elig        = enable_reg && !stopping_reg && !flight && (queued != 3'd0);
    assign job_bad     = head_job[J_BAD];

    // CONFIGURATION WORD VIEW
    function [31:0] cfg_word;
        input [CFG_W-1:0] cfg;
        input [7:0]       offset;
        begin
            cfg_word = 32'd0;
            case (offset)
                R_CFG_SIZE:     cfg_word = {5'd0, cfg[C_HEIGHT +: 11], 5'd0, cfg[C_WIDTH +: 11]};
                R_CFG_SEQ:      cfg_word = {19'd0, cfg[C_CQP +: 5], cfg[C_LEVEL +: 8]};
                R_CFG_DBF:      cfg_word = {20'd0, cfg[C_BETA +: 4], cfg[C_ALPHA +: 4], 2'd0, cfg[C_IDC +: 2]};
                R_CFG_RC:       cfg_word = {2'd0, cfg[C_QP_MAX +: 6], 2'd0, cfg[C_QP_MIN +: 6], 2'd0, cfg[C_QP +: 6],
                                            6'd0, cfg[C_MBRC], cfg[C_CBR]};
                R_CFG_RC_LIMIT: cfg_word = {21'd0, cfg[C_DQP +: 3], 2'd0, cfg[C_IOFS +: 6]};
                R_CFG_TARGET:   cfg_word = {8'd0, cfg[C_TARGET +: 24]};
                R_CFG_BUCKET:   cfg_word = cfg[C_BUCKET +: 32];
                R_CFG_FULLNESS: cfg_word = cfg[C_FULL +: 32];
                R_CFG_SLICE:    cfg_word = {8'd0, cfg[C_EPRES +: 8], cfg[C_SLICE +: 16]};
                R_CFG_SKIP:     cfg_word = {16'd0, cfg[C_SKIP +: 16]};
                R_CFG_IDR_PER:  cfg_word = {16'd0, cfg[C_IDRP +: 16]};
                R_CFG_RING_LO:  cfg_word = cfg[C_RBASE +: 32];
                R_CFG_RING_HI:  cfg_word = {24'd0, cfg[C_RBASE + 32 +: 8]};
                R_CFG_RING_SZ:  cfg_word = cfg[C_RSIZE +: 32];
                default:        cfg_word = 32'd0;
            endcase
        end
    endfunction

    function [CFG_W-1:0] cfg_put;
        input [CFG_W-1:0] cfg;
        input [7:0]       offset;
        input [31:0]      word;
        begin
            cfg_put = cfg;
            case (offset)
                R_CFG_SIZE: begin
                    cfg_put[C_WIDTH +: 11]  = word[10:0];
                    cfg_put[C_HEIGHT +: 11] = word[26:16];
                end
                R_CFG_SEQ: begin
                    cfg_put[C_LEVEL +: 8] = word[7:0];
                    cfg_put[C_CQP +: 5]   = word[12:8];
                end
                R_CFG_DBF: begin
                    cfg_put[C_IDC +: 2]   = word[1:0];
                    cfg_put[C_ALPHA +: 4] = word[7:4];
                    cfg_put[C_BETA +: 4]  = word[11:8];
                end
                R_CFG_RC: begin
                    cfg_put[C_CBR]         = word[0];
                    cfg_put[C_MBRC]        = word[1];
                    cfg_put[C_QP +: 6]     = word[13:8];
                    cfg_put[C_QP_MIN +: 6] = word[21:16];
                    cfg_put[C_QP_MAX +: 6] = word[29:24];
                end
                R_CFG_RC_LIMIT: begin
                    cfg_put[C_IOFS +: 6] = word[5:0];
                    cfg_put[C_DQP +: 3]  = word[10:8];
                end
                R_CFG_TARGET:   cfg_put[C_TARGET +: 24] = word[23:0];
                R_CFG_BUCKET:   cfg_put[C_BUCKET +: 32] = word;
                R_CFG_FULLNESS: cfg_put[C_FULL +: 32]   = word;
                R_CFG_SLICE: begin
                    cfg_put[C_SLICE +: 16] = word[15:0];
                    cfg_put[C_EPRES +: 8]  = word[23:16];
                end
                R_CFG_SKIP:     cfg_put[C_SKIP +: 16]       = word[15:0];
                R_CFG_IDR_PER:  cfg_put[C_IDRP +: 16]       = word[15:0];
                R_CFG_RING_LO:  cfg_put[C_RBASE +: 32]      = word;
                R_CFG_RING_HI:  cfg_put[C_RBASE + 32 +: 8]  = word[7:0];
                R_CFG_RING_SZ:  cfg_put[C_RSIZE +: 32]      = word;
                default:        cfg_put = cfg;
            endcase
        end
    endfunction

    function level_ok;
        input [7:0] level;
        begin
            case (level)
                8'd10, 8'd11, 8'd12, 8'd13, 8'd20, 8'd21, 8'd22, 8'd30,
                8'd31, 8'd32, 8'd40, 8'd41, 8'd42, 8'd50, 8'd51, 8'd52: level_ok = 1'b1;
                default: level_ok = 1'b0;
            endcase
        end
    endfunction

    // Signed range test on a narrow two's complement field
    function in_range6;
        input [4:0] value;
        input [4:0] limit;
        begin
            if (value[4]) begin
                in_range6 = ((~value + 5'd1) <= limit);
            end else begin
                in_range6 = (value <= limit);
            end
        end
    endfunction

    // DERIVED SIZES OF THE SHADOW
    wire [10:0] sh_width  = shadow_reg[C_WIDTH +: 11];
    wire [10:0] sh_height = shadow_reg[C_HEIGHT +: 11];

    always @(posedge clk) begin
        sh_wmb_reg <= sh_width[10:4] + {6'd0, |sh_width[3:0]};
        sh_hmb_reg <= sh_height[10:4] + {6'd0, |sh_height[3:0]};
        sh_nmb_reg <= sh_wmb_reg * sh_hmb_reg;
    end

    // CONFIGURATION CHECKS
    wire [5:0]  sh_qp     = shadow_reg[C_QP +: 6];
    wire [5:0]  sh_qp_min = shadow_reg[C_QP_MIN +: 6];
    wire [5:0]  sh_qp_max = shadow_reg[C_QP_MAX +: 6];
    wire [3:0]  sh_alpha  = shadow_reg[C_ALPHA +: 4];
    wire [3:0]  sh_beta   = shadow_reg[C_BETA +: 4];
    wire [4:0]  sh_cqp    = shadow_reg[C_CQP +: 5];
    wire [16:0] sh_slice_floor = {9'd0, shadow_reg[C_EPRES +: 8]} + 17'd64;
    wire        sh_ring_changed = (shadow_reg[C_RBASE +: 40] != active_reg[C_RBASE +: 40]) ||
                                  (shadow_reg[C_RSIZE +: 32] != active_reg[C_RSIZE +: 32]);
    wire        stream_idle = !enable_reg && !stopping_reg && (held == 3'd0);

    always @(posedge clk) begin
        if (!rst_n) begin
            chk_err_reg    <= 9'd0;
            chk_result_reg <= CHK_OK;
        end else begin
            chk_err_reg[CHK_SIZE] <= (sh_width < 11'd16) || (sh_width > 11'd1920) || sh_width[0] ||
                                     (sh_height < 11'd16) || (sh_height > 11'd1920) || sh_height[0] ||
                                     (sh_nmb_reg > `GV_MAX_FRAME_MBS);
            chk_err_reg[CHK_LEVEL] <= !level_ok(shadow_reg[C_LEVEL +: 8]);
            chk_err_reg[CHK_QP] <= (sh_qp > 6'd51) || (sh_qp_min > 6'd51) || (sh_qp_max > 6'd51) ||
                                   (sh_qp_min > sh_qp_max);
            chk_err_reg[CHK_RC] <= shadow_reg[C_CBR] &&
                                   ((shadow_reg[C_TARGET +: 24] == 24'd0) ||
                                    (shadow_reg[C_BUCKET +: 32] == 32'd0) ||
                                    (shadow_reg[C_FULL +: 32] > shadow_reg[C_BUCKET +: 32]));
            chk_err_reg[CHK_DBF] <= (shadow_reg[C_IDC +: 2] == 2'd3) ||
                                    !in_range6({sh_alpha[3], sh_alpha}, 5'd6) ||
                                    !in_range6({sh_beta[3], sh_beta}, 5'd6);
            chk_err_reg[CHK_CQP] <= !in_range6(sh_cqp, 5'd12);
            chk_err_reg[CHK_SLICE] <= (shadow_reg[C_SLICE +: 16] != 16'd0) &&
                                      ({1'b0, shadow_reg[C_SLICE +: 16]} < sh_slice_floor);
            chk_err_reg[CHK_RING] <= (shadow_reg[C_RBASE +: 6] != 6'd0) ||
                                     (shadow_reg[C_RSIZE +: 6] != 6'd0) ||
                                     (shadow_reg[C_RSIZE +: 32] == 32'd0);
            chk_err_reg[CHK_RING_BUSY] <= sh_ring_changed && !stream_idle;

            if (chk_err_reg[CHK_SIZE]) begin
                chk_result_reg <= CHK_SIZE;
            end else if (chk_err_reg[CHK_LEVEL]) begin
                chk_result_reg <= CHK_LEVEL;
            end else if (chk_err_reg[CHK_QP]) begin
                chk_result_reg <= CHK_QP;
            end else if (chk_err_reg[CHK_RC]) begin
                chk_result_reg <= CHK_RC;
            end else if (chk_err_reg[CHK_DBF]) begin
                chk_result_reg <= CHK_DBF;
            end else if (chk_err_reg[CHK_CQP]) begin
                chk_result_reg <= CHK_CQP;
            end else if (chk_err_reg[CHK_SLICE]) begin
                chk_result_reg <= CHK_SLICE;
            end else if (chk_err_reg[CHK_RING]) begin
                chk_result_reg <= CHK_RING;
            end else if (chk_err_reg[CHK_RING_BUSY]) begin
                chk_result_reg <= CHK_RING_BUSY;
            end else begin
                chk_result_reg <= CHK_OK;
            end
        end
    end

    // CONFIGURATION OF THE NEXT FRAME
    wire             apply   = head_job[J_NEWCFG] && commit_pend_reg;
    wire [CFG_W-1:0] use_cfg = apply ? shadow_reg : active_reg;
    wire [`GV_MBX_W-1:0] use_wmb = apply ? sh_wmb_reg : act_wmb_reg;
    wire [`GV_MBY_W-1:0] use_hmb = apply ? sh_hmb_reg : act_hmb_reg;
    wire [`GV_MBN_W-1:0] use_nmb = apply ? sh_nmb_reg : act_nmb_reg;
    wire [5:0]       use_wmb4   = {1'b0, use_wmb[6:2]} + {5'd0, |use_wmb[1:0]};
    wire [15:0]      use_stride = {4'd0, use_wmb4, 6'd0};

    wire seq_change = apply && ((shadow_reg[C_WIDTH +: 11] != active_reg[C_WIDTH +: 11]) ||
                                (shadow_reg[C_HEIGHT +: 11] != active_reg[C_HEIGHT +: 11]) ||
                                (shadow_reg[C_LEVEL +: 8] != active_reg[C_LEVEL +: 8]) ||
                                (shadow_reg[C_CQP +: 5] != active_reg[C_CQP +: 5]));
    wire period_due = (use_cfg[C_IDRP +: 16] != 16'd0) && (gop_count_reg >= use_cfg[C_IDRP +: 16]);
    wire next_idr   = idr_req_reg || idr_pend_reg || !ref_valid_reg || seq_change || period_due;
    wire next_p     = (INTER_ENABLE != 0) && !next_idr;
    wire [15:0] next_fnum = next_idr ? 16'd0 : frame_num_reg;

    // DESCRIPTOR WITHOUT QP AND TARGET
    reg [`GV_D_W-1:0] desc_build;

    always @(*) begin
        desc_build = {`GV_D_W{1'b0}};
        desc_build[`GV_D_STREAM_LSB +: `GV_STREAM_W]  = SID;
        desc_build[`GV_D_IDR]                         = next_idr;
        desc_build[`GV_D_PFRAME]                      = next_p;
        desc_build[`GV_D_FRAME_NUM_LSB +: 16]         = next_fnum;
        desc_build[`GV_D_IDR_ID_LSB +: 16]            = idr_id_reg;
        desc_build[`GV_D_WIDTH_LSB +: 11]             = use_cfg[C_WIDTH +: 11];
        desc_build[`GV_D_HEIGHT_LSB +: 11]            = use_cfg[C_HEIGHT +: 11];
        desc_build[`GV_D_WMB_LSB +: `GV_MBX_W]        = use_wmb;
        desc_build[`GV_D_HMB_LSB +: `GV_MBY_W]        = use_hmb;
        desc_build[`GV_D_NMB_LSB +: `GV_MBN_W]        = use_nmb;
        desc_build[`GV_D_SRC_Y_LSB +: `GV_ADDR_W]     = head_job[J_SRC_Y +: 40];
        desc_build[`GV_D_SRC_UV_LSB +: `GV_ADDR_W]    = head_job[J_SRC_UV +: 40];
        desc_build[`GV_D_SRC_STR_LSB +: 16]           = head_job[J_SRC_STR +: 16];
        desc_build[`GV_D_REF_Y_LSB +: `GV_ADDR_W]     = ref_valid_reg ? ref_y_reg : {`GV_ADDR_W{1'b0}};
        desc_build[`GV_D_REF_UV_LSB +: `GV_ADDR_W]    = ref_valid_reg ? ref_uv_reg : {`GV_ADDR_W{1'b0}};
        desc_build[`GV_D_REC_Y_LSB +: `GV_ADDR_W]     = head_job[J_REC_Y +: 40];
        desc_build[`GV_D_REC_UV_LSB +: `GV_ADDR_W]    = head_job[J_REC_UV +: 40];
        desc_build[`GV_D_REC_STR_LSB +: 16]           = use_stride;
        desc_build[`GV_D_LEVEL_LSB +: 8]              = use_cfg[C_LEVEL +: 8];
        desc_build[`GV_D_SLICE_MAX_LSB +: 16]         = use_cfg[C_SLICE +: 16];
        desc_build[`GV_D_EP_RES_LSB +: 8]             = use_cfg[C_EPRES +: 8];
        desc_build[`GV_D_SKIP_THR_LSB +: 16]          = use_cfg[C_SKIP +: 16];
        desc_build[`GV_D_DBF_IDC_LSB +: 2]            = use_cfg[C_IDC +: 2];
        desc_build[`GV_D_DBF_ALPHA_LSB +: 4]          = use_cfg[C_ALPHA +: 4];
        desc_build[`GV_D_DBF_BETA_LSB +: 4]           = use_cfg[C_BETA +: 4];
        desc_build[`GV_D_CQP_OFS_LSB +: 5]            = use_cfg[C_CQP +: 5];
        desc_build[`GV_D_MB_RC]                       = use_cfg[C_MBRC] && use_cfg[C_CBR];
        desc_build[`GV_D_QP_MIN_LSB +: 6]             = use_cfg[C_QP_MIN +: 6];
        desc_build[`GV_D_QP_MAX_LSB +: 6]             = use_cfg[C_QP_MAX +: 6];
        desc_build[`GV_D_DQP_MAX_LSB +: 3]            = use_cfg[C_DQP +: 3];
        desc_build[`GV_D_GEN_LSB +: 8]                = head_job[J_GEN +: 8];
    end

    assign desc_next = desc_build;

    // Rate-control request layout, also given in the algorithms note
    assign rc_cfg = {8'd0,
                     use_cfg[C_FULL +: 32],
                     use_cfg[C_BUCKET +: 32],
                     use_cfg[C_TARGET +: 24],
                     3'd0,
                     use_cfg[C_DQP +: 3],
                     use_cfg[C_MBRC],
                     use_cfg[C_CBR],
                     use_cfg[C_IOFS +: 6],
                     use_cfg[C_QP_MAX +: 6],
                     use_cfg[C_QP_MIN +: 6],
                     use_cfg[C_QP +: 6]};

    assign ring_base   = active_reg[C_RBASE +: 40];
    assign ring_size   = active_reg[C_RSIZE +: 32];
    assign ring_rd_ptr = rd_ptr_reg;

    // WRITE DECODE
    wire [31:0] strb_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
    wire [31:0] wr_bits   = wr_data & strb_mask;
    wire [31:0] cfg_old   = cfg_word(shadow_reg, wr_offset);
    wire [31:0] cfg_new   = (cfg_old & ~strb_mask) | wr_bits;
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
            R_CMD:          wr_err = !cmd_reset && !cmd_abort && cmd_commit && commit_pend_reg;
            R_JOB_SRC_Y_LO, R_JOB_SRC_Y_HI, R_JOB_SRC_UV_LO, R_JOB_SRC_UV_HI, R_JOB_SRC_STR,
            R_JOB_REC_Y_LO, R_JOB_REC_Y_HI, R_JOB_REC_UV_LO, R_JOB_REC_UV_HI, R_JOB_TAG:
                            wr_err = 1'b0;
            R_JOB_PUSH:     wr_err = !push_ok;
            R_CPL_POP:      wr_err = (records == 3'd0);
            R_RING_RD:      wr_err = (rd_ptr_merge >= active_reg[C_RSIZE +: 32]);
            default: begin
                if (is_cfg && (wr_offset[1:0] == 2'd0)) begin
                    wr_err = commit_pend_reg;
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

    // REJECTED JOB RECORD
    wire [REC_W-1:0] reject_rec = {{(REC_W - K_OWN_REL - 1){1'b0}}, 1'b1, {(K_OWN_REL - 4){1'b0}}, `GV_ST_CONFIG_ERROR};

    // CONTEXT UPDATE
    always @(posedge clk) begin
        if (!rst_n) begin
            enable_reg        <= 1'b0;
            stopping_reg      <= 1'b0;
            resetting_reg     <= 1'b0;
            stop_cause_reg    <= 4'd0;
            stop_ref_pend_reg <= 1'b0;
            stop_ref_tag_reg  <= 16'd0;
            shadow_reg        <= {CFG_W{1'b0}};
            active_reg        <= {CFG_W{1'b0}};
            gen_reg           <= 8'd0;
            active_gen_reg    <= 8'd0;
            result_reg        <= 4'd0;
            commit_pend_reg   <= 1'b0;
            commit_taken_reg  <= 1'b0;
            gen_bad_reg       <= 1'b1;
            active_valid_reg  <= 1'b0;
            act_wmb_reg       <= {`GV_MBX_W{1'b0}};
            act_hmb_reg       <= {`GV_MBY_W{1'b0}};
            act_nmb_reg       <= {`GV_MBN_W{1'b0}};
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
            if (do_wr && (wr_offset == R_ENABLE)) begin
                enable_reg <= wr_bits[0];
            end
            if (do_cfg_wr) begin
                shadow_reg <= cfg_put(shadow_reg, wr_offset, cfg_new);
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
            // Only the first job pushed after a COMMIT carries the apply flag. A later job of the
            // same generation could otherwise be dispatched after the next COMMIT and take its shadow.
            if (do_push) begin
                job_mem[push_idx] <= {commit_pend_reg && !commit_taken_reg, gen_bad_reg, gen_reg, stg_tag_reg,
                                      stg_rec_uv_reg, stg_rec_y_reg, stg_src_str_reg,
                                      stg_src_uv_reg, stg_src_y_reg};
                push_ptr_reg <= push_ptr_reg + 3'd1;
                if (commit_pend_reg) begin
                    commit_taken_reg <= 1'b1;
                end
            end
            if (do_pop) begin
                pop_ptr_reg <= pop_ptr_reg + 3'd1;
            end

            // commit and force IDR
            if (do_commit) begin
                gen_reg    <= gen_reg + 8'd1;
                result_reg <= chk_result_reg;
                if (chk_result_reg == CHK_OK) begin
                    commit_pend_reg  <= 1'b1;
                    commit_taken_reg <= 1'b0;
                    gen_bad_reg      <= 1'b0;
                end else begin
                    gen_bad_reg <= 1'b1;
                    evt_err     <= 1'b1;
                end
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
                if (apply) begin
                    active_reg       <= shadow_reg;
                    act_wmb_reg      <= sh_wmb_reg;
                    act_hmb_reg      <= sh_hmb_reg;
                    act_nmb_reg      <= sh_nmb_reg;
                    active_gen_reg   <= head_job[J_GEN +: 8];
                    active_valid_reg <= 1'b1;
                    commit_pend_reg  <= 1'b0;
                    if (sh_ring_changed) begin
                        ring_clear <= 1'b1;
                        rd_ptr_reg <= 32'd0;
                    end
                end
            end
            if (disp_reject) begin
                rec_mem[disp_idx] <= reject_rec;
                disp_ptr_reg      <= disp_ptr_reg + 3'd1;
                cpl_ptr_reg       <= cpl_ptr_reg + 3'd1;
                evt_cpl           <= 1'b1;
            end

            // completion of the frame in flight
            if (cpl_en) begin
                rec_mem[cpl_idx] <= cpl_rec;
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
                        ref_y_reg     <= job_mem[cpl_idx][J_REC_Y +: 40];
                        ref_uv_reg    <= job_mem[cpl_idx][J_REC_UV +: 40];
                        ref_tag_reg   <= job_mem[cpl_idx][J_TAG +: 16];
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
                for (i = 0; i < 4; i = i + 1) begin
                    if (i[2:0] < queued) begin
                        rec_mem[disp_idx + i[1:0]] <= {(i == 0) ? stop_ref_tag_reg : 16'd0,
                                                       (i == 0) && stop_ref_pend_reg,
                                                       1'b1,
                                                       {(K_OWN_REL - 4){1'b0}},
                                                       `GV_ST_CANCELLED};
                    end
                end
                if (queued != 3'd0) begin
                    evt_cpl <= 1'b1;
                end
                disp_ptr_reg      <= push_ptr_reg;
                cpl_ptr_reg       <= push_ptr_reg;
                stopping_reg      <= 1'b0;
                // The job flagged to apply a pending COMMIT may be cancelled here, so the next push takes the flag.
                commit_taken_reg  <= 1'b0;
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
                    commit_pend_reg  <= 1'b0;
                    gen_reg          <= active_gen_reg;
                    gen_bad_reg      <= !active_valid_reg;
                end
            end
        end
    end

    // READ MUX
    wire is_cfg_rd = (rd_offset >= R_CFG_SIZE) && (rd_offset <= R_CFG_RING_SZ) && (rd_offset[1:0] == 2'd0);
    wire [REC_W-1:0] head_rec = (records != 3'd0) ? pop_rec : {REC_W{1'b0}};
    wire [15:0]      head_tag = (records != 3'd0) ? job_mem[pop_idx][J_TAG +: 16] : 16'd0;
    wire [7:0]       head_gen = (records != 3'd0) ? job_mem[pop_idx][J_GEN +: 8] : 8'd0;
    wire [1:0]       state_code = stopping_reg ? ST_ABORTING :
                                  enable_reg   ? ST_RUNNING  :
                                  flight       ? ST_DRAINING : ST_STOPPED;

    always @(*) begin
        rd_err  = 1'b0;
        rd_data = 32'd0;
        case (rd_offset)
            R_ENABLE:       rd_data = {31'd0, enable_reg};
            R_CMD:          rd_data = {28'd0, resetting_reg, stopping_reg, idr_req_reg, commit_pend_reg};
            R_STATUS:       rd_data = {12'd0, stop_cause_reg, 1'b0, records, 1'b0, queued, 1'b0, held,
                                       idr_req_reg || idr_pend_reg, flight, state_code};
            R_PROGRESS:     rd_data = {{(32 - `GV_MBN_W){1'b0}}, progress};
            R_CFG_STATUS:   rd_data = {10'd0, gen_bad_reg, commit_pend_reg, result_reg, active_gen_reg, gen_reg};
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
                    rd_data = cfg_word(shadow_reg, rd_offset);
                end else begin
                    rd_err = 1'b1;
                end
            end
        endcase
    end

endmodule
