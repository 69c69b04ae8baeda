// Record progress proof harness around gv_ctrl with free register accesses and unit reports
`include "gv_defs.vh"

module gv_ctrl_fv #(
    parameter NUM_STREAMS = 1,
    parameter WAIT_BOUND  = 64,    // live cycles allowed between two records
    parameter STALL_BOUND = 16     // live cycles allowed between two steps of a job
) (
    input wire                           clk,
    input wire                           rst_in_n,

    // HOST WRITES
    input wire                           s_axil_awvalid,
    input wire [`GV_AXIL_ADDR_W-1:0]     s_axil_awaddr,
    input wire                           s_axil_wvalid,
    input wire [31:0]                    s_axil_wdata,
    input wire [3:0]                     s_axil_wstrb,
    input wire                           s_axil_bready,

    // HOST READS
    input wire                           s_axil_arvalid,
    input wire [`GV_AXIL_ADDR_W-1:0]     s_axil_araddr,
    input wire                           s_axil_rready,

    // UNITS
    input wire [`GV_NUM_SLOTS-1:0]       slot_busy,
    input wire                           tok_ready,
    input wire                           rc_rsp_valid,
    input wire [`GV_QP_W-1:0]            rc_rsp_qp,
    input wire [23:0]                    rc_rsp_target,
    input wire                           fetch_err_valid,
    input wire [`GV_SLOT_W-1:0]          fetch_err_slot,
    input wire                           bsw_done_valid,
    input wire [`GV_SLOT_W-1:0]          bsw_done_slot,
    input wire                           odma_done_valid,
    input wire [`GV_SLOT_W-1:0]          odma_done_slot,
    input wire [3:0]                     odma_done_status,
    input wire                           dbf_done_valid,
    input wire [`GV_SLOT_W-1:0]          dbf_done_slot,
    input wire [3:0]                     dbf_done_status
);

    // The unit registers its reset, so the harness follows the registered copy
    reg rst_n = 1'b0;

    always @(posedge clk) begin
        rst_n <= rst_in_n;
    end

    localparam NS  = NUM_STREAMS;
    localparam NSL = `GV_NUM_SLOTS;
    localparam SIW = (NS > 1) ? $clog2(NS) : 1;

    // ENGINE STATE OF A DISPATCH
    localparam [3:0] E_D_WRITE = 4'd8;

    integer k;
    genvar  g;

    // Reads are driven only where the task asks for them
`ifdef FV_READS
    wire ar_valid = s_axil_arvalid;
    wire r_ready  = s_axil_rready;
`else
    wire ar_valid = 1'b0;
    wire r_ready  = 1'b1;
`endif

    // DUT
    wire                              s_axil_awready;
    wire                              s_axil_wready;
    wire                              s_axil_bvalid;
    wire [1:0]                        s_axil_bresp;
    wire                              s_axil_arready;
    wire                              s_axil_rvalid;
    wire [31:0]                       s_axil_rdata;
    wire [1:0]                        s_axil_rresp;
    wire                              irq;
    wire [NSL*`GV_D_W-1:0]            desc_flat;
    wire [NSL-1:0]                    slot_kill;
    wire                              tok_valid;
    wire [`GV_TOK_W-1:0]              tok_data;
    wire                              rc_req_valid;
    wire [`GV_STREAM_W-1:0]           rc_req_stream;
    wire                              rc_req_intra;
    wire [127:0]                      rc_req_cfg;
    wire                              rc_upd_valid;
    wire [`GV_STREAM_W-1:0]           rc_upd_stream;
    wire [`GV_SLOT_W-1:0]             rc_upd_slot;
    wire [31:0]                       rc_upd_bits;
    wire                              rc_upd_intra;
    wire                              rc_clr_valid;
    wire [`GV_STREAM_W-1:0]           rc_clr_stream;
    wire                              rc_frame_start;
    wire [`GV_SLOT_W-1:0]             rc_frame_slot;
    wire [NS*`GV_ADDR_W-1:0]          ring_base_flat;
    wire [NS*32-1:0]                  ring_size_flat;
    wire [NS*32-1:0]                  ring_rd_ptr_flat;
    wire [NS-1:0]                     ring_clear;

    gv_ctrl #(
        .NUM_STREAMS  (NS),
        .INTER_ENABLE (1)
    ) u_dut (
        .clk               (clk),
        .rst_in_n          (rst_in_n),
        .init_done         (),
        .s_axil_awvalid    (s_axil_awvalid),
        .s_axil_awready    (s_axil_awready),
        .s_axil_awaddr     (s_axil_awaddr),
        .s_axil_awprot     (3'd0),
        .s_axil_wvalid     (s_axil_wvalid),
        .s_axil_wready     (s_axil_wready),
        .s_axil_wdata      (s_axil_wdata),
        .s_axil_wstrb      (s_axil_wstrb),
        .s_axil_bvalid     (s_axil_bvalid),
        .s_axil_bready     (s_axil_bready),
        .s_axil_bresp      (s_axil_bresp),
        .s_axil_arvalid    (ar_valid),
        .s_axil_arready    (s_axil_arready),
        .s_axil_araddr     (s_axil_araddr),
        .s_axil_arprot     (3'd0),
        .s_axil_rvalid     (s_axil_rvalid),
        .s_axil_rready     (r_ready),
        .s_axil_rdata      (s_axil_rdata),
        .s_axil_rresp      (s_axil_rresp),
        .irq               (irq),
        .desc_flat         (desc_flat),
        .slot_kill         (slot_kill),
        .slot_busy         (slot_busy),
        .tok_valid         (tok_valid),
        .tok_ready         (tok_ready),
        .tok_data          (tok_data),
        .md_done_valid     (1'b0),
        .md_done_tok       ({`GV_TOK_W{1'b0}}),
        .rc_req_valid      (rc_req_valid),
        .rc_req_stream     (rc_req_stream),
        .rc_req_intra      (rc_req_intra),
        .rc_req_cfg        (rc_req_cfg),
        .rc_rsp_valid      (rc_rsp_valid),
        .rc_rsp_qp         (rc_rsp_qp),
        .rc_rsp_target     (rc_rsp_target),
        .rc_upd_valid      (rc_upd_valid),
        .rc_upd_stream     (rc_upd_stream),
        .rc_upd_slot       (rc_upd_slot),
        .rc_upd_bits       (rc_upd_bits),
        .rc_upd_intra      (rc_upd_intra),
        .rc_clr_valid      (rc_clr_valid),
        .rc_clr_stream     (rc_clr_stream),
        .rc_frame_start    (rc_frame_start),
        .rc_frame_slot     (rc_frame_slot),
        .fetch_err_valid   (fetch_err_valid),
        .fetch_err_slot    (fetch_err_slot),
        // the slot table takes the three error reports alike, so the free fetch report stands for all
        .dbf_err_valid     (1'b0),
        .dbf_err_slot      ({`GV_SLOT_W{1'b0}}),
        .odma_err_valid    (1'b0),
        .odma_err_slot     ({`GV_SLOT_W{1'b0}}),
        .bsw_done_valid    (bsw_done_valid),
        .bsw_done_slot     (bsw_done_slot),
        .bsw_done_bits     (32'd0),
        .bsw_done_oversize (8'd0),
        .bsw_done_qp_sum   (20'd0),
        .odma_done_valid   (odma_done_valid),
        .odma_done_slot    (odma_done_slot),
        .odma_done_status  (odma_done_status),
        .odma_done_bytes   (32'd0),
        .odma_done_offset  (32'd0),
        .dbf_done_valid    (dbf_done_valid),
        .dbf_done_slot     (dbf_done_slot),
        .dbf_done_status   (dbf_done_status),
        .ring_base_flat    (ring_base_flat),
        .ring_size_flat    (ring_size_flat),
        .ring_rd_ptr_flat  (ring_rd_ptr_flat),
        .ring_wr_ptr_flat  ({(NS*32){1'b0}}),
        .ring_clear        (ring_clear)
    );

    // INTERNAL STATE USED BY THE PROPERTIES
    wire [3:0]              eng_state  = u_dut.eng_state_reg;
    wire [`GV_SLOT_W-1:0]   disp_slot  = u_dut.disp_slot_reg;
    wire [NSL-1:0]          slot_used  = u_dut.u_slots.slot_used_reg;
    wire [NSL-1:0]          slot_dead  = u_dut.u_slots.slot_kill_reg;
    wire [3:0]              cpl_status = u_dut.cpl_status;
    wire                    dispatch   = (eng_state == E_D_WRITE);

    // CYCLE ZERO IS RESET
    reg first_reg = 1'b1;

    always @(posedge clk) begin
        first_reg <= 1'b0;
    end

    always @(*) begin
        if (first_reg) begin
            assume (!rst_in_n);
`ifdef GV_FORMAL_INVARIANTS
            // the checker's invariants read the unit's own reset, so its stage starts low
            assume (!u_dut.rst_n);
`endif
        end else begin
            assume (rst_in_n);
        end
    end

    // PREVIOUS CYCLE
    reg                       awvalid_q;
    reg                       awready_q;
    reg [`GV_AXIL_ADDR_W-1:0] awaddr_q;
    reg                       wvalid_q;
    reg                       wready_q;
    reg [31:0]                wdata_q;
    reg [3:0]                 wstrb_q;
    reg                       arvalid_q;
    reg                       arready_q;
    reg [`GV_AXIL_ADDR_W-1:0] araddr_q;
    reg                       rc_open_reg;

    always @(posedge clk) begin
        awvalid_q      <= s_axil_awvalid;
        awready_q      <= s_axil_awready;
        awaddr_q       <= s_axil_awaddr;
        wvalid_q       <= s_axil_wvalid;
        wready_q       <= s_axil_wready;
        wdata_q        <= s_axil_wdata;
        wstrb_q        <= s_axil_wstrb;
        arvalid_q      <= ar_valid;
        arready_q      <= s_axil_arready;
        araddr_q       <= s_axil_araddr;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            rc_open_reg <= 1'b0;
        end else if (rc_req_valid) begin
            rc_open_reg <= 1'b1;
        end else if (rc_rsp_valid) begin
            rc_open_reg <= 1'b0;
        end
    end

    // TOKENS ISSUED PER SLOT
    reg [NSL-1:0] toks_done_reg;   // the last token of the frame in the slot was taken

    always @(posedge clk) begin
        if (!rst_n) begin
            toks_done_reg <= {NSL{1'b0}};
        end else begin
            for (k = 0; k < NSL; k = k + 1) begin
                if (dispatch && (disp_slot == k)) begin
                    toks_done_reg[k] <= 1'b0;
                end else if (tok_valid && tok_ready && tok_data[`GV_TOK_FRM_LAST] &&
                             (tok_data[`GV_TOK_SLOT_LSB +: `GV_SLOT_W] == k)) begin
                    toks_done_reg[k] <= 1'b1;
                end
            end
        end
    end

    // ENVIRONMENT RULES
    always @(*) begin
        if (rst_n && !first_reg) begin
            // AXI4-Lite valid and payload hold until ready
            if (awvalid_q && !awready_q) begin
                assume (s_axil_awvalid && (s_axil_awaddr == awaddr_q));
            end
            if (wvalid_q && !wready_q) begin
                assume (s_axil_wvalid && (s_axil_wdata == wdata_q) && (s_axil_wstrb == wstrb_q));
            end
            if (arvalid_q && !arready_q) begin
                assume (ar_valid && (s_axil_araddr == araddr_q));
            end
        end

        // only the stream pages are written
        assume (s_axil_awaddr[15:12] == 4'h1);
        assume ({1'b0, s_axil_awaddr[11:8]} < NS);

        // the rate control answers one open request
        if (rc_rsp_valid) begin
            assume (rc_open_reg && !rc_req_valid);
        end

        // a unit reports a frame after it has taken the frame's last token
        if (bsw_done_valid) begin
            assume (toks_done_reg[bsw_done_slot]);
        end
        if (odma_done_valid) begin
            assume (toks_done_reg[odma_done_slot]);
            assume ((odma_done_status == `GV_ST_DONE) || (odma_done_status == `GV_ST_OVERFLOW) ||
                    (odma_done_status == `GV_ST_BUS_ERROR));
        end
        if (dbf_done_valid) begin
            assume (toks_done_reg[dbf_done_slot]);
            assume ((dbf_done_status == `GV_ST_DONE) || (dbf_done_status == `GV_ST_BUS_ERROR));
        end
        if (fetch_err_valid) begin
            assume (slot_used[fetch_err_slot]);
        end
    end

`ifdef CHECK_STALL
    // JOBS WITHOUT A RECORD MOVE ON
    // The stream checker counts live cycles since the last step of such a job.
    generate
        for (g = 0; g < NS; g = g + 1) begin : g_stall
            wire [31:0] stall = u_dut.g_stream[g].u_stream.u_gv_ctrl_stream_inv.stall_reg;

            always @(posedge clk) begin
                if (rst_n && !first_reg) begin
                    a_stall: assert (stall < STALL_BOUND);
                end
            end
        end
    endgenerate
`endif

`ifdef CHECK_STALL
`define FV_FAIR
`endif
`ifdef CHECK_PROGRESS
`define FV_FAIR
`endif

`ifdef FV_FAIR
    // HOST WRITES AWAITING THEIR RESPONSE
    reg  [`GV_AXIL_ADDR_W-1:0] pend_addr_reg [0:1];
    reg  [1:0]                 pend_count_reg;
    reg                        bvalid_q;
    wire                       aw_fire = s_axil_awvalid && s_axil_awready;
    wire                       b_issue = s_axil_bvalid && !bvalid_q;
    wire [`GV_AXIL_ADDR_W-1:0] b_addr  = pend_addr_reg[0];
    wire                       b_okay  = b_issue && (s_axil_bresp == 2'b00);

    always @(posedge clk) begin
        if (!rst_n) begin
            bvalid_q       <= 1'b0;
            pend_count_reg <= 2'd0;
        end else begin
            bvalid_q <= s_axil_bvalid;
            if (b_issue) begin
                pend_addr_reg[0] <= pend_addr_reg[1];
            end
            if (aw_fire) begin
                pend_addr_reg[pend_count_reg - {1'b0, b_issue}] <= s_axil_awaddr;
            end
            pend_count_reg <= pend_count_reg + {1'b0, aw_fire} - {1'b0, b_issue};
        end
    end

    // FAIRNESS OF THE UNITS
    reg [2:0] rc_age_reg;
    reg [2:0] tok_age_reg;
    reg [2:0] report_age_reg [0:NSL-1];
    reg [2:0] busy_age_reg   [0:NSL-1];
    reg [NSL-1:0] busy_q;

    always @(posedge clk) begin
        busy_q <= slot_busy;
        if (!rst_n) begin
            rc_age_reg  <= 3'd0;
            tok_age_reg <= 3'd0;
            for (k = 0; k < NSL; k = k + 1) begin
                report_age_reg[k] <= 3'd0;
                busy_age_reg[k]   <= 3'd0;
            end
        end else begin
            rc_age_reg  <= (rc_open_reg && !rc_rsp_valid) ? rc_age_reg + 3'd1 : 3'd0;
            tok_age_reg <= (tok_valid && !tok_ready) ? tok_age_reg + 3'd1 : 3'd0;
            for (k = 0; k < NSL; k = k + 1) begin
                report_age_reg[k] <= (slot_used[k] && !slot_dead[k] && toks_done_reg[k] && !dispatch) ?
                                     report_age_reg[k] + 3'd1 : 3'd0;
                busy_age_reg[k]   <= (slot_dead[k] && slot_busy[k]) ? busy_age_reg[k] + 3'd1 : 3'd0;
            end
        end
    end

    always @(*) begin
        if (rst_n && !first_reg) begin
            if (rc_age_reg >= 3'd2) begin
                assume (rc_rsp_valid);
            end
            if (tok_age_reg >= 3'd2) begin
                assume (tok_ready);
            end
            for (k = 0; k < NSL; k = k + 1) begin
                // with one stream at most one slot waits for its reports
                if (report_age_reg[k] >= 3'd3) begin
                    if (!u_dut.u_slots.got_bsw_reg[k]) begin
                        assume (bsw_done_valid && (bsw_done_slot == k));
                    end
                    if (!u_dut.u_slots.got_odma_reg[k]) begin
                        assume (odma_done_valid && (odma_done_slot == k));
                    end
                    if (!u_dut.u_slots.got_dbf_reg[k]) begin
                        assume (dbf_done_valid && (dbf_done_slot == k));
                    end
                end
                if ((busy_age_reg[k] >= 3'd3) || (slot_dead[k] && !busy_q[k])) begin
                    assume (!slot_busy[k]);
                end
            end
        end

        // frames of at most two by two macroblocks
        if (u_dut.wr_req && (u_dut.wr_addr[7:2] == 6'h08)) begin
            assume ((u_dut.wr_data[10:5] == 6'd0) && (u_dut.wr_data[26:21] == 6'd0));
        end
    end

`endif

`ifdef CHECK_STALL
    // INDUCTION INVARIANTS OF ONE STREAM
    localparam [3:0] E_CPL_DIV = 4'd3;
    localparam [3:0] E_CPL_DO  = 4'd4;
    localparam [3:0] E_D_REQ   = 4'd6;
    localparam [3:0] E_D_WAIT  = 4'd7;
    localparam [3:0] E_D_REJ   = 4'd9;

    wire                    sel_on     = (eng_state == E_D_REQ) || (eng_state == E_D_WAIT) || dispatch ||
                                         (eng_state == E_D_REJ);
    wire                    st_elig    = u_dut.g_stream[0].u_stream.elig;
    wire                    st_bad     = u_dut.g_stream[0].u_stream.job_bad;
    wire                    st_flight  = u_dut.g_stream[0].u_stream.flight;
    wire [`GV_SLOT_W-1:0]   st_slot    = u_dut.g_stream[0].u_stream.flight_slot_reg;
    wire                    st_pend    = u_dut.g_stream[0].u_stream.u_cfg.commit_pend_reg;
    wire                    st_act     = u_dut.g_stream[0].u_stream.u_cfg.active_valid_reg;
    wire                    st_gen_bad = u_dut.g_stream[0].u_stream.u_cfg.gen_bad_reg;
    wire [289:0]            st_shadow  = u_dut.g_stream[0].u_stream.u_cfg.shadow_reg;
    wire [`GV_MBN_W-1:0]    st_sh_nmb  = u_dut.g_stream[0].u_stream.u_cfg.sh_nmb_reg;
    wire [`GV_MBX_W-1:0]    st_sh_wmb  = u_dut.g_stream[0].u_stream.u_cfg.sh_wmb_reg;
    wire [`GV_MBY_W-1:0]    st_sh_hmb  = u_dut.g_stream[0].u_stream.u_cfg.sh_hmb_reg;
    wire [`GV_MBN_W-1:0]    act_nmb    = u_dut.u_act_ram.g_flops.mem[0][218 + `GV_MBX_W + `GV_MBY_W +: `GV_MBN_W];
    wire [`GV_MBN_W-1:0]    sel_nmb    = u_dut.sel_desc_reg[`GV_D_NMB_LSB +: `GV_MBN_W];
    wire [`GV_MBN_W-1:0]    seq_nmb    = u_dut.u_seq.nmb;
    wire [NSL-1:0]          seq_queued = u_dut.u_seq.queued_reg;
    wire [2:0]              st_queued  = u_dut.g_stream[0].u_stream.queued;
    wire [1:0]              st_disp_at = u_dut.g_stream[0].u_stream.disp_idx;
    wire [NSL-1:0]          slot_fit;
    wire [NSL-1:0]          slot_toks;
    wire [3:0]              job_fit;

    function mb_fit;
        input [`GV_MBN_W-1:0] count;
        begin
            mb_fit = (count != 0) && (count <= 4);
        end
    endfunction

    generate
        for (g = 0; g < NSL; g = g + 1) begin : g_slot_inv
            wire [`GV_D_W-1:0] desc = u_dut.u_slots.desc_reg[g];
            assign slot_fit[g]  = !slot_used[g] ||
                                  (st_flight && (st_slot == g) && (u_dut.u_slots.slot_stream_reg[g] == 0) &&
                                   mb_fit(desc[`GV_D_NMB_LSB +: `GV_MBN_W]));
            assign slot_toks[g] = (!seq_queued[g] || (slot_used[g] && !toks_done_reg[g])) &&
                                  (!slot_used[g] || slot_dead[g] || seq_queued[g] || toks_done_reg[g] ||
                                   (u_dut.seq_start && (disp_slot == g)));
        end
        for (g = 0; g < 4; g = g + 1) begin : g_job_inv
            wire [201:0] word = u_dut.u_job_ram.g_flops.mem[g];
            wire [1:0]   age  = g[1:0] - st_disp_at;
            assign job_fit[g] = ({1'b0, age} >= st_queued) || word[200] || st_act || (word[201] && st_pend);
        end
    endgenerate

    always @(posedge clk) begin
        if (!first_reg) begin
            a_inv_reset: assert (u_dut.rst_n == rst_n);
        end
        if (rst_n && !first_reg) begin
            a_inv_engine: assert (eng_state <= 4'd12);
            a_inv_select: assert (!sel_on || (st_elig && !slot_used[disp_slot] && (u_dut.sel_stream_reg == 0) &&
                                              ((eng_state == E_D_REJ) == st_bad)));
            a_inv_rc:     assert ((eng_state == E_D_WAIT) ? (rc_req_valid != rc_open_reg) :
                                                            (!rc_req_valid && !rc_open_reg));
            a_inv_slots:  assert ((slot_fit == {NSL{1'b1}}) && (!st_flight || slot_used[st_slot]));
            a_inv_cpl:    assert (((eng_state != E_CPL_DIV) && (eng_state != E_CPL_DO)) ||
                                  (slot_used[u_dut.u_slots.cpl_slot_reg] && (u_dut.div_step_reg <= 3'd5) &&
                                   ((eng_state != E_CPL_DO) || (u_dut.cpl_stream_reg == 0))));
            a_inv_toks:   assert (slot_toks == {NSL{1'b1}});
            a_inv_seq:    assert ((seq_queued == 0) ? (u_dut.u_seq.mb_n_reg == 0) :
                                                      (mb_fit(seq_nmb) && (u_dut.u_seq.mb_n_reg < seq_nmb)));
            a_inv_sel:    assert (!sel_on || (eng_state == E_D_REJ) || mb_fit(sel_nmb));
            a_inv_act:    assert (!st_act || mb_fit(act_nmb));
            a_inv_shadow: assert ((st_shadow[10:5] == 6'd0) && (st_shadow[21:16] == 6'd0));
            a_inv_pend:   assert (!st_pend || (mb_fit(st_sh_nmb) && (st_sh_nmb == st_sh_wmb * st_sh_hmb) &&
                                               (st_shadow[10:0] >= 11'd16) && (st_shadow[21:11] >= 11'd16)));
            a_inv_jobs:   assert (job_fit == 4'hF);
            a_inv_good:   assert (st_pend || st_gen_bad || st_act);
        end
    end
`endif

`ifdef FV_HOLD_ENABLE
    // HOST KEEPS THE STREAM ENABLED
    // Once a stream has been enabled the host neither clears ENABLE nor aborts or resets the stream.
    localparam [7:0] R_ENABLE = 8'h00;
    localparam [7:0] R_CMD    = 8'h04;

    generate
        for (g = 0; g < NS; g = g + 1) begin : g_hold
            wire       wr_en     = u_dut.g_stream[g].u_stream.wr_en;
            wire [7:0] wr_offset = u_dut.g_stream[g].u_stream.wr_offset;
            wire [3:0] wr_bits   = u_dut.g_stream[g].u_stream.wr_bits[3:0];
            reg        enabled_reg;

            always @(posedge clk) begin
                if (!rst_n) begin
                    enabled_reg <= 1'b0;
                end else if (u_dut.g_stream[g].u_stream.enable_reg) begin
                    enabled_reg <= 1'b1;
                end
            end

            always @(*) begin
                if (rst_n && !first_reg && wr_en) begin
                    if (enabled_reg && (wr_offset == R_ENABLE)) begin
                        assume (wr_bits[0]);
                    end
                    if (wr_offset == R_CMD) begin
                        assume (wr_bits[3:2] == 2'b00);   // no abort or reset
                    end
                end
            end
        end
    endgenerate
`endif

`ifdef CHECK_PROGRESS
    // RECORDS WITHIN A BOUND OF ACCEPTED JOBS
    generate
        for (g = 0; g < NS; g = g + 1) begin : g_jobs
            wire       cpl_en    = u_dut.g_stream[g].u_stream.cpl_en;
            wire       reject    = u_dut.g_stream[g].u_stream.disp_reject;
            wire       finalize  = u_dut.g_stream[g].u_stream.finalize;
            wire [2:0] queued    = u_dut.g_stream[g].u_stream.queued;
            wire       live      = u_dut.g_stream[g].u_stream.enable_reg ||
                                   u_dut.g_stream[g].u_stream.stopping_reg ||
                                   u_dut.g_stream[g].u_stream.flight;
            wire       mine      = (b_addr[15:12] == 4'h1) && (b_addr[8 +: SIW] == g);
            wire       accept    = b_okay && mine && (b_addr[7:2] == 6'h22);
            wire [2:0] records   = {2'd0, cpl_en} + {2'd0, reject} + (finalize ? queued : 3'd0);

            reg  [7:0] unrecorded_reg;   // accepted jobs without a record
            reg  [7:0] wait_reg;         // live cycles since the last record
            reg        accept_seen_reg;

            always @(posedge clk) begin
                if (!rst_n) begin
                    accept_seen_reg <= 1'b0;
                end else if (accept) begin
                    accept_seen_reg <= 1'b1;
                end
            end

            always @(posedge clk) begin
                if (!rst_n) begin
                    unrecorded_reg <= 8'd0;
                    wait_reg       <= 8'd0;
                end else begin
                    unrecorded_reg <= unrecorded_reg + {7'd0, accept} - {5'd0, records};
                    if ((records != 3'd0) || (unrecorded_reg == 8'd0)) begin
                        wait_reg <= 8'd0;
                    end else if (live && (wait_reg != 8'hFF)) begin
                        wait_reg <= wait_reg + 8'd1;
                    end
                end
            end

            always @(posedge clk) begin
                if (rst_n && !first_reg) begin
                    a_no_extra:  assert (unrecorded_reg <= 8'd4);
                    a_progress:  assert (wait_reg < WAIT_BOUND);
`ifdef FV_REACH
                    // must fail: an accepted job gets its record
                    assert (!(accept_seen_reg && (records != 3'd0)));
`endif
                end
            end

            always @(posedge clk) begin
                if (rst_n && !first_reg) begin
                    cover (cpl_en && (cpl_status == `GV_ST_DONE));
                    cover (finalize && (queued != 3'd0));
                end
            end
        end
    endgenerate
`endif

endmodule
