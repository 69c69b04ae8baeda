// Engine proof harness around gv_ctrl with abstract stream contexts and small frames
`include "gv_defs.vh"

module gv_ctrl_engine_fv #(
    parameter NUM_STREAMS  = 2,
    parameter FLIGHT_BOUND = 36,   // cycles from a dispatch to its completion
    parameter READ_BOUND   = 28,   // cycles from the first ARVALID to RVALID
    parameter WRITE_BOUND  = 73    // cycles from AWVALID and WVALID both seen to BVALID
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
    wire [3:0]            eng_state = u_dut.eng_state_reg;
    wire [`GV_SLOT_W-1:0] disp_slot = u_dut.disp_slot_reg;
    wire [NSL-1:0]        slot_used = u_dut.u_slots.slot_used_reg;
    wire [NSL-1:0]        slot_dead = u_dut.u_slots.slot_kill_reg;
    wire [NSL-1:0]        seq_held  = u_dut.u_seq.queued_reg;
    wire [NSL-1:0]        got_bsw   = u_dut.u_slots.got_bsw_reg;
    wire [NSL-1:0]        got_odma  = u_dut.u_slots.got_odma_reg;
    wire [NSL-1:0]        got_dbf   = u_dut.u_slots.got_dbf_reg;
    wire [NS-1:0]         st_flight = u_dut.st_in_flight;
    wire [NS-1:0]         st_cpl    = u_dut.st_cpl_en;
    wire [NS-1:0]         st_stop   = u_dut.st_stopping;
    wire                  dispatch  = (eng_state == E_D_WRITE);

    // CYCLE ZERO IS RESET
    reg first_reg = 1'b1;

    always @(posedge clk) begin
        first_reg <= 1'b0;
    end

    always @(*) begin
        if (first_reg) begin
            assume (!rst_in_n);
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
    reg [NSL-1:0]             busy_q;
    reg                       rc_open_reg;

    always @(posedge clk) begin
        awvalid_q    <= s_axil_awvalid;
        awready_q    <= s_axil_awready;
        awaddr_q     <= s_axil_awaddr;
        wvalid_q     <= s_axil_wvalid;
        wready_q     <= s_axil_wready;
        wdata_q      <= s_axil_wdata;
        wstrb_q      <= s_axil_wstrb;
        arvalid_q    <= ar_valid;
        arready_q    <= s_axil_arready;
        araddr_q     <= s_axil_araddr;
        busy_q       <= slot_busy;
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

    // LAST TOKEN TAKEN PER SLOT
    reg [NSL-1:0] toks_done_reg;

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

    // REPORTS OWED BY EACH UNIT
    wire [NSL-1:0] owed     = slot_used & ~slot_dead & toks_done_reg;
    wire [NSL-1:0] owe_bsw  = owed & ~got_bsw;
    wire [NSL-1:0] owe_odma = owed & ~got_odma;
    wire [NSL-1:0] owe_dbf  = owed & ~got_dbf;
    wire           serve_bsw  = bsw_done_valid && owe_bsw[bsw_done_slot];
    wire           serve_odma = odma_done_valid && owe_odma[odma_done_slot];
    wire           serve_dbf  = dbf_done_valid && owe_dbf[dbf_done_slot];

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

            // a killed slot drops busy for good once it is idle
            for (k = 0; k < NSL; k = k + 1) begin
                if (slot_dead[k] && !busy_q[k]) begin
                    assume (!slot_busy[k]);
                end
            end
        end

        // the rate control answers one open request
        if (rc_rsp_valid) begin
            assume (rc_open_reg && !rc_req_valid);
        end

        // a unit reports a frame once, after it has taken the frame's last token
        if (bsw_done_valid) begin
            assume (toks_done_reg[bsw_done_slot] && !got_bsw[bsw_done_slot]);
        end
        if (odma_done_valid) begin
            assume (toks_done_reg[odma_done_slot] && !got_odma[odma_done_slot]);
            assume ((odma_done_status == `GV_ST_DONE) || (odma_done_status == `GV_ST_OVERFLOW) ||
                    (odma_done_status == `GV_ST_BUS_ERROR));
        end
        if (dbf_done_valid) begin
            assume (toks_done_reg[dbf_done_slot] && !got_dbf[dbf_done_slot]);
            assume ((dbf_done_status == `GV_ST_DONE) || (dbf_done_status == `GV_ST_BUS_ERROR));
        end
        if (fetch_err_valid) begin
            assume (slot_used[fetch_err_slot]);
        end
    end

`ifdef CHECK_PROGRESS
    // FAIRNESS OF THE UNITS
    // Each unit answers within two cycles of being owed a report, in any
    // slot order, and the rate control, the token consumer and a killed
    // slot's busy flag likewise.
    localparam [2:0] FAIR = 3'd2;

    reg [2:0]     rc_age_reg;
    reg [2:0]     tok_age_reg;
    reg [2:0]     bsw_age_reg;
    reg [2:0]     odma_age_reg;
    reg [2:0]     dbf_age_reg;
    reg [2:0]     busy_age_reg [0:NSL-1];

    always @(posedge clk) begin
        if (!rst_n) begin
            rc_age_reg   <= 3'd0;
            tok_age_reg  <= 3'd0;
            bsw_age_reg  <= 3'd0;
            odma_age_reg <= 3'd0;
            dbf_age_reg  <= 3'd0;
            for (k = 0; k < NSL; k = k + 1) begin
                busy_age_reg[k] <= 3'd0;
            end
        end else begin
            rc_age_reg   <= (rc_open_reg && !rc_rsp_valid) ? rc_age_reg + 3'd1 : 3'd0;
            tok_age_reg  <= (tok_valid && !tok_ready) ? tok_age_reg + 3'd1 : 3'd0;
            bsw_age_reg  <= ((owe_bsw != 0) && !serve_bsw) ? bsw_age_reg + 3'd1 : 3'd0;
            odma_age_reg <= ((owe_odma != 0) && !serve_odma) ? odma_age_reg + 3'd1 : 3'd0;
            dbf_age_reg  <= ((owe_dbf != 0) && !serve_dbf) ? dbf_age_reg + 3'd1 : 3'd0;
            for (k = 0; k < NSL; k = k + 1) begin
                busy_age_reg[k] <= (slot_dead[k] && slot_busy[k]) ? busy_age_reg[k] + 3'd1 : 3'd0;
            end
        end
    end

    always @(*) begin
        if (rst_n && !first_reg) begin
            if (rc_age_reg >= FAIR - 3'd1) begin
                assume (rc_rsp_valid);
            end
            if (tok_age_reg >= FAIR - 3'd1) begin
                assume (tok_ready);
            end
            if (bsw_age_reg >= FAIR - 3'd1) begin
                assume (serve_bsw);
            end
            if (odma_age_reg >= FAIR - 3'd1) begin
                assume (serve_odma);
            end
            if (dbf_age_reg >= FAIR - 3'd1) begin
                assume (serve_dbf);
            end
            for (k = 0; k < NSL; k = k + 1) begin
                if (busy_age_reg[k] >= FAIR - 3'd1) begin
                    assume (!slot_busy[k]);
                end
            end
        end
    end

    // CYCLES IN FLIGHT PER STREAM
    generate
        for (g = 0; g < NS; g = g + 1) begin : g_age
            reg [7:0] age_reg;

            always @(posedge clk) begin
                if (!rst_n || !st_flight[g] || st_cpl[g]) begin
                    age_reg <= 8'd0;
                end else if (age_reg != 8'hFF) begin
                    age_reg <= age_reg + 8'd1;
                end
            end

            always @(posedge clk) begin
                if (rst_n && !first_reg) begin
`ifndef FV_REACH
                    a_flight_progress: assert (age_reg < FLIGHT_BOUND);
`endif
                end
            end
        end
    endgenerate
`endif

`ifdef CHECK_SLOTS
`ifndef FV_REACH
    always @(posedge clk) begin
        if (rst_n && !first_reg) begin
            // a descriptor slot is written only while no frame holds it
            if (dispatch) begin
                a_desc_free: assert (!slot_used[disp_slot] && !seq_held[disp_slot]);
            end
            if (tok_valid) begin
                a_tok_live: assert (slot_used[tok_data[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]]);
            end
        end
    end
`endif
`endif

`ifdef CHECK_LATENCY
    // HOST OF THE LATENCY BOUNDS
    // The host presents an access only after it has taken the previous response of its kind, and
    // takes every response in the cycle it rises, as the bounds of the interface note assume. The
    // units report at any time.
    reg ar_taken_reg;   // read address taken, response not yet
    reg aw_taken_reg;
    reg w_taken_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            ar_taken_reg <= 1'b0;
            aw_taken_reg <= 1'b0;
            w_taken_reg  <= 1'b0;
        end else begin
            ar_taken_reg <= s_axil_rvalid ? 1'b0 : (ar_taken_reg || (ar_valid && s_axil_arready));
            aw_taken_reg <= s_axil_bvalid ? 1'b0 : (aw_taken_reg || (s_axil_awvalid && s_axil_awready));
            w_taken_reg  <= s_axil_bvalid ? 1'b0 : (w_taken_reg || (s_axil_wvalid && s_axil_wready));
        end
    end

    // RATE CONTROL TIMING
    // The answer comes in the cycle gv_rc would give it. Its sequencer takes a pending update ahead
    // of a pending request, spends six states on an update and seven on a request, and answers from
    // the last of them, so only the data of the answer is left free.
    localparam [3:0] RC_IDLE   = 4'd0;
    localparam [3:0] RC_LEARN  = 4'd6;
    localparam [3:0] RC_DIST   = 4'd7;
    localparam [3:0] RC_ANSWER = 4'd13;

    reg       rcm_req_pend_reg;
    reg       rcm_upd_pend_reg;
    reg [3:0] rcm_state_reg;
    reg       rcm_rsp_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            rcm_req_pend_reg <= 1'b0;
            rcm_upd_pend_reg <= 1'b0;
            rcm_state_reg    <= RC_IDLE;
            rcm_rsp_reg      <= 1'b0;
        end else begin
            rcm_rsp_reg <= 1'b0;
            if (rc_req_valid) begin
                rcm_req_pend_reg <= 1'b1;
            end
            if (rc_upd_valid) begin
                rcm_upd_pend_reg <= 1'b1;
            end
            case (rcm_state_reg)
                RC_IDLE: begin
                    if (rcm_upd_pend_reg) begin
                        rcm_upd_pend_reg <= rc_upd_valid;
                        rcm_state_reg    <= 4'd1;
                    end else if (rcm_req_pend_reg) begin
                        rcm_state_reg <= RC_DIST;
                    end
                end
                RC_LEARN: begin
                    rcm_state_reg <= RC_IDLE;
                end
                RC_ANSWER: begin
                    rcm_rsp_reg      <= 1'b1;
                    rcm_req_pend_reg <= rc_req_valid;
                    rcm_state_reg    <= RC_IDLE;
                end
                default: begin
                    rcm_state_reg <= rcm_state_reg + 4'd1;
                end
            endcase
        end
    end

    always @(*) begin
        if (!rst_n || first_reg) begin
            assume (!ar_valid && !s_axil_awvalid && !s_axil_wvalid);
        end else begin
            assume (!(ar_valid && ar_taken_reg));
            assume (!(s_axil_awvalid && aw_taken_reg));
            assume (!(s_axil_wvalid && w_taken_reg));
            assume (!s_axil_rvalid || r_ready);
            assume (!s_axil_bvalid || s_axil_bready);
        end
        assume (rc_rsp_valid == rcm_rsp_reg);
    end

    // ACCESS LATENCY
    // A read counts from its first ARVALID cycle and a write from the first cycle in which both AWVALID
    // and WVALID have been seen, each up to the cycle its response rises, as in the control checker.
    reg       rd_live_reg;
    reg       wr_live_reg;
    reg       aw_seen_reg;
    reg       w_seen_reg;
    reg [7:0] rd_age_reg;
    reg [7:0] wr_age_reg;

    wire wr_both = (aw_seen_reg || s_axil_awvalid) && (w_seen_reg || s_axil_wvalid);

    always @(posedge clk) begin
        if (!rst_n) begin
            rd_live_reg <= 1'b0;
            wr_live_reg <= 1'b0;
            aw_seen_reg <= 1'b0;
            w_seen_reg  <= 1'b0;
            rd_age_reg  <= 8'd0;
            wr_age_reg  <= 8'd0;
        end else begin
            rd_live_reg <= s_axil_rvalid ? 1'b0 : (rd_live_reg || ar_valid);
            wr_live_reg <= s_axil_bvalid ? 1'b0 : (wr_live_reg || wr_both);
            aw_seen_reg <= s_axil_bvalid ? 1'b0 : (aw_seen_reg || s_axil_awvalid);
            w_seen_reg  <= s_axil_bvalid ? 1'b0 : (w_seen_reg || s_axil_wvalid);
            rd_age_reg  <= rd_live_reg ? rd_age_reg + 8'd1 : 8'd1;
            wr_age_reg  <= wr_live_reg ? wr_age_reg + 8'd1 : 8'd1;
        end
    end

    always @(posedge clk) begin
        if (rst_n && !first_reg) begin
`ifdef FV_COVER
            c_read_longest: cover (s_axil_rvalid && rd_live_reg && (rd_age_reg == READ_BOUND));
`elsif FV_LONGEST
            // Run as a bounded task that must fail, because a cover this deep is too slow for smtbmc
            a_write_longest: assert (!(s_axil_bvalid && wr_live_reg && (wr_age_reg == WRITE_BOUND)));
`else
`ifndef FV_WRITE_ONLY
            a_read_latency:  assert (!rd_live_reg || (rd_age_reg <= READ_BOUND));
`endif
`ifndef FV_READ_ONLY
            a_write_latency: assert (!wr_live_reg || (wr_age_reg <= WRITE_BOUND));
`endif
`endif
        end
    end
`endif

`ifdef FV_REACH
    // REACHABILITY
    // Run as a task that must fail. A slot is used again, by a frame of the
    // second stream, after a frame completed DONE in it and after some frame
    // completed ABORTED.
    localparam [3:0] E_CPL_DO = 4'd4;

    reg [NSL-1:0] done_once_reg;   // a frame in the slot completed DONE
    reg           aborted_reg;     // some frame completed ABORTED

    always @(posedge clk) begin
        if (!rst_n) begin
            done_once_reg <= {NSL{1'b0}};
            aborted_reg   <= 1'b0;
        end else if (eng_state == E_CPL_DO) begin
            if (u_dut.cpl_status == `GV_ST_DONE) begin
                done_once_reg[u_dut.u_slots.cpl_slot_reg] <= 1'b1;
            end
            if (u_dut.cpl_status == `GV_ST_ABORTED) begin
                aborted_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (rst_n && !first_reg) begin
            assert (!(dispatch && done_once_reg[disp_slot] && aborted_reg && (u_dut.sel_stream_reg == 1)));
        end
    end
`endif

endmodule
