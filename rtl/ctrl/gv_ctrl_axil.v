// AXI4-Lite slave front end holding one write and one read at a time
`include "gv_defs.vh"

module gv_ctrl_axil (
    input  wire                       clk,
    input  wire                       rst_n,

    // AXI4-LITE SLAVE
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [`GV_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    input  wire [31:0]                s_axil_wdata,
    input  wire [3:0]                 s_axil_wstrb,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    output wire [1:0]                 s_axil_bresp,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    input  wire [`GV_AXIL_ADDR_W-1:0] s_axil_araddr,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,
    output wire [31:0]                s_axil_rdata,
    output wire [1:0]                 s_axil_rresp,

    // REQUESTS TO THE REGISTER FILE
    output wire                       wr_req,
    output wire [`GV_AXIL_ADDR_W-1:0] wr_addr,
    output wire [31:0]                wr_data,
    output wire [3:0]                 wr_strb,
    input  wire                       wr_ack,
    input  wire                       wr_ack_err,
    output wire                       rd_req,
    output wire [`GV_AXIL_ADDR_W-1:0] rd_addr,
    input  wire                       rd_ack,
    input  wire [31:0]                rd_ack_data,
    input  wire                       rd_ack_err
);

    localparam [1:0] RESP_OKAY   = 2'b00;
    localparam [1:0] RESP_SLVERR = 2'b10;

    // WRITE CHANNELS
    reg                       aw_full_reg;
    reg [`GV_AXIL_ADDR_W-1:0] aw_addr_reg;
    reg                       w_full_reg;
    reg [31:0]                w_data_reg;
    reg [3:0]                 w_strb_reg;
    reg                       b_valid_reg;
    reg [1:0]                 b_resp_reg;

    // READ CHANNELS
    reg                       ar_full_reg;
    reg [`GV_AXIL_ADDR_W-1:0] ar_addr_reg;
    reg                       r_valid_reg;
    reg [31:0]                r_data_reg;
    reg [1:0]                 r_resp_reg;

    // Ready and valid are forced low while reset is asserted, before the first reset edge too
    assign s_axil_awready = rst_n && !aw_full_reg && !b_valid_reg;
    assign s_axil_wready  = rst_n && !w_full_reg && !b_valid_reg;
    assign s_axil_bvalid  = rst_n && b_valid_reg;
    assign s_axil_bresp   = b_resp_reg;
    assign s_axil_arready = rst_n && !ar_full_reg && !r_valid_reg;
    assign s_axil_rvalid  = rst_n && r_valid_reg;
    assign s_axil_rdata   = r_data_reg;
    assign s_axil_rresp   = r_resp_reg;

    assign wr_req  = aw_full_reg && w_full_reg && !b_valid_reg;
    assign wr_addr = aw_addr_reg;
    assign wr_data = w_data_reg;
    assign wr_strb = w_strb_reg;
    assign rd_req  = ar_full_reg && !r_valid_reg;
    assign rd_addr = ar_addr_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_full_reg <= 1'b0;
            w_full_reg  <= 1'b0;
            b_valid_reg <= 1'b0;
            b_resp_reg  <= RESP_OKAY;
            ar_full_reg <= 1'b0;
            r_valid_reg <= 1'b0;
            r_resp_reg  <= RESP_OKAY;
            r_data_reg  <= 32'd0;
        end else begin
            // write address and data
            if (s_axil_awvalid && s_axil_awready) begin
                aw_full_reg <= 1'b1;
                aw_addr_reg <= s_axil_awaddr;
            end
            if (s_axil_wvalid && s_axil_wready) begin
                w_full_reg <= 1'b1;
                w_data_reg <= s_axil_wdata;
                w_strb_reg <= s_axil_wstrb;
            end
            if (wr_ack) begin
                aw_full_reg <= 1'b0;
                w_full_reg  <= 1'b0;
                b_valid_reg <= 1'b1;
                b_resp_reg  <= wr_ack_err ? RESP_SLVERR : RESP_OKAY;
            end
            if (s_axil_bvalid && s_axil_bready) begin
                b_valid_reg <= 1'b0;
            end

            // read address and data
            if (s_axil_arvalid && s_axil_arready) begin
                ar_full_reg <= 1'b1;
                ar_addr_reg <= s_axil_araddr;
            end
            if (rd_ack) begin
                ar_full_reg <= 1'b0;
                r_valid_reg <= 1'b1;
                r_data_reg  <= rd_ack_err ? 32'd0 : rd_ack_data;
                r_resp_reg  <= rd_ack_err ? RESP_SLVERR : RESP_OKAY;
            end
            if (s_axil_rvalid && s_axil_rready) begin
                r_valid_reg <= 1'b0;
            end
        end
    end

endmodule
