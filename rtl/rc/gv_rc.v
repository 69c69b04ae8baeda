// Frame-level rate control with a leaky-bucket model per stream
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
    output reg                                 rsp_valid,
    output reg  [`GV_QP_W-1:0]                 rsp_qp,
    output reg  [23:0]                         rsp_target,

    // BUCKET UPDATE AND CLEAR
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
    output wire [`GV_NUM_SLOTS*`GV_QP_W-1:0]   mb_qp
);

    // UNIT RESET
    wire rst_n;

    gv_rst_pipe u_rst_pipe (
        .clk       (clk),
        .rst_in_n  (rst_in_n),
        .rst_out_n (rst_n)
    );

    localparam NS = NUM_STREAMS;
    localparam SIW = (NS > 1) ? $clog2(NS) : 1;
    localparam NSP = 1 << SIW;   // reach of a stream index

    // REQUEST BUS FIELDS
    localparam Q_QP     = 0;     // 6
    localparam Q_QP_MIN = 6;     // 6
    localparam Q_QP_MAX = 12;    // 6
    localparam Q_IOFS   = 18;    // 6, signed
    localparam Q_CBR    = 24;
    localparam Q_TARGET = 32;    // 24
    localparam Q_BUCKET = 56;    // 32
    localparam Q_FULL   = 88;    // 32

    // STATES
    localparam [2:0] S_IDLE = 3'd0;
    localparam [2:0] S_REQ  = 3'd1;
    localparam [2:0] S_UPD1 = 3'd2;
    localparam [2:0] S_UPD2 = 3'd3;
    localparam [2:0] S_UPD3 = 3'd4;
    localparam [2:0] S_UPD4 = 3'd5;

    localparam [5:0] QP_TOP = 6'd51;


    // PER-STREAM STATE
    reg  [NS-1:0]   init_reg;
    reg  [31:0]     full_reg   [0:NS-1];
    reg  [5:0]      base_reg   [0:NS-1];

    // FRAME PARAMETERS PER SLOT
    // An update uses the parameters its frame was dispatched with, whatever the stream committed since
    reg  [`GV_NUM_SLOTS-1:0] slot_cbr_reg;
    reg  [23:0]     slot_target_reg [0:`GV_NUM_SLOTS-1];
    reg  [31:0]     slot_bucket_reg [0:`GV_NUM_SLOTS-1];
    reg  [5:0]      slot_qp_min_reg [0:`GV_NUM_SLOTS-1];
    reg  [5:0]      slot_qp_max_reg [0:`GV_NUM_SLOTS-1];

    // PENDING OPERATIONS
    reg             req_pend_reg;
    reg  [SIW-1:0]  req_stream_reg;
    reg             req_intra_reg;
    reg  [127:0]    req_cfg_reg;
    reg             upd_pend_reg;
    reg  [SIW-1:0]  upd_stream_reg;
    reg  [`GV_SLOT_W-1:0] upd_slot_reg;
    reg  [31:0]     upd_bits_reg;
    reg             upd_intra_reg;

    wire [SIW-1:0]  req_idx;
    wire [SIW-1:0]  upd_idx;
    wire [SIW-1:0]  clr_idx = clr_stream[SIW-1:0];
    reg  [SIW-1:0]  work_stream_reg;
    reg  [`GV_SLOT_W-1:0] work_slot_reg;
    reg  [31:0]     work_bits_reg;
    reg             work_intra_reg;
    reg  [2:0]      state_reg;
    reg  [31:0]     new_full_reg;
    reg  [31:0]     bucket_reg;
    reg  [6:0]      zone_ge_reg;
    reg  [2:0]      zone_reg;

    function [7:0] clip3;
        input [7:0] low;
        input [7:0] high;
        input [7:0] value;      // signed
        begin
            if ($signed(value) < $signed(low)) begin
                clip3 = low;
            end else if ($signed(value) > $signed(high)) begin
                clip3 = high;
            end else begin
                clip3 = value;
            end
        end
    endfunction

    function [5:0] clip_qp;
        input [5:0] low;
        input [5:0] high;
        input [7:0] value;      // signed
        begin
            if ($signed(value) < $signed({2'd0, low})) begin
                clip_qp = low;
            end else if ($signed(value) > $signed({2'd0, high})) begin
                clip_qp = high;
            end else begin
                clip_qp = value[5:0];
            end
        end
    endfunction

    assign req_idx = req_stream_reg;
    assign upd_idx = work_stream_reg;

    // STREAM READ VIEWS
    // Reads by stream index go through copies padded to NSP entries with repeats of the first ones, so
    // that no index of a single-stream build passes the end of an array and no logic is added.
    wire [NSP-1:0] init_pad;
    wire [31:0]    full_pad   [0:NSP-1];
    wire [5:0]     base_pad   [0:NSP-1];
    genvar p;

    generate
        for (p = 0; p < NSP; p = p + 1) begin : g_pad
            assign init_pad[p]   = init_reg[p % NS];
            assign full_pad[p]   = full_reg[p % NS];
            assign base_pad[p]   = base_reg[p % NS];
        end
    endgenerate

    // FRAME QP
    wire [5:0]  cfg_qp     = req_cfg_reg[Q_QP +: 6];
    wire [5:0]  cfg_qp_min = req_cfg_reg[Q_QP_MIN +: 6];
    wire [5:0]  cfg_qp_max = req_cfg_reg[Q_QP_MAX +: 6];
    wire [5:0]  cfg_iofs   = req_cfg_reg[Q_IOFS +: 6];
    wire        cfg_cbr    = req_cfg_reg[Q_CBR];
    wire        req_init   = init_pad[req_idx];
    wire [5:0]  req_base   = req_init ? base_pad[req_idx] : cfg_qp;
    wire [7:0]  req_ofs    = req_intra_reg ? {{2{cfg_iofs[5]}}, cfg_iofs} : 8'd0;
    wire [5:0]  const_qp   = clip_qp(6'd0, QP_TOP, {2'd0, cfg_qp} + req_ofs);
    wire [5:0]  cbr_qp     = clip_qp(cfg_qp_min, cfg_qp_max, {2'd0, req_base} + req_ofs);

    // BUCKET ARITHMETIC
    wire [31:0] up_full   = full_pad[upd_idx];
    wire [23:0] up_target = slot_target_reg[work_slot_reg];
    wire [31:0] up_bucket = slot_bucket_reg[work_slot_reg];
    wire [34:0] up_sum    = {3'd0, up_full} + {3'd0, work_bits_reg} - {11'd0, up_target};
    wire        up_neg    = up_sum[34];
    wire        up_over   = !up_neg && (up_sum[33:0] > {2'd0, up_bucket});

    // BUCKET ZONE
    // The fullness is compared with the eighths of the bucket in one state and counted in the next
    wire [34:0] f8 = {new_full_reg, 3'd0};
    wire [34:0] b1 = {3'd0, bucket_reg};
    wire [34:0] b2 = {2'd0, bucket_reg, 1'b0};
    wire [34:0] b4 = {1'd0, bucket_reg, 2'd0};
    wire [34:0] b8 = {bucket_reg, 3'd0};
    wire [6:0]  zone_ge = {f8 >= (b8 - b1), f8 >= (b4 + b2), f8 >= (b4 + b1), f8 >= b4,
                           f8 >= (b2 + b1), f8 >= b2, f8 >= b1};
    wire [2:0]  zone = {2'd0, zone_ge_reg[0]} + {2'd0, zone_ge_reg[1]} + {2'd0, zone_ge_reg[2]} +
                       {2'd0, zone_ge_reg[3]} + {2'd0, zone_ge_reg[4]} + {2'd0, zone_ge_reg[5]} +
                       {2'd0, zone_ge_reg[6]};

    reg  [7:0] delta;

    always @(*) begin
        case (zone_reg)
            3'd0:    delta = -8'sd3;
            3'd1:    delta = -8'sd2;
            3'd2:    delta = -8'sd1;
            3'd3:    delta = 8'sd0;
            3'd4:    delta = 8'sd0;
            3'd5:    delta = 8'sd1;
            3'd6:    delta = 8'sd2;
            default: delta = 8'sd3;
        endcase
        if (work_intra_reg) begin
            delta = clip3(-8'sd1, 8'sd1, delta);
        end
    end

    wire [5:0] new_base = clip_qp(slot_qp_min_reg[work_slot_reg], slot_qp_max_reg[work_slot_reg],
                                {2'd0, base_pad[upd_idx]} + delta);

    always @(posedge clk) begin
        if (!rst_n) begin
            init_reg     <= {NS{1'b0}};
            slot_cbr_reg <= {`GV_NUM_SLOTS{1'b0}};
            req_pend_reg <= 1'b0;
            upd_pend_reg <= 1'b0;
            state_reg    <= S_IDLE;
            rsp_valid    <= 1'b0;
            rsp_qp       <= {`GV_QP_W{1'b0}};
            rsp_target   <= 24'd0;
        end else begin
            rsp_valid <= 1'b0;

            // capture requests
            if (req_valid) begin
                req_pend_reg   <= 1'b1;
                req_stream_reg <= req_stream[SIW-1:0];
                req_intra_reg  <= req_intra;
                req_cfg_reg    <= req_cfg;
            end
            if (upd_valid) begin
                upd_pend_reg   <= 1'b1;
                upd_stream_reg <= upd_stream[SIW-1:0];
                upd_slot_reg   <= upd_slot;
                upd_bits_reg   <= upd_bits;
                upd_intra_reg  <= upd_intra;
            end

            case (state_reg)
                S_IDLE: begin
                    if (upd_pend_reg) begin
                        work_stream_reg <= upd_stream_reg;
                        work_slot_reg   <= upd_slot_reg;
                        work_bits_reg   <= upd_bits_reg;
                        work_intra_reg  <= upd_intra_reg;
                        upd_pend_reg    <= upd_valid;
                        state_reg       <= S_UPD1;
                    end else if (req_pend_reg) begin
                        state_reg <= S_REQ;
                    end
                end

                S_REQ: begin
                    rsp_valid  <= 1'b1;
                    rsp_qp     <= cfg_cbr ? cbr_qp : const_qp;
                    rsp_target <= req_cfg_reg[Q_TARGET +: 24];
                    init_reg[req_idx]   <= 1'b1;
                    base_reg[req_idx]   <= req_base;
                    if (!req_init) begin
                        full_reg[req_idx] <= req_cfg_reg[Q_FULL +: 32];
                    end
                    req_pend_reg <= req_valid;
                    state_reg    <= S_IDLE;
                end

                S_UPD1: begin
                    if (up_neg) begin
                        new_full_reg <= 32'd0;
                    end else if (up_over) begin
                        new_full_reg <= up_bucket;
                    end else begin
                        new_full_reg <= up_sum[31:0];
                    end
                    bucket_reg <= up_bucket;
                    state_reg  <= S_UPD2;
                end

                S_UPD2: begin
                    zone_ge_reg <= zone_ge;
                    state_reg   <= S_UPD3;
                end

                S_UPD3: begin
                    zone_reg  <= zone;
                    state_reg <= S_UPD4;
                end

                S_UPD4: begin
                    if (slot_cbr_reg[work_slot_reg] && init_pad[upd_idx]) begin
                        full_reg[upd_idx] <= new_full_reg;
                        base_reg[upd_idx] <= new_base;
                    end
                    state_reg <= S_IDLE;
                end

                default: begin
                    state_reg <= S_IDLE;
                end
            endcase

            // clear
            if (clr_valid) begin
                init_reg[clr_idx] <= 1'b0;
            end

            // The frame start of a dispatch follows its response before the next request
            if (frame_start) begin
                slot_cbr_reg[frame_slot] <= cfg_cbr;
            end
        end
    end

    always @(posedge clk) begin
        if (frame_start) begin
            slot_target_reg[frame_slot] <= req_cfg_reg[Q_TARGET +: 24];
            slot_bucket_reg[frame_slot] <= req_cfg_reg[Q_BUCKET +: 32];
            slot_qp_min_reg[frame_slot] <= cfg_qp_min;
            slot_qp_max_reg[frame_slot] <= cfg_qp_max;
        end
    end

    // MACROBLOCK QP PER SLOT
    gv_rc_mb u_mb (
        .clk           (clk),
        .rst_n         (rst_n),
        .desc_flat     (desc_flat),
        .slot_kill     (slot_kill),
        .frame_start   (frame_start),
        .frame_slot    (frame_slot),
        .mb_bits_valid (mb_bits_valid),
        .mb_bits_slot  (mb_bits_slot),
        .mb_bits       (mb_bits),
        .mb_qp         (mb_qp)
    );

    /* verilator lint_off UNUSEDSIGNAL */
    // A single-stream build uses one stream bit
    wire unused_ok = &{1'b0, req_stream, upd_stream, clr_stream, req_cfg_reg[127:120], req_cfg_reg[31:25]};
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
