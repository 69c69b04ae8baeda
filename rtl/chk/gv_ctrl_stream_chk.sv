// Job, record and commit checks bound into every gv_ctrl_stream
`include "gv_defs.vh"

module gv_ctrl_stream_chk #(
    parameter CFG_W          = 290,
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
    input wire       commit_pend_reg,
    input wire       do_cfg_wr,
    input wire       elig,
    input wire       wr_en,
    input wire [7:0] wr_offset,
    input wire       wr_err,
    input wire       do_commit,
    input wire [3:0] chk_result_reg,
    input wire [7:0] gen_reg,
    input wire [CFG_W-1:0] shadow_reg,
    input wire [`GV_MBN_W-1:0] sh_nmb_reg,
    input wire [`GV_D_W-1:0] desc_next,
    input wire [127:0] rc_cfg,
    input wire       finalize,
    input wire       enable_reg,
    input wire       stopping_reg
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

    // COMMITS AGAINST THE JOB QUEUE
    c_commit_idle:   cover property (do_commit && queued == 3'd0 && flight == 3'd0);
    c_commit_flight: cover property (do_commit && queued == 3'd0 && flight != 3'd0);
    c_commit_queued: cover property (do_commit && queued != 3'd0);

    // COMMITTED SHADOW PER GENERATION
    localparam C_WIDTH  = 0;
    localparam C_HEIGHT = 11;
    localparam C_LEVEL  = 22;
    localparam C_CQP    = 30;
    localparam C_IDC    = 35;
    localparam C_ALPHA  = 37;
    localparam C_BETA   = 41;
    localparam C_CBR    = 45;
    localparam C_MBRC   = 46;
    localparam C_QP     = 47;
    localparam C_QP_MIN = 53;
    localparam C_QP_MAX = 59;
    localparam C_IOFS   = 65;
    localparam C_DQP    = 71;
    localparam C_TARGET = 74;
    localparam C_BUCKET = 98;
    localparam C_FULL   = 130;
    localparam C_SLICE  = 162;
    localparam C_EPRES  = 178;
    localparam C_SKIP   = 186;

    logic [CFG_W-1:0]     snap     [0:255];
    logic [`GV_MBN_W-1:0] snap_nmb [0:255];
    logic [255:0]         snap_ok;

    always @(posedge clk) begin
        if (!rst_n) begin
            snap_ok <= '0;
        end else if (do_commit) begin
            snap[gen_reg + 8'd1]     <= shadow_reg;
            snap_nmb[gen_reg + 8'd1] <= sh_nmb_reg;
            snap_ok[gen_reg + 8'd1]  <= (chk_result_reg == 4'd0);
        end
    end

    wire [7:0]           job_gen = desc_next[`GV_D_GEN_LSB +: 8];
    wire [CFG_W-1:0]     cfg     = snap[job_gen];
    wire [10:0]          width   = cfg[C_WIDTH +: 11];
    wire [10:0]          height  = cfg[C_HEIGHT +: 11];
    wire [`GV_MBX_W-1:0] wmb     = width[10:4] + {6'd0, |width[3:0]};
    wire [`GV_MBY_W-1:0] hmb     = height[10:4] + {6'd0, |height[3:0]};

    wire desc_match =
        (desc_next[`GV_D_WIDTH_LSB +: 11] == width) &&
        (desc_next[`GV_D_HEIGHT_LSB +: 11] == height) &&
        (desc_next[`GV_D_WMB_LSB +: `GV_MBX_W] == wmb) &&
        (desc_next[`GV_D_HMB_LSB +: `GV_MBY_W] == hmb) &&
        (desc_next[`GV_D_NMB_LSB +: `GV_MBN_W] == snap_nmb[job_gen]) &&
        (desc_next[`GV_D_LEVEL_LSB +: 8] == cfg[C_LEVEL +: 8]) &&
        (desc_next[`GV_D_SLICE_MAX_LSB +: 16] == cfg[C_SLICE +: 16]) &&
        (desc_next[`GV_D_EP_RES_LSB +: 8] == cfg[C_EPRES +: 8]) &&
        (desc_next[`GV_D_SKIP_THR_LSB +: 16] == cfg[C_SKIP +: 16]) &&
        (desc_next[`GV_D_DBF_IDC_LSB +: 2] == cfg[C_IDC +: 2]) &&
        (desc_next[`GV_D_DBF_ALPHA_LSB +: 4] == cfg[C_ALPHA +: 4]) &&
        (desc_next[`GV_D_DBF_BETA_LSB +: 4] == cfg[C_BETA +: 4]) &&
        (desc_next[`GV_D_CQP_OFS_LSB +: 5] == cfg[C_CQP +: 5]) &&
        (desc_next[`GV_D_MB_RC] == cfg[C_MBRC]) &&
        (desc_next[`GV_D_QP_MIN_LSB +: 6] == cfg[C_QP_MIN +: 6]) &&
        (desc_next[`GV_D_QP_MAX_LSB +: 6] == cfg[C_QP_MAX +: 6]) &&
        (desc_next[`GV_D_DQP_MAX_LSB +: 3] == cfg[C_DQP +: 3]);

    wire rc_match = (rc_cfg == {8'd0, cfg[C_FULL +: 32], cfg[C_BUCKET +: 32], cfg[C_TARGET +: 24], 3'd0,
                                cfg[C_DQP +: 3], cfg[C_MBRC], cfg[C_CBR], cfg[C_IOFS +: 6],
                                cfg[C_QP_MAX +: 6], cfg[C_QP_MIN +: 6], cfg[C_QP +: 6]});

    // A frame is dispatched with exactly the shadow its generation committed
    a_commit_atomic: assert property (disp_take |-> snap_ok[job_gen] && desc_match && rc_match);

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
    .elig            (elig),
    .wr_en           (wr_en),
    .wr_offset       (wr_offset),
    .wr_err          (wr_err),
    .do_commit       (do_commit),
    .chk_result_reg  (chk_result_reg),
    .gen_reg         (gen_reg),
    .shadow_reg      (shadow_reg),
    .sh_nmb_reg      (sh_nmb_reg),
    .desc_next       (desc_next),
    .rc_cfg          (rc_cfg),
    .finalize        (finalize),
    .enable_reg      (enable_reg),
    .stopping_reg    (stopping_reg)
);
