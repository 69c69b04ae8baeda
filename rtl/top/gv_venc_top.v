// Guapore-VENC multi-stream H.264 Constrained Baseline encoder
`include "gv_defs.vh"

module gv_venc_top #(
    parameter NUM_STREAMS  = 16,
    parameter INTER_ENABLE = 1
) (
    input  wire                        clk,
    input  wire                        rst_n,

    // AXI4-LITE SLAVE
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`GV_AXIL_ADDR_W-1:0]  s_axil_awaddr,
    input  wire [2:0]                  s_axil_awprot,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [31:0]                 s_axil_wdata,
    input  wire [3:0]                  s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [1:0]                  s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [`GV_AXIL_ADDR_W-1:0]  s_axil_araddr,
    input  wire [2:0]                  s_axil_arprot,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [31:0]                 s_axil_rdata,
    output wire [1:0]                  s_axil_rresp,

    // AXI4 MASTER
    output wire                        m_axi_awvalid,
    input  wire                        m_axi_awready,
    output wire [`GV_AXI_ID_W-1:0]     m_axi_awid,
    output wire [`GV_ADDR_W-1:0]       m_axi_awaddr,
    output wire [7:0]                  m_axi_awlen,
    output wire [2:0]                  m_axi_awsize,
    output wire [1:0]                  m_axi_awburst,
    output wire                        m_axi_wvalid,
    input  wire                        m_axi_wready,
    output wire [`GV_AXI_DATA_W-1:0]   m_axi_wdata,
    output wire [`GV_AXI_STRB_W-1:0]   m_axi_wstrb,
    output wire                        m_axi_wlast,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,
    input  wire [`GV_AXI_ID_W-1:0]     m_axi_bid,
    input  wire [1:0]                  m_axi_bresp,
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    output wire [`GV_AXI_ID_W-1:0]     m_axi_arid,
    output wire [`GV_ADDR_W-1:0]       m_axi_araddr,
    output wire [7:0]                  m_axi_arlen,
    output wire [2:0]                  m_axi_arsize,
    output wire [1:0]                  m_axi_arburst,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready,
    input  wire [`GV_AXI_ID_W-1:0]     m_axi_rid,
    input  wire [`GV_AXI_DATA_W-1:0]   m_axi_rdata,
    input  wire [1:0]                  m_axi_rresp,
    input  wire                        m_axi_rlast,

    output wire                        irq
);

    localparam NS = NUM_STREAMS;

    // RESET AND PORT GATING
    // The units take their reset from a count of the pin, so a pulse of any
    // width resets them all, and the ports open from the same count. The pin
    // itself closes the ports in the first cycle of a reset, ahead of the count.
    wire core_rst_n;
    wire ports_open;

    gv_rst_hold u_rst_hold (
        .clk        (clk),
        .rst_in_n   (rst_n),
        .rst_out_n  (core_rst_n),
        .ports_open (ports_open)
    );

    // The control unit's own report is read by the top checker only
    /* verilator lint_off UNUSEDSIGNAL */
    wire init_done;
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI4-LITE HANDSHAKES BEHIND THE GATE
    wire ctrl_awvalid = s_axil_awvalid && ports_open;
    wire ctrl_awready;
    wire ctrl_wvalid  = s_axil_wvalid && ports_open;
    wire ctrl_wready;
    wire ctrl_bvalid;
    wire ctrl_bready  = s_axil_bready && ports_open;
    wire ctrl_arvalid = s_axil_arvalid && ports_open;
    wire ctrl_arready;
    wire ctrl_rvalid;
    wire ctrl_rready  = s_axil_rready && ports_open;
    wire ctrl_irq;

    assign s_axil_awready = ctrl_awready && ports_open;
    assign s_axil_wready  = ctrl_wready && ports_open;
    assign s_axil_bvalid  = ctrl_bvalid && ports_open;
    assign s_axil_arready = ctrl_arready && ports_open;
    assign s_axil_rvalid  = ctrl_rvalid && ports_open;
    assign irq            = ctrl_irq && ports_open;

    // AXI4 MASTER HANDSHAKES BEHIND THE GATE
    wire fetch_arvalid;
    wire fetch_arready = m_axi_arready && ports_open;
    wire fetch_rvalid  = m_axi_rvalid && ports_open;
    wire fetch_rready;
    wire arb_awvalid;
    wire arb_awready   = m_axi_awready && ports_open;
    wire arb_wvalid;
    wire arb_wready    = m_axi_wready && ports_open;
    wire arb_bvalid    = m_axi_bvalid && ports_open;
    wire arb_bready;

    assign m_axi_arvalid = fetch_arvalid && ports_open;
    assign m_axi_rready  = fetch_rready && ports_open;
    assign m_axi_awvalid = arb_awvalid && ports_open;
    assign m_axi_wvalid  = arb_wvalid && ports_open;
    assign m_axi_bready  = arb_bready && ports_open;

    // DESCRIPTORS AND SLOT STATE
    wire [`GV_NUM_SLOTS*`GV_D_W-1:0] desc_flat;
    wire [`GV_NUM_SLOTS-1:0]         slot_kill;
    wire [`GV_NUM_SLOTS-1:0]         slot_busy;

    // MB TOKENS FROM CONTROL
    wire                   seq_tok_valid;
    wire                   seq_tok_ready;
    wire [`GV_TOK_W-1:0]   seq_tok_data;

    // RATE CONTROL
    wire                   rc_req_valid;
    wire [`GV_STREAM_W-1:0] rc_req_stream;
    wire                   rc_req_intra;
    wire [127:0]           rc_req_cfg;
    wire [`GV_MBN_W-1:0]   rc_req_nmb;
    wire                   rc_rsp_valid;
    wire [`GV_QP_W-1:0]    rc_rsp_qp;
    wire [23:0]            rc_rsp_target;
    wire                   rc_upd_valid;
    wire [`GV_STREAM_W-1:0] rc_upd_stream;
    wire [`GV_SLOT_W-1:0]   rc_upd_slot;
    wire [31:0]            rc_upd_bits;
    wire                   rc_upd_intra;
    wire                   rc_clr_valid;
    wire [`GV_STREAM_W-1:0] rc_clr_stream;
    wire                   rc_frame_start;
    wire [`GV_SLOT_W-1:0]  rc_frame_slot;
    wire [`GV_NUM_SLOTS*`GV_QP_W-1:0] rc_mb_qp;
    wire                   md_bits_valid;
    wire [`GV_SLOT_W-1:0]  md_bits_slot;
    wire [12:0]            md_bits;
    wire [5:0]             md_bits_qp;

    // COMPLETION REPORTS
    wire                   fetch_err_valid;
    wire [`GV_SLOT_W-1:0]  fetch_err_slot;
    wire                   dbf_err_valid;
    wire [`GV_SLOT_W-1:0]  dbf_err_slot;
    wire                   odma_err_valid;
    wire [`GV_SLOT_W-1:0]  odma_err_slot;
    wire                   bsw_done_valid;
    wire [`GV_SLOT_W-1:0]  bsw_done_slot;
    wire [31:0]            bsw_done_bits;
    wire [7:0]             bsw_done_oversize;
    wire [19:0]            bsw_done_qp_sum;
    wire                   odma_done_valid;
    wire [`GV_SLOT_W-1:0]  odma_done_slot;
    wire [3:0]             odma_done_status;
    wire [31:0]            odma_done_bytes;
    wire [31:0]            odma_done_offset;
    wire                   dbf_done_valid;
    wire [`GV_SLOT_W-1:0]  dbf_done_slot;
    wire [3:0]             dbf_done_status;

    // RINGS
    wire [NS*`GV_ADDR_W-1:0] ring_base_flat;
    wire [NS*32-1:0]         ring_size_flat;
    wire [NS*32-1:0]         ring_rd_ptr_flat;
    wire [NS*32-1:0]         ring_wr_ptr_flat;
    wire [NS-1:0]            ring_clear;

    // BUSY PER SLOT
    wire [`GV_NUM_SLOTS-1:0] fetch_busy;
    wire [`GV_NUM_SLOTS-1:0] ime_busy;
    wire [`GV_NUM_SLOTS-1:0] fme_busy;
    wire [`GV_NUM_SLOTS-1:0] md_busy;
    wire [`GV_NUM_SLOTS-1:0] bsw_busy;
    wire [`GV_NUM_SLOTS-1:0] dbf_busy;
    wire [`GV_NUM_SLOTS-1:0] odma_busy;

    assign slot_busy = fetch_busy | ime_busy | fme_busy | md_busy | bsw_busy | dbf_busy | odma_busy;

    // FETCH TO IME
    wire                       ime_in_valid;
    wire                       ime_in_ready;
    wire [`GV_TOK_W-1:0]       ime_in_tok;
    wire [`GV_SRC_SLOT_W-1:0]  ime_in_src_slot;

    // FME TO MD
    wire                       md_in_valid;
    wire                       md_in_ready;
    wire [`GV_TOK_W-1:0]       md_in_tok;
    wire [`GV_SRC_SLOT_W-1:0]  md_in_src_slot;
    wire [`GV_FR_W-1:0]        md_in_res;
    wire                       md_in_buf;
    wire                       pred_rd_en;
    wire                       pred_rd_buf;
    wire [1:0]                 pred_rd_cand;
    wire                       pred_rd_chroma;
    wire [3:0]                 pred_rd_row;
    wire [127:0]               pred_rd_data;
    wire                       pred_release;

    // SOURCE BUFFER PORTS
    wire                       ime_src_rd_en;
    wire [`GV_SRC_SLOT_W-1:0]  ime_src_rd_slot;
    wire                       ime_src_rd_chroma;
    wire [3:0]                 ime_src_rd_row;
    wire [127:0]               ime_src_rd_data;
    wire                       fme_src_rd_en;
    wire [`GV_SRC_SLOT_W-1:0]  fme_src_rd_slot;
    wire                       fme_src_rd_chroma;
    wire [3:0]                 fme_src_rd_row;
    wire [127:0]               fme_src_rd_data;
    wire                       md_src_rd_en;
    wire [`GV_SRC_SLOT_W-1:0]  md_src_rd_slot;
    wire                       md_src_rd_chroma;
    wire [3:0]                 md_src_rd_row;
    wire [127:0]               md_src_rd_data;
    wire                       src_release;

    // WINDOW PORTS
    wire                       ime_win_rd_en;
    wire [5:0]                 ime_win_rd_dy;
    wire [639:0]               ime_win_rd_data;
    wire                       ime_win_done;
    wire                       fme_win_rd_en;
    wire                       fme_win_rd_chroma;
    wire [6:0]                 fme_win_rd_dy;
    wire [7:0]                 fme_win_rd_dx;
    wire [255:0]               fme_win_rd_data;
    wire                       fme_win_done;
    wire                       md_win_rd_valid;
    wire                       md_win_rd_ready;
    wire                       md_win_rd_chroma;
    wire [6:0]                 md_win_rd_dy;
    wire [7:0]                 md_win_rd_dx;
    wire                       md_win_rd_rvalid;
    wire [255:0]               md_win_rd_data;
    wire                       md_win_done;

    // MD DONE BROADCAST
    wire                       md_done_valid;
    wire [`GV_TOK_W-1:0]       md_done_tok;
    wire [`GV_MDI_W-1:0]       md_done_info;

    // MD TO BSW
    wire                       bsw_in_valid;
    wire                       bsw_in_ready;
    wire [`GV_TOK_W-1:0]       bsw_in_tok;
    wire                       bsw_in_buf;
    wire [`GV_R_W-1:0]         bsw_in_hdr;
    wire                       lvl_rd_en;
    wire                       lvl_rd_buf;
    wire [`GV_BLK_W-1:0]       lvl_rd_blk;
    wire [255:0]               lvl_rd_data;
    wire                       bsw_release;

    // MD TO DBF
    wire                       dbf_in_valid;
    wire                       dbf_in_ready;
    wire [`GV_TOK_W-1:0]       dbf_in_tok;
    wire                       dbf_in_buf;
    wire [`GV_F_W-1:0]         dbf_in_par;
    wire                       rec_rd_en;
    wire                       rec_rd_buf;
    wire                       rec_rd_chroma;
    wire [3:0]                 rec_rd_row;
    wire [127:0]               rec_rd_data;
    wire                       dbf_release;

    // BSW TO ODMA
    wire                       bs_valid;
    wire                       bs_ready;
    wire [127:0]               bs_data;
    wire [4:0]                 bs_nbytes;
    wire                       bs_last;
    wire [`GV_SLOT_W-1:0]      bs_slot;

    // WRITE CLIENTS
    wire                       dbf_awvalid;
    wire                       dbf_awready;
    wire                       dbf_awgrant;
    wire [`GV_ADDR_W-1:0]      dbf_awaddr;
    wire [7:0]                 dbf_awlen;
    wire                       dbf_wvalid;
    wire                       dbf_wready;
    wire [127:0]               dbf_wdata;
    wire [15:0]                dbf_wstrb;
    wire                       dbf_wlast;
    wire                       dbf_bvalid;
    wire                       dbf_bready;
    wire [1:0]                 dbf_bresp;
    wire                       odma_awvalid;
    wire                       odma_awready;
    wire                       odma_awgrant;
    wire [`GV_ADDR_W-1:0]      odma_awaddr;
    wire [7:0]                 odma_awlen;
    wire                       odma_wvalid;
    wire                       odma_wready;
    wire [127:0]               odma_wdata;
    wire [15:0]                odma_wstrb;
    wire                       odma_wlast;
    wire                       odma_bvalid;
    wire                       odma_bready;
    wire [1:0]                 odma_bresp;

    // CONTROL AND CONTEXTS
    gv_ctrl #(
        .NUM_STREAMS  (NUM_STREAMS),
        .INTER_ENABLE (INTER_ENABLE)
    ) u_ctrl (
        .clk               (clk),
        .rst_in_n          (core_rst_n),
        .init_done         (init_done),
        .s_axil_awvalid    (ctrl_awvalid),
        .s_axil_awready    (ctrl_awready),
        .s_axil_awaddr     (s_axil_awaddr),
        .s_axil_awprot     (s_axil_awprot),
        .s_axil_wvalid     (ctrl_wvalid),
        .s_axil_wready     (ctrl_wready),
        .s_axil_wdata      (s_axil_wdata),
        .s_axil_wstrb      (s_axil_wstrb),
        .s_axil_bvalid     (ctrl_bvalid),
        .s_axil_bready     (ctrl_bready),
        .s_axil_bresp      (s_axil_bresp),
        .s_axil_arvalid    (ctrl_arvalid),
        .s_axil_arready    (ctrl_arready),
        .s_axil_araddr     (s_axil_araddr),
        .s_axil_arprot     (s_axil_arprot),
        .s_axil_rvalid     (ctrl_rvalid),
        .s_axil_rready     (ctrl_rready),
        .s_axil_rdata      (s_axil_rdata),
        .s_axil_rresp      (s_axil_rresp),
        .irq               (ctrl_irq),
        .desc_flat         (desc_flat),
        .slot_kill         (slot_kill),
        .slot_busy         (slot_busy),
        .tok_valid         (seq_tok_valid),
        .tok_ready         (seq_tok_ready),
        .tok_data          (seq_tok_data),
        .md_done_valid     (md_done_valid),
        .md_done_tok       (md_done_tok),
        .rc_req_valid      (rc_req_valid),
        .rc_req_stream     (rc_req_stream),
        .rc_req_intra      (rc_req_intra),
        .rc_req_cfg        (rc_req_cfg),
        .rc_req_nmb        (rc_req_nmb),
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
        .ring_base_flat    (ring_base_flat),
        .ring_size_flat    (ring_size_flat),
        .ring_rd_ptr_flat  (ring_rd_ptr_flat),
        .ring_wr_ptr_flat  (ring_wr_ptr_flat),
        .ring_clear        (ring_clear)
    );


    // RATE CONTROL
    gv_rc #(
        .NUM_STREAMS (NUM_STREAMS)
    ) u_rc (
        .clk            (clk),
        .rst_in_n       (core_rst_n),
        .desc_flat      (desc_flat),
        .slot_kill      (slot_kill),
        .req_valid      (rc_req_valid),
        .req_stream     (rc_req_stream),
        .req_intra      (rc_req_intra),
        .req_cfg        (rc_req_cfg),
        .req_nmb        (rc_req_nmb),
        .rsp_valid      (rc_rsp_valid),
        .rsp_qp         (rc_rsp_qp),
        .rsp_target     (rc_rsp_target),
        .upd_valid      (rc_upd_valid),
        .upd_stream     (rc_upd_stream),
        .upd_slot       (rc_upd_slot),
        .upd_bits       (rc_upd_bits),
        .upd_intra      (rc_upd_intra),
        .clr_valid      (rc_clr_valid),
        .clr_stream     (rc_clr_stream),
        .frame_start    (rc_frame_start),
        .frame_slot     (rc_frame_slot),
        .mb_bits_valid  (md_bits_valid),
        .mb_bits_slot   (md_bits_slot),
        .mb_bits        (md_bits),
        .mb_bits_qp     (md_bits_qp),
        .mb_qp          (rc_mb_qp)
    );

    // FETCH
    gv_fetch #(
        .INTER_ENABLE (INTER_ENABLE)
    ) u_fetch (
        .clk               (clk),
        .rst_in_n          (core_rst_n),
        .desc_flat         (desc_flat),
        .slot_kill         (slot_kill),
        .busy              (fetch_busy),
        .err_valid         (fetch_err_valid),
        .err_slot          (fetch_err_slot),
        .tok_valid         (seq_tok_valid),
        .tok_ready         (seq_tok_ready),
        .tok_data          (seq_tok_data),
        .m_axi_arvalid     (fetch_arvalid),
        .m_axi_arready     (fetch_arready),
        .m_axi_arid        (m_axi_arid),
        .m_axi_araddr      (m_axi_araddr),
        .m_axi_arlen       (m_axi_arlen),
        .m_axi_arsize      (m_axi_arsize),
        .m_axi_arburst     (m_axi_arburst),
        .m_axi_rvalid      (fetch_rvalid),
        .m_axi_rready      (fetch_rready),
        .m_axi_rid         (m_axi_rid),
        .m_axi_rdata       (m_axi_rdata),
        .m_axi_rresp       (m_axi_rresp),
        .m_axi_rlast       (m_axi_rlast),
        .out_valid         (ime_in_valid),
        .out_ready         (ime_in_ready),
        .out_tok           (ime_in_tok),
        .out_src_slot      (ime_in_src_slot),
        .src_release       (src_release),
        .ime_src_rd_en     (ime_src_rd_en),
        .ime_src_rd_slot   (ime_src_rd_slot),
        .ime_src_rd_chroma (ime_src_rd_chroma),
        .ime_src_rd_row    (ime_src_rd_row),
        .ime_src_rd_data   (ime_src_rd_data),
        .fme_src_rd_en     (fme_src_rd_en),
        .fme_src_rd_slot   (fme_src_rd_slot),
        .fme_src_rd_chroma (fme_src_rd_chroma),
        .fme_src_rd_row    (fme_src_rd_row),
        .fme_src_rd_data   (fme_src_rd_data),
        .md_src_rd_en      (md_src_rd_en),
        .md_src_rd_slot    (md_src_rd_slot),
        .md_src_rd_chroma  (md_src_rd_chroma),
        .md_src_rd_row     (md_src_rd_row),
        .md_src_rd_data    (md_src_rd_data),
        .ime_win_rd_en     (ime_win_rd_en),
        .ime_win_rd_dy     (ime_win_rd_dy),
        .ime_win_rd_data   (ime_win_rd_data),
        .ime_win_done      (ime_win_done),
        .fme_win_rd_en     (fme_win_rd_en),
        .fme_win_rd_chroma (fme_win_rd_chroma),
        .fme_win_rd_dy     (fme_win_rd_dy),
        .fme_win_rd_dx     (fme_win_rd_dx),
        .fme_win_rd_data   (fme_win_rd_data),
        .fme_win_done      (fme_win_done),
        .md_win_rd_valid   (md_win_rd_valid),
        .md_win_rd_ready   (md_win_rd_ready),
        .md_win_rd_chroma  (md_win_rd_chroma),
        .md_win_rd_dy      (md_win_rd_dy),
        .md_win_rd_dx      (md_win_rd_dx),
        .md_win_rd_rvalid  (md_win_rd_rvalid),
        .md_win_rd_data    (md_win_rd_data),
        .md_win_done       (md_win_done)
    );

    // MOTION SEARCH
    generate
        if (INTER_ENABLE != 0) begin : g_inter
            // IME TO FME
            wire                      fme_in_valid;
            wire                      fme_in_ready;
            wire [`GV_TOK_W-1:0]      fme_in_tok;
            wire [`GV_SRC_SLOT_W-1:0] fme_in_src_slot;
            wire [`GV_IR_W-1:0]       fme_in_res;

            gv_ime u_ime (
                .clk           (clk),
                .rst_in_n      (core_rst_n),
                .desc_flat     (desc_flat),
                .slot_kill     (slot_kill),
                .busy          (ime_busy),
                .in_valid      (ime_in_valid),
                .in_ready      (ime_in_ready),
                .in_tok        (ime_in_tok),
                .in_src_slot   (ime_in_src_slot),
                .src_rd_en     (ime_src_rd_en),
                .src_rd_slot   (ime_src_rd_slot),
                .src_rd_chroma (ime_src_rd_chroma),
                .src_rd_row    (ime_src_rd_row),
                .src_rd_data   (ime_src_rd_data),
                .win_rd_en     (ime_win_rd_en),
                .win_rd_dy     (ime_win_rd_dy),
                .win_rd_data   (ime_win_rd_data),
                .win_done      (ime_win_done),
                .md_done_valid (md_done_valid),
                .md_done_tok   (md_done_tok),
                .md_done_info  (md_done_info),
                .out_valid     (fme_in_valid),
                .out_ready     (fme_in_ready),
                .out_tok       (fme_in_tok),
                .out_src_slot  (fme_in_src_slot),
                .out_res       (fme_in_res)
            );

            gv_fme u_fme (
                .clk            (clk),
                .rst_in_n       (core_rst_n),
                .desc_flat      (desc_flat),
                .slot_kill      (slot_kill),
                .busy           (fme_busy),
                .in_valid       (fme_in_valid),
                .in_ready       (fme_in_ready),
                .in_tok         (fme_in_tok),
                .in_src_slot    (fme_in_src_slot),
                .in_res         (fme_in_res),
                .src_rd_en      (fme_src_rd_en),
                .src_rd_slot    (fme_src_rd_slot),
                .src_rd_chroma  (fme_src_rd_chroma),
                .src_rd_row     (fme_src_rd_row),
                .src_rd_data    (fme_src_rd_data),
                .win_rd_en      (fme_win_rd_en),
                .win_rd_chroma  (fme_win_rd_chroma),
                .win_rd_dy      (fme_win_rd_dy),
                .win_rd_dx      (fme_win_rd_dx),
                .win_rd_data    (fme_win_rd_data),
                .win_done       (fme_win_done),
                .out_valid      (md_in_valid),
                .out_ready      (md_in_ready),
                .out_tok        (md_in_tok),
                .out_src_slot   (md_in_src_slot),
                .out_res        (md_in_res),
                .out_buf        (md_in_buf),
                .pred_rd_en     (pred_rd_en),
                .pred_rd_buf    (pred_rd_buf),
                .pred_rd_cand   (pred_rd_cand),
                .pred_rd_chroma (pred_rd_chroma),
                .pred_rd_row    (pred_rd_row),
                .pred_rd_data   (pred_rd_data),
                .pred_release   (pred_release)
            );
        end else begin : g_intra_only
            // Fetch hands its tokens straight to MD, which sees no inter candidates
            assign md_in_valid       = ime_in_valid;
            assign ime_in_ready      = md_in_ready;
            assign md_in_tok         = ime_in_tok;
            assign md_in_src_slot    = ime_in_src_slot;
            assign md_in_res         = {`GV_FR_W{1'b0}};
            assign md_in_buf         = 1'b0;
            assign pred_rd_data      = 128'd0;
            assign ime_busy          = {`GV_NUM_SLOTS{1'b0}};
            assign fme_busy          = {`GV_NUM_SLOTS{1'b0}};
            assign ime_src_rd_en     = 1'b0;
            assign ime_src_rd_slot   = {`GV_SRC_SLOT_W{1'b0}};
            assign ime_src_rd_chroma = 1'b0;
            assign ime_src_rd_row    = 4'd0;
            assign fme_src_rd_en     = 1'b0;
            assign fme_src_rd_slot   = {`GV_SRC_SLOT_W{1'b0}};
            assign fme_src_rd_chroma = 1'b0;
            assign fme_src_rd_row    = 4'd0;
            assign ime_win_rd_en     = 1'b0;
            assign ime_win_rd_dy     = 6'd0;
            assign ime_win_done      = 1'b0;
            assign fme_win_rd_en     = 1'b0;
            assign fme_win_rd_chroma = 1'b0;
            assign fme_win_rd_dy     = 7'd0;
            assign fme_win_rd_dx     = 8'd0;
            assign fme_win_done      = 1'b0;

            // Outputs meant for the motion units have no reader in this build
            /* verilator lint_off UNUSEDSIGNAL */
            wire unused_inter = &{1'b0, pred_rd_en, pred_rd_buf, pred_rd_cand, pred_rd_chroma, pred_rd_row,
                                  pred_release, ime_src_rd_data, fme_src_rd_data, ime_win_rd_data,
                                  fme_win_rd_data, md_done_info};
            /* verilator lint_on UNUSEDSIGNAL */
        end
    endgenerate

    // MODE DECISION
    gv_md #(
        .INTER_ENABLE (INTER_ENABLE)
    ) u_md (
        .clk              (clk),
        .rst_in_n         (core_rst_n),
        .desc_flat        (desc_flat),
        .slot_kill        (slot_kill),
        .busy             (md_busy),
        .in_valid         (md_in_valid),
        .in_ready         (md_in_ready),
        .in_tok           (md_in_tok),
        .in_src_slot      (md_in_src_slot),
        .in_res           (md_in_res),
        .in_buf           (md_in_buf),
        .pred_rd_en       (pred_rd_en),
        .pred_rd_buf      (pred_rd_buf),
        .pred_rd_cand     (pred_rd_cand),
        .pred_rd_chroma   (pred_rd_chroma),
        .pred_rd_row      (pred_rd_row),
        .pred_rd_data     (pred_rd_data),
        .pred_release     (pred_release),
        .src_rd_en        (md_src_rd_en),
        .src_rd_slot      (md_src_rd_slot),
        .src_rd_chroma    (md_src_rd_chroma),
        .src_rd_row       (md_src_rd_row),
        .src_rd_data      (md_src_rd_data),
        .src_release      (src_release),
        .win_rd_valid     (md_win_rd_valid),
        .win_rd_ready     (md_win_rd_ready),
        .win_rd_chroma    (md_win_rd_chroma),
        .win_rd_dy        (md_win_rd_dy),
        .win_rd_dx        (md_win_rd_dx),
        .win_rd_rvalid    (md_win_rd_rvalid),
        .win_rd_data      (md_win_rd_data),
        .win_done         (md_win_done),
        .rc_mb_qp         (rc_mb_qp),
        .mb_bits_valid    (md_bits_valid),
        .mb_bits_slot     (md_bits_slot),
        .mb_bits          (md_bits),
        .mb_bits_qp       (md_bits_qp),
        .done_valid       (md_done_valid),
        .done_tok         (md_done_tok),
        .done_info        (md_done_info),
        .bsw_valid        (bsw_in_valid),
        .bsw_ready        (bsw_in_ready),
        .bsw_tok          (bsw_in_tok),
        .bsw_buf          (bsw_in_buf),
        .bsw_hdr          (bsw_in_hdr),
        .lvl_rd_en        (lvl_rd_en),
        .lvl_rd_buf       (lvl_rd_buf),
        .lvl_rd_blk       (lvl_rd_blk),
        .lvl_rd_data      (lvl_rd_data),
        .bsw_release      (bsw_release),
        .dbf_valid        (dbf_in_valid),
        .dbf_ready        (dbf_in_ready),
        .dbf_tok          (dbf_in_tok),
        .dbf_buf          (dbf_in_buf),
        .dbf_par          (dbf_in_par),
        .rec_rd_en        (rec_rd_en),
        .rec_rd_buf       (rec_rd_buf),
        .rec_rd_chroma    (rec_rd_chroma),
        .rec_rd_row       (rec_rd_row),
        .rec_rd_data      (rec_rd_data),
        .dbf_release      (dbf_release)
    );

    // BITSTREAM WRITER
    gv_bsw u_bsw (
        .clk           (clk),
        .rst_in_n      (core_rst_n),
        .desc_flat     (desc_flat),
        .slot_kill     (slot_kill),
        .busy          (bsw_busy),
        .in_valid      (bsw_in_valid),
        .in_ready      (bsw_in_ready),
        .in_tok        (bsw_in_tok),
        .in_buf        (bsw_in_buf),
        .in_hdr        (bsw_in_hdr),
        .lvl_rd_en     (lvl_rd_en),
        .lvl_rd_buf    (lvl_rd_buf),
        .lvl_rd_blk    (lvl_rd_blk),
        .lvl_rd_data   (lvl_rd_data),
        .in_release    (bsw_release),
        .bs_valid      (bs_valid),
        .bs_ready      (bs_ready),
        .bs_data       (bs_data),
        .bs_nbytes     (bs_nbytes),
        .bs_last       (bs_last),
        .bs_slot       (bs_slot),
        .done_valid    (bsw_done_valid),
        .done_slot     (bsw_done_slot),
        .done_bits     (bsw_done_bits),
        .done_oversize (bsw_done_oversize),
        .done_qp_sum   (bsw_done_qp_sum)
    );

    // DEBLOCKING AND REFERENCE WRITEBACK
    gv_dbf u_dbf (
        .clk           (clk),
        .rst_in_n      (core_rst_n),
        .desc_flat     (desc_flat),
        .slot_kill     (slot_kill),
        .busy          (dbf_busy),
        .in_valid      (dbf_in_valid),
        .in_ready      (dbf_in_ready),
        .in_tok        (dbf_in_tok),
        .in_buf        (dbf_in_buf),
        .in_par        (dbf_in_par),
        .rec_rd_en     (rec_rd_en),
        .rec_rd_buf    (rec_rd_buf),
        .rec_rd_chroma (rec_rd_chroma),
        .rec_rd_row    (rec_rd_row),
        .rec_rd_data   (rec_rd_data),
        .in_release    (dbf_release),
        .m_awvalid     (dbf_awvalid),
        .m_awready     (dbf_awready),
        .m_awgrant     (dbf_awgrant),
        .m_awaddr      (dbf_awaddr),
        .m_awlen       (dbf_awlen),
        .m_wvalid      (dbf_wvalid),
        .m_wready      (dbf_wready),
        .m_wdata       (dbf_wdata),
        .m_wstrb       (dbf_wstrb),
        .m_wlast       (dbf_wlast),
        .m_bvalid      (dbf_bvalid),
        .m_bready      (dbf_bready),
        .m_bresp       (dbf_bresp),
        .err_valid     (dbf_err_valid),
        .err_slot      (dbf_err_slot),
        .done_valid    (dbf_done_valid),
        .done_slot     (dbf_done_slot),
        .done_status   (dbf_done_status)
    );

    // OUTPUT DMA
    gv_odma #(
        .NUM_STREAMS (NUM_STREAMS)
    ) u_odma (
        .clk              (clk),
        .rst_in_n         (core_rst_n),
        .desc_flat        (desc_flat),
        .slot_kill        (slot_kill),
        .busy             (odma_busy),
        .bs_valid         (bs_valid),
        .bs_ready         (bs_ready),
        .bs_data          (bs_data),
        .bs_nbytes        (bs_nbytes),
        .bs_last          (bs_last),
        .bs_slot          (bs_slot),
        .ring_base_flat   (ring_base_flat),
        .ring_size_flat   (ring_size_flat),
        .ring_rd_ptr_flat (ring_rd_ptr_flat),
        .ring_wr_ptr_flat (ring_wr_ptr_flat),
        .ring_clear       (ring_clear),
        .cpl_done_valid   (rc_upd_valid),
        .cpl_done_stream  (rc_upd_stream),
        .m_awvalid        (odma_awvalid),
        .m_awready        (odma_awready),
        .m_awgrant        (odma_awgrant),
        .m_awaddr         (odma_awaddr),
        .m_awlen          (odma_awlen),
        .m_wvalid         (odma_wvalid),
        .m_wready         (odma_wready),
        .m_wdata          (odma_wdata),
        .m_wstrb          (odma_wstrb),
        .m_wlast          (odma_wlast),
        .m_bvalid         (odma_bvalid),
        .m_bready         (odma_bready),
        .m_bresp          (odma_bresp),
        .err_valid        (odma_err_valid),
        .err_slot         (odma_err_slot),
        .done_valid       (odma_done_valid),
        .done_slot        (odma_done_slot),
        .done_status      (odma_done_status),
        .done_bytes       (odma_done_bytes),
        .done_offset      (odma_done_offset)
    );

    // AXI WRITE ARBITER
    gv_axi_wr_arb u_wr_arb (
        .clk           (clk),
        .rst_in_n      (core_rst_n),
        .c0_awvalid    (dbf_awvalid),
        .c0_awready    (dbf_awready),
        .c0_awgrant    (dbf_awgrant),
        .c0_awaddr     (dbf_awaddr),
        .c0_awlen      (dbf_awlen),
        .c0_wvalid     (dbf_wvalid),
        .c0_wready     (dbf_wready),
        .c0_wdata      (dbf_wdata),
        .c0_wstrb      (dbf_wstrb),
        .c0_wlast      (dbf_wlast),
        .c0_bvalid     (dbf_bvalid),
        .c0_bready     (dbf_bready),
        .c0_bresp      (dbf_bresp),
        .c1_awvalid    (odma_awvalid),
        .c1_awready    (odma_awready),
        .c1_awgrant    (odma_awgrant),
        .c1_awaddr     (odma_awaddr),
        .c1_awlen      (odma_awlen),
        .c1_wvalid     (odma_wvalid),
        .c1_wready     (odma_wready),
        .c1_wdata      (odma_wdata),
        .c1_wstrb      (odma_wstrb),
        .c1_wlast      (odma_wlast),
        .c1_bvalid     (odma_bvalid),
        .c1_bready     (odma_bready),
        .c1_bresp      (odma_bresp),
        .m_axi_awvalid (arb_awvalid),
        .m_axi_awready (arb_awready),
        .m_axi_awid    (m_axi_awid),
        .m_axi_awaddr  (m_axi_awaddr),
        .m_axi_awlen   (m_axi_awlen),
        .m_axi_awsize  (m_axi_awsize),
        .m_axi_awburst (m_axi_awburst),
        .m_axi_wvalid  (arb_wvalid),
        .m_axi_wready  (arb_wready),
        .m_axi_wdata   (m_axi_wdata),
        .m_axi_wstrb   (m_axi_wstrb),
        .m_axi_wlast   (m_axi_wlast),
        .m_axi_bvalid  (arb_bvalid),
        .m_axi_bready  (arb_bready),
        .m_axi_bid     (m_axi_bid),
        .m_axi_bresp   (m_axi_bresp)
    );

endmodule
