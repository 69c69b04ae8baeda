// Job and record checks bound into every gv_ctrl_stream
`include "gv_defs.vh"

module gv_ctrl_stream_chk #(
    parameter PROGRESS_LIMIT = 120000000 // sixteen frames of 8,704 MBs at 720 cycles, with margin
) (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] push_ptr_reg,
    input wire [2:0] disp_ptr_reg,
    input wire [2:0] cpl_ptr_reg,
    input wire [2:0] pop_ptr_reg,
    input wire       disp_take,
    input wire       disp_reject,
    input wire       cpl_en,
    input wire       elig,
    input wire       wr_en,
    input wire [7:0] wr_offset,
    input wire       wr_err,
    input wire       finalize,
    input wire       enable_reg,
    input wire       stopping_reg,
    input wire       do_commit,
    input wire [3:0] cancel_reg,
    input wire       rec_wr_en,
    input wire [1:0] rec_wr_idx
);

    default clocking cb @(posedge clk); endclocking

    // RESET AS THE UNIT TOOK IT
    // disable iff reads rst_n after the edge, when a one-cycle reset has
    // already ended. The copy taken at the edge turns that edge off as well.
    reg rst_sampled_reg;

    always @(posedge clk) begin
        rst_sampled_reg <= rst_n;
    end

    default disable iff (!rst_n || !rst_sampled_reg);

    wire [2:0] held     = push_ptr_reg - pop_ptr_reg;
    wire [2:0] queued   = push_ptr_reg - disp_ptr_reg;
    wire [2:0] flight   = disp_ptr_reg - cpl_ptr_reg;
    wire [2:0] records  = cpl_ptr_reg - pop_ptr_reg;

    // Every held job is in exactly one of queued, in flight or completed
    a_held_max:   assert property (held <= 3'd4);
    a_partition:  assert property ({1'b0, queued} + {1'b0, flight} + {1'b0, records} == {1'b0, held});
    a_one_flight: assert property (flight <= 3'd1);

    // Each job completes once, in order
    a_cpl_step:   assert property (cpl_en |=> cpl_ptr_reg == $past(cpl_ptr_reg) + 3'd1);
    a_take_elig:  assert property (disp_take || disp_reject |-> elig);
    a_no_overlap: assert property (!(cpl_en && (disp_take || disp_reject)));

    // COMMITS AGAINST THE JOB QUEUE
    c_commit_idle:   cover property (do_commit && queued == 3'd0 && flight == 3'd0);
    c_commit_flight: cover property (do_commit && queued == 3'd0 && flight != 3'd0);
    c_commit_queued: cover property (do_commit && queued != 3'd0);

    // RECORDS AGAINST ACCEPTED JOBS
    // Events are counted where they happen, independently of the pointers.
    wire       accept  = wr_en && !wr_err && (wr_offset == 8'h88);
    wire       pop     = wr_en && !wr_err && (wr_offset == 8'hA4);
    wire [2:0] written = {2'd0, cpl_en} + {2'd0, disp_reject} + (finalize ? queued : 3'd0);
    int        unrecorded;   // accepted jobs without a record
    int        unpopped;     // records not yet popped
    bit [1:0]  next_record;  // record position of the oldest such job
    int        waited;       // live cycles since the last record

    always @(posedge clk) begin
        if (!rst_n) begin
            unrecorded  <= 0;
            unpopped    <= 0;
            next_record <= 2'd0;
            waited      <= 0;
        end else begin
            unrecorded  <= unrecorded + int'(accept) - int'(written);
            unpopped    <= unpopped + int'(written) - int'(pop);
            next_record <= next_record + written[1:0];
            if ((written != 3'd0) || (unrecorded == 0)) begin
                waited <= 0;
            end else if (enable_reg || stopping_reg || (flight != 3'd0)) begin
                waited <= waited + 1;
            end
        end
    end

    a_no_lost_or_extra: assert property (unrecorded >= 0 && unrecorded + unpopped <= 4 && unpopped >= 0);
    a_record_order:     assert property (cpl_en |-> cpl_ptr_reg[1:0] == next_record);
    a_cancel_order:     assert property (disp_reject || finalize |-> disp_ptr_reg[1:0] == next_record);
    a_record_progress:  assert property (waited < PROGRESS_LIMIT);

    // CANCELLED RECORDS WITHOUT A RAM WORD
    // A marked position holds an unpopped record, and a record written to the RAM is never marked.
    genvar g;
    generate
        for (g = 0; g < 4; g = g + 1) begin : g_cancel
            wire [1:0] age = g[1:0] - pop_ptr_reg[1:0];
            a_cancel_held: assert property (cancel_reg[g] |-> {1'b0, age} < records);
        end
    endgenerate

    a_cancel_write: assert property (rec_wr_en |-> !cancel_reg[rec_wr_idx]);
    a_record_write: assert property (rec_wr_en == (cpl_en || disp_reject || (finalize && queued != 3'd0)));

endmodule

`ifndef GV_FORMAL_INVARIANTS
bind gv_ctrl_stream gv_ctrl_stream_chk u_gv_ctrl_stream_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .push_ptr_reg    (push_ptr_reg),
    .disp_ptr_reg    (disp_ptr_reg),
    .cpl_ptr_reg     (cpl_ptr_reg),
    .pop_ptr_reg     (pop_ptr_reg),
    .disp_take       (disp_take),
    .disp_reject     (disp_reject),
    .cpl_en          (cpl_en),
    .elig            (elig),
    .wr_en           (wr_en),
    .wr_offset       (wr_offset),
    .wr_err          (wr_err),
    .finalize        (finalize),
    .enable_reg      (enable_reg),
    .stopping_reg    (stopping_reg),
    .do_commit       (do_commit),
    .cancel_reg      (cancel_reg),
    .rec_wr_en       (rec_wr_en),
    .rec_wr_idx      (rec_wr_idx)
);
`endif

// INDUCTION INVARIANTS
// Written as single expressions, so that the formal harnesses read this module too.
module gv_ctrl_stream_inv #(
    parameter STALL_LIMIT = 120000000 // as the record progress limit
) (
    input wire        clk,
    input wire        rst_n,
    input wire        enable_reg,
    input wire        disp_take,
    input wire        disp_reject,
    input wire        cpl_en,
    input wire        finalize,
    input wire [2:0]  push_ptr_reg,
    input wire [2:0]  disp_ptr_reg,
    input wire [2:0]  cpl_ptr_reg,
    input wire [2:0]  pop_ptr_reg,
    input wire        stopping_reg,
    input wire        resetting_reg,
    input wire        commit_pend_reg,
    input wire        gen_bad_reg,
    input wire [10:0] sh_width,
    input wire [10:0] sh_height,
    input wire [6:0]  sh_wmb_reg,
    input wire [6:0]  sh_hmb_reg
);

    wire [2:0] held    = push_ptr_reg - pop_ptr_reg;
    wire [2:0] queued  = push_ptr_reg - disp_ptr_reg;
    wire [2:0] flight  = disp_ptr_reg - cpl_ptr_reg;
    wire [2:0] records = cpl_ptr_reg - pop_ptr_reg;
    wire [6:0] wmb     = sh_width[10:4] + {6'd0, |sh_width[3:0]};
    wire [6:0] hmb     = sh_height[10:4] + {6'd0, |sh_height[3:0]};

    // JOB POINTERS
    a_inv_pointers:  assert property (@(posedge clk) disable iff (!rst_n)
                                      (held <= 3'd4) && (flight <= 3'd1) &&
                                      ({1'b0, queued} + {1'b0, flight} + {1'b0, records} == {1'b0, held}));
    a_inv_resetting: assert property (@(posedge clk) disable iff (!rst_n) !resetting_reg || stopping_reg);

    // JOBS WITHOUT A RECORD
    // Live cycles since the last dispatch, rejection, completion or cancel while a job has no
    // record. The control harness asserts a bound on it under fair units, and every job takes at
    // most two such steps.
    reg [31:0] stall_reg;

    wire owed = (push_ptr_reg != cpl_ptr_reg);
    wire step = disp_take || disp_reject || cpl_en || finalize;
    wire live = enable_reg || stopping_reg || (flight != 3'd0);

    always @(posedge clk) begin
        if (!rst_n || step || !owed) begin
            stall_reg <= 32'd0;
        end else if (live && (stall_reg != 32'hFFFFFFFF)) begin
            stall_reg <= stall_reg + 32'd1;
        end
    end

    // The proofs assert their own bound on the count, because this one holds only under fair units.
`ifndef GV_FORMAL_INVARIANTS
    a_stall_limit:   assert property (@(posedge clk) disable iff (!rst_n) stall_reg < STALL_LIMIT);
