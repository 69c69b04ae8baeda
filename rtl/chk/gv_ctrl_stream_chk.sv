// Job slot bookkeeping checks bound into every gv_ctrl_stream
`include "gv_defs.vh"

module gv_ctrl_stream_chk (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] push_ptr_reg,
    input wire [2:0] disp_ptr_reg,
    input wire [2:0] cpl_ptr_reg,
    input wire [2:0] pop_ptr_reg,
    input wire       disp_take,
    input wire       disp_reject,
    input wire       cpl_en,
    input wire       commit_pend_reg,
    input wire       do_cfg_wr,
    input wire       elig
);

    default clocking cb @(posedge clk); endclocking
    default disable iff (!rst_n);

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

    // Shadow locked while a commit is pending
    a_shadow_lock: assert property (commit_pend_reg |-> !do_cfg_wr);

endmodule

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
    .commit_pend_reg (commit_pend_reg),
    .do_cfg_wr       (do_cfg_wr),
    .elig            (elig)
);
