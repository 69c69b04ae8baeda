// Register port, descriptor, dispatch and rate-control request checks bound into gv_ctrl
`include "gv_defs.vh"

module gv_ctrl_chk #(
    parameter NUM_STREAMS  = 16,
    parameter JOB_AW       = 6,
    parameter ACT_AW       = 4,
    parameter FLIGHT_LIMIT = 120000000 // four frames of 8,704 MBs at 720 cycles, with margin
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             s_axil_awvalid,
    input wire                             s_axil_awready,
    input wire                             s_axil_wvalid,
    input wire                             s_axil_wready,
    input wire                             s_axil_arvalid,
    input wire                             s_axil_arready,
    input wire                             s_axil_bvalid,
    input wire                             s_axil_bready,
    input wire [1:0]                       s_axil_bresp,
    input wire                             s_axil_rvalid,
    input wire                             s_axil_rready,
    input wire [31:0]                      s_axil_rdata,
    input wire [1:0]                       s_axil_rresp,
    input wire                             irq,
    input wire [`GV_NUM_SLOTS*`GV_D_W-1:0] desc_flat,
    input wire [`GV_NUM_SLOTS-1:0]         slot_used_reg,
    input wire [`GV_NUM_SLOTS-1:0]         slot_kill,
    input wire                             fetch_err_valid,
    input wire [`GV_SLOT_W-1:0]            fetch_err_slot,
    input wire                             dbf_err_valid,
    input wire [`GV_SLOT_W-1:0]            dbf_err_slot,
    input wire                             odma_err_valid,
    input wire [`GV_SLOT_W-1:0]            odma_err_slot,
    input wire                             tok_valid,
    input wire                             tok_ready,
    input wire [`GV_TOK_W-1:0]             tok_data,
    input wire                             rc_req_valid,
    input wire                             rc_rsp_valid,
    input wire [NUM_STREAMS-1:0]           st_disp_take,
    input wire [NUM_STREAMS-1:0]           st_disp_reject,
    input wire [NUM_STREAMS-1:0]           st_cpl_en,
    input wire [NUM_STREAMS-1:0]           st_in_flight,
    input wire [NUM_STREAMS-1:0]           st_rc_clr,
    input wire [NUM_STREAMS-1:0]           elig_reg,
    input wire [3:0]                       eng_state_reg,
    input wire [`GV_SLOT_W-1:0]            disp_slot_reg,
    input wire [`GV_NUM_SLOTS-1:0]         seq_busy,
    input wire [3:0]                       cpl_status,
    input wire [`GV_STREAM_W-1:0]          cpl_stream_reg,
    input wire [`GV_STREAM_W-1:0]          cpl_stream,
    input wire [71:0]                      cpl_fields_reg,
    input wire [71:0]                      cpl_fields_live,
    input wire                             init_done,
    input wire [NUM_STREAMS-1:0]           st_job_wr_en,
    input wire [NUM_STREAMS-1:0]           st_rec_wr_en,
    input wire [NUM_STREAMS-1:0]           st_act_wr_en,
    input wire [JOB_AW-1:0]                job_wr_addr,
    input wire                             job_rd_en,
    input wire [JOB_AW-1:0]                job_rd_addr,
    input wire [JOB_AW-1:0]                rec_wr_addr,
    input wire                             rec_rd_en,
    input wire [JOB_AW-1:0]                rec_rd_addr,
    input wire                             act_rd_en,
    input wire [ACT_AW-1:0]                act_addr,
    input wire                             wr_req,
    input wire                             wr_ack,
    input wire                             rd_req,
    input wire                             rd_ack,
    input wire                             rd_busy,
    input wire                             cpl_found,
    input wire                             disp_due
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

    // NO TRANSFER DURING RESET
    a_reset_quiet: assert property (@(posedge clk) disable iff (1'b0)
        !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid && !irq);

    // AXI4-LITE RESPONSE HOLD
    a_b_hold: assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
    a_r_hold: assert property (s_axil_rvalid && !s_axil_rready |=>
                               s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));
    a_b_resp: assert property (s_axil_bvalid |-> (s_axil_bresp == 2'b00) || (s_axil_bresp == 2'b10));
    a_r_resp: assert property (s_axil_rvalid |-> (s_axil_rresp == 2'b00) || (s_axil_rresp == 2'b10));

    // TOKEN HANDSHAKE
    a_tok_hold: assert property (tok_valid && !tok_ready |=> tok_valid && $stable(tok_data));
    a_tok_slot: assert property (tok_valid |-> slot_used_reg[tok_data[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]]);

    // DESCRIPTORS FROZEN IN FLIGHT
    genvar g;
    generate
        for (g = 0; g < `GV_NUM_SLOTS; g = g + 1) begin : g_slot
            a_desc_frozen: assert property (slot_used_reg[g] && $past(slot_used_reg[g]) |->
                                            $stable(desc_flat[g*`GV_D_W +: `GV_D_W]));
            a_kill_used: assert property (slot_kill[g] |-> slot_used_reg[g]);
        end
    endgenerate

    // A descriptor is written only into a slot that no frame holds, in flight or in the sequencer
    localparam [3:0] E_D_WRITE = 4'd8;

    a_desc_free: assert property (eng_state_reg == E_D_WRITE |->
                                  !slot_used_reg[disp_slot_reg] && !seq_busy[disp_slot_reg]);

    // DISPATCH AND COMPLETION PER STREAM
    a_one_take:   assert property ($onehot0(st_disp_take | st_disp_reject));
    a_one_cpl:    assert property ($onehot0(st_cpl_en));
    a_take_idle:  assert property (((st_disp_take | st_disp_reject) & st_in_flight) == '0);
    a_take_elig:  assert property (((st_disp_take | st_disp_reject) & ~elig_reg) == '0);
    a_cpl_flight: assert property ((st_cpl_en & ~st_in_flight) == '0);

    // Completion fields taken during the division still match the slot
    // The byte count, offset and oversize of a slot are written only by the reports of a live frame, so
    // a frame killed before them leaves the values of an earlier frame, or none since power-up. They
    // are compared when the slot was not killed, which covers every completion that a record or rate
    // control takes them from (DONE).
    localparam [3:0] E_CPL_DO = 4'd4;

    wire cpl_reported = (cpl_status == `GV_ST_DONE) || (cpl_status == `GV_ST_OVERFLOW);

    a_cpl_stream: assert property (eng_state_reg == E_CPL_DO |-> cpl_stream_reg == cpl_stream);
    a_cpl_fields: assert property (eng_state_reg == E_CPL_DO && cpl_reported |-> cpl_fields_reg == cpl_fields_live);

    // The rate-control clear carries one stream a cycle
    a_one_clear:  assert property ($onehot0(st_rc_clr));

    // A DISPATCHED FRAME COMPLETES
    generate
        for (g = 0; g < NUM_STREAMS; g = g + 1) begin : g_flight
            int age;

            always @(posedge clk) begin
                if (!rst_n || !st_in_flight[g] || st_cpl_en[g]) begin
                    age <= 0;
                end else begin
                    age <= age + 1;
                end
            end

            a_flight_progress: assert property (age < FLIGHT_LIMIT);
        end
    endgenerate

    // READY ONE CYCLE AFTER RESET
    a_init_low:  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !init_done);
    a_init_high: assert property (@(posedge clk) disable iff (1'b0) rst_n |=> init_done);

    // CONTEXT TABLE
    // One stream writes each RAM in a cycle, and no word is read before it has been written
    a_one_job_wr: assert property ($onehot0(st_job_wr_en));
    a_one_rec_wr: assert property ($onehot0(st_rec_wr_en));
    a_one_act_wr: assert property ($onehot0(st_act_wr_en));

    bit [(1 << JOB_AW)-1:0] job_written;
    bit [(1 << JOB_AW)-1:0] rec_written;
    bit [(1 << ACT_AW)-1:0] act_written;

    always @(posedge clk) begin
        if (!rst_n) begin
            job_written <= '0;
            rec_written <= '0;
            act_written <= '0;
        end else begin
            if (st_job_wr_en != '0) job_written[job_wr_addr] <= 1'b1;
            if (st_rec_wr_en != '0) rec_written[rec_wr_addr] <= 1'b1;
            if (st_act_wr_en != '0) act_written[act_addr] <= 1'b1;
        end
    end

    a_job_read_written: assert property (job_rd_en |-> job_written[job_rd_addr]);
    a_rec_read_written: assert property (rec_rd_en |-> rec_written[rec_rd_addr]);
    a_act_read_written: assert property (act_rd_en |-> act_written[act_addr]);

    // ONE RATE-CONTROL REQUEST AT A TIME
    reg rc_open_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            rc_open_reg <= 1'b0;
        end else if (rc_req_valid) begin
            rc_open_reg <= 1'b1;
        end else if (rc_rsp_valid) begin
            rc_open_reg <= 1'b0;
        end
    end

    a_rc_single: assert property (rc_req_valid |-> !rc_open_reg);
    a_rc_answer: assert property (rc_rsp_valid |-> rc_open_reg);

    // REGISTER ACCESS LATENCY
    // A read counts from its first ARVALID cycle and a write from the first cycle in which both
    // AWVALID and WVALID have been seen, each up to the rise of its response. An access presented
    // while an earlier response is owed counts from that response's rise, and no count runs while a
    // response waits for its READY, because the bounds assume a host that takes responses at once.
    localparam READ_BOUND  = 37;
    localparam WRITE_BOUND = 37;

    reg       ar_hold_reg;      // ARVALID still waiting for ARREADY
    reg       aw_hold_reg;
    reg       w_hold_reg;
    reg       rvalid_q;
    reg       bvalid_q;
    reg [1:0] rd_open_reg;      // reads presented and not yet answered
    reg [1:0] aw_open_reg;
    reg [1:0] w_open_reg;
    int       rd_age;
    int       wr_age;

    wire ar_new  = s_axil_arvalid && !ar_hold_reg;
    wire aw_new  = s_axil_awvalid && !aw_hold_reg;
    wire w_new   = s_axil_wvalid && !w_hold_reg;
    wire r_rise  = s_axil_rvalid && !rvalid_q;
    wire b_rise  = s_axil_bvalid && !bvalid_q;
    wire rd_live = (rd_open_reg != 2'd0);
    wire wr_live = (aw_open_reg != 2'd0) && (w_open_reg != 2'd0);
    wire wr_next = (aw_open_reg + {1'b0, aw_new} != 2'd0) && (w_open_reg + {1'b0, w_new} != 2'd0);

    always @(posedge clk) begin
        if (!rst_n) begin
            ar_hold_reg <= 1'b0;
            aw_hold_reg <= 1'b0;
            w_hold_reg  <= 1'b0;
            rvalid_q    <= 1'b0;
            bvalid_q    <= 1'b0;
            rd_open_reg <= 2'd0;
            aw_open_reg <= 2'd0;
            w_open_reg  <= 2'd0;
            rd_age      <= 0;
            wr_age      <= 0;
        end else begin
            ar_hold_reg <= s_axil_arvalid && !s_axil_arready;
            aw_hold_reg <= s_axil_awvalid && !s_axil_awready;
            w_hold_reg  <= s_axil_wvalid && !s_axil_wready;
            rvalid_q    <= s_axil_rvalid;
            bvalid_q    <= s_axil_bvalid;
            rd_open_reg <= rd_open_reg + {1'b0, ar_new} - {1'b0, r_rise};
            aw_open_reg <= aw_open_reg + {1'b0, aw_new} - {1'b0, b_rise};
            w_open_reg  <= w_open_reg + {1'b0, w_new} - {1'b0, b_rise};

            if (r_rise || (ar_new && !rd_live)) begin
                rd_age <= 1;
            end else if (!s_axil_rvalid) begin
                rd_age <= rd_age + 1;
            end

            if (b_rise || (wr_next && !wr_live)) begin
                wr_age <= 1;
            end else if (!s_axil_bvalid) begin
                wr_age <= wr_age + 1;
            end
        end
    end

    a_read_latency:  assert property (rd_live |-> rd_age <= READ_BOUND);
    a_write_latency: assert property (wr_live |-> wr_age <= WRITE_BOUND);

    // ENGINE ORDER
    // The checker keeps its own turn, from the engine states alone, and checks each choice made in the
    // idle state against the rotation of the interface note (completion, write, dispatch, read).
    localparam [3:0] E_IDLE    = 4'd0;
    localparam [3:0] E_WR_WAIT = 4'd1;
    localparam [3:0] E_CPL_DIV = 4'd3;
    localparam [3:0] E_D_READ  = 4'd10;
    localparam [3:0] E_RD_RAM  = 4'd11;

    reg  [1:0] turn_reg;
    reg  [3:0] eng_expect;
    reg  [1:0] kind_next;
    reg        kind_found;

    wire [3:0] kind_state [0:3];
    wire       wr_wait  = wr_req && !wr_ack;
    wire       rd_wait  = rd_req && !rd_ack && !rd_busy;
    wire [3:0] waiting  = {rd_wait, disp_due, wr_wait, cpl_found};

    assign kind_state[0] = E_CPL_DIV;
    assign kind_state[1] = E_WR_WAIT;
    assign kind_state[2] = E_D_READ;
    assign kind_state[3] = E_RD_RAM;

    always @(*) begin
        kind_found = 1'b0;
        kind_next  = turn_reg;
        for (int step = 0; step < 4; step++) begin
            if (!kind_found && waiting[2'(turn_reg + step)]) begin
                kind_found = 1'b1;
                kind_next  = 2'(turn_reg + step);
            end
        end
        eng_expect = kind_found ? kind_state[kind_next] : E_IDLE;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            turn_reg <= 2'd0;
        end else if ((eng_state_reg == E_IDLE) && kind_found) begin
            turn_reg <= kind_next + 2'd1;
        end
    end

    a_engine_order: assert property (eng_state_reg == E_IDLE |=> eng_state_reg == $past(eng_expect));

    // ERROR REPORT TO KILL
    // The slot of an error report is killed in the next cycle. With the unit's own register
    // stage, the kill rises two cycles after the response.
    genvar gk;
    generate
        for (gk = 0; gk < `GV_NUM_SLOTS; gk = gk + 1) begin : g_err_kill
            wire hit = (fetch_err_valid && fetch_err_slot == gk) || (dbf_err_valid && dbf_err_slot == gk) ||
                       (odma_err_valid && odma_err_slot == gk);

            a_err_kill: assert property (hit && slot_used_reg[gk] |=> slot_kill[gk]);
            a_err_used: assert property (hit |-> slot_used_reg[gk]);
        end
    endgenerate

endmodule

bind gv_ctrl gv_ctrl_chk #(
    .NUM_STREAMS (NUM_STREAMS),
    .JOB_AW      (JOB_AW),
    .ACT_AW      (ACT_AW)
) u_gv_ctrl_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .irq            (irq),
    .desc_flat      (desc_flat),
    .slot_used_reg  (slot_used),
    .slot_kill      (slot_kill),
    .fetch_err_valid(fetch_err_valid),
    .fetch_err_slot (fetch_err_slot),
    .dbf_err_valid  (dbf_err_valid),
    .dbf_err_slot   (dbf_err_slot),
    .odma_err_valid (odma_err_valid),
    .odma_err_slot  (odma_err_slot),
    .tok_valid      (tok_valid),
    .tok_ready      (tok_ready),
    .tok_data       (tok_data),
    .rc_req_valid   (rc_req_valid),
    .rc_rsp_valid   (rc_rsp_valid),
    .st_disp_take   (st_disp_take),
    .st_disp_reject (st_disp_reject),
    .st_cpl_en      (st_cpl_en),
    .st_in_flight   (st_in_flight),
    .st_rc_clr      (st_rc_clr),
    .elig_reg       (elig_reg),
    .eng_state_reg  (eng_state_reg),
    .disp_slot_reg  (disp_slot_reg),
    .seq_busy       (seq_busy),
    .cpl_status     (cpl_status),
    .cpl_stream_reg (cpl_stream_reg),
    .cpl_stream     (cpl_stream),
    .cpl_fields_reg ({cpl_bytes_reg, cpl_offset_reg, cpl_oversize_reg}),
    .cpl_fields_live({cpl_bytes, cpl_offset, cpl_oversize}),
    .init_done      (init_done),
    .st_job_wr_en   (st_job_wr_en),
    .st_rec_wr_en   (st_rec_wr_en),
    .st_act_wr_en   (st_act_wr_en),
    .job_wr_addr    (job_wr_addr),
    .job_rd_en      (job_rd_en),
    .job_rd_addr    (job_rd_addr),
    .rec_wr_addr    (rec_wr_addr),
    .rec_rd_en      (rec_rd_en),
    .rec_rd_addr    (rec_rd_addr),
    .act_rd_en      (act_rd_en),
    .act_addr       (act_addr),
    .wr_req         (wr_req),
    .wr_ack         (wr_ack),
    .rd_req         (rd_req),
    .rd_ack         (rd_ack),
    .rd_busy        (rd_busy),
    .cpl_found      (cpl_found),
    .disp_due       (pick_found && free_found)
);
