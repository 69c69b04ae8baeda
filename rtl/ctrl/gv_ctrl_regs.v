// Register decode, global page, interrupt and the read pipeline of the control unit
`include "gv_defs.vh"

module gv_ctrl_regs #(
    parameter NUM_STREAMS  = 16,
    parameter INTER_ENABLE = 1
) (
    input  wire                          clk,
    input  wire                          rst_n,

    // WRITES
    input  wire [`GV_AXIL_ADDR_W-1:0]    wr_addr,
    input  wire [31:0]                   wr_data,
    input  wire [3:0]                    wr_strb,
    input  wire                          wr_exec,
    input  wire [NUM_STREAMS-1:0]        st_wr_err,
    output wire                          wr_spage,
    output wire [((NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1)-1:0] wr_sidx,
    output wire [7:0]                    wr_offset,
    output wire                          wr_resp_err,

    // READS
    input  wire [`GV_AXIL_ADDR_W-1:0]    rd_addr,
    input  wire                          rd_exec,
    output wire                          rd_busy,
    output wire                          rd_spage,
    output wire [((NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1)-1:0] rd_sidx,
    input  wire [NUM_STREAMS*32-1:0]     st_rd_data,
    input  wire [NUM_STREAMS-1:0]        st_rd_err,
    output wire [7:0]                    rd_offset,
    output reg                           rd_ack,
    output reg  [31:0]                   rd_ack_data,
    output reg                           rd_ack_err,

    // INTERRUPT
    input  wire [NUM_STREAMS-1:0]        st_evt_cpl,
    input  wire [NUM_STREAMS-1:0]        st_evt_err,
    output wire                          irq
);

    localparam NS   = NUM_STREAMS;
    localparam SIW  = (NS > 1) ? $clog2(NS) : 1;
    localparam NSP  = 1 << SIW;   // reach of a stream index

    // GLOBAL REGISTERS
    localparam [7:0]  G_ID         = 8'h00;
    localparam [7:0]  G_CAPS       = 8'h04;
    localparam [7:0]  G_IRQ_STATUS = 8'h10;
    localparam [7:0]  G_IRQ_ENABLE = 8'h14;
    localparam [31:0] ID_VALUE     = 32'h4756_0100;
    localparam [4:0]  NS5          = NS[4:0];
    localparam [31:0] CAPS_VALUE   = {5'd0, 3'd4, 5'd0, 3'd4, 7'd0, (INTER_ENABLE != 0), 3'd0, NS5};

    genvar g;

    // ADDRESS DECODE
    wire          wr_global = (wr_addr[15:8] == 8'h00);
    wire          rd_global = (rd_addr[15:8] == 8'h00);

    assign rd_spage  = (rd_addr[15:12] == 4'h1) && ({1'b0, rd_addr[11:8]} < NS5);
    assign rd_sidx   = rd_addr[8 +: SIW];

    assign wr_spage  = (wr_addr[15:12] == 4'h1) && ({1'b0, wr_addr[11:8]} < NS5);
    assign wr_sidx   = wr_addr[8 +: SIW];
    assign wr_offset = {wr_addr[7:2], 2'b00};
    assign rd_offset = {rd_addr[7:2], 2'b00};

    // STREAM VIEWS
    // Reads by stream index go through copies padded to NSP entries with repeats of the first ones, so
    // that no index of a single-stream build passes the end of an array and no logic is added.
    wire [NSP-1:0] wr_err_pad;

    generate
        for (g = 0; g < NSP; g = g + 1) begin : g_pad
            assign wr_err_pad[g] = st_wr_err[g % NS];
        end
    endgenerate

    // GLOBAL PAGE
    reg  [31:0] irq_status_reg;
    reg  [31:0] irq_enable_reg;
    reg         irq_reg;
    reg         g_wr_err;
    reg  [31:0] g_rd_data;
    reg         g_rd_err;
    wire [31:0] strb_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
    wire [31:0] stream_bits;

    generate
        if (NS < 16) begin : g_bits_narrow
            assign stream_bits = {{(16-NS){1'b0}}, {NS{1'b1}}, {(16-NS){1'b0}}, {NS{1'b1}}};
        end else begin : g_bits_full
            assign stream_bits = 32'hFFFF_FFFF;
        end
    endgenerate

    always @(*) begin
        g_wr_err = 1'b1;
        if (wr_global) begin
            case (wr_offset)
                G_IRQ_STATUS, G_IRQ_ENABLE: g_wr_err = 1'b0;
                default:                    g_wr_err = 1'b1;
            endcase
        end
        g_rd_err  = 1'b0;
        g_rd_data = 32'd0;
        case (rd_offset)
            G_ID:         g_rd_data = ID_VALUE;
            G_CAPS:       g_rd_data = CAPS_VALUE;
            G_IRQ_STATUS: g_rd_data = irq_status_reg;
            G_IRQ_ENABLE: g_rd_data = irq_enable_reg;
            default:      g_rd_err  = 1'b1;
        endcase
    end

    assign wr_resp_err = wr_spage ? wr_err_pad[wr_sidx] : g_wr_err;

    // INTERRUPT
    wire [15:0] st_evt_cpl_w;
    wire [15:0] st_evt_err_w;
    wire [31:0] irq_set = {st_evt_err_w, st_evt_cpl_w};

    generate
        if (NS < 16) begin : g_evt_narrow
            assign st_evt_cpl_w = {{(16-NS){1'b0}}, st_evt_cpl};
            assign st_evt_err_w = {{(16-NS){1'b0}}, st_evt_err};
        end else begin : g_evt_full
            assign st_evt_cpl_w = st_evt_cpl;
            assign st_evt_err_w = st_evt_err;
        end
    endgenerate

    assign irq = rst_n && irq_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            irq_status_reg <= 32'd0;
            irq_enable_reg <= 32'd0;
            irq_reg        <= 1'b0;
        end else begin
            if (wr_exec && wr_global && (wr_offset == G_IRQ_ENABLE)) begin
                irq_enable_reg <= ((irq_enable_reg & ~strb_mask) | (wr_data & strb_mask)) & stream_bits;
            end
            if (wr_exec && wr_global && (wr_offset == G_IRQ_STATUS)) begin
                irq_status_reg <= (irq_status_reg & ~(wr_data & strb_mask)) | irq_set;
            end else begin
                irq_status_reg <= irq_status_reg | irq_set;
            end
            irq_reg <= |(irq_status_reg & irq_enable_reg);
        end
    end

    // READ PIPELINE
    reg          rd_phase_reg;
    reg  [NS*32-1:0] rd_cap_reg;
    reg  [NS-1:0]    rd_cap_err_reg;
    reg  [31:0]      g_rd_cap_reg;
    reg              g_rd_cap_err_reg;
    wire [NSP*32-1:0] rd_cap_pad;
    wire [NSP-1:0]    rd_cap_err_pad;

    generate
        for (g = 0; g < NSP; g = g + 1) begin : g_rd_pad
            assign rd_cap_pad[g*32 +: 32] = rd_cap_reg[(g % NS)*32 +: 32];
            assign rd_cap_err_pad[g]      = rd_cap_err_reg[g % NS];
        end
    endgenerate

    assign rd_busy = rd_phase_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            rd_phase_reg <= 1'b0;
            rd_ack       <= 1'b0;
        end else begin
            rd_ack <= 1'b0;
            // the engine reads the context table for this request in the cycle before rd_exec
            if (rd_exec) begin
                rd_phase_reg     <= 1'b1;
                rd_cap_reg       <= st_rd_data;
                rd_cap_err_reg   <= st_rd_err;
                g_rd_cap_reg     <= g_rd_data;
                g_rd_cap_err_reg <= g_rd_err;
            end else if (rd_phase_reg) begin
                rd_phase_reg <= 1'b0;
                rd_ack       <= 1'b1;
                if (rd_global) begin
                    rd_ack_data <= g_rd_cap_reg;
                    rd_ack_err  <= g_rd_cap_err_reg;
                end else if (rd_spage) begin
                    rd_ack_data <= rd_cap_pad[rd_sidx*32 +: 32];
                    rd_ack_err  <= rd_cap_err_pad[rd_sidx];
                end else begin
                    rd_ack_data <= 32'd0;
                    rd_ack_err  <= 1'b1;
                end
            end
        end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // The byte address bits carry no meaning for the register file
    wire unused_ok = &{1'b0, wr_addr[1:0], rd_addr[1:0]};
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
