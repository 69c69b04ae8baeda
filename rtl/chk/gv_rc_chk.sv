// Checks bound into gv_rc and its macroblock QP unit
`include "gv_defs.vh"
module gv_rc_chk (
    input wire clk,
    input wire rst_n,
    input wire req_valid,
    input wire req_pend_reg,
    input wire upd_valid,
    input wire upd_pend_reg,
    input wire rsp_valid,
    input wire frame_start,
    input wire [3:0] state_reg,
    input wire [`GV_SLOT_W-1:0] work_slot_reg,
    input wire mb_bits_valid,
    input wire [`GV_SLOT_W-1:0] mb_bits_slot,
    input wire mb_taking,
    input wire [`GV_SLOT_W-1:0] mb_taking_slot
);

    localparam [3:0] S_BUCKET = 4'd8;

    default clocking cb @(posedge clk); endclocking

    // RESET AS THE UNIT TOOK IT
    // disable iff reads rst_n after the edge, when a one-cycle reset has
    // already ended. The copy taken at the edge turns that edge off as well.
    reg rst_sampled_reg;

    always @(posedge clk) begin
        rst_sampled_reg <= rst_n;
    end

    default disable iff (!rst_n || !rst_sampled_reg);

    reg open_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            open_reg <= 1'b0;
        end else if (req_valid) begin
            open_reg <= 1'b1;
        end else if (rsp_valid) begin
            open_reg <= 1'b0;
        end
    end

    // One request and one update may wait, a second one would overwrite it
    a_req_room: assert property (req_valid |-> !req_pend_reg && !open_reg);
    a_upd_room: assert property (upd_valid |-> !upd_pend_reg);
    a_rsp_once: assert property (rsp_valid |-> open_reg);

    // The frame start of a dispatch records the request's parameters, so no request comes between
    reg record_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            record_reg <= 1'b0;
        end else if (rsp_valid) begin
            record_reg <= 1'b1;
        end else if (frame_start) begin
            record_reg <= 1'b0;
        end
    end

    a_req_recorded: assert property (req_valid |-> !record_reg);

    // A completion reads the slot's sums, so the slot's last report must have been added by then. The
    // control unit completes a frame long after that report, because the writer and deblocking follow it.
    a_sums_final: assert property (state_reg >= S_BUCKET |->
                                   !(mb_bits_valid && mb_bits_slot == work_slot_reg) &&
                                   !(mb_taking && mb_taking_slot == work_slot_reg));

endmodule

bind gv_rc gv_rc_chk u_gv_rc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (req_valid),
    .req_pend_reg (req_pend_reg),
    .upd_valid    (upd_valid),
    .upd_pend_reg (upd_pend_reg),
    .rsp_valid      (rsp_valid),
    .frame_start    (frame_start),
    .state_reg      (state_reg),
    .work_slot_reg  (work_slot_reg),
    .mb_bits_valid  (mb_bits_valid),
    .mb_bits_slot   (mb_bits_slot),
    .mb_taking      (u_mb.bits_valid_reg || (u_mb.state_reg != 4'd0 && u_mb.state_reg <= 4'd4)),
    .mb_taking_slot (u_mb.bits_valid_reg ? u_mb.bits_slot_reg : u_mb.job_slot_reg)
);

