// Stream configuration: shadow, commit checks, active ring and the next frame's descriptor
`include "gv_defs.vh"

module gv_ctrl_cfg #(
    parameter STREAM_ID = 0,
    parameter ACT_W     = 246
) (
    input  wire                       clk,
    input  wire                       rst_n,

    // REGISTER ACCESS
    input  wire                       cfg_wr,
    input  wire [7:0]                 wr_offset,
    input  wire [31:0]                wr_data,
    input  wire [3:0]                 wr_strb,
    input  wire [7:0]                 rd_offset,
    output wire [31:0]                cfg_rd_data,

    // COMMIT
    input  wire                       do_commit,
    input  wire                       do_push,
    input  wire                       stream_idle,
    input  wire                       finalize,
    input  wire                       resetting,
    output wire [7:0]                 gen,
    output wire [7:0]                 active_gen,
    output wire [3:0]                 result,
    output wire                       commit_pend,
    output wire                       gen_bad,
    output wire                       chk_ok,
    output wire                       push_new_cfg,

    // NEXT FRAME
    input  wire                       head_new_cfg,
    input  wire [7:0]                 head_gen,
    input  wire                       disp_take,
    output wire                       apply,
    output wire                       ring_changed,
    output wire                       seq_change,
    output wire [15:0]                idr_period,
    input  wire                       next_idr,
    input  wire                       next_p,
    input  wire [15:0]                next_fnum,
    input  wire [15:0]                idr_id,
    input  wire                       ref_valid,
    input  wire [`GV_ADDR_W-1:0]      ref_y,
    input  wire [`GV_ADDR_W-1:0]      ref_uv,
    input  wire [`GV_ADDR_W-1:0]      src_y,
    input  wire [`GV_ADDR_W-1:0]      src_uv,
    input  wire [15:0]                src_stride,
    input  wire [`GV_ADDR_W-1:0]      rec_y,
    input  wire [`GV_ADDR_W-1:0]      rec_uv,
    output wire [`GV_D_W-1:0]         desc_next,
    output wire [127:0]               rc_cfg,

    // ACTIVE CONFIGURATION WORD
    output wire                       act_valid,
    input  wire [ACT_W-1:0]           act_rd_data,
    output wire                       act_wr_en,
    output wire [ACT_W-1:0]           act_wr_data,

    // ACTIVE RING
    output wire [`GV_ADDR_W-1:0]      ring_base,
    output wire [31:0]                ring_size
);

    // REGISTER OFFSETS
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
    localparam ACT_CFG_W = C_RBASE;   // fields kept in the active word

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

    localparam [`GV_STREAM_W-1:0] SID = STREAM_ID;

    // CONFIGURATION
    reg  [CFG_W-1:0]     shadow_reg;
    reg  [7:0]           gen_reg;
    reg  [7:0]           active_gen_reg;
    reg  [3:0]           result_reg;
    reg                  commit_pend_reg;
    reg                  gen_bad_reg;
    reg                  commit_taken_reg;   // a job pushed since the pending COMMIT
    reg                  active_valid_reg;   // the active word has been written
    reg  [`GV_ADDR_W-1:0] ring_base_reg;
    reg  [31:0]          ring_size_reg;
    reg  [`GV_MBX_W-1:0] sh_wmb_reg;
    reg  [`GV_MBY_W-1:0] sh_hmb_reg;
    reg  [`GV_MBN_W-1:0] sh_nmb_reg;
    reg  [9:1]           chk_err_reg;
    reg  [3:0]           chk_result_reg;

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

    // SHADOW ACCESS
    wire [31:0] strb_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
    wire [31:0] cfg_old   = cfg_word(shadow_reg, wr_offset);
    wire [31:0] cfg_new   = (cfg_old & ~strb_mask) | (wr_data & strb_mask);

    assign cfg_rd_data = cfg_word(shadow_reg, rd_offset);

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
    wire        sh_ring_changed = (shadow_reg[C_RBASE +: 40] != ring_base_reg) ||
                                  (shadow_reg[C_RSIZE +: 32] != ring_size_reg);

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

    assign chk_ok       = (chk_result_reg == CHK_OK);
    assign gen          = gen_reg;
    assign active_gen   = active_gen_reg;
    assign result       = result_reg;
    assign commit_pend  = commit_pend_reg;
    assign gen_bad      = gen_bad_reg;
    assign ring_changed = sh_ring_changed;

    // ACTIVE WORD
    // The word is valid from the dispatch read until the dispatch ends. Before the first apply
    // nothing has written it, so zeros stand in for it and the RAM is not read.
    // The ring fields are left out because the active ring is held in ring_base_reg and ring_size_reg.
    // A copy in the word would never be read, and synthesis would drop the RAM tile that holds it.
    wire [ACT_W-1:0]     act_word   = active_valid_reg ? act_rd_data : {ACT_W{1'b0}};
    wire [ACT_CFG_W-1:0] active_cfg = act_word[ACT_CFG_W-1:0];
    wire [`GV_MBX_W-1:0] act_wmb    = act_word[ACT_CFG_W +: `GV_MBX_W];
    wire [`GV_MBY_W-1:0] act_hmb    = act_word[ACT_CFG_W + `GV_MBX_W +: `GV_MBY_W];
    wire [`GV_MBN_W-1:0] act_nmb    = act_word[ACT_CFG_W + `GV_MBX_W + `GV_MBY_W +: `GV_MBN_W];

    assign act_valid   = active_valid_reg;
    assign act_wr_en   = disp_take && apply;
    assign act_wr_data = {sh_nmb_reg, sh_hmb_reg, sh_wmb_reg, shadow_reg[ACT_CFG_W-1:0]};

    // CONFIGURATION OF THE NEXT FRAME
    wire [ACT_CFG_W-1:0] use_cfg = apply ? shadow_reg[ACT_CFG_W-1:0] : active_cfg;
    wire [`GV_MBX_W-1:0] use_wmb = apply ? sh_wmb_reg : act_wmb;
    wire [`GV_MBY_W-1:0] use_hmb = apply ? sh_hmb_reg : act_hmb;
    wire [`GV_MBN_W-1:0] use_nmb = apply ? sh_nmb_reg : act_nmb;
    wire [5:0]       use_wmb4   = {1'b0, use_wmb[6:2]} + {5'd0, |use_wmb[1:0]};
    wire [15:0]      use_stride = {4'd0, use_wmb4, 6'd0};

    assign apply      = head_new_cfg && commit_pend_reg;
    assign seq_change = apply && ((shadow_reg[C_WIDTH +: 11] != active_cfg[C_WIDTH +: 11]) ||
                                  (shadow_reg[C_HEIGHT +: 11] != active_cfg[C_HEIGHT +: 11]) ||
                                  (shadow_reg[C_LEVEL +: 8] != active_cfg[C_LEVEL +: 8]) ||
                                  (shadow_reg[C_CQP +: 5] != active_cfg[C_CQP +: 5]));
    assign idr_period = use_cfg[C_IDRP +: 16];

    // Only the first job pushed after a COMMIT carries the apply flag. A later job of the
    // same generation could otherwise be dispatched after the next COMMIT and take its shadow.
    assign push_new_cfg = commit_pend_reg && !commit_taken_reg;

    // DESCRIPTOR WITHOUT QP AND TARGET
    reg [`GV_D_W-1:0] desc_build;

    always @(*) begin
        desc_build = {`GV_D_W{1'b0}};
        desc_build[`GV_D_STREAM_LSB +: `GV_STREAM_W]  = SID;
        desc_build[`GV_D_IDR]                         = next_idr;
        desc_build[`GV_D_PFRAME]                      = next_p;
        desc_build[`GV_D_FRAME_NUM_LSB +: 16]         = next_fnum;
        desc_build[`GV_D_IDR_ID_LSB +: 16]            = idr_id;
        desc_build[`GV_D_WIDTH_LSB +: 11]             = use_cfg[C_WIDTH +: 11];
        desc_build[`GV_D_HEIGHT_LSB +: 11]            = use_cfg[C_HEIGHT +: 11];
        desc_build[`GV_D_WMB_LSB +: `GV_MBX_W]        = use_wmb;
        desc_build[`GV_D_HMB_LSB +: `GV_MBY_W]        = use_hmb;
        desc_build[`GV_D_NMB_LSB +: `GV_MBN_W]        = use_nmb;
        desc_build[`GV_D_SRC_Y_LSB +: `GV_ADDR_W]     = src_y;
        desc_build[`GV_D_SRC_UV_LSB +: `GV_ADDR_W]    = src_uv;
        desc_build[`GV_D_SRC_STR_LSB +: 16]           = src_stride;
        desc_build[`GV_D_REF_Y_LSB +: `GV_ADDR_W]     = ref_valid ? ref_y : {`GV_ADDR_W{1'b0}};
        desc_build[`GV_D_REF_UV_LSB +: `GV_ADDR_W]    = ref_valid ? ref_uv : {`GV_ADDR_W{1'b0}};
        desc_build[`GV_D_REC_Y_LSB +: `GV_ADDR_W]     = rec_y;
        desc_build[`GV_D_REC_UV_LSB +: `GV_ADDR_W]    = rec_uv;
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
        desc_build[`GV_D_GEN_LSB +: 8]                = head_gen;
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

    assign ring_base = ring_base_reg;
    assign ring_size = ring_size_reg;

    // SHADOW, ACTIVE AND COMMIT STATE
    always @(posedge clk) begin
        if (!rst_n) begin
            shadow_reg       <= {CFG_W{1'b0}};
            ring_base_reg    <= {`GV_ADDR_W{1'b0}};
            ring_size_reg    <= 32'd0;
            gen_reg          <= 8'd0;
            active_gen_reg   <= 8'd0;
            result_reg       <= 4'd0;
            commit_pend_reg  <= 1'b0;
            commit_taken_reg <= 1'b0;
            gen_bad_reg      <= 1'b1;
            active_valid_reg <= 1'b0;
        end else begin
            if (cfg_wr) begin
                shadow_reg <= cfg_put(shadow_reg, wr_offset, cfg_new);
            end

            if (do_push && commit_pend_reg) begin
                commit_taken_reg <= 1'b1;
            end

            if (do_commit) begin
                gen_reg    <= gen_reg + 8'd1;
                result_reg <= chk_result_reg;
                if (chk_result_reg == CHK_OK) begin
                    commit_pend_reg  <= 1'b1;
                    commit_taken_reg <= 1'b0;
                    gen_bad_reg      <= 1'b0;
                end else begin
                    gen_bad_reg <= 1'b1;
                end
            end

            if (disp_take && apply) begin
                ring_base_reg    <= shadow_reg[C_RBASE +: 40];
                ring_size_reg    <= shadow_reg[C_RSIZE +: 32];
                active_gen_reg   <= head_gen;
                active_valid_reg <= 1'b1;
                commit_pend_reg  <= 1'b0;
            end

            // The job flagged to apply a pending COMMIT may be cancelled at a stop, so the next push takes the flag.
            if (finalize) begin
                commit_taken_reg <= 1'b0;
                if (resetting) begin
                    commit_pend_reg <= 1'b0;
                    gen_reg         <= active_gen_reg;
                    gen_bad_reg     <= !active_valid_reg;
                end
            end
        end
    end

endmodule
