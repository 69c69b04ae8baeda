// Commit and record proof harness around one gv_ctrl_stream and its context words, driven as the engine drives them
`include "gv_defs.vh"

module gv_ctrl_stream_fv (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  wr_en,
    input wire [7:0]            wr_offset,
    input wire [31:0]           wr_data,
    input wire [3:0]            wr_strb,
    input wire                  disp_take,
    input wire [`GV_SLOT_W-1:0] disp_slot,
    input wire                  disp_reject,
    input wire                  cpl_en,
    input wire [3:0]            cpl_status,
    input wire [7:0]            watch_gen,
    input wire [8:0]            watch_bit,
    input wire                  watch_pick
);

    // SHADOW FIELDS OF THE STREAM CONTEXT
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
    localparam C_IDRP   = 202;
    localparam C_RBASE  = 218;
    localparam C_RSIZE  = 258;
    localparam CFG_W    = 290;
    localparam JOB_W    = 202;
    localparam REC_W    = 102;
    localparam ACT_W    = C_RBASE + `GV_MBX_W + `GV_MBY_W + `GV_MBN_W;

    // ENGINE SPACING
    // A COMMIT reads checks that trail the shadow by four cycles, and the
    // engine waits five cycles before every write. Other writes and the
    // dispatches are let through at any spacing, which allows more than the
    // engine does.
    localparam [3:0] COMMIT_GAP = 4'd4;

    // DUT
    wire                  wr_err;
    wire [31:0]           rd_data;
    wire                  rd_err;
    wire                  elig;
    wire                  job_bad;
    wire [`GV_D_W-1:0]    desc_next;
    wire [127:0]          rc_cfg;
    wire                  in_flight;
    wire [`GV_SLOT_W-1:0] flight_slot;
    wire                  stopping;
    wire                  evt_cpl;
    wire                  evt_err;
    wire                  rc_clr;
    wire [`GV_ADDR_W-1:0] ring_base;
    wire [31:0]           ring_size;
    wire [31:0]           ring_rd_ptr;
    wire                  ring_clear;
    wire [1:0]            push_idx;
    wire [1:0]            disp_idx;
    wire [1:0]            cpl_idx;
    wire [1:0]            pop_idx;
    wire                  rec_held;
    wire                  rec_stored;
    wire                  act_valid;
    wire                  job_wr_en;
    wire [JOB_W-1:0]      job_wr_data;
    wire [JOB_W-1:0]      job_rd_data;
    wire                  rec_wr_en;
    wire [1:0]            rec_wr_idx;
    wire [REC_W-1:0]      rec_wr_data;
    wire [REC_W-1:0]      rec_rd_data;
    wire                  act_wr_en;
    wire [ACT_W-1:0]      act_wr_data;
    wire [ACT_W-1:0]      act_rd_data;

    gv_ctrl_stream #(
        .STREAM_ID    (0),
        .INTER_ENABLE (1),
        .JOB_W        (JOB_W),
        .REC_W        (REC_W),
        .ACT_W        (ACT_W)
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .wr_en        (wr_en),
        .wr_offset    (wr_offset),
        .wr_data      (wr_data),
        .wr_strb      (wr_strb),
        .wr_err       (wr_err),
        .rd_offset    (8'd0),
        .rd_data      (rd_data),
        .rd_err       (rd_err),
        .elig         (elig),
        .job_bad      (job_bad),
        .desc_next    (desc_next),
        .rc_cfg       (rc_cfg),
        .disp_take    (disp_take),
        .disp_slot    (disp_slot),
        .disp_reject  (disp_reject),
        .cpl_en       (cpl_en),
        .cpl_status   (cpl_status),
        .cpl_bytes    (32'd0),
        .cpl_offset   (32'd0),
        .cpl_avg_qp   (6'd0),
        .cpl_oversize (8'd0),
        .in_flight    (in_flight),
        .flight_slot  (flight_slot),
        .stopping     (stopping),
        .progress     ({`GV_MBN_W{1'b0}}),
        .evt_cpl      (evt_cpl),
        .evt_err      (evt_err),
        .rc_clr       (rc_clr),
        .push_idx     (push_idx),
        .disp_idx     (disp_idx),
        .cpl_idx      (cpl_idx),
        .pop_idx      (pop_idx),
        .rec_held     (rec_held),
        .rec_stored   (rec_stored),
        .act_valid    (act_valid),
        .job_wr_en    (job_wr_en),
        .job_wr_data  (job_wr_data),
        .job_rd_data  (job_rd_data),
        .rec_wr_en    (rec_wr_en),
        .rec_wr_idx   (rec_wr_idx),
        .rec_wr_data  (rec_wr_data),
        .rec_rd_data  (rec_rd_data),
        .act_wr_en    (act_wr_en),
        .act_wr_data  (act_wr_data),
        .act_rd_data  (act_rd_data),
        .ring_base    (ring_base),
        .ring_size    (ring_size),
        .ring_rd_ptr  (ring_rd_ptr),
        .ring_wr_ptr  (32'd0),
        .ring_clear   (ring_clear)
    );

    // CONTEXT WORDS
    // The job word is read in every cycle at the position the next dispatch or completion takes, and
    // the active word whenever it has been written. An event below is let through only after a cycle
    // without one, so the words it sees are those of the current pointers. The engine leaves at least
    // that gap, from its read state to the dispatch or completion.
    gv_ram_1r1w #(
        .WIDTH (JOB_W),
        .DEPTH (4)
    ) u_job_ram (
        .clk     (clk),
        .wr_en   (job_wr_en),
        .wr_addr (push_idx),
        .wr_data (job_wr_data),
        .rd_en   (in_flight || (u_dut.queued != 3'd0)),
        .rd_addr (in_flight ? cpl_idx : disp_idx),
        .rd_data (job_rd_data)
    );

    gv_ram_1r1w #(
        .WIDTH (REC_W),
        .DEPTH (4)
    ) u_rec_ram (
        .clk     (clk),
        .wr_en   (rec_wr_en),
        .wr_addr (rec_wr_idx),
        .wr_data (rec_wr_data),
        .rd_en   (rec_stored),
        .rd_addr (pop_idx),
        .rd_data (rec_rd_data)
    );

    gv_ram_1r1w #(
        .WIDTH (ACT_W),
        .DEPTH (1)
    ) u_act_ram (
        .clk     (clk),
        .wr_en   (act_wr_en),
        .wr_addr (1'b0),
        .wr_data (act_wr_data),
        .rd_en   (act_valid),
        .rd_addr (1'b0),
        .rd_data (act_rd_data)
    );

    reg event_q;

    always @(posedge clk) begin
        event_q <= !rst_n || wr_en || disp_take || disp_reject || cpl_en || u_dut.finalize;
    end

    always @(*) begin
        if (disp_take || disp_reject || cpl_en) begin
            assume (!event_q);
        end
    end

    // CYCLE ZERO IS RESET
    reg first_reg = 1'b1;

    always @(posedge clk) begin
        first_reg <= 1'b0;
    end

    always @(*) begin
        if (first_reg) begin
            assume (!rst_n);
        end else begin
            assume (rst_n);
        end
    end

    // ENGINE ORDER
    reg [3:0] since_wr_reg;
    reg [7:0] watch_gen_q;
    reg [8:0] watch_bit_q;

    always @(posedge clk) begin
        watch_gen_q <= watch_gen;
        watch_bit_q <= watch_bit;
        if (!rst_n) begin
            since_wr_reg <= 4'd0;
        end else if (wr_en) begin
            since_wr_reg <= 4'd0;
        end else if (since_wr_reg != 4'hF) begin
            since_wr_reg <= since_wr_reg + 4'd1;
        end
    end

    always @(*) begin
        if (!first_reg) begin
            assume (watch_gen == watch_gen_q);
            assume (watch_bit == watch_bit_q);
        end
        assume (watch_bit < `GV_D_W);
        assume ({2'd0, wr_en} + {2'd0, disp_take} + {2'd0, disp_reject} + {2'd0, cpl_en} <= 3'd1);
        if (wr_en) begin
            assume (wr_offset[1:0] == 2'd0);
`ifdef FV_NARROW
            // the registers a commit, an enable and a push need, with full strobes
            assume ((wr_offset == 8'h00) || (wr_offset == 8'h04) || (wr_offset == 8'h20) ||
                    (wr_offset == 8'h24) || (wr_offset == 8'h54) || (wr_offset == 8'h70) ||
                    (wr_offset == 8'h88));
            assume (wr_strb == 4'hF);
`endif
            if ((wr_offset == 8'h04) && wr_strb[0] && wr_data[0]) begin
                assume (since_wr_reg >= COMMIT_GAP);
            end
        end
        if (disp_take) begin
            assume (elig && !job_bad);
        end
        if (disp_reject) begin
            assume (elig && job_bad);
        end
        if (cpl_en) begin
            assume (in_flight && (cpl_status <= `GV_ST_ABORTED));
            if (cpl_status == `GV_ST_ABORTED) begin
                assume (stopping);
            end
        end
    end

`ifdef FV_NO_REUSE
    // KNOWN ISSUE KEPT OUT
    // A job pushed while a commit is pending applies whatever commit is
    // pending at its dispatch, so a second commit made before the job leaves
    // the queue is applied under the first one's generation. The main proof
    // leaves out commits made while such a job is queued.
    reg [2:0] fresh_queued_reg;   // queued jobs pushed while a commit was pending

    always @(posedge clk) begin
        if (!rst_n) begin
            fresh_queued_reg <= 3'd0;
        end else if (u_dut.finalize) begin
            fresh_queued_reg <= 3'd0;
        end else begin
            fresh_queued_reg <= fresh_queued_reg
                                + {2'd0, wr_en && (wr_offset == 8'h88) && !wr_err && u_dut.commit_pend}
                                - {2'd0, (disp_take || disp_reject) && u_dut.head_job[201]};
        end
    end

    always @(*) begin
        if (u_dut.do_commit) begin
            assume (fresh_queued_reg == 3'd0);
        end
    end
`endif

    // SNAPSHOT OF THE WATCHED COMMIT
    wire [CFG_W-1:0] shadow     = u_dut.u_cfg.shadow_reg;
    wire             commit     = u_dut.do_commit;
    wire [3:0]       chk_result = u_dut.u_cfg.chk_result_reg;
    wire [7:0]       gen        = u_dut.u_cfg.gen_reg;
    wire             apply      = u_dut.apply;
    reg  [CFG_W-1:0] snap_reg;
    reg              snap_valid_reg;

`ifdef CHECK_ATOMIC
    // One commit, chosen freely, is watched instead of one generation, because the generation
    // wraps after 256 commits and an unbounded proof reaches that.
    reg  pick_done_reg;
    wire pick = commit && watch_pick && !pick_done_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            pick_done_reg <= 1'b0;
        end else if (pick) begin
            pick_done_reg <= 1'b1;
        end
    end
`else
    wire pick = commit && (gen + 8'd1 == watch_gen);
`endif

    always @(posedge clk) begin
        if (!rst_n) begin
            snap_valid_reg <= 1'b0;
        end else if (pick) begin
            snap_reg       <= shadow;
            snap_valid_reg <= (chk_result == 4'd0);
        end
    end

    wire [10:0]          snap_width  = snap_reg[C_WIDTH +: 11];
    wire [10:0]          snap_height = snap_reg[C_HEIGHT +: 11];
    wire [`GV_MBX_W-1:0] snap_wmb    = snap_width[10:4] + {6'd0, |snap_width[3:0]};
    wire [`GV_MBY_W-1:0] snap_hmb    = snap_height[10:4] + {6'd0, |snap_height[3:0]};
    wire [5:0]           snap_wmb4   = {1'b0, snap_wmb[6:2]} + {5'd0, |snap_wmb[1:0]};

    // Expected configuration fields of the descriptor and rate-control request
    reg [`GV_D_W-1:0] expect_desc;
    reg [`GV_D_W-1:0] desc_mask;
    reg [127:0]       expect_rc;

    always @(*) begin
        expect_desc = {`GV_D_W{1'b0}};
        desc_mask   = {`GV_D_W{1'b0}};
        expect_desc[`GV_D_WIDTH_LSB +: 11]          = snap_width;
        expect_desc[`GV_D_HEIGHT_LSB +: 11]         = snap_height;
        expect_desc[`GV_D_WMB_LSB +: `GV_MBX_W]     = snap_wmb;
        expect_desc[`GV_D_HMB_LSB +: `GV_MBY_W]     = snap_hmb;
        expect_desc[`GV_D_REC_STR_LSB +: 16]        = {4'd0, snap_wmb4, 6'd0};
        expect_desc[`GV_D_LEVEL_LSB +: 8]           = snap_reg[C_LEVEL +: 8];
        expect_desc[`GV_D_SLICE_MAX_LSB +: 16]      = snap_reg[C_SLICE +: 16];
        expect_desc[`GV_D_EP_RES_LSB +: 8]          = snap_reg[C_EPRES +: 8];
        expect_desc[`GV_D_SKIP_THR_LSB +: 16]       = snap_reg[C_SKIP +: 16];
        expect_desc[`GV_D_DBF_IDC_LSB +: 2]         = snap_reg[C_IDC +: 2];
        expect_desc[`GV_D_DBF_ALPHA_LSB +: 4]       = snap_reg[C_ALPHA +: 4];
        expect_desc[`GV_D_DBF_BETA_LSB +: 4]        = snap_reg[C_BETA +: 4];
        expect_desc[`GV_D_CQP_OFS_LSB +: 5]         = snap_reg[C_CQP +: 5];
        expect_desc[`GV_D_MB_RC]                    = snap_reg[C_MBRC] && snap_reg[C_CBR];
        expect_desc[`GV_D_QP_MIN_LSB +: 6]          = snap_reg[C_QP_MIN +: 6];
        expect_desc[`GV_D_QP_MAX_LSB +: 6]          = snap_reg[C_QP_MAX +: 6];
        expect_desc[`GV_D_DQP_MAX_LSB +: 3]         = snap_reg[C_DQP +: 3];
        desc_mask[`GV_D_WIDTH_LSB +: 11]            = {11{1'b1}};
        desc_mask[`GV_D_HEIGHT_LSB +: 11]           = {11{1'b1}};
        desc_mask[`GV_D_WMB_LSB +: `GV_MBX_W]       = {`GV_MBX_W{1'b1}};
        desc_mask[`GV_D_HMB_LSB +: `GV_MBY_W]       = {`GV_MBY_W{1'b1}};
        desc_mask[`GV_D_REC_STR_LSB +: 16]          = 16'hFFFF;
        desc_mask[`GV_D_LEVEL_LSB +: 8]             = 8'hFF;
        desc_mask[`GV_D_SLICE_MAX_LSB +: 16]        = 16'hFFFF;
        desc_mask[`GV_D_EP_RES_LSB +: 8]            = 8'hFF;
        desc_mask[`GV_D_SKIP_THR_LSB +: 16]         = 16'hFFFF;
        desc_mask[`GV_D_DBF_IDC_LSB +: 2]           = 2'b11;
        desc_mask[`GV_D_DBF_ALPHA_LSB +: 4]         = 4'hF;
        desc_mask[`GV_D_DBF_BETA_LSB +: 4]          = 4'hF;
        desc_mask[`GV_D_CQP_OFS_LSB +: 5]           = 5'h1F;
        desc_mask[`GV_D_MB_RC]                      = 1'b1;
        desc_mask[`GV_D_QP_MIN_LSB +: 6]            = 6'h3F;
        desc_mask[`GV_D_QP_MAX_LSB +: 6]            = 6'h3F;
        desc_mask[`GV_D_DQP_MAX_LSB +: 3]           = 3'h7;
        expect_rc = {8'd0, snap_reg[C_FULL +: 32], snap_reg[C_BUCKET +: 32], snap_reg[C_TARGET +: 24], 3'd0,
                     snap_reg[C_DQP +: 3], snap_reg[C_MBRC], snap_reg[C_CBR], snap_reg[C_IOFS +: 6],
                     snap_reg[C_QP_MAX +: 6], snap_reg[C_QP_MIN +: 6], snap_reg[C_QP +: 6]};
    end

    // One arbitrary bit of each is compared, which covers every bit and keeps
    // the proof small. The MB count is left out because comparing two products
    // taken at different times stalls the solver. Its factors are checked.
    wire desc_match = !desc_mask[watch_bit] || (desc_next[watch_bit] == expect_desc[watch_bit]);
    wire rc_match   = (rc_cfg[watch_bit[6:0]] == expect_rc[watch_bit[6:0]]);

    wire ring_match = (ring_base == snap_reg[C_RBASE +: 40]) && (ring_size == snap_reg[C_RSIZE +: 32]);

    reg ring_watch_reg;   // the watched generation was the last one applied

    always @(posedge clk) begin
        if (!rst_n) begin
            ring_watch_reg <= 1'b0;
        end else if (disp_take && apply) begin
            ring_watch_reg <= (desc_next[`GV_D_GEN_LSB +: 8] == watch_gen);
        end
    end

`ifdef CHECK_ATOMIC
    // JOBS OF THE WATCHED COMMIT
    // A job belongs to the watched commit when that commit is the stream's generation at its push.
    // The active word and the generation are followed as the context replaces them.
    wire [1:0]  disp_at    = u_dut.disp_idx;
    wire [2:0]  queued_now = u_dut.queued;
    wire        pend       = u_dut.u_cfg.commit_pend_reg;
    wire        taken      = u_dut.u_cfg.commit_taken_reg;
    reg         gen_watched_reg;    // the stream's generation is the watched commit
    reg         act_watched_reg;    // the active word holds the watched commit
    reg  [3:0]  job_watched_reg;    // per job position

    always @(posedge clk) begin
        if (!rst_n) begin
            gen_watched_reg <= 1'b0;
            act_watched_reg <= 1'b0;
            job_watched_reg <= 4'd0;
        end else begin
            if (commit) begin
                gen_watched_reg <= pick;
            end
            if (u_dut.finalize && u_dut.resetting_reg) begin
                gen_watched_reg <= act_watched_reg;
            end
            if (disp_take && apply) begin
                act_watched_reg <= gen_watched_reg;
            end
            if (u_dut.do_push) begin
                job_watched_reg[u_dut.push_idx] <= gen_watched_reg;
            end
        end
    end

    // The active word holds the fields below the ring base, then the MB sizes
    wire [C_RBASE-1:0]    act_cfg = u_act_ram.g_flops.mem[0][C_RBASE-1:0];
    wire [`GV_MBX_W-1:0]  act_wmb = u_act_ram.g_flops.mem[0][C_RBASE +: `GV_MBX_W];
    wire [`GV_MBY_W-1:0]  act_hmb = u_act_ram.g_flops.mem[0][C_RBASE + `GV_MBX_W +: `GV_MBY_W];

    // per job position: queued, apply flag, rejected, generation, watched, flagged job ahead
    wire [3:0] job_queued;
    wire [3:0] job_flag;
    wire [3:0] job_ok;
    wire [3:0] job_behind;

    genvar g;
    generate
        for (g = 0; g < 4; g = g + 1) begin : g_job
            wire [JOB_W-1:0] word  = u_job_ram.g_flops.mem[g];
            wire [1:0]       age   = g[1:0] - disp_at;
            wire [3:0]       ahead;
            wire             fresh = pend && taken && (word[199:192] == gen) &&
                                     (job_watched_reg[g] == gen_watched_reg);
            assign job_queued[g] = ({1'b0, age} < queued_now);
            assign job_flag[g]   = job_queued[g] && word[201];
            for (genvar h = 0; h < 4; h = h + 1) begin : g_ahead
                wire [1:0] other = h[1:0] - disp_at;
                assign ahead[h] = job_flag[h] && (other < age);
            end
            assign job_behind[g] = (ahead != 4'd0);
            assign job_ok[g] = !job_queued[g] ||
                               (word[201] ? (fresh && !word[200]) :
                                            (word[200] || (job_behind[g] ? fresh :
                                                                           (job_watched_reg[g] == act_watched_reg))));
        end
    endgenerate

    wire [3:0] flag_count = {3'd0, job_flag[0]} + {3'd0, job_flag[1]} + {3'd0, job_flag[2]} + {3'd0, job_flag[3]};

    wire [2:0] rd_at   = in_flight ? {1'b0, cpl_idx} : {1'b0, disp_idx};
    wire       job_now = (job_rd_data == u_job_ram.g_flops.mem[rd_at[1:0]]);
    wire       act_now = (act_rd_data == u_act_ram.g_flops.mem[0]);

    always @(posedge clk) begin
        if (rst_n && !first_reg) begin
            if (disp_take && job_watched_reg[disp_at]) begin
                a_atomic_desc: assert (snap_valid_reg &&
                                       ((desc_next & desc_mask) == (expect_desc & desc_mask)) &&
                                       (rc_cfg == expect_rc));
            end
            if (act_watched_reg) begin
                a_atomic_ring: assert (ring_match);
            end

            // induction invariants
            a_inv_shadow:  assert (!(pend && gen_watched_reg) || (snap_valid_reg && (shadow == snap_reg)));
            a_inv_active:  assert (!act_watched_reg ||
                                   (snap_valid_reg && u_dut.u_cfg.active_valid_reg && (act_cfg == snap_reg[C_RBASE-1:0]) &&
                                    (act_wmb == snap_wmb) && (act_hmb == snap_hmb) && ring_match));
            a_inv_picked:  assert (pick_done_reg ||
                                   !(act_watched_reg || gen_watched_reg || (job_watched_reg != 4'd0) || snap_valid_reg));
            a_inv_current: assert (pend || u_dut.u_cfg.gen_bad_reg || (gen_watched_reg == act_watched_reg));
            a_inv_jobs:    assert (job_ok == 4'hF);
            a_inv_flags:   assert (flag_count == {3'd0, pend && taken});
            a_inv_job_rd:  assert (event_q || !(in_flight || (queued_now != 3'd0)) || job_now);
            a_inv_act_rd:  assert (event_q || !u_dut.u_cfg.active_valid_reg || act_now);
        end
    end

    always @(posedge clk) begin
        if (rst_n && !first_reg) begin
            cover (disp_take && job_watched_reg[disp_at] && apply);
            cover (disp_take && job_watched_reg[disp_at] && !apply);
        end
    end
`endif

    // RECORDS AGAINST ACCEPTED JOBS
    wire       accept   = wr_en && (wr_offset == 8'h88) && !wr_err;
    wire       pop      = wr_en && (wr_offset == 8'hA4) && !wr_err;
    wire       finalize = u_dut.finalize;
    wire [2:0] queued   = u_dut.queued;
    wire [2:0] records  = {2'd0, cpl_en} + {2'd0, disp_reject} + (finalize ? queued : 3'd0);
    reg  [7:0] unrecorded_reg;   // accepted jobs without a record
    reg  [7:0] unpopped_reg;     // records not yet popped
    reg  [1:0] next_rec_reg;     // record position of the oldest job without one

    always @(posedge clk) begin
        if (!rst_n) begin
            unrecorded_reg <= 8'd0;
            unpopped_reg   <= 8'd0;
            next_rec_reg   <= 2'd0;
        end else begin
            unrecorded_reg <= unrecorded_reg + {7'd0, accept} - {5'd0, records};
            unpopped_reg   <= unpopped_reg + {5'd0, records} - {7'd0, pop};
            next_rec_reg   <= next_rec_reg + records[1:0];
        end
    end

    // PROPERTIES
    always @(posedge clk) begin
        if (rst_n && !first_reg) begin
`ifdef CHECK_COMMIT
`ifdef FV_REACH
            // must fail: a second job of the watched generation is dispatched after the job that applied it
            assert (!(disp_take && !apply && (desc_next[`GV_D_GEN_LSB +: 8] == watch_gen) && ring_watch_reg &&
                      snap_valid_reg));
`else
            if (disp_take && (desc_next[`GV_D_GEN_LSB +: 8] == watch_gen)) begin
                a_commit_desc: assert (snap_valid_reg && desc_match && rc_match);
            end
            if (ring_watch_reg) begin
                a_commit_ring: assert (ring_match);
            end
`endif
`endif
`ifdef CHECK_JOBS
            a_no_extra: assert (unrecorded_reg <= 8'd4);
            a_held:     assert (unrecorded_reg + unpopped_reg <= 8'd4);
            if (cpl_en) begin
                a_cpl_order: assert (u_dut.cpl_idx == next_rec_reg);
            end
            if (disp_reject || finalize) begin
                a_rej_order: assert (u_dut.disp_idx == next_rec_reg);
            end
            if (accept) begin
                a_accept_room: assert (unrecorded_reg + unpopped_reg < 8'd4);
            end
`endif
        end
    end

    always @(posedge clk) begin
        if (rst_n && !first_reg) begin
`ifdef CHECK_COMMIT
            cover (disp_take && apply && (desc_next[`GV_D_GEN_LSB +: 8] == watch_gen));
            cover (disp_take && !apply && (desc_next[`GV_D_GEN_LSB +: 8] == watch_gen) && (watch_gen == 8'd1) &&
                   (gen == 8'd3));
`endif
`ifdef CHECK_JOBS
            cover (finalize && (queued == 3'd2));
            cover (disp_reject && (unpopped_reg == 8'd3));
            cover (cpl_en);
`endif
        end
    end

endmodule
