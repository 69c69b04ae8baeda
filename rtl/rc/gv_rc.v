// Frame-level rate control with a leaky bucket and a learnt complexity per stream
`include "gv_defs.vh"

module gv_rc #(
    parameter NUM_STREAMS = 16
) (
    input  wire                                clk,
    input  wire                                rst_in_n,
    input  wire [`GV_NUM_SLOTS*`GV_D_W-1:0]    desc_flat,
    input  wire [`GV_NUM_SLOTS-1:0]            slot_kill,

    // FRAME QP REQUEST
    input  wire                                req_valid,
    input  wire [`GV_STREAM_W-1:0]             req_stream,
    input  wire                                req_intra,
    input  wire [127:0]                        req_cfg,
    input  wire [`GV_MBN_W-1:0]                req_nmb,
    output reg                                 rsp_valid,
    output reg  [`GV_QP_W-1:0]                 rsp_qp,
    output reg  [23:0]                         rsp_target,

    // COMPLETION AND CLEAR
    input  wire                                upd_valid,
    input  wire [`GV_STREAM_W-1:0]             upd_stream,
    input  wire [`GV_SLOT_W-1:0]               upd_slot,
    input  wire [31:0]                         upd_bits,
    input  wire                                upd_intra,
    input  wire                                clr_valid,
    input  wire [`GV_STREAM_W-1:0]             clr_stream,

    // MACROBLOCK QP
    input  wire                                frame_start,
    input  wire [`GV_SLOT_W-1:0]               frame_slot,
    input  wire                                mb_bits_valid,
    input  wire [`GV_SLOT_W-1:0]               mb_bits_slot,
    input  wire [12:0]                         mb_bits,
    input  wire [5:0]                          mb_bits_qp,
    output wire [`GV_NUM_SLOTS*`GV_QP_W-1:0]   mb_qp
);

    // UNIT RESET
    wire rst_n;

    gv_rst_pipe u_rst_pipe (
        .clk       (clk),
        .rst_in_n  (rst_in_n),
        .rst_out_n (rst_n)
    );

    localparam NS    = NUM_STREAMS;
    localparam SIW   = (NS > 1) ? $clog2(NS) : 1;
    localparam NSP   = 1 << SIW;   // reach of a stream index
    localparam NSL   = `GV_NUM_SLOTS;
    localparam MBN_W = `GV_MBN_W;

    // REQUEST BUS FIELDS
    localparam Q_QP     = 0;     // 6
    localparam Q_QP_MIN = 6;     // 6
    localparam Q_QP_MAX = 12;    // 6
    localparam Q_IOFS   = 18;    // 6, signed
    localparam Q_CBR    = 24;
    localparam Q_TARGET = 32;    // 24
    localparam Q_BUCKET = 56;    // 32
    localparam Q_FULL   = 88;    // 32

    // LAW CONSTANTS
    localparam SHARE_SHIFT = 3;
    localparam SHARE_LIMIT = 5;

    // STATES
    localparam [3:0] S_IDLE     = 4'd0;
    localparam [3:0] S_DIST     = 4'd1;
    localparam [3:0] S_SHARE    = 4'd2;
    localparam [3:0] S_PLAN     = 4'd3;
    localparam [3:0] S_LOG_T    = 4'd4;
    localparam [3:0] S_LOG_N    = 4'd5;
    localparam [3:0] S_LAW      = 4'd6;
    localparam [3:0] S_ANSWER   = 4'd7;
    localparam [3:0] S_BUCKET   = 4'd8;
    localparam [3:0] S_LOG_BITS = 4'd9;
    localparam [3:0] S_LOG_SUM  = 4'd10;
    localparam [3:0] S_LOG_MBS  = 4'd11;
    localparam [3:0] S_MEASURE  = 4'd12;
    localparam [3:0] S_LEARN    = 4'd13;

    localparam [5:0] QP_TOP = 6'd51;

    // PER-STREAM STATE
    reg  [NS-1:0]   init_reg;
    reg  [31:0]     full_reg      [0:NS-1];
    reg  [NS-1:0]   cplx_i_ok_reg;
    reg  [NS-1:0]   cplx_p_ok_reg;
    reg  [12:0]     cplx_i_reg    [0:NS-1];   // signed Q4
    reg  [12:0]     cplx_p_reg    [0:NS-1];
    reg  [NS-1:0]   prof_ok_reg;
    reg  [6:0]      prof_w_reg    [0:NS-1];
    reg  [6:0]      prof_h_reg    [0:NS-1];
    reg  [30:0]     prof_rt_reg   [0:NS-1];

    // FRAME PARAMETERS PER SLOT
    // A completion uses the parameters its frame was dispatched with, whatever the stream committed since
    reg  [NSL-1:0]   slot_cbr_reg;
    reg  [NSL-1:0]   slot_intra_reg;
    reg  [23:0]      slot_target_reg [0:NSL-1];
    reg  [31:0]      slot_bucket_reg [0:NSL-1];
    reg  [5:0]       slot_qp_reg     [0:NSL-1];
    reg  [MBN_W-1:0] slot_n_reg      [0:NSL-1];
    reg  [6:0]       slot_w_reg      [0:NSL-1];
    reg  [6:0]       slot_h_reg      [0:NSL-1];

    // PENDING OPERATIONS
    reg             req_pend_reg;
    reg  [SIW-1:0]  req_stream_reg;
    reg             req_intra_reg;
    reg  [127:0]    req_cfg_reg;
    reg  [MBN_W-1:0] req_nmb_reg;
    reg             upd_pend_reg;
    reg  [SIW-1:0]  upd_stream_reg;
    reg  [`GV_SLOT_W-1:0] upd_slot_reg;
    reg  [31:0]     upd_bits_reg;

    reg  [SIW-1:0]  work_stream_reg;
    reg  [`GV_SLOT_W-1:0] work_slot_reg;
    reg  [31:0]     work_bits_reg;
    reg  [3:0]      state_reg;
    reg  [32:0]     dist_reg;         // F - B / 2
    reg  [32:0]     share_reg;        // e
    reg  [23:0]     plan_reg;         // T'
    reg  [15:0]     law_reg;          // C - 6 (L(T') - L(N)) + 8
    reg  [9:0]      log_a_reg;        // L(T') or L(S_N)
    reg  [9:0]      log_b_reg;        // L(N) or L(s_N)
    reg  [9:0]      log_c_reg;        // L(NB)
    reg  [9:0]      log_d_reg;        // L(N)
    reg  [12:0]     cplx_reg;         // CM

    wire [SIW-1:0]  req_idx = req_stream_reg;
    wire [SIW-1:0]  upd_idx = work_stream_reg;
    wire [SIW-1:0]  clr_idx = clr_stream[SIW-1:0];

    function [5:0] clip_qp;
        input [5:0]  low;
        input [5:0]  high;
        input [15:0] value;      // signed
        begin
            if ($signed(value) < $signed({10'd0, low})) begin
                clip_qp = low;
            end else if ($signed(value) > $signed({10'd0, high})) begin
                clip_qp = high;
            end else begin
                clip_qp = value[5:0];
            end
        end
    endfunction

    // STREAM READ VIEWS
    // Reads by stream index go through copies padded to NSP entries with repeats of the first ones, so
    // that no index of a single-stream build passes the end of an array and no logic is added.
    wire [NSP-1:0] init_pad;
    wire [31:0]    full_pad     [0:NSP-1];
    wire [NSP-1:0] cplx_i_ok_pad;
    wire [NSP-1:0] cplx_p_ok_pad;
    wire [12:0]    cplx_i_pad   [0:NSP-1];
    wire [12:0]    cplx_p_pad   [0:NSP-1];
    wire [NSP-1:0] prof_ok_pad;
    wire [6:0]     prof_w_pad   [0:NSP-1];
    wire [6:0]     prof_h_pad   [0:NSP-1];
    wire [30:0]    prof_rt_pad  [0:NSP-1];
    genvar p;

    generate
        for (p = 0; p < NSP; p = p + 1) begin : g_pad
            assign init_pad[p]      = init_reg[p % NS];
            assign full_pad[p]      = full_reg[p % NS];
            assign cplx_i_ok_pad[p] = cplx_i_ok_reg[p % NS];
            assign cplx_p_ok_pad[p] = cplx_p_ok_reg[p % NS];
            assign cplx_i_pad[p]    = cplx_i_reg[p % NS];
            assign cplx_p_pad[p]    = cplx_p_reg[p % NS];
            assign prof_ok_pad[p]   = prof_ok_reg[p % NS];
            assign prof_w_pad[p]    = prof_w_reg[p % NS];
            assign prof_h_pad[p]    = prof_h_reg[p % NS];
            assign prof_rt_pad[p]   = prof_rt_reg[p % NS];
        end
    endgenerate

    // LOGARITHMS
    wire [26:0] sums_bits;
    wire [34:0] sums_scaled;
    wire [30:0] sums_rows;
    reg  [34:0] log_in;
    wire [9:0]  log_out;

    always @(*) begin
        case (state_reg)
            S_LOG_T:    log_in = {11'd0, plan_reg};
            S_LOG_N:    log_in = {21'd0, req_nmb_reg};
            S_BUCKET:   log_in = sums_scaled;
            S_LOG_BITS: log_in = {8'd0, sums_bits};
            S_LOG_SUM:  log_in = {3'd0, work_bits_reg};
            default:    log_in = {21'd0, slot_n_reg[work_slot_reg]};
        endcase
    end

    gv_rc_log2 #(.WIDTH(35)) u_log (
        .value (log_in),
        .log2  (log_out)
    );

    // FRAME PLAN
    // T' = T - e, with e the bucket's distance from its mid level shifted down and bounded by T >> SHARE_LIMIT
    wire [5:0]  cfg_qp     = req_cfg_reg[Q_QP +: 6];
    wire [5:0]  cfg_qp_min = req_cfg_reg[Q_QP_MIN +: 6];
    wire [5:0]  cfg_qp_max = req_cfg_reg[Q_QP_MAX +: 6];
    wire [5:0]  cfg_iofs   = req_cfg_reg[Q_IOFS +: 6];
    wire        cfg_cbr    = req_cfg_reg[Q_CBR];
    wire [23:0] cfg_target = req_cfg_reg[Q_TARGET +: 24];
    wire [31:0] cfg_bucket = req_cfg_reg[Q_BUCKET +: 32];
    wire        req_init   = init_pad[req_idx];
    wire [31:0] req_full   = req_init ? full_pad[req_idx] : req_cfg_reg[Q_FULL +: 32];

    wire [32:0] mid_dist   = {1'b0, req_full} - {2'd0, cfg_bucket[31:1]};
    wire [32:0] share      = {{SHARE_SHIFT{dist_reg[32]}}, dist_reg[32:SHARE_SHIFT]};
    wire [32:0] share_lim  = {{(9+SHARE_LIMIT){1'b0}}, cfg_target[23:SHARE_LIMIT]};
    wire [32:0] share_clip = ($signed(share) > $signed(share_lim))  ? share_lim :
                             ($signed(share) < -$signed(share_lim)) ? (33'd0 - share_lim) : share;
    wire [32:0] plan_full  = {9'd0, cfg_target} - share_reg;
    wire [23:0] plan       = (plan_full[32:24] != 9'd0) ? 24'hffffff : plan_full[23:0];

    // FRAME QP
    wire [15:0] req_ofs    = req_intra_reg ? {{10{cfg_iofs[5]}}, cfg_iofs} : 16'd0;
    wire [12:0] req_cplx   = req_intra_reg ? cplx_i_pad[req_idx] : cplx_p_pad[req_idx];
    wire        req_cplx_ok = req_intra_reg ? cplx_i_ok_pad[req_idx] : cplx_p_ok_pad[req_idx];
    wire [15:0] log_ratio  = {6'd0, log_a_reg} - {6'd0, log_b_reg};
    wire [15:0] law_q4     = {{3{req_cplx[12]}}, req_cplx} - {log_ratio[13:0], 2'd0} - {log_ratio[14:0], 1'b0} +
                             16'd8;
    wire [15:0] law_qp     = {{4{law_reg[15]}}, law_reg[15:4]};
    wire [5:0]  const_qp   = clip_qp(6'd0, QP_TOP, {10'd0, cfg_qp} + req_ofs);
    wire [5:0]  start_qp   = clip_qp(cfg_qp_min, cfg_qp_max, {10'd0, cfg_qp} + req_ofs);
    wire [5:0]  cbr_qp     = req_cplx_ok ? clip_qp(cfg_qp_min, cfg_qp_max, law_qp) : start_qp;

    // BUCKET
    wire [31:0] up_full   = full_pad[upd_idx];
    wire [23:0] up_target = slot_target_reg[work_slot_reg];
    wire [31:0] up_bucket = slot_bucket_reg[work_slot_reg];
    wire [34:0] up_sum    = {3'd0, up_full} + {3'd0, work_bits_reg} - {11'd0, up_target};
    wire        up_neg    = up_sum[34];
    wire        up_over   = !up_neg && (up_sum[33:0] > {2'd0, up_bucket});

    // COMPLEXITY
    // 16 QPF + 6 (L(S_N) - L(s_N)) + 6 (L(NB) - L(N)), the bits-weighted average QP plus the bits per MB,
    // averaged with the type's last complexity when it has one
    wire [15:0] avg_diff   = {6'd0, log_a_reg} - {6'd0, log_b_reg};
    wire [15:0] per_mb     = {6'd0, log_c_reg} - {6'd0, log_d_reg};
    wire [15:0] cplx_sum   = {6'd0, slot_qp_reg[work_slot_reg], 4'd0} +
                             {avg_diff[13:0], 2'd0} + {avg_diff[14:0], 1'b0} +
                             {per_mb[13:0], 2'd0} + {per_mb[14:0], 1'b0};
    wire        up_intra   = slot_intra_reg[work_slot_reg];
    wire        up_cplx_ok = up_intra ? cplx_i_ok_pad[upd_idx] : cplx_p_ok_pad[upd_idx];
    wire [12:0] up_cplx    = up_intra ? cplx_i_pad[upd_idx] : cplx_p_pad[upd_idx];
    wire [15:0] cplx_pair  = {{3{up_cplx[12]}}, up_cplx} + {{3{cplx_reg[12]}}, cplx_reg};
    wire [12:0] cplx_new   = up_cplx_ok ? cplx_pair[13:1] : cplx_reg;

    // FRAME START
    // The profile serves the new frame only at the size it was taken at, and the frame overwrites it
    wire [SIW-1:0]  start_idx = desc_flat[frame_slot*`GV_D_W + `GV_D_STREAM_LSB +: SIW];
    wire [6:0]      start_w   = desc_flat[frame_slot*`GV_D_W + `GV_D_WMB_LSB +: 7];
    wire [6:0]      start_h   = desc_flat[frame_slot*`GV_D_W + `GV_D_HMB_LSB +: 7];
    wire            start_use = prof_ok_pad[start_idx] && (prof_w_pad[start_idx] == start_w) &&
                                (prof_h_pad[start_idx] == start_h) && (prof_rt_pad[start_idx] != 31'd0);

    always @(posedge clk) begin
        if (!rst_n) begin
            init_reg      <= {NS{1'b0}};
            cplx_i_ok_reg <= {NS{1'b0}};
            cplx_p_ok_reg <= {NS{1'b0}};
            prof_ok_reg   <= {NS{1'b0}};
            slot_cbr_reg  <= {NSL{1'b0}};
            req_pend_reg  <= 1'b0;
            upd_pend_reg  <= 1'b0;
            state_reg     <= S_IDLE;
            rsp_valid     <= 1'b0;
            rsp_qp        <= {`GV_QP_W{1'b0}};
            rsp_target    <= 24'd0;
        end else begin
            rsp_valid <= 1'b0;

            // capture requests
            if (req_valid) begin
                req_pend_reg   <= 1'b1;
                req_stream_reg <= req_stream[SIW-1:0];
                req_intra_reg  <= req_intra;
                req_cfg_reg    <= req_cfg;
                req_nmb_reg    <= req_nmb;
            end
            if (upd_valid) begin
                upd_pend_reg   <= 1'b1;
                upd_stream_reg <= upd_stream[SIW-1:0];
                upd_slot_reg   <= upd_slot;
                upd_bits_reg   <= upd_bits;
            end

            case (state_reg)
                S_IDLE: begin
                    if (upd_pend_reg) begin
                        work_stream_reg <= upd_stream_reg;
                        work_slot_reg   <= upd_slot_reg;
                        work_bits_reg   <= upd_bits_reg;
                        upd_pend_reg    <= upd_valid;
                        state_reg       <= S_BUCKET;
                    end else if (req_pend_reg) begin
                        state_reg <= S_DIST;
                    end
                end

                // REQUEST
                S_DIST: begin
                    dist_reg <= mid_dist;
                    init_reg[req_idx] <= 1'b1;
                    if (!req_init) begin
                        full_reg[req_idx] <= req_cfg_reg[Q_FULL +: 32];
                    end
                    state_reg <= S_SHARE;
                end

                S_SHARE: begin
                    share_reg <= share_clip;
                    state_reg <= S_PLAN;
                end

                S_PLAN: begin
                    plan_reg  <= cfg_cbr ? plan : cfg_target;
                    state_reg <= S_LOG_T;
                end

                S_LOG_T: begin
                    log_a_reg <= log_out;
                    state_reg <= S_LOG_N;
                end

                S_LOG_N: begin
                    log_b_reg <= log_out;
                    state_reg <= S_LAW;
                end

                S_LAW: begin
                    law_reg   <= law_q4;
                    state_reg <= S_ANSWER;
                end

                S_ANSWER: begin
                    rsp_valid    <= 1'b1;
                    rsp_qp       <= cfg_cbr ? cbr_qp : const_qp;
                    rsp_target   <= plan_reg;
                    req_pend_reg <= req_valid;
                    state_reg    <= S_IDLE;
                end

                // COMPLETION
                S_BUCKET: begin
                    if (slot_cbr_reg[work_slot_reg]) begin
                        if (up_neg) begin
                            full_reg[upd_idx] <= 32'd0;
                        end else if (up_over) begin
                            full_reg[upd_idx] <= up_bucket;
                        end else begin
                            full_reg[upd_idx] <= up_sum[31:0];
                        end
                    end
                    log_a_reg <= log_out;
                    state_reg <= S_LOG_BITS;
                end

                S_LOG_BITS: begin
                    log_b_reg <= log_out;
                    state_reg <= S_LOG_SUM;
                end

                S_LOG_SUM: begin
                    log_c_reg <= log_out;
                    state_reg <= S_LOG_MBS;
                end

                S_LOG_MBS: begin
                    log_d_reg <= log_out;
                    state_reg <= S_MEASURE;
                end

                S_MEASURE: begin
                    cplx_reg  <= cplx_sum[12:0];
                    state_reg <= S_LEARN;
                end

                S_LEARN: begin
                    if (up_intra) begin
                        cplx_i_reg[upd_idx]    <= cplx_new;
                        cplx_i_ok_reg[upd_idx] <= 1'b1;
                    end else begin
                        cplx_p_reg[upd_idx]    <= cplx_new;
                        cplx_p_ok_reg[upd_idx] <= 1'b1;
                    end
                    prof_ok_reg[upd_idx] <= 1'b1;
                    prof_w_reg[upd_idx]  <= slot_w_reg[work_slot_reg];
                    prof_h_reg[upd_idx]  <= slot_h_reg[work_slot_reg];
                    prof_rt_reg[upd_idx] <= sums_rows;
                    state_reg <= S_IDLE;
                end

                default: begin
                    state_reg <= S_IDLE;
                end
            endcase

            // The frame start of a dispatch follows its response before the next request
            if (frame_start) begin
                slot_cbr_reg[frame_slot]   <= cfg_cbr;
                slot_intra_reg[frame_slot] <= req_intra_reg;
                prof_ok_reg[start_idx]     <= 1'b0;
            end

            // clear
            if (clr_valid) begin
                init_reg[clr_idx]      <= 1'b0;
                cplx_i_ok_reg[clr_idx] <= 1'b0;
                cplx_p_ok_reg[clr_idx] <= 1'b0;
                prof_ok_reg[clr_idx]   <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (frame_start) begin
            slot_target_reg[frame_slot] <= cfg_target;
            slot_bucket_reg[frame_slot] <= cfg_bucket;
            slot_qp_reg[frame_slot]     <= desc_flat[frame_slot*`GV_D_W + `GV_D_QP_LSB +: 6];
            slot_n_reg[frame_slot]      <= desc_flat[frame_slot*`GV_D_W + `GV_D_NMB_LSB +: MBN_W];
            slot_w_reg[frame_slot]      <= start_w;
            slot_h_reg[frame_slot]      <= start_h;
        end
    end

    // MACROBLOCK QP PER SLOT
    gv_rc_mb #(
        .NUM_STREAMS (NUM_STREAMS)
    ) u_mb (
        .clk           (clk),
        .rst_n         (rst_n),
        .desc_flat     (desc_flat),
        .slot_kill     (slot_kill),
        .frame_start   (frame_start),
        .frame_slot    (frame_slot),
        .frame_use     (start_use),
        .frame_rt      (prof_rt_pad[start_idx]),
        .mb_bits_valid (mb_bits_valid),
        .mb_bits_slot  (mb_bits_slot),
        .mb_bits       (mb_bits),
        .mb_bits_qp    (mb_bits_qp),
        .sums_slot     (work_slot_reg),
        .sums_bits     (sums_bits),
        .sums_scaled   (sums_scaled),
        .sums_rows     (sums_rows),
        .mb_qp         (mb_qp)
    );

    /* verilator lint_off UNUSEDSIGNAL */
    // A single-stream build uses one stream bit, and the intra flag of a completion is the slot's own
    wire unused_ok = &{1'b0, req_stream, upd_stream, clr_stream, upd_intra, req_cfg_reg[127:120],
                       req_cfg_reg[31:25], dist_reg[2:0], law_reg[3:0], log_ratio[15], avg_diff[15], per_mb[15], cplx_sum[15:13],
                       cplx_pair[15:14], cplx_pair[0]};
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
