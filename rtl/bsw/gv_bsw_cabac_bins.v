// CABAC binarizer: one macroblock record into coder entries in syntax order
`include "gv_defs.vh"

module gv_bsw_cabac_bins (
    input  wire                  clk,
    input  wire                  rst_n,

    input  wire                  in_valid,
    output wire                  in_ready,
    input  wire [`GV_R_W-1:0]    in_hdr,
    input  wire                  in_buf,
    input  wire [6:0]            in_mb_x,
    input  wire [6:0]            width_mbs,
    input  wire                  p_slice,
    input  wire [5:0]            slice_qp,
    input  wire [1:0]            cabac_init_idc,

    output wire                  lvl_rd_en,
    output wire                  lvl_rd_buf,
    output wire [`GV_BLK_W-1:0]  lvl_rd_blk,
    input  wire [255:0]          lvl_rd_data,
    output reg                   in_release,

    output reg                   m_valid,
    input  wire                  m_ready,
    output reg  [2:0]            m_kind,
    output reg  [8:0]            m_ctx,
    output reg  [26:0]           m_ctx_rest,
    output reg  [15:0]           m_bins,
    output reg  [3:0]            m_count,
    output reg  [15:0]           m_tail,
    output reg  [4:0]            m_tail_count,
    output reg  [5:0]            m_qp,
    output reg  [1:0]            m_table,
    output reg  [3:0]            m_class,     // signature class of the entry's bins
    output reg                   m_last,      // end_of_slice_flag, the macroblock's last entry

    output reg                   mb_done,
    output reg  [11:0]           mb_w,        // writer cycles of the macroblock by the bin bound
    output wire                  sig_valid,
    output wire [383:0]          sig_flat,    // CRC-32 per class, class 0 lowest
    output wire [467:0]          count_flat   // context, bypass, terminate bins per class, 13 bits each
);

    localparam [2:0] KIND_CTX    = 3'd0;
    localparam [2:0] KIND_BYPASS = 3'd1;
    localparam [2:0] KIND_TERM   = 3'd2;
    localparam [2:0] KIND_START  = 3'd3;
    localparam [2:0] KIND_LEVEL  = 3'd5;
    localparam [2:0] KIND_QUAD   = 3'd6;

    localparam [4:0] ST_IDLE   = 5'd0;
    localparam [4:0] ST_SETUP  = 5'd1;
    localparam [4:0] ST_START  = 5'd2;
    localparam [4:0] ST_SKIP   = 5'd3;
    localparam [4:0] ST_TYPE   = 5'd4;
    localparam [4:0] ST_TERM   = 5'd5;
    localparam [4:0] ST_TYPE1  = 5'd6;
    localparam [4:0] ST_TYPE2  = 5'd7;
    localparam [4:0] ST_SUB    = 5'd8;
    localparam [4:0] ST_PREV   = 5'd9;
    localparam [4:0] ST_REM    = 5'd10;
    localparam [4:0] ST_CHROMA = 5'd11;
    localparam [4:0] ST_MVD    = 5'd12;
    localparam [4:0] ST_CBP    = 5'd13;
    localparam [4:0] ST_CBP1   = 5'd14;
    localparam [4:0] ST_QPD    = 5'd15;
    localparam [4:0] ST_QPDRUN = 5'd16;
    localparam [4:0] ST_CBF    = 5'd17;
    localparam [4:0] ST_SIG    = 5'd18;
    localparam [4:0] ST_LEVEL  = 5'd19;
    localparam [4:0] ST_END    = 5'd20;

    // RECORD
    reg  [`GV_R_W-1:0] rec_reg;
    reg  [6:0]         mb_x_reg;
    reg                buf_reg;
    reg                p_reg;
    reg  [5:0]         qp_reg;
    reg  [1:0]         table_reg;
    reg  [4:0]         state_reg;

    wire       is_skip  = rec_reg[`GV_R_SKIP];
    wire       is_intra = rec_reg[`GV_R_INTRA];
    wire       is_i16   = rec_reg[`GV_R_I16];
    wire       is_pcm   = rec_reg[`GV_R_PCM];
    wire [1:0] mb_type  = rec_reg[`GV_R_MBTYPE_LSB +: 2];   // P type, or the Intra 16x16 mode with an offset
    wire [7:0] sub_type = rec_reg[`GV_R_SUBTYPE_LSB +: 8];
    wire [1:0] cmode    = rec_reg[`GV_R_CMODE_LSB +: 2];
    wire [5:0] cbp      = rec_reg[`GV_R_CBP_LSB +: 6];
    wire [6:0] dqp      = rec_reg[`GV_R_DQP_LSB +: 7];
    wire       slice_start = rec_reg[`GV_R_SLICE_START];
    wire       slice_end   = rec_reg[`GV_R_SLICE_END];
    wire [3:0] mvd_pairs   = rec_reg[`GV_R_NMVD_LSB +: 4];   // 16 pairs wrap to 0

    wire       is_i4    = is_intra && !is_i16 && !is_pcm;
    wire       is_inter = !is_skip && !is_intra;
    wire       is_p8x8  = is_inter && mb_type == 2'd3;
    wire [1:0] i16_mode = p_reg ? (mb_type + 2'd2) : (mb_type - 2'd1);
    wire [1:0] chroma   = cbp[5:4];
    wire [6:0] qpd_map  = dqp[6] ? {~dqp[5:0] + 6'd1, 1'b0} : ((dqp == 7'd0) ? 7'd0 : {dqp[5:0], 1'b0} - 7'd1);

    // ENTRY HANDSHAKE
    reg        e_has;
    wire       emit     = e_has && (!m_valid || m_ready);
    wire       accept   = in_valid && in_ready;
    wire       end_emit = emit && state_reg == ST_END;

    assign in_ready = (state_reg == ST_IDLE) || end_emit;

    always @(posedge clk) begin
        if (accept) begin
            rec_reg   <= in_hdr;
            mb_x_reg  <= in_mb_x;
            buf_reg   <= in_buf;
            p_reg     <= p_slice;
            qp_reg    <= slice_qp;
            table_reg <= p_slice ? (2'd1 + cabac_init_idc) : 2'd0;
        end
    end

    // NEIGHBOUR TERMS
    wire [1:0]  skip_inc, type_inc, chroma_inc;
    wire [7:0]  cbp_luma_inc;
    wire [3:0]  cbp_chroma_inc;
    wire        qpd_inc;
    wire [53:0] cbf_inc;
    wire [63:0] mvd_inc;

    gv_bsw_cabac_bins_nbr u_nbr (
        .clk            (clk),
        .rst_n          (rst_n),
        .load           (accept),
        .load_mb_x      (in_mb_x),
        .setup          (state_reg == ST_SETUP),
        .commit         (end_emit),
        .rec            (rec_reg),
        .mb_x           (mb_x_reg),
        .width_mbs      (width_mbs),
        .skip_inc       (skip_inc),
        .type_inc       (type_inc),
        .chroma_inc     (chroma_inc),
        .cbp_luma_inc   (cbp_luma_inc),
        .cbp_chroma_inc (cbp_chroma_inc),
        .qpd_inc        (qpd_inc),
        .cbf_inc        (cbf_inc),
        .mvd_inc        (mvd_inc)
    );

    // RESIDUAL BLOCKS
    reg  [26:0] coded_blocks;
    integer     b;

    always @(*) begin
        coded_blocks = 27'd0;
        if (!is_skip && !is_pcm) begin
            coded_blocks[0] = is_i16;
            for (b = 0; b < 16; b = b + 1) begin
                coded_blocks[b + 1] = is_i16 ? (cbp[3:0] != 4'd0) : cbp[b / 4];
            end
            coded_blocks[17] = chroma != 2'd0;
            coded_blocks[18] = chroma != 2'd0;
            for (b = 19; b < 27; b = b + 1) begin
                coded_blocks[b] = chroma == 2'd2;
            end
        end
    end

    wire         head_valid, head_last, head_coded;
    wire [2:0]   head_cat;
    wire [8:0]   head_cbf_ctx;
    wire [4:0]   head_sig_count;
    wire [29:0]  head_sig_bins;
    wire [269:0] head_sig_ctx;
    wire [255:0] head_coef;
    wire [3:0]   head_coef_last;
    reg          head_pop;

    gv_bsw_cabac_bins_blk u_blk (
        .clk            (clk),
        .rst_n          (rst_n),
        .start          (state_reg == ST_SETUP),
        .coded_blocks        (coded_blocks),
        .is_i16         (is_i16),
        .buf_sel        (buf_reg),
        .cbf_inc        (cbf_inc),
        .lvl_rd_en      (lvl_rd_en),
        .lvl_rd_buf     (lvl_rd_buf),
        .lvl_rd_blk     (lvl_rd_blk),
        .lvl_rd_data    (lvl_rd_data),
        .head_valid     (head_valid),
        .head_pop       (head_pop),
        .head_last      (head_last),
        .head_cat       (head_cat),
        .head_coded     (head_coded),
        .head_cbf_ctx   (head_cbf_ctx),
        .head_sig_count (head_sig_count),
        .head_sig_bins  (head_sig_bins),
        .head_sig_ctx   (head_sig_ctx),
        .head_coef      (head_coef),
        .head_coef_last (head_coef_last)
    );

    // VALUE OF AN MVD COMPONENT OR A LEVEL
    // The entries of one value come from a descriptor loaded a cycle ahead: the prefix, the
    // bypass bins of its suffix and sign, and its entry counts.
    reg  [4:0]  val_reg;          // mvd component, 2 per pair, or level in reverse scan order
    reg  [2:0]  sub_reg;          // entry within the value
    reg  [3:0]  d_plen_reg, d_ones_reg;
    reg  [31:0] d_bypass_reg;
    reg  [5:0]  d_blen_reg;
    reg  [2:0]  d_last_reg;       // index of the value's last entry
    reg  [1:0]  d_runs_reg;       // context entries after the first
    reg         d_tail_reg;       // suffix and sign ride in the level entry
    reg  [8:0]  d_ctx_reg, d_rest_reg;
    reg  [2:0]  eq1_reg, gt1_reg;

    reg         load_value, load_level, load_first;
    reg  [4:0]  load_index;
    reg  [10:0] src_mvd, src_abs;
    reg  [15:0] src_level;
    reg  [15:0] src_w;
    reg         src_suffix, src_sign, src_has_sign;
    reg  [3:0]  src_plen, src_ones, src_n;
    reg  [4:0]  src_k;
    reg  [15:0] src_reversed;
    reg  [31:0] src_bypass;
    reg  [5:0]  src_blen;
    reg  [2:0]  src_runs, src_passes;
    reg  [2:0]  use_eq1, use_gt1;
    reg  [8:0]  abs_base;
    integer     i;

    always @(*) begin
        src_mvd   = rec_reg[`GV_R_MVD_LSB + 11*load_index +: 11];
        src_abs   = src_mvd[10] ? (~src_mvd + 11'd1) : src_mvd;
        src_level = head_coef[16*load_index[3:0] +: 16];
        if (load_level) begin
            src_ones     = (src_level[14:0] >= 15'd14) ? 4'd14 : src_level[3:0];
            src_plen     = (src_level[14:0] >= 15'd14) ? 4'd14 : src_level[3:0] + 4'd1;
            src_suffix   = src_level[14:0] >= 15'd14;
            src_w        = {1'b0, src_level[14:0]} - 16'd13;
            src_k        = 5'd0;
            src_sign     = src_level[15];
            src_has_sign = 1'b1;
        end else begin
            src_ones     = (src_abs >= 11'd9) ? 4'd9 : src_abs[3:0];
            src_plen     = (src_abs >= 11'd9) ? 4'd9 : src_abs[3:0] + 4'd1;
            src_suffix   = src_abs >= 11'd9;
            src_w        = {5'd0, src_abs} - 16'd1;
            src_k        = 5'd3;
            src_sign     = src_mvd[10];
            src_has_sign = src_abs != 11'd0;
        end

        // Exp-Golomb suffix of order k, then the sign
        src_n = 4'd0;
        for (i = 0; i < 16; i = i + 1) begin
            if (src_w[i]) src_n = i[3:0];
        end
        for (i = 0; i < 16; i = i + 1) begin
            src_reversed[i] = src_w[15 - i];
        end
        if (src_suffix) begin
            src_bypass = ((32'd1 << ({1'b0, src_n} - src_k)) - 32'd1) |
                         ({16'd0, src_reversed >> (5'd16 - {1'b0, src_n})} << ({1'b0, src_n} - src_k + 5'd1)) |
                         ({31'd0, src_sign} << ({src_n, 1'b0} - src_k + 5'd1));
            src_blen   = {1'b0, src_n, 1'b0} - {1'b0, src_k} + 6'd2;
        end else begin
            src_bypass = {31'd0, src_sign};
            src_blen   = {5'd0, src_has_sign};
        end
        src_runs   = (src_plen > 4'd12) ? 3'd3 : ((src_plen > 4'd8) ? 3'd2 : ((src_plen > 4'd4) ? 3'd1 : 3'd0));
        src_passes = {1'b0, src_blen[5:4]} + {2'd0, src_blen[3:0] != 4'd0};

        case (head_cat)
            3'd0:    abs_base = 9'd227;
            3'd1:    abs_base = 9'd237;
            3'd2:    abs_base = 9'd247;
            3'd3:    abs_base = 9'd257;
            default: abs_base = 9'd266;
        endcase
        use_eq1 = load_first ? 3'd0 : eq1_reg;
        use_gt1 = load_first ? 3'd0 : gt1_reg;
    end

    wire load_fire = load_value && (state_reg == ST_SETUP || emit);

    always @(posedge clk) begin
        if (load_fire) begin
            d_plen_reg   <= src_plen;
            d_ones_reg   <= src_ones;
            d_bypass_reg <= src_bypass;
            d_blen_reg   <= src_blen;
            d_tail_reg   <= load_level && src_plen <= 4'd4;
            d_runs_reg   <= src_runs[1:0];
            d_last_reg   <= src_runs + ((load_level && src_plen <= 4'd4) ? 3'd0 : src_passes);
            d_ctx_reg    <= abs_base + ((use_gt1 != 3'd0) ? 9'd0 : ((use_eq1 >= 3'd3) ? 9'd4 : {6'd0, use_eq1} + 9'd1));
            d_rest_reg   <= abs_base + 9'd5 + ((head_cat == 3'd3) ? ((use_gt1 > 3'd3) ? 9'd3 : {6'd0, use_gt1}) :
                                                                    {6'd0, use_gt1});
        end
    end

    always @(posedge clk) begin
        if (load_fire && load_level) begin
            eq1_reg <= use_eq1 + {2'd0, src_level[14:0] == 15'd0 && use_eq1 != 3'd4};
            gt1_reg <= use_gt1 + {2'd0, src_level[14:0] != 15'd0 && use_gt1 != 3'd4};
        end
    end

    wire [287:0] sig_ctx_pad  = {18'd0, head_sig_ctx};
    wire [31:0]  sig_bins_pad = {2'd0, head_sig_bins};

    // ENTRY OF THE STATE
    reg  [4:0]  idx_reg;
    reg  [4:0]  state_next;
    reg  [2:0]  e_kind;
    reg  [8:0]  lane0, lane1, lane2, lane3;
    reg  [15:0] e_bins, e_tail;
    reg  [3:0]  e_count;
    reg  [4:0]  e_tail_count;
    reg  [3:0]  e_class;
    reg         idx_clear, idx_step, val_step, val_clear, sub_step;
    reg  [4:0]  after_type, after_chroma, after_qpd;
    reg  [3:0]  i4_code;
    reg  [8:0]  mvd_base;
    reg  [4:0]  run_left;
    reg  [6:0]  qpd_left;
    reg  [4:0]  sig_left;
    reg  [5:0]  pass_left;
    reg  [3:0]  run_first;
    reg         in_run, pass_second;
    reg  [1:0]  mvd_term;
    reg         value_last;

    always @(*) begin
        after_type   = is_p8x8 ? ST_SUB : (is_i4 ? ST_PREV : (is_i16 ? ST_CHROMA : ST_MVD));
        after_chroma = is_i16 ? ST_QPD : ST_CBP;
        after_qpd    = ST_CBF;
        i4_code      = rec_reg[`GV_R_I4MODE_LSB + 4*idx_reg[3:0] +: 4];
        mvd_base     = val_reg[0] ? 9'd47 : 9'd40;
        mvd_term     = mvd_inc[2*val_reg +: 2];
        qpd_left     = qpd_map - 7'd2 - {idx_reg, 2'b00};
        sig_left     = head_sig_count - {idx_reg[2:0], 2'b00};
        run_first    = {sub_reg[1:0], 2'b00};
        run_left     = {1'b0, d_plen_reg} - 5'd1 - {1'b0, run_first};
        in_run       = sub_reg != 3'd0 && sub_reg <= {1'b0, d_runs_reg};
        pass_second  = sub_reg != {1'b0, d_runs_reg} + 3'd1;
        pass_left    = d_blen_reg - 6'd1 - {1'b0, pass_second, 4'd0};
        value_last   = sub_reg == d_last_reg;

        e_has        = 1'b1;
        e_kind       = KIND_QUAD;
        lane0        = 9'd0;
        lane1        = 9'd0;
        lane2        = 9'd0;
        lane3        = 9'd0;
        e_bins       = 16'd0;
        e_count      = 4'd0;
        e_tail       = 16'd0;
        e_tail_count = 5'd0;
        e_class      = 4'd0;
        state_next   = state_reg;
        idx_clear    = 1'b0;
        idx_step     = 1'b0;
        val_step     = 1'b0;
        val_clear    = 1'b0;
        sub_step     = 1'b0;
        head_pop     = 1'b0;
        load_value   = 1'b0;
        load_level   = 1'b0;
        load_first   = 1'b0;
        load_index   = val_reg + 5'd1;

        case (state_reg)
            ST_IDLE: begin
                e_has = 1'b0;
            end

            ST_SETUP: begin
                e_has      = 1'b0;
                load_value = 1'b1;
                load_index = 5'd0;
                val_clear  = 1'b1;
                idx_clear  = 1'b1;
            end

            ST_START: begin
                e_kind     = KIND_START;
                state_next = p_reg ? ST_SKIP : ST_TYPE;
            end

            // MB_SKIP_FLAG AND MB_TYPE
            ST_SKIP: begin
                lane0      = 9'd11 + {7'd0, skip_inc};
                e_bins[0]  = is_skip;
                state_next = is_skip ? ST_END : ST_TYPE;
            end

            ST_TYPE: begin
                if (!p_reg) begin
                    lane0     = 9'd3 + {7'd0, type_inc};
                    e_bins[0] = !is_i4;
                end else if (is_intra) begin
                    lane0     = 9'd14;
                    lane1     = 9'd17;
                    e_bins[1:0] = {!is_i4, 1'b1};
                    e_count   = 4'd1;
                end else begin
                    lane0     = 9'd14;
                    lane1     = 9'd15;
                    lane2     = (mb_type == 2'd1 || mb_type == 2'd2) ? 9'd17 : 9'd16;
                    e_bins[2:0] = {mb_type == 2'd1 || mb_type == 2'd3,
                                   mb_type == 2'd1 || mb_type == 2'd2, 1'b0};
                    e_count   = 4'd2;
                end
                state_next = (is_i16 || is_pcm) ? ST_TERM : after_type;
            end

            ST_TERM: begin
                e_kind     = KIND_TERM;
                e_bins[0]  = is_pcm;
                // I_PCM: pcm_alignment_zero_bit and the 384 samples go here, after the flush
                state_next = is_pcm ? ST_END : ST_TYPE1;
            end

            ST_TYPE1: begin
                lane0   = p_reg ? 9'd18 : 9'd6;
                lane1   = p_reg ? 9'd19 : 9'd7;
                e_count = 4'd3;
                if (chroma != 2'd0) begin
                    lane2  = p_reg ? 9'd19 : 9'd8;
                    lane3  = p_reg ? 9'd20 : 9'd9;
                    e_bins[3:0] = {i16_mode[1], chroma == 2'd2, 1'b1, cbp[3:0] != 4'd0};
                    state_next  = ST_TYPE2;
                end else begin
                    lane2  = p_reg ? 9'd20 : 9'd9;
                    lane3  = p_reg ? 9'd20 : 9'd10;
                    e_bins[3:0] = {i16_mode[0], i16_mode[1], 1'b0, cbp[3:0] != 4'd0};
                    state_next  = after_type;
                end
            end

            ST_TYPE2: begin
                lane0      = p_reg ? 9'd20 : 9'd10;
                e_bins[0]  = i16_mode[0];
                state_next = after_type;
            end

            // SUB_MB_TYPE
            ST_SUB: begin
                e_class = 4'd1;
                lane0   = 9'd21;
                lane1   = 9'd22;
                lane2   = 9'd23;
                case (sub_type[2*idx_reg[1:0] +: 2])
                    2'd0:    begin e_bins[0] = 1'b1; e_count = 4'd0; end
                    2'd1:    begin e_bins[1:0] = 2'b00; e_count = 4'd1; end
                    2'd2:    begin e_bins[2:0] = 3'b110; e_count = 4'd2; end
                    default: begin e_bins[2:0] = 3'b010; e_count = 4'd2; end
                endcase
                idx_step = 1'b1;
                if (idx_reg[1:0] == 2'd3) begin
                    idx_clear  = 1'b1;
                    state_next = ST_MVD;
                end
            end

            // INTRA 4x4 MODES
            ST_PREV: begin
                e_class   = 4'd2;
                lane0     = 9'd68;
                e_bins[0] = i4_code[3];
                if (!i4_code[3]) begin
                    state_next = ST_REM;
                end else begin
                    idx_step = 1'b1;
                    if (idx_reg[3:0] == 4'd15) state_next = ST_CHROMA;
                end
            end

            ST_REM: begin
                e_class     = 4'd2;
                lane0       = 9'd69;
                lane1       = 9'd69;
                lane2       = 9'd69;
                e_bins[2:0] = i4_code[2:0];
                e_count     = 4'd2;
                idx_step    = 1'b1;
                state_next  = (idx_reg[3:0] == 4'd15) ? ST_CHROMA : ST_PREV;
            end

            ST_CHROMA: begin
                e_class     = 4'd3;
                lane0       = 9'd64 + {7'd0, chroma_inc};
                lane1       = 9'd67;
                lane2       = 9'd67;
                e_bins[2:0] = {cmode > 2'd2, cmode > 2'd1, cmode > 2'd0};
                e_count     = (cmode > 2'd2) ? 4'd2 : {2'd0, cmode};
                state_next  = after_chroma;
            end

            // MVD_L0
            ST_MVD: begin
                e_class = 4'd4;
                for (i = 0; i < 16; i = i + 1) begin
                    e_bins[i] = i < d_ones_reg;
                end
                if (sub_reg == 3'd0) begin
                    lane0   = mvd_base + {7'd0, mvd_term};
                    lane1   = mvd_base + 9'd3;
                    lane2   = mvd_base + 9'd4;
                    lane3   = mvd_base + 9'd5;
                    e_count = (d_plen_reg > 4'd4) ? 4'd3 : d_plen_reg - 4'd1;
                end else if (in_run) begin
                    e_kind  = KIND_CTX;
                    lane0   = mvd_base + 9'd6;
                    e_bins  = e_bins >> run_first;
                    e_count = (run_left > 5'd3) ? 4'd3 : run_left[3:0];
                end else begin
                    e_kind  = KIND_BYPASS;
                    e_bins  = pass_second ? d_bypass_reg[31:16] : d_bypass_reg[15:0];
                    e_count = (pass_left > 6'd15) ? 4'd15 : pass_left[3:0];
                end
                sub_step = 1'b1;
                if (value_last) begin
                    val_step   = 1'b1;
                    load_value = 1'b1;
                    if (val_reg == {mvd_pairs - 4'd1, 1'b1}) begin
                        state_next = ST_CBP;
                    end
                end
            end

            // CODED_BLOCK_PATTERN
            ST_CBP: begin
                e_class     = 4'd5;
                lane0       = 9'd73 + {7'd0, cbp_luma_inc[1:0]};
                lane1       = 9'd73 + {7'd0, cbp_luma_inc[3:2]};
                lane2       = 9'd73 + {7'd0, cbp_luma_inc[5:4]};
                lane3       = 9'd73 + {7'd0, cbp_luma_inc[7:6]};
                e_bins[3:0] = cbp[3:0];
                e_count     = 4'd3;
                state_next  = ST_CBP1;
            end

            ST_CBP1: begin
                e_class     = 4'd5;
                lane0       = 9'd77 + {7'd0, cbp_chroma_inc[1:0]};
                lane1       = 9'd81 + {7'd0, cbp_chroma_inc[3:2]};
                e_bins[1:0] = {chroma == 2'd2, chroma != 2'd0};
                e_count     = (chroma != 2'd0) ? 4'd1 : 4'd0;
                state_next  = (cbp != 6'd0) ? ST_QPD : ST_END;
            end

            // MB_QP_DELTA
            ST_QPD: begin
                e_class     = 4'd6;
                lane0       = 9'd60 + {8'd0, qpd_inc};
                lane1       = 9'd62;
                e_bins[1:0] = {qpd_map > 7'd1, qpd_map > 7'd0};
                e_count     = (qpd_map > 7'd0) ? 4'd1 : 4'd0;
                idx_clear   = 1'b1;
                state_next  = (qpd_map > 7'd1) ? ST_QPDRUN : after_qpd;
            end

            ST_QPDRUN: begin
                e_class  = 4'd6;
                e_kind   = KIND_CTX;
                lane0    = 9'd63;
                e_count  = (qpd_left > 7'd3) ? 4'd3 : qpd_left[3:0];
                for (i = 0; i < 4; i = i + 1) begin
                    e_bins[i] = i < qpd_left;
                end
                idx_step = 1'b1;
                if (qpd_left <= 7'd3) begin
                    idx_clear  = 1'b1;
                    state_next = after_qpd;
                end
            end

            // RESIDUAL BLOCKS
            ST_CBF: begin
                e_has      = head_valid;
                e_class    = 4'd7 + {1'b0, head_cat};
                lane0      = head_cbf_ctx;
                e_bins[0]  = head_coded;
                load_value = 1'b1;
                load_level = 1'b1;
                load_first = 1'b1;
                load_index = 5'd0;
                val_clear  = 1'b1;
                idx_clear  = 1'b1;
                if (head_coded) begin
                    state_next = ST_SIG;
                end else begin
                    head_pop   = emit;
                    state_next = head_last ? ST_END : ST_CBF;
                end
            end

            ST_SIG: begin
                e_class = 4'd7 + {1'b0, head_cat};
                lane0   = sig_ctx_pad[36*idx_reg[2:0] +: 9];
                lane1   = sig_ctx_pad[36*idx_reg[2:0] + 9 +: 9];
                lane2   = sig_ctx_pad[36*idx_reg[2:0] + 18 +: 9];
                lane3   = sig_ctx_pad[36*idx_reg[2:0] + 27 +: 9];
                e_bins[3:0] = sig_bins_pad[4*idx_reg[2:0] +: 4];
                e_count = (sig_left > 5'd3) ? 4'd3 : sig_left[3:0];
                idx_step = 1'b1;
                if (sig_left <= 5'd3) begin
                    state_next = ST_LEVEL;
                end
            end

            ST_LEVEL: begin
                e_class = 4'd7 + {1'b0, head_cat};
                for (i = 0; i < 16; i = i + 1) begin
                    e_bins[i] = i < d_ones_reg;
                end
                if (sub_reg == 3'd0) begin
                    e_kind  = KIND_LEVEL;
                    lane0   = d_ctx_reg;
                    lane1   = (d_plen_reg > 4'd1) ? d_rest_reg : 9'd0;
                    e_count = (d_plen_reg > 4'd4) ? 4'd3 : d_plen_reg - 4'd1;
                    if (d_tail_reg) begin
                        e_tail       = d_bypass_reg[15:0];
                        e_tail_count = d_blen_reg[4:0];
                    end
                end else if (in_run) begin
                    e_kind  = KIND_CTX;
                    lane0   = d_rest_reg;
                    e_bins  = e_bins >> run_first;
                    e_count = (run_left > 5'd3) ? 4'd3 : run_left[3:0];
                end else begin
                    e_kind  = KIND_BYPASS;
                    e_bins  = pass_second ? d_bypass_reg[31:16] : d_bypass_reg[15:0];
                    e_count = (pass_left > 6'd15) ? 4'd15 : pass_left[3:0];
                end
                sub_step = 1'b1;
                if (value_last) begin
                    val_step   = 1'b1;
                    load_value = 1'b1;
                    load_level = 1'b1;
                    if (val_reg[3:0] == head_coef_last) begin
                        head_pop   = emit;
                        state_next = head_last ? ST_END : ST_CBF;
                    end
                end
            end

            ST_END: begin
                e_kind     = KIND_TERM;
                e_bins[0]  = slice_end;
                state_next = ST_IDLE;
            end

            default: begin
                e_has = 1'b0;
            end
        endcase
    end

    // STATE
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= ST_IDLE;
        end else if (accept) begin
            state_reg <= ST_SETUP;
        end else if (state_reg == ST_SETUP) begin
            state_reg <= slice_start ? ST_START : (p_reg ? ST_SKIP : ST_TYPE);
        end else if (emit) begin
            state_reg <= state_next;
        end
    end

    always @(posedge clk) begin
        if (state_reg == ST_SETUP || (emit && (idx_clear || idx_step))) begin
            idx_reg <= (idx_clear || state_reg == ST_SETUP) ? 5'd0 : idx_reg + 5'd1;
        end
        if (state_reg == ST_SETUP || (emit && (val_clear || val_step))) begin
            val_reg <= (val_clear || state_reg == ST_SETUP) ? 5'd0 : val_reg + 5'd1;
            sub_reg <= 3'd0;
        end else if (emit && sub_step) begin
            sub_reg <= sub_reg + 3'd1;
        end
    end

    // OUTPUT REGISTER
    always @(posedge clk) begin
        if (!rst_n) begin
            m_valid <= 1'b0;
        end else if (emit) begin
            m_valid <= 1'b1;
        end else if (m_ready) begin
            m_valid <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (emit) begin
            m_kind       <= e_kind;
            m_ctx        <= (e_kind == KIND_START || e_kind == KIND_TERM || e_kind == KIND_BYPASS) ? 9'd0 : lane0;
            m_ctx_rest   <= {lane3, lane2, lane1};
            m_bins       <= e_bins;
            m_count      <= e_count;
            m_tail       <= e_tail;
            m_tail_count <= e_tail_count;
            m_qp         <= qp_reg;
            m_table      <= table_reg;
            m_class      <= e_class;
            m_last       <= state_reg == ST_END;
        end
    end

    // WRITER CYCLES
    reg [11:0] entries_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            entries_reg <= 12'd0;
            mb_done     <= 1'b0;
            in_release  <= 1'b0;
        end else begin
            mb_done    <= end_emit;
            in_release <= end_emit;
            if (state_reg == ST_SETUP) begin
                entries_reg <= 12'd0;
            end else if (emit && state_reg != ST_START && entries_reg != 12'hFFF) begin
                entries_reg <= entries_reg + 12'd1;
            end
        end
    end

    always @(posedge clk) begin
        if (end_emit) begin
            mb_w <= entries_reg + 12'd5 + (is_pcm ? 12'd384 : 12'd0);
        end
    end

    // SIGNATURES OF THE BINS TAKEN
    gv_bsw_cabac_bins_sig u_sig (
        .clk          (clk),
        .rst_n        (rst_n),
        .e_valid      (m_valid && m_ready),
        .e_kind       (m_kind),
        .e_ctx        (m_ctx),
        .e_ctx_rest   (m_ctx_rest),
        .e_bins       (m_bins[3:0]),
        .e_count      (m_count),
        .e_tail_count (m_tail_count),
        .e_qp         (m_qp),
        .e_table      (m_table),
        .e_class      (m_class),
        .e_last       (m_last),
        .sig_valid    (sig_valid),
        .sig_flat     (sig_flat),
        .count_flat   (count_flat)
    );

endmodule