`endif

    // PENDING COMMIT
    // The shadow is frozen while a commit is pending, and the engine lets its sizes settle first.
    a_inv_pending:   assert property (@(posedge clk) disable iff (!rst_n) !commit_pend_reg || !gen_bad_reg);
    a_inv_sizes:     assert property (@(posedge clk) disable iff (!rst_n)
                                      !commit_pend_reg || ((sh_wmb_reg == wmb) && (sh_hmb_reg == hmb)));

endmodule

bind gv_ctrl_stream gv_ctrl_stream_inv u_gv_ctrl_stream_inv (
    .clk             (clk),
    .rst_n           (rst_n),
    .enable_reg      (enable_reg),
    .disp_take       (disp_take),
    .disp_reject     (disp_reject),
    .cpl_en          (cpl_en),
    .finalize        (finalize),
    .push_ptr_reg    (push_ptr_reg),
    .disp_ptr_reg    (disp_ptr_reg),
    .cpl_ptr_reg     (cpl_ptr_reg),
    .pop_ptr_reg     (pop_ptr_reg),
    .stopping_reg    (stopping_reg),
    .resetting_reg   (resetting_reg),
    .commit_pend_reg (u_cfg.commit_pend_reg),
    .gen_bad_reg     (u_cfg.gen_bad_reg),
    .sh_width        (u_cfg.shadow_reg[10:0]),
    .sh_height       (u_cfg.shadow_reg[21:11]),
    .sh_wmb_reg      (u_cfg.sh_wmb_reg),
    .sh_hmb_reg      (u_cfg.sh_hmb_reg)
);
