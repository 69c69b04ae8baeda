// Abstract stream context for the engine proofs, with free outputs under the stream's own rules
`include "gv_defs.vh"

module gv_ctrl_stream #(
    parameter STREAM_ID    = 0,
    parameter INTER_ENABLE = 1,
    parameter JOB_W        = 202,
    parameter REC_W        = 102,
    parameter ACT_W        = 318
) (
    input  wire                       clk,
    input  wire                       rst_n,

    // REGISTER ACCESS
    input  wire                       wr_en,
    input  wire [7:0]                 wr_offset,
    input  wire [31:0]                wr_data,
    input  wire [3:0]                 wr_strb,
    output wire                       wr_err,
    input  wire [7:0]                 rd_offset,
    output wire [31:0]                rd_data,
    output wire                       rd_err,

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
    output wire                       evt_cpl,
    output wire                       evt_err,
    output wire                       rc_clr,

    // CONTEXT TABLE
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
    output wire                       rec_wr_en,
    output wire [1:0]                 rec_wr_idx,
    output wire [REC_W-1:0]           rec_wr_data,
    input  wire [REC_W-1:0]           rec_rd_data,
    output wire                       act_wr_en,
    output wire [ACT_W-1:0]           act_wr_data,
    input  wire [ACT_W-1:0]           act_rd_data,

    // RING
    output wire [`GV_ADDR_W-1:0]      ring_base,
    output wire [31:0]                ring_size,
    output wire [31:0]                ring_rd_ptr,
    input  wire [31:0]                ring_wr_ptr,
    output wire                       ring_clear
);

    // FREE CHOICES
    // Left undriven, so that the proof script turns each into a free input.
    wire                 free_elig;
    wire                 free_bad;
    wire [`GV_D_W-1:0]   free_desc;
    wire                 free_abort;
    wire                 free_finish;
    wire [31:0]          free_word;
    wire [1:0]           free_flags;

    // FLIGHT AND STOP STATE
    // These follow the real context: one frame in flight from its dispatch to
    // its completion, a stop raised by an abort in any cycle or by a bus
    // error completion, and held until nothing is in flight.
    reg                  flight_reg;
    reg [`GV_SLOT_W-1:0] flight_slot_reg;
    reg                  stopping_reg;

    wire cpl_stop = cpl_en && (cpl_status == `GV_ST_BUS_ERROR);
    wire stop_end = stopping_reg && !flight_reg && !cpl_en && free_finish;

    // In the record proof an abort comes with a register write to the stream, as in the real context
`ifdef FV_ELIG_EVENTS
    wire abort = wr_en && free_abort;
`else
    wire abort = free_abort;
`endif

    always @(posedge clk) begin
        if (!rst_n) begin
            flight_reg      <= 1'b0;
            flight_slot_reg <= {`GV_SLOT_W{1'b0}};
            stopping_reg    <= 1'b0;
        end else begin
            if (disp_take) begin
                flight_reg      <= 1'b1;
                flight_slot_reg <= disp_slot;
            end
            if (cpl_en) begin
                flight_reg <= 1'b0;
            end
            if (abort || cpl_stop) begin
                stopping_reg <= 1'b1;
            end else if (stop_end) begin
                stopping_reg <= 1'b0;
            end
        end
    end

    // DESCRIPTOR OF THE HEAD JOB
    // Frames hold one or two macroblocks in rows of one or two.
    reg [`GV_D_W-1:0] desc_small;

    always @(*) begin
        desc_small = free_desc;
        desc_small[`GV_D_STREAM_LSB +: `GV_STREAM_W] = STREAM_ID;
        desc_small[`GV_D_WMB_LSB +: `GV_MBX_W]       = {{(`GV_MBX_W-1){1'b0}}, 1'b1} + {{(`GV_MBX_W-1){1'b0}}, free_desc[`GV_D_WMB_LSB]};
        desc_small[`GV_D_NMB_LSB +: `GV_MBN_W]       = {{(`GV_MBN_W-1){1'b0}}, 1'b1} + {{(`GV_MBN_W-1){1'b0}}, free_desc[`GV_D_NMB_LSB]};
    end

    // QUEUED AND ENABLED
    // In the record proof the stream holds an enabled job, or not, from one of its own events to the
    // next, as the real context does: a register write to the stream (ENABLE, a push, a pop), a
    // dispatch or rejection and a completion. A stop disables the stream, so it holds none until a
    // later write. Elsewhere it is free in every cycle.
`ifdef FV_ELIG_EVENTS
    reg job_ready_reg;

    always @(posedge clk) begin
        if (!rst_n || abort || cpl_stop) begin
            job_ready_reg <= 1'b0;
        end else if (wr_en || disp_take || disp_reject || cpl_en) begin
            job_ready_reg <= free_elig;
        end
    end

    wire job_ready = job_ready_reg;
`else
    wire job_ready = free_elig;
`endif

    assign elig        = job_ready && !flight_reg && !stopping_reg;
    assign job_bad     = free_bad;
    assign desc_next   = desc_small;
    assign rc_cfg      = {4{free_word}};
    assign in_flight   = flight_reg;
    assign flight_slot = flight_slot_reg;
    assign stopping    = stopping_reg;
    assign wr_err      = free_flags[0];
    assign rd_data     = free_word;
    assign rd_err      = free_flags[1];
    assign evt_cpl     = cpl_en;
    assign evt_err     = cpl_stop;
    assign rc_clr      = 1'b0;
    assign ring_base   = {`GV_ADDR_W{1'b0}};
    assign ring_size   = 32'd64;
    assign ring_rd_ptr = free_word;
    assign ring_clear  = 1'b0;

    // The context table is neither written nor read: the head job's fields are free choices above
    assign push_idx    = 2'd0;
    assign disp_idx    = 2'd0;
    assign cpl_idx     = 2'd0;
    assign pop_idx     = 2'd0;
    assign rec_held    = 1'b0;
    assign rec_stored  = 1'b0;
    assign act_valid   = 1'b0;
    assign job_wr_en   = 1'b0;
    assign job_wr_data = {JOB_W{1'b0}};
    assign rec_wr_en   = 1'b0;
    assign rec_wr_idx  = 2'd0;
    assign rec_wr_data = {REC_W{1'b0}};
    assign act_wr_en   = 1'b0;
    assign act_wr_data = {ACT_W{1'b0}};

    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_ok = &{1'b0, wr_en, wr_offset, wr_data, wr_strb, rd_offset, disp_reject, cpl_bytes, cpl_offset,
                       cpl_avg_qp, cpl_oversize, progress, ring_wr_ptr, job_rd_data, rec_rd_data,
                       act_rd_data};
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