// Macroblock QP timing and plan checks bound into gv_rc_mb
module gv_rc_mb_chk (
    input wire                                clk,
    input wire                                rst_n,
    input wire [`GV_NUM_SLOTS-1:0]            slot_kill,
    input wire                                frame_start,
    input wire [`GV_SLOT_W-1:0]               frame_slot,
    input wire                                mb_bits_valid,
    input wire [`GV_SLOT_W-1:0]               mb_bits_slot,
    input wire [3:0]                          state_reg,
    input wire                                start,
    input wire                                cancel,
    input wire [`GV_SLOT_W-1:0]               bits_slot_reg,
    input wire [`GV_SLOT_W-1:0]               job_slot_reg,
    input wire [`GV_NUM_SLOTS-1:0]            plan_ready,
    input wire                                job_mbrc,
    input wire [`GV_MBN_W-1:0]                job_n,
    input wire [`GV_MBN_W:0]                  ahead,
    input wire [45:0]                         job_p,
    input wire [31:0]                         row_value,
    input wire [45:0]                         job_total,
    input wire [44:0]                         job_u,
    input wire [30:0]                         row_share,
    input wire [44:0]                         job_share,
    input wire [6:0]                          job_row,
    input wire [6:0]                          job_h,
    input wire                                row_last,
    input wire [4:0]                          weight_reg,
    input wire [5:0]                          job_qp_min,
    input wire [5:0]                          job_qp_max,
    input wire [5:0]                          qp_result
);

    localparam [3:0] J_IDLE = 4'd0;
    localparam [3:0] J_SUM  = 4'd4;
    localparam [3:0] J_QP   = 4'd15;

    default clocking cb @(posedge clk); endclocking

    // RESET AS THE UNIT TOOK IT
    // disable iff reads rst_n after the edge, when a one-cycle reset has
    // already ended. The copy taken at the edge turns that edge off as well.
    reg rst_sampled_reg;

    always @(posedge clk) begin
        rst_sampled_reg <= rst_n;
    end

    default disable iff (!rst_n || !rst_sampled_reg);

    // NEXT QP FINAL PER SLOT
    wire qp_begin = (state_reg == J_SUM) && !cancel && job_mbrc && (ahead + 1'b1 < {1'b0, job_n});
    wire qp_end   = (state_reg == J_QP) && !cancel;

    reg [`GV_NUM_SLOTS-1:0] owed_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            owed_reg <= '0;
        end else begin
            for (int s = 0; s < `GV_NUM_SLOTS; s++) begin
                if (slot_kill[s] || (frame_start && frame_slot == s)) begin
                    owed_reg[s] <= 1'b0;
                end else if (qp_begin && job_slot_reg == s) begin
                    owed_reg[s] <= 1'b1;
                end else if (qp_end && job_slot_reg == s) begin
                    owed_reg[s] <= 1'b0;
                end
            end
        end
    end

    // MD takes MB i + 1 at the earliest in the cycle after it reports MB i, and the QP of MB i + 1 moves to
    // rc_mb_qp in that cycle, so it must be final when MB i is reported
    a_qp_ready: assert property (mb_bits_valid && !slot_kill[mb_bits_slot] |-> !owed_reg[mb_bits_slot]);

    // One report at a time, and the frame plan is set up before the first report of its frame
    a_engine_free: assert property (start |-> state_reg == J_IDLE);
    a_plan_ready:  assert property (start |-> plan_ready[bits_slot_reg]);

    // The plans and profile shares of all the MBs of a frame add up to the frame's, and no row past the frame
    // is written
    a_plan_total: assert property ((state_reg == J_SUM) && !cancel && (ahead == {1'b0, job_n}) |->
                                   job_p + {14'd0, row_value} == job_total);
    a_share_total: assert property ((state_reg == J_SUM) && !cancel && (ahead == {1'b0, job_n}) |->
                                    job_u + {14'd0, row_share} == job_share);
    a_row_inside: assert property ((state_reg == J_SUM) && !cancel && row_last |-> job_row < job_h);

    a_weight:    assert property (state_reg == J_QP |-> weight_reg <= 5'd16);
    a_qp_bounds: assert property (qp_end && job_qp_min <= job_qp_max |->
                                  qp_result >= job_qp_min && qp_result <= job_qp_max);

endmodule

bind gv_rc_mb gv_rc_mb_chk u_gv_rc_mb_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot_kill     (slot_kill),
    .frame_start   (frame_start),
    .frame_slot    (frame_slot),
    .mb_bits_valid (mb_bits_valid),
    .mb_bits_slot  (mb_bits_slot),
    .state_reg     (state_reg),
    .start         (start),
    .cancel        (cancel),
    .bits_slot_reg (bits_slot_reg),
    .job_slot_reg  (job_slot_reg),
    .plan_ready    (plan_ready),
    .job_mbrc      (job_mbrc),
    .job_n         (job_n),
    .ahead         (ahead),
    .job_p         (job_p),
    .row_value     (row_value),
    .job_total     (job_total),
    .job_u         (job_u),
    .row_share     (row_share),
    .job_share     (job_share),
    .job_row       (job_row),
    .job_h         (job_h),
    .row_last      (row_last),
    .weight_reg    (weight_reg),
    .job_qp_min    (job_qp_min),
    .job_qp_max    (job_qp_max),
    .qp_result     (qp_result)
);
