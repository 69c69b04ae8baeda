// Round-robin AXI write arbiter granting whole bursts
`include "gv_defs.vh"

module gv_axi_wr_arb (
    input  wire                        clk,
    input  wire                        rst_in_n,

    // CLIENT 0, DEBLOCKING WRITEBACK
    input  wire                        c0_awvalid,
    output wire                        c0_awready,
    output wire                        c0_awgrant,
    input  wire [`GV_ADDR_W-1:0]       c0_awaddr,
    input  wire [7:0]                  c0_awlen,
    input  wire                        c0_wvalid,
    output wire                        c0_wready,
    input  wire [`GV_AXI_DATA_W-1:0]   c0_wdata,
    input  wire [`GV_AXI_STRB_W-1:0]   c0_wstrb,
    input  wire                        c0_wlast,
    output wire                        c0_bvalid,
    input  wire                        c0_bready,
    output wire [1:0]                  c0_bresp,

    // CLIENT 1, OUTPUT DMA
    input  wire                        c1_awvalid,
    output wire                        c1_awready,
    output wire                        c1_awgrant,
    input  wire [`GV_ADDR_W-1:0]       c1_awaddr,
    input  wire [7:0]                  c1_awlen,
    input  wire                        c1_wvalid,
    output wire                        c1_wready,
    input  wire [`GV_AXI_DATA_W-1:0]   c1_wdata,
    input  wire [`GV_AXI_STRB_W-1:0]   c1_wstrb,
    input  wire                        c1_wlast,
    output wire                        c1_bvalid,
    input  wire                        c1_bready,
    output wire [1:0]                  c1_bresp,

    // MASTER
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
    input  wire [1:0]                  m_axi_bresp
);

    // UNIT RESET
    wire rst_n;

    gv_rst_pipe u_rst_pipe (
        .clk       (clk),
        .rst_in_n  (rst_in_n),
        .rst_out_n (rst_n)
    );

    localparam ST_IDLE = 1'b0;
    localparam ST_BURST = 1'b1;

    reg state_reg;
    reg grant_reg;      // 0 = client 0, 1 = client 1
    reg last_reg;       // client granted last
    reg aw_done_reg;    // address of the burst taken
    reg w_done_reg;     // last beat of the burst taken
    reg w_sent_reg;     // a beat of the burst taken

    // ARBITRATION
    wire pick_one      = c1_awvalid && (!c0_awvalid || !last_reg);
    wire grant_awvalid = grant_reg ? c1_awvalid : c0_awvalid;
    wire grant_wvalid  = grant_reg ? c1_wvalid : c0_wvalid;
    wire burst_phase   = (state_reg == ST_BURST);

    wire aw_fire    = m_axi_awvalid && m_axi_awready;
    wire w_fire     = m_axi_wvalid && m_axi_wready;
    wire aw_closed  = aw_done_reg || aw_fire;
    wire w_closed   = w_done_reg || (w_fire && m_axi_wlast);
    wire taken_back = !aw_done_reg && !grant_awvalid && !w_sent_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg   <= ST_IDLE;
            grant_reg   <= 1'b0;
            last_reg    <= 1'b1;
            aw_done_reg <= 1'b0;
            w_done_reg  <= 1'b0;
            w_sent_reg  <= 1'b0;
        end else begin
            case (state_reg)
                ST_IDLE: begin
                    aw_done_reg <= 1'b0;
                    w_done_reg  <= 1'b0;
                    w_sent_reg  <= 1'b0;
                    if (c0_awvalid || c1_awvalid) begin
                        grant_reg <= pick_one;
                        last_reg  <= pick_one;
                        state_reg <= ST_BURST;
                    end
                end
                default: begin
                    if (aw_fire) begin
                        aw_done_reg <= 1'b1;
                    end
                    if (w_fire) begin
                        w_sent_reg <= 1'b1;
                    end
                    if (m_axi_wvalid && m_axi_wready && m_axi_wlast) begin
                        w_done_reg <= 1'b1;
                    end
                    if ((aw_closed && w_closed) || taken_back) begin
                        state_reg <= ST_IDLE;
                    end
                end
            endcase
        end
    end

    // ADDRESS CHANNEL
    // A client may take back an address of a killed frame while its grant is low, so AWVALID
    // follows the granted client's request. Once its grant has been high the client holds it.
    wire addr_phase = burst_phase && !aw_done_reg;

    assign m_axi_awvalid = rst_n && addr_phase && grant_awvalid;
    assign m_axi_awid    = grant_reg ? `GV_AWID_ODMA : `GV_AWID_DBF;
    assign m_axi_awaddr  = grant_reg ? c1_awaddr : c0_awaddr;
    assign m_axi_awlen   = grant_reg ? c1_awlen : c0_awlen;
    assign m_axi_awsize  = 3'b100;
    assign m_axi_awburst = 2'b01;
    assign c0_awready    = addr_phase && !grant_reg && c0_awvalid && m_axi_awready;
    assign c1_awready    = addr_phase && grant_reg && c1_awvalid && m_axi_awready;
    assign c0_awgrant    = addr_phase && !grant_reg;
    assign c1_awgrant    = addr_phase && grant_reg;

    // DATA CHANNEL
    // Beats go with the address or after it and do not wait for AWREADY, because a slave may
    // hold AWREADY until it sees WVALID.
    wire data_phase = burst_phase && !w_done_reg && (aw_done_reg || grant_awvalid);

    assign m_axi_wvalid = rst_n && data_phase && grant_wvalid;
    assign m_axi_wdata  = grant_reg ? c1_wdata : c0_wdata;
    assign m_axi_wstrb  = grant_reg ? c1_wstrb : c0_wstrb;
    assign m_axi_wlast  = grant_reg ? c1_wlast : c0_wlast;
    assign c0_wready    = data_phase && !grant_reg && m_axi_wready;
    assign c1_wready    = data_phase && grant_reg && m_axi_wready;

    // RESPONSE CHANNEL
    // A response with an ID of neither client is accepted and dropped so the
    // bus cannot hang; the bound checker flags it. BREADY is held high while
    // BVALID is low, so that it never depends on a BID that the bus leaves
    // undriven between responses.
    wire to_c0 = (m_axi_bid == `GV_AWID_DBF);
    wire to_c1 = (m_axi_bid == `GV_AWID_ODMA);

    assign c0_bvalid    = m_axi_bvalid && to_c0;
    assign c1_bvalid    = m_axi_bvalid && to_c1;
    assign c0_bresp     = m_axi_bresp;
    assign c1_bresp     = m_axi_bresp;
    assign m_axi_bready = rst_n && (!m_axi_bvalid || (to_c0 ? c0_bready : (to_c1 ? c1_bready : 1'b1)));

endmodule
