// Control and context unit: stream contexts, scheduler, dispatch and completion
`include "gv_defs.vh"

module gv_ctrl #(
    parameter NUM_STREAMS  = 16,
    parameter INTER_ENABLE = 1
) (
    input  wire                                clk,
    input  wire                                rst_in_n,
    output reg                                 init_done,

    // AXI4-LITE SLAVE
    input  wire                                s_axil_awvalid,
    output wire                                s_axil_awready,
    input  wire [`GV_AXIL_ADDR_W-1:0]          s_axil_awaddr,
    input  wire [2:0]                          s_axil_awprot,
    input  wire                                s_axil_wvalid,
    output wire                                s_axil_wready,
    input  wire [31:0]                         s_axil_wdata,
    input  wire [3:0]                          s_axil_wstrb,
    output wire                                s_axil_bvalid,
    input  wire                                s_axil_bready,
    output wire [1:0]                          s_axil_bresp,
    input  wire                                s_axil_arvalid,
    output wire                                s_axil_arready,
    input  wire [`GV_AXIL_ADDR_W-1:0]          s_axil_araddr,
    input  wire [2:0]                          s_axil_arprot,
    output wire                                s_axil_rvalid,
    input  wire                                s_axil_rready,
    output wire [31:0]                         s_axil_rdata,
    output wire [1:0]                          s_axil_rresp,
    output wire                                irq,

    // FRAME SLOTS
    output wire [`GV_NUM_SLOTS*`GV_D_W-1:0]    desc_flat,
    output wire [`GV_NUM_SLOTS-1:0]            slot_kill,
    input  wire [`GV_NUM_SLOTS-1:0]            slot_busy,

    // MB TOKENS
    output wire                                tok_valid,
    input  wire                                tok_ready,
    output wire [`GV_TOK_W-1:0]                tok_data,
    input  wire                                md_done_valid,
    input  wire [`GV_TOK_W-1:0]                md_done_tok,

    // RATE CONTROL
    output reg                                 rc_req_valid,
    output reg  [`GV_STREAM_W-1:0]             rc_req_stream,
    output reg                                 rc_req_intra,
    output reg  [127:0]                        rc_req_cfg,
    output reg  [`GV_MBN_W-1:0]                rc_req_nmb,
    input  wire                                rc_rsp_valid,
    input  wire [`GV_QP_W-1:0]                 rc_rsp_qp,
    input  wire [23:0]                         rc_rsp_target,
    output reg                                 rc_upd_valid,
    output reg  [`GV_STREAM_W-1:0]             rc_upd_stream,
    output reg  [`GV_SLOT_W-1:0]               rc_upd_slot,
    output reg  [31:0]                         rc_upd_bits,
    output reg                                 rc_upd_intra,
    output wire                                rc_clr_valid,
    output wire [`GV_STREAM_W-1:0]             rc_clr_stream,
    output reg                                 rc_frame_start,
    output reg  [`GV_SLOT_W-1:0]               rc_frame_slot,

    // COMPLETION REPORTS
    input  wire                                fetch_err_valid,
    input  wire [`GV_SLOT_W-1:0]               fetch_err_slot,
    input  wire                                dbf_err_valid,
    input  wire [`GV_SLOT_W-1:0]               dbf_err_slot,
    input  wire                                odma_err_valid,
    input  wire [`GV_SLOT_W-1:0]               odma_err_slot,
    input  wire                                bsw_done_valid,
    input  wire [`GV_SLOT_W-1:0]               bsw_done_slot,
    input  wire [31:0]                         bsw_done_bits,
    input  wire [7:0]                          bsw_done_oversize,
    input  wire [19:0]                         bsw_done_qp_sum,
    input  wire                                odma_done_valid,
    input  wire [`GV_SLOT_W-1:0]               odma_done_slot,
    input  wire [3:0]                          odma_done_status,
    input  wire [31:0]                         odma_done_bytes,
    input  wire [31:0]                         odma_done_offset,
    input  wire                                dbf_done_valid,
    input  wire [`GV_SLOT_W-1:0]               dbf_done_slot,
    input  wire [3:0]                          dbf_done_status,

    // RINGS
    output wire [NUM_STREAMS*`GV_ADDR_W-1:0]   ring_base_flat,
    output wire [NUM_STREAMS*32-1:0]           ring_size_flat,
    output wire [NUM_STREAMS*32-1:0]           ring_rd_ptr_flat,
    input  wire [NUM_STREAMS*32-1:0]           ring_wr_ptr_flat,
    output wire [NUM_STREAMS-1:0]              ring_clear
);

    // UNIT RESET
    wire rst_n;

    gv_rst_pipe u_rst_pipe (
        .clk       (clk),
        .rst_in_n  (rst_in_n),
        .rst_out_n (rst_n)
    );

    // No context word needs a default, because valid bits stand in for unwritten words
    always @(posedge clk) begin
        if (!rst_n) begin
            init_done <= 1'b0;
        end else begin
            init_done <= 1'b1;
        end
    end

    localparam NS   = NUM_STREAMS;
    localparam NSL  = `GV_NUM_SLOTS;
    localparam SW   = `GV_STREAM_W;
    localparam SIW  = (NS > 1) ? $clog2(NS) : 1;
    localparam NSP  = 1 << SIW;   // reach of a stream index

    // CONTEXT TABLE WORDS
    localparam JOB_W   = 202;
    localparam REC_W   = 102;
    localparam ACT_W   = 218 + `GV_MBX_W + `GV_MBY_W + `GV_MBN_W;   // configuration without the ring
    localparam JOB_AW  = $clog2(NS * 4);
    localparam ACT_AW  = (NS > 1) ? SIW : 1;

    // ENGINE STATES
    localparam [3:0] E_IDLE    = 4'd0;
    localparam [3:0] E_WR_WAIT = 4'd1;
    localparam [3:0] E_WR_EXEC = 4'd2;
    localparam [3:0] E_CPL_DIV = 4'd3;
    localparam [3:0] E_CPL_DO  = 4'd4;
    localparam [3:0] E_D_SEL   = 4'd5;
    localparam [3:0] E_D_REQ   = 4'd6;
    localparam [3:0] E_D_WAIT  = 4'd7;
    localparam [3:0] E_D_WRITE = 4'd8;
    localparam [3:0] E_D_REJ   = 4'd9;
    localparam [3:0] E_D_READ  = 4'd10;
    localparam [3:0] E_RD_RAM  = 4'd11;
    localparam [3:0] E_RD_CAP  = 4'd12;
    localparam [3:0] E_WR_END  = 4'd13;

    // REQUEST KINDS IN TURN ORDER
    localparam [1:0] K_CPL  = 2'd0;
    localparam [1:0] K_WR   = 2'd1;
    localparam [1:0] K_DISP = 2'd2;
    localparam [1:0] K_RD   = 2'd3;

    // Shadow checks are four flop stages behind the last write, so a write waits this long
    localparam [2:0] WR_SETTLE = 3'd5;

    integer k;
    genvar  g;

    // AXI4-LITE FRONT END
    wire                       wr_req;
    wire [`GV_AXIL_ADDR_W-1:0] wr_addr;
    wire [31:0]                wr_data;
    wire [3:0]                 wr_strb;
    reg                        wr_ack;
    reg                        wr_ack_err;
    wire                       rd_req;
    wire [`GV_AXIL_ADDR_W-1:0] rd_addr;
    wire                       rd_ack;
    wire [31:0]                rd_ack_data;
    wire                       rd_ack_err;

    gv_ctrl_axil u_axil (
        .clk            (clk),
        .rst_n          (rst_n),
        .s_axil_awvalid (s_axil_awvalid),
        .s_axil_awready (s_axil_awready),
        .s_axil_awaddr  (s_axil_awaddr),
        .s_axil_wvalid  (s_axil_wvalid),
        .s_axil_wready  (s_axil_wready),
        .s_axil_wdata   (s_axil_wdata),
        .s_axil_wstrb   (s_axil_wstrb),
        .s_axil_bvalid  (s_axil_bvalid),
        .s_axil_bready  (s_axil_bready),
        .s_axil_bresp   (s_axil_bresp),
        .s_axil_arvalid (s_axil_arvalid),
        .s_axil_arready (s_axil_arready),
        .s_axil_araddr  (s_axil_araddr),
        .s_axil_rvalid  (s_axil_rvalid),
        .s_axil_rready  (s_axil_rready),
        .s_axil_rdata   (s_axil_rdata),
        .s_axil_rresp   (s_axil_rresp),
        .wr_req         (wr_req),
        .wr_addr        (wr_addr),
        .wr_data        (wr_data),
        .wr_strb        (wr_strb),
        .wr_ack         (wr_ack),
        .wr_ack_err     (wr_ack_err),
        .rd_req         (rd_req),
        .rd_addr        (rd_addr),
        .rd_ack         (rd_ack),
        .rd_ack_data    (rd_ack_data),
        .rd_ack_err     (rd_ack_err)
    );

    // REGISTER DECODE AND GLOBAL PAGE
    wire [7:0]     wr_offset;
    wire [7:0]     rd_offset;
    wire           wr_spage;
    wire [SIW-1:0] wr_sidx;
    wire           wr_resp_err;
    wire [SIW-1:0] rd_sidx;
    wire           rd_busy;

    // STREAM CONTEXTS
    reg  [3:0]             eng_state_reg;
    reg  [NS-1:0]          st_wr_en;
    reg  [NS-1:0]          st_disp_take;
    reg  [NS-1:0]          st_disp_reject;
    reg  [NS-1:0]          st_cpl_en;
    wire [3:0]             cpl_status;
    reg  [31:0]            cpl_bytes_reg;
    reg  [31:0]            cpl_offset_reg;
    reg  [7:0]             cpl_oversize_reg;
    reg  [SW-1:0]          cpl_stream_reg;
    reg  [`GV_SLOT_W-1:0]  disp_slot_reg;

    wire [NS-1:0]          st_wr_err;
    wire [NS*32-1:0]       st_rd_data;
    wire [NS-1:0]          st_rd_err;
    wire [NS-1:0]          st_elig;
    wire [NS-1:0]          st_job_bad;
    wire [NS*`GV_D_W-1:0]  st_desc_next;
    wire [NS*128-1:0]      st_rc_cfg;
    wire [NS-1:0]          st_in_flight;
    wire [NS*`GV_SLOT_W-1:0] st_flight_slot;
    wire [NS-1:0]          st_stopping;
    wire [NS-1:0]          st_evt_cpl;
    wire [NS-1:0]          st_evt_err;
    wire [NS-1:0]          st_rc_clr;
    reg  [NS*`GV_MBN_W-1:0] st_progress;
    reg  [5:0]             avg_qp_reg;

    // CONTEXT TABLE PORTS
    wire [NS*2-1:0]        st_push_idx;
    wire [NS*2-1:0]        st_disp_idx;
    wire [NS*2-1:0]        st_cpl_idx;
    wire [NS*2-1:0]        st_pop_idx;
    wire [NS-1:0]          st_rec_held;
    wire [NS-1:0]          st_rec_stored;
    wire [NS-1:0]          st_act_valid;
    wire [NS-1:0]          st_job_wr_en;
    wire [NS*JOB_W-1:0]    st_job_wr_data;
    wire [NS-1:0]          st_rec_wr_en;
    wire [NS*2-1:0]        st_rec_wr_idx;
    wire [NS*REC_W-1:0]    st_rec_wr_data;
    wire [NS-1:0]          st_act_wr_en;
    wire [NS*ACT_W-1:0]    st_act_wr_data;
    wire [JOB_W-1:0]       job_rd_data;
    wire [REC_W-1:0]       rec_rd_data;
    wire [ACT_W-1:0]       act_rd_data;

    generate
        for (g = 0; g < NS; g = g + 1) begin : g_stream
            gv_ctrl_stream #(
                .STREAM_ID    (g),
                .INTER_ENABLE (INTER_ENABLE),
                .JOB_W        (JOB_W),
                .REC_W        (REC_W),
                .ACT_W        (ACT_W)
            ) u_stream (
                .clk          (clk),
                .rst_n        (rst_n),
                .wr_en        (st_wr_en[g]),
                .wr_offset    (wr_offset),
                .wr_data      (wr_data),
                .wr_strb      (wr_strb),
                .wr_err       (st_wr_err[g]),
                .rd_offset    (rd_offset),
                .rd_data      (st_rd_data[g*32 +: 32]),
                .rd_err       (st_rd_err[g]),
                .elig         (st_elig[g]),
                .job_bad      (st_job_bad[g]),
                .desc_next    (st_desc_next[g*`GV_D_W +: `GV_D_W]),
                .rc_cfg       (st_rc_cfg[g*128 +: 128]),
                .disp_take    (st_disp_take[g]),
                .disp_slot    (disp_slot_reg),
                .disp_reject  (st_disp_reject[g]),
                .cpl_en       (st_cpl_en[g]),
                .cpl_status   (cpl_status),
                .cpl_bytes    (cpl_bytes_reg),
                .cpl_offset   (cpl_offset_reg),
                .cpl_avg_qp   (avg_qp_reg),
                .cpl_oversize (cpl_oversize_reg),
                .in_flight    (st_in_flight[g]),
                .flight_slot  (st_flight_slot[g*`GV_SLOT_W +: `GV_SLOT_W]),
                .stopping     (st_stopping[g]),
                .progress     (st_progress[g*`GV_MBN_W +: `GV_MBN_W]),
                .evt_cpl      (st_evt_cpl[g]),
                .evt_err      (st_evt_err[g]),
                .rc_clr       (st_rc_clr[g]),
                .push_idx     (st_push_idx[g*2 +: 2]),
                .disp_idx     (st_disp_idx[g*2 +: 2]),
                .cpl_idx      (st_cpl_idx[g*2 +: 2]),
                .pop_idx      (st_pop_idx[g*2 +: 2]),
                .rec_held     (st_rec_held[g]),
                .rec_stored   (st_rec_stored[g]),
                .act_valid    (st_act_valid[g]),
                .job_wr_en    (st_job_wr_en[g]),
                .job_wr_data  (st_job_wr_data[g*JOB_W +: JOB_W]),
                .job_rd_data  (job_rd_data),
                .rec_wr_en    (st_rec_wr_en[g]),
                .rec_wr_idx   (st_rec_wr_idx[g*2 +: 2]),
                .rec_wr_data  (st_rec_wr_data[g*REC_W +: REC_W]),
                .rec_rd_data  (rec_rd_data),
                .act_wr_en    (st_act_wr_en[g]),
                .act_wr_data  (st_act_wr_data[g*ACT_W +: ACT_W]),
                .act_rd_data  (act_rd_data),
                .ring_base    (ring_base_flat[g*`GV_ADDR_W +: `GV_ADDR_W]),
                .ring_size    (ring_size_flat[g*32 +: 32]),
                .ring_rd_ptr  (ring_rd_ptr_flat[g*32 +: 32]),
                .ring_wr_ptr  (ring_wr_ptr_flat[g*32 +: 32]),
                .ring_clear   (ring_clear[g])
            );
        end
    endgenerate

    // SCHEDULER
    reg  [NS-1:0] elig_reg;
    reg  [SW-1:0] rr_last_reg;
    reg  [SW-1:0] pick_stream;
    reg           pick_found;

    always @(*) begin
        pick_stream = {SW{1'b0}};
        pick_found  = 1'b0;
        for (k = NS - 1; k >= 0; k = k - 1) begin
            if (elig_reg[k] && (k > rr_last_reg)) begin
                pick_stream = k[SW-1:0];
                pick_found  = 1'b1;
            end
        end
        if (!pick_found) begin
            for (k = NS - 1; k >= 0; k = k - 1) begin
                if (elig_reg[k]) begin
                    pick_stream = k[SW-1:0];
                    pick_found  = 1'b1;
                end
            end
        end
    end

    // ENGINE
    reg  [2:0]            wait_reg;
    reg  [SW-1:0]         sel_stream_reg;
    reg  [`GV_D_W-1:0]    sel_desc_reg;
    reg  [19:0]           div_rem_reg;
    reg  [2:0]            div_step_reg;
    reg                   seq_start;
    reg  [1:0]            turn_reg;         // kind with the first claim on the next operation

    // FRAME SLOTS
    wire [NSL-1:0]           slot_used;
    wire [NSL-1:0]           seq_busy;
    wire [NSL*`GV_MBN_W-1:0] slot_mbs;
    wire [`GV_SLOT_W-1:0]    free_slot;
    wire                     free_found;
    wire                     cpl_found;
    wire [19:0]              cpl_pick_qp_sum;
    wire [`GV_SLOT_W-1:0]    cpl_slot;
    wire [SW-1:0]            cpl_stream;
    wire                     cpl_intra;
    wire [`GV_MBN_W-1:0]     cpl_nmb;
    wire [31:0]              cpl_bits;
    wire [31:0]              cpl_bytes;
    wire [31:0]              cpl_offset;
    wire [7:0]               cpl_oversize;

    // TURNS
    // Completions, writes, dispatches and reads take turns in that order, and a kind with nothing
    // waiting passes its turn on at once. Each waiting request therefore sees at most one operation
    // of every other kind ahead of it, whatever the host does. A write comes straight after a
    // completion, so that the rate control has finished the completion's update before the next
    // dispatch asks for a QP.
    wire       wr_go   = wr_req && !wr_ack;
    wire       rd_go   = rd_req && !rd_ack && !rd_busy;
    wire       disp_go = pick_found && free_found;
    reg  [3:0] waiting;
    wire [7:0] waiting_twice = {waiting, waiting};
    wire [3:0] waiting_from  = waiting_twice[{1'b0, turn_reg} +: 4];
    reg  [1:0] kind_step;

    always @(*) begin
        waiting         = 4'd0;
        waiting[K_CPL]  = cpl_found;
        waiting[K_WR]   = wr_go;
        waiting[K_DISP] = disp_go;
        waiting[K_RD]   = rd_go;
    end

    always @(*) begin
        kind_step = 2'd3;
        for (k = 2; k >= 0; k = k - 1) begin
            if (waiting_from[k]) begin
                kind_step = k[1:0];
            end
        end
    end

    wire       kind_any = (waiting != 4'd0);
    wire [1:0] kind     = turn_reg + kind_step;
    wire       cpl_take = (eng_state_reg == E_IDLE) && kind_any && (kind == K_CPL);

    gv_ctrl_slots #(
        .NUM_STREAMS (NS)
    ) u_slots (
        .clk               (clk),
        .rst_n             (rst_n),
        .fetch_err_valid   (fetch_err_valid),
        .fetch_err_slot    (fetch_err_slot),
        .dbf_err_valid     (dbf_err_valid),
        .dbf_err_slot      (dbf_err_slot),
        .odma_err_valid    (odma_err_valid),
        .odma_err_slot     (odma_err_slot),
        .bsw_done_valid    (bsw_done_valid),
        .bsw_done_slot     (bsw_done_slot),
        .bsw_done_bits     (bsw_done_bits),
        .bsw_done_oversize (bsw_done_oversize),
        .bsw_done_qp_sum   (bsw_done_qp_sum),
        .odma_done_valid   (odma_done_valid),
        .odma_done_slot    (odma_done_slot),
        .odma_done_status  (odma_done_status),
        .odma_done_bytes   (odma_done_bytes),
        .odma_done_offset  (odma_done_offset),
        .dbf_done_valid    (dbf_done_valid),
        .dbf_done_slot     (dbf_done_slot),
        .dbf_done_status   (dbf_done_status),
        .md_done_valid     (md_done_valid),
        .md_done_slot      (md_done_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]),
        .slot_busy         (slot_busy),
        .seq_busy          (seq_busy),
        .stream_stopping   (st_stopping),
        .free_slot         (free_slot),
        .free_found        (free_found),
        .disp_write        (eng_state_reg == E_D_WRITE),
        .disp_slot         (disp_slot_reg),
        .disp_stream       (sel_stream_reg),
        .disp_desc         (sel_desc_reg),
        .slot_used         (slot_used),
        .slot_kill         (slot_kill),
        .desc_flat         (desc_flat),
        .slot_mbs          (slot_mbs),
        .cpl_found         (cpl_found),
        .cpl_pick_qp_sum   (cpl_pick_qp_sum),
        .cpl_start         (cpl_take),
        .cpl_free          (eng_state_reg == E_CPL_DO),
        .cpl_slot          (cpl_slot),
        .cpl_status        (cpl_status),
        .cpl_stream        (cpl_stream),
        .cpl_intra         (cpl_intra),
        .cpl_nmb           (cpl_nmb),
        .cpl_bits          (cpl_bits),
        .cpl_bytes         (cpl_bytes),
        .cpl_offset        (cpl_offset),
        .cpl_oversize      (cpl_oversize)
    );

    // progress of each stream
    always @(*) begin
        st_progress = {(NS*`GV_MBN_W){1'b0}};
        for (k = 0; k < NS; k = k + 1) begin
            if (st_in_flight[k]) begin
                st_progress[k*`GV_MBN_W +: `GV_MBN_W] =
                    slot_mbs[st_flight_slot[k*`GV_SLOT_W +: `GV_SLOT_W]*`GV_MBN_W +: `GV_MBN_W];
            end
        end
    end

    // STREAM READ VIEWS
    // Reads by stream index go through copies padded to NSP entries with repeats of the first ones, so
    // that no index of a single-stream build passes the end of an array and no logic is added.
    wire [NSP-1:0]          elig_pad;
    wire [NSP-1:0]          job_bad_pad;
    wire [NSP*`GV_D_W-1:0]  desc_next_pad;
    wire [NSP*128-1:0]      rc_cfg_pad;
    wire [NSP*2-1:0]        disp_idx_pad;
    wire [NSP*2-1:0]        cpl_idx_pad;
    wire [NSP*2-1:0]        pop_idx_pad;
    wire [NSP-1:0]          rec_stored_pad;
    wire [NSP-1:0]          act_valid_pad;
    wire [NSP-1:0]          rec_held_pad;

    generate
        for (g = 0; g < NSP; g = g + 1) begin : g_pad
            assign elig_pad[g]                         = elig_reg[g % NS];
            assign job_bad_pad[g]                      = st_job_bad[g % NS];
            assign desc_next_pad[g*`GV_D_W +: `GV_D_W] = st_desc_next[(g % NS)*`GV_D_W +: `GV_D_W];
            assign rc_cfg_pad[g*128 +: 128]            = st_rc_cfg[(g % NS)*128 +: 128];
            assign disp_idx_pad[g*2 +: 2]              = st_disp_idx[(g % NS)*2 +: 2];
            assign cpl_idx_pad[g*2 +: 2]               = st_cpl_idx[(g % NS)*2 +: 2];
            assign pop_idx_pad[g*2 +: 2]               = st_pop_idx[(g % NS)*2 +: 2];
            assign rec_stored_pad[g]                   = st_rec_stored[g % NS];
            assign act_valid_pad[g]                    = st_act_valid[g % NS];
            assign rec_held_pad[g]                     = st_rec_held[g % NS];
        end
    endgenerate

    wire [SIW-1:0]        cpl_sidx   = cpl_stream_reg[SIW-1:0];
    wire [SIW-1:0]        sel_sidx   = sel_stream_reg[SIW-1:0];
    wire [19:0]           div_sub    = {6'd0, cpl_nmb} << div_step_reg;
    wire                  div_fit    = (div_rem_reg >= div_sub);
    wire [`GV_D_W-1:0]    pick_desc  = desc_next_pad[sel_sidx*`GV_D_W +: `GV_D_W];

    // Completion record fields
    // The fields are taken during the division, a cycle ahead of E_CPL_DO, to keep the slot select out of
    // the byte counter's adder. A picked slot's fields no longer change, because its reports are all in
    // or it is killed.
    always @(posedge clk) begin
        if (!rst_n) begin
            cpl_bytes_reg    <= 32'd0;
            cpl_offset_reg   <= 32'd0;
            cpl_oversize_reg <= 8'd0;
            cpl_stream_reg   <= {SW{1'b0}};
        end else if (eng_state_reg == E_CPL_DIV) begin
            cpl_bytes_reg    <= cpl_bytes;
            cpl_offset_reg   <= cpl_offset;
            cpl_oversize_reg <= cpl_oversize;
            cpl_stream_reg   <= cpl_stream;
        end
    end

    // Stream strobes from the engine state
    always @(*) begin
        st_wr_en       = {NS{1'b0}};
        st_disp_take   = {NS{1'b0}};
        st_disp_reject = {NS{1'b0}};
        st_cpl_en      = {NS{1'b0}};
        if ((eng_state_reg == E_WR_EXEC) && wr_spage) begin
            st_wr_en[wr_sidx] = 1'b1;
        end
        if (eng_state_reg == E_D_WRITE) begin
            st_disp_take[sel_sidx] = 1'b1;
        end
        if (eng_state_reg == E_D_REJ) begin
            st_disp_reject[sel_sidx] = 1'b1;
        end
        if (eng_state_reg == E_CPL_DO) begin
            st_cpl_en[cpl_sidx] = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            eng_state_reg  <= E_IDLE;
            wait_reg       <= 3'd0;
            sel_stream_reg <= {SW{1'b0}};
            disp_slot_reg  <= {`GV_SLOT_W{1'b0}};
            rr_last_reg    <= {SW{1'b0}};
            elig_reg       <= {NS{1'b0}};
            wr_ack         <= 1'b0;
            wr_ack_err     <= 1'b0;
            rc_req_valid   <= 1'b0;
            rc_req_stream  <= {SW{1'b0}};
            rc_req_intra   <= 1'b0;
            rc_req_cfg     <= 128'd0;
            rc_req_nmb     <= {`GV_MBN_W{1'b0}};
            rc_upd_valid   <= 1'b0;
            rc_upd_stream  <= {SW{1'b0}};
            rc_upd_slot    <= {`GV_SLOT_W{1'b0}};
            rc_upd_bits    <= 32'd0;
            rc_upd_intra   <= 1'b0;
            rc_frame_start <= 1'b0;
            rc_frame_slot  <= {`GV_SLOT_W{1'b0}};
            seq_start      <= 1'b0;
            div_rem_reg    <= 20'd0;
            div_step_reg   <= 3'd0;
            avg_qp_reg     <= 6'd0;
            sel_desc_reg   <= {`GV_D_W{1'b0}};
            turn_reg       <= K_CPL;
        end else begin
            wr_ack         <= 1'b0;
            rc_req_valid   <= 1'b0;
            rc_upd_valid   <= 1'b0;
            rc_frame_start <= seq_start;
            rc_frame_slot  <= disp_slot_reg;
            seq_start      <= 1'b0;
            elig_reg       <= st_elig;

            case (eng_state_reg)
                E_IDLE: begin
                    if (kind_any) begin
                        turn_reg <= kind + 2'd1;
                        case (kind)
                            K_CPL: begin
                                div_rem_reg   <= cpl_pick_qp_sum;
                                div_step_reg  <= 3'd5;
                                avg_qp_reg    <= 6'd0;
                                eng_state_reg <= E_CPL_DIV;
                            end
                            K_WR: begin
                                wait_reg      <= WR_SETTLE;
                                eng_state_reg <= E_WR_WAIT;
                            end
                            K_DISP: begin
                                sel_stream_reg <= pick_stream;
                                rr_last_reg    <= pick_stream;
                                disp_slot_reg  <= free_slot;
                                eng_state_reg  <= E_D_READ;
                            end
                            K_RD: begin
                                eng_state_reg <= E_RD_RAM;
                            end
                        endcase
                    end
                end

                E_D_READ: begin
                    eng_state_reg <= E_D_SEL;
                end

                E_RD_RAM: begin
                    eng_state_reg <= E_RD_CAP;
                end

                E_RD_CAP: begin
                    eng_state_reg <= E_IDLE;
                end

                E_WR_WAIT: begin
                    wait_reg <= wait_reg - 3'd1;
                    if (wait_reg == 3'd1) begin
                        eng_state_reg <= E_WR_EXEC;
                    end
                end

                E_WR_EXEC: begin
                    wr_ack        <= 1'b1;
                    wr_ack_err    <= wr_resp_err;
                    eng_state_reg <= E_WR_END;
                end

                // The scheduler sees eligibility a cycle late. Without this cycle the dispatch turn
                // after a write would see the stream as it was before an ENABLE write, and a host
                // that toggles ENABLE could keep a queued job from ever being picked.
                E_WR_END: begin
                    eng_state_reg <= E_IDLE;
                end

                E_CPL_DIV: begin
                    // restoring division of the QP sum by the MB count, one quotient bit a cycle
                    if (div_fit) begin
                        div_rem_reg <= div_rem_reg - div_sub;
                    end
                    avg_qp_reg[div_step_reg] <= div_fit;
                    div_step_reg <= div_step_reg - 3'd1;
                    if (div_step_reg == 3'd0) begin
                        eng_state_reg <= E_CPL_DO;
                    end
                end

                E_CPL_DO: begin
                    if (cpl_status == `GV_ST_DONE) begin
                        rc_upd_valid  <= 1'b1;
                        rc_upd_stream <= cpl_stream_reg;
                        rc_upd_slot   <= cpl_slot;
                        rc_upd_bits   <= cpl_bits;
                        rc_upd_intra  <= cpl_intra;
                    end
                    eng_state_reg <= E_IDLE;
                end

                E_D_SEL: begin
                    sel_desc_reg <= pick_desc;
                    if (!elig_pad[sel_sidx] || slot_used[disp_slot_reg]) begin
                        eng_state_reg <= E_IDLE;
                    end else if (job_bad_pad[sel_sidx]) begin
                        eng_state_reg <= E_D_REJ;
                    end else begin
                        eng_state_reg <= E_D_REQ;
                    end
                end

                E_D_REQ: begin
                    rc_req_valid  <= 1'b1;
                    rc_req_stream <= sel_stream_reg;
                    rc_req_intra  <= !sel_desc_reg[`GV_D_PFRAME];
                    rc_req_cfg    <= rc_cfg_pad[sel_sidx*128 +: 128];
                    rc_req_nmb    <= sel_desc_reg[`GV_D_NMB_LSB +: `GV_MBN_W];
                    eng_state_reg <= E_D_WAIT;
                end

                E_D_WAIT: begin
                    if (rc_rsp_valid) begin
                        sel_desc_reg[`GV_D_QP_LSB +: `GV_QP_W] <= rc_rsp_qp;
                        sel_desc_reg[`GV_D_TARGET_LSB +: 24]   <= rc_rsp_target;
                        eng_state_reg <= E_D_WRITE;
                    end
                end

                E_D_WRITE: begin
                    seq_start     <= 1'b1;
                    eng_state_reg <= E_IDLE;
                end

                E_D_REJ: begin
                    eng_state_reg <= E_IDLE;
                end

                default: begin
                    eng_state_reg <= E_IDLE;
                end
            endcase
        end
    end

    // CONTEXT TABLE
    // Every access is made by the engine in a state of its own, so no two requests meet on a port.
    // A word is read only where the stream's pointers or active_valid say it has been written.
    wire [SIW-1:0] cpl_live_sidx = cpl_stream[SIW-1:0];
    wire           rd_stream_ok;

    reg              job_rd_en;
    reg  [SIW-1:0]   job_rd_sidx;
    reg  [1:0]       job_rd_idx;
    reg              rec_rd_en;
    reg              act_rd_en;
    reg  [SIW-1:0]   job_wr_sidx;
    reg  [1:0]       job_wr_idx;
    reg  [JOB_W-1:0] job_wr_data;
    reg  [SIW-1:0]   rec_wr_sidx;
    reg  [1:0]       rec_wr_idx;
    reg  [REC_W-1:0] rec_wr_data;
    reg  [ACT_W-1:0] act_wr_data;

    always @(*) begin
        job_rd_en   = 1'b0;
        job_rd_sidx = sel_sidx;
        job_rd_idx  = disp_idx_pad[sel_sidx*2 +: 2];
        rec_rd_en   = 1'b0;
        act_rd_en   = 1'b0;
        case (eng_state_reg)
            E_D_READ: begin
                job_rd_en = elig_pad[sel_sidx];
                act_rd_en = elig_pad[sel_sidx] && act_valid_pad[sel_sidx];
            end
            E_CPL_DIV: begin
                job_rd_en   = (div_step_reg == 3'd0);
                job_rd_sidx = cpl_live_sidx;
                job_rd_idx  = cpl_idx_pad[cpl_live_sidx*2 +: 2];
            end
            E_RD_RAM: begin
                job_rd_en   = rd_stream_ok && rec_held_pad[rd_sidx];
                job_rd_sidx = rd_sidx;
                job_rd_idx  = pop_idx_pad[rd_sidx*2 +: 2];
                rec_rd_en   = rd_stream_ok && rec_stored_pad[rd_sidx];
            end
            default: begin
            end
        endcase
    end

    // one writer a cycle, so the write ports are OR-combined
    always @(*) begin
        job_wr_sidx = {SIW{1'b0}};
        job_wr_idx  = 2'd0;
        job_wr_data = {JOB_W{1'b0}};
        rec_wr_sidx = {SIW{1'b0}};
        rec_wr_idx  = 2'd0;
        rec_wr_data = {REC_W{1'b0}};
        act_wr_data = {ACT_W{1'b0}};
        for (k = 0; k < NS; k = k + 1) begin
            job_wr_sidx = job_wr_sidx | ({SIW{st_job_wr_en[k]}} & k[SIW-1:0]);
            job_wr_idx  = job_wr_idx | ({2{st_job_wr_en[k]}} & st_push_idx[k*2 +: 2]);
            job_wr_data = job_wr_data | ({JOB_W{st_job_wr_en[k]}} & st_job_wr_data[k*JOB_W +: JOB_W]);
            rec_wr_sidx = rec_wr_sidx | ({SIW{st_rec_wr_en[k]}} & k[SIW-1:0]);
            rec_wr_idx  = rec_wr_idx | ({2{st_rec_wr_en[k]}} & st_rec_wr_idx[k*2 +: 2]);
            rec_wr_data = rec_wr_data | ({REC_W{st_rec_wr_en[k]}} & st_rec_wr_data[k*REC_W +: REC_W]);
            act_wr_data = act_wr_data | ({ACT_W{st_act_wr_en[k]}} & st_act_wr_data[k*ACT_W +: ACT_W]);
        end
    end

    wire [JOB_AW-1:0] job_wr_addr;
    wire [JOB_AW-1:0] job_rd_addr;
    wire [JOB_AW-1:0] rec_wr_addr;
    wire [JOB_AW-1:0] rec_rd_addr;
    wire [ACT_AW-1:0] act_addr;

    generate
        if (NS > 1) begin : g_addr_table
            assign job_wr_addr = {job_wr_sidx, job_wr_idx};
            assign job_rd_addr = {job_rd_sidx, job_rd_idx};
            assign rec_wr_addr = {rec_wr_sidx, rec_wr_idx};
            assign rec_rd_addr = {rd_sidx, pop_idx_pad[rd_sidx*2 +: 2]};
            assign act_addr    = sel_sidx;
        end else begin : g_addr_single
            assign job_wr_addr = job_wr_idx;
            assign job_rd_addr = job_rd_idx;
            assign rec_wr_addr = rec_wr_idx;
            assign rec_rd_addr = pop_idx_pad[1:0];
            assign act_addr    = {ACT_AW{1'b0}};
            /* verilator lint_off UNUSEDSIGNAL */
            wire unused_single = &{1'b0, job_wr_sidx, job_rd_sidx, rec_wr_sidx};
            /* verilator lint_on UNUSEDSIGNAL */
        end
    endgenerate

    gv_ram_1r1w #(
        .WIDTH (JOB_W),
        .DEPTH (NS * 4)
    ) u_job_ram (
        .clk     (clk),
        .wr_en   (|st_job_wr_en),
        .wr_addr (job_wr_addr),
        .wr_data (job_wr_data),
        .rd_en   (job_rd_en),
        .rd_addr (job_rd_addr),
        .rd_data (job_rd_data)
    );

    gv_ram_1r1w #(
        .WIDTH (REC_W),
        .DEPTH (NS * 4)
    ) u_rec_ram (
        .clk     (clk),
        .wr_en   (|st_rec_wr_en),
        .wr_addr (rec_wr_addr),
        .wr_data (rec_wr_data),
        .rd_en   (rec_rd_en),
        .rd_addr (rec_rd_addr),
        .rd_data (rec_rd_data)
    );

    gv_ram_1r1w #(
        .WIDTH (ACT_W),
        .DEPTH (NS)
    ) u_act_ram (
        .clk     (clk),
        .wr_en   (|st_act_wr_en),
        .wr_addr (act_addr),
        .wr_data (act_wr_data),
        .rd_en   (act_rd_en),
        .rd_addr (act_addr),
        .rd_data (act_rd_data)
    );

    // REGISTER DECODE, GLOBAL PAGE AND READS
    gv_ctrl_regs #(
        .NUM_STREAMS  (NS),
        .INTER_ENABLE (INTER_ENABLE)
    ) u_regs (
        .clk         (clk),
        .rst_n       (rst_n),
        .wr_addr     (wr_addr),
        .wr_data     (wr_data),
        .wr_strb     (wr_strb),
        .wr_exec     (eng_state_reg == E_WR_EXEC),
        .st_wr_err   (st_wr_err),
        .wr_spage    (wr_spage),
        .wr_sidx     (wr_sidx),
        .wr_offset   (wr_offset),
        .wr_resp_err (wr_resp_err),
        .rd_addr     (rd_addr),
        .rd_exec     (eng_state_reg == E_RD_CAP),
        .rd_busy     (rd_busy),
        .rd_spage    (rd_stream_ok),
        .rd_sidx     (rd_sidx),
        .st_rd_data  (st_rd_data),
        .st_rd_err   (st_rd_err),
        .rd_offset   (rd_offset),
        .rd_ack      (rd_ack),
        .rd_ack_data (rd_ack_data),
        .rd_ack_err  (rd_ack_err),
        .st_evt_cpl  (st_evt_cpl),
        .st_evt_err  (st_evt_err),
        .irq         (irq)
    );

    // TOKEN SEQUENCER
    gv_ctrl_seq u_seq (
        .clk        (clk),
        .rst_n      (rst_n),
        .start      (seq_start),
        .start_slot (disp_slot_reg),
        .desc_flat  (desc_flat),
        .slot_kill  (slot_kill),
        .busy       (seq_busy),
        .tok_valid  (tok_valid),
        .tok_ready  (tok_ready),
        .tok_data   (tok_data)
    );

    // RATE-CONTROL CLEAR
    reg [SW-1:0] clr_stream;

    always @(*) begin
        clr_stream = {SW{1'b0}};
        for (k = NS - 1; k >= 0; k = k - 1) begin
            if (st_rc_clr[k]) begin
                clr_stream = k[SW-1:0];
            end
        end
    end

    assign rc_clr_valid  = |st_rc_clr;
    assign rc_clr_stream = clr_stream;

    /* verilator lint_off UNUSEDSIGNAL */
    // AxPROT and the byte address bits carry no meaning for the register file, and only the slot of the MD done token is used
    wire unused_ok = &{1'b0, s_axil_awprot, s_axil_arprot, md_done_tok[`GV_TOK_W-1:`GV_SLOT_W]};
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
