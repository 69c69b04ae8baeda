`timescale 1ns / 1ps
`include "gv_defs.vh"

// The synthesized netlist starts from unknown values and is reset with a
// pulse of GV_TB_POWER_ON_CYCLES, then again in mid-run with pulses of one,
// two and three cycles. Every control output must be low from the first cycle
// of each reset, a register read presented in the first cycle after each
// reset must be taken exactly when the ports open, and the control outputs
// must then stay known. A COMMIT and two frames pushed right after the
// power-on pulse must come out known, the frames equal to the same frames
// after a three-cycle reset
module tb_gls_reset;

`ifndef GV_TB_POWER_ON_CYCLES
`define GV_TB_POWER_ON_CYCLES 1
`endif
    localparam POWER_ON_CYCLES = `GV_TB_POWER_ON_CYCLES;
    localparam OPEN_CYCLE      = 5;    // first cycle with rst_n high in which the ports take a transfer
    localparam WATCH_CYCLES = 2000;
    localparam [31:0] ID_VALUE = 32'h4756_0100;   // GV_ID_VALUE of the register header
    localparam REFERENCE_CYCLES = 3;   // ResetMinCycles of the top-level tests

    // BUILD
`ifdef GV_TB_INTRA
    localparam int BuildStreams = 16;
    localparam int BuildInter   = 0;
`elsif GV_TB_SINGLE
    localparam int BuildStreams = 1;
    localparam int BuildInter   = 1;
`else
    localparam int BuildStreams = 16;
    localparam int BuildInter   = 1;
`endif

    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1.302 clk = !clk;

    wire                       s_axil_awready;
    wire                       s_axil_wready;
    wire                       s_axil_bvalid;
    wire [1:0]                 s_axil_bresp;
    wire                       s_axil_arready;
    wire                       s_axil_rvalid;
    wire [31:0]                s_axil_rdata;
    wire [1:0]                 s_axil_rresp;
    wire                       m_axi_awvalid;
    wire [`GV_AXI_ID_W-1:0]    m_axi_awid;
    wire [`GV_ADDR_W-1:0]      m_axi_awaddr;
    wire [7:0]                 m_axi_awlen;
    wire [2:0]                 m_axi_awsize;
    wire [1:0]                 m_axi_awburst;
    wire                       m_axi_wvalid;
    wire [`GV_AXI_DATA_W-1:0]  m_axi_wdata;
    wire [`GV_AXI_STRB_W-1:0]  m_axi_wstrb;
    wire                       m_axi_wlast;
    wire                       m_axi_bready;
    wire                       m_axi_arvalid;
    wire [`GV_AXI_ID_W-1:0]    m_axi_arid;
    wire [`GV_ADDR_W-1:0]      m_axi_araddr;
    wire [7:0]                 m_axi_arlen;
    wire [2:0]                 m_axi_arsize;
    wire [1:0]                 m_axi_arburst;
    wire                       m_axi_rready;
    wire                       irq;
    reg                        arvalid = 1'b0;
    reg [`GV_AXIL_ADDR_W-1:0]  araddr = {`GV_AXIL_ADDR_W{1'b0}};
    reg                        awvalid = 1'b0;
    reg [`GV_AXIL_ADDR_W-1:0]  awaddr = {`GV_AXIL_ADDR_W{1'b0}};
    reg                        wvalid = 1'b0;
    reg [31:0]                 wdata = 32'd0;

    // memory side of the master port
    reg                        mem_rvalid = 1'b0;
    reg [`GV_AXI_ID_W-1:0]     mem_rid = {`GV_AXI_ID_W{1'b0}};
    reg [`GV_AXI_DATA_W-1:0]   mem_rdata = {`GV_AXI_DATA_W{1'b0}};
    reg                        mem_rlast = 1'b0;
    reg                        mem_bvalid = 1'b0;
    reg [`GV_AXI_ID_W-1:0]     mem_bid = {`GV_AXI_ID_W{1'b0}};

    gv_venc_top u_dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .s_axil_awvalid (awvalid),
        .s_axil_awready (s_axil_awready),
        .s_axil_awaddr  (awaddr),
        .s_axil_awprot  (3'd0),
        .s_axil_wvalid  (wvalid),
        .s_axil_wready  (s_axil_wready),
        .s_axil_wdata   (wdata),
        .s_axil_wstrb   (4'hf),
        .s_axil_bvalid  (s_axil_bvalid),
        .s_axil_bready  (1'b1),
        .s_axil_bresp   (s_axil_bresp),
        .s_axil_arvalid (arvalid),
        .s_axil_arready (s_axil_arready),
        .s_axil_araddr  (araddr),
        .s_axil_arprot  (3'd0),
        .s_axil_rvalid  (s_axil_rvalid),
        .s_axil_rready  (1'b1),
        .s_axil_rdata   (s_axil_rdata),
        .s_axil_rresp   (s_axil_rresp),
        .m_axi_awvalid  (m_axi_awvalid),
        .m_axi_awready  (rst_n),
        .m_axi_awid     (m_axi_awid),
        .m_axi_awaddr   (m_axi_awaddr),
        .m_axi_awlen    (m_axi_awlen),
        .m_axi_awsize   (m_axi_awsize),
        .m_axi_awburst  (m_axi_awburst),
        .m_axi_wvalid   (m_axi_wvalid),
        .m_axi_wready   (rst_n),
        .m_axi_wdata    (m_axi_wdata),
        .m_axi_wstrb    (m_axi_wstrb),
        .m_axi_wlast    (m_axi_wlast),
        .m_axi_bvalid   (mem_bvalid),
        .m_axi_bready   (m_axi_bready),
        .m_axi_bid      (mem_bid),
        .m_axi_bresp    (2'd0),
        .m_axi_arvalid  (m_axi_arvalid),
        .m_axi_arready  (rst_n),
        .m_axi_arid     (m_axi_arid),
        .m_axi_araddr   (m_axi_araddr),
        .m_axi_arlen    (m_axi_arlen),
        .m_axi_arsize   (m_axi_arsize),
        .m_axi_arburst  (m_axi_arburst),
        .m_axi_rvalid   (mem_rvalid),
        .m_axi_rready   (m_axi_rready),
        .m_axi_rid      (mem_rid),
        .m_axi_rdata    (mem_rdata),
        .m_axi_rresp    (2'd0),
        .m_axi_rlast    (mem_rlast),
        .irq            (irq)
    );

    // CONTROL OUTPUTS
    wire [11:0] control = {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                           m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready,
                           irq, 1'b0};

    int bad_cycles;
    reg [31:0] read_data;

    // RESPONSE COUNT
    // Every response on the slave must answer an access that the testbench
    // saw taken. A read taken just before a mid-run reset is never answered
    // and is not counted.
    int writes_taken;
    int reads_taken;
    int write_responses;
    int read_responses;

    always @(negedge clk) begin
        if (rst_n === 1'b1 && s_axil_bvalid === 1'b1) write_responses++;
        if (rst_n === 1'b1 && s_axil_rvalid === 1'b1) read_responses++;
    end

    task automatic fault(input string what);
        bad_cycles++;
        if (bad_cycles <= 10) $error("%s", what);
    endtask

    // RESET PULSE
    // rst_n falls and rises just after a rising edge, and every output is
    // checked at the falling edge of each cycle in between.
    task automatic reset_pulse(input string name, input int width);
        @(posedge clk);
        #0.5 rst_n = 1'b0;
        for (int cycle = 1; cycle <= width; cycle++) begin
            @(negedge clk);
            if (control !== 12'd0) begin
                fault($sformatf("%s, cycle %0d of reset: control outputs %b", name, cycle, control));
            end
            if (cycle < width) @(posedge clk);
        end
        @(posedge clk);
        #0.5 rst_n = 1'b1;
    endtask

    // MID-RUN RESET WITH A READ PRESENTED THROUGHOUT
    task automatic mid_run_reset(input string name, input int width);
        @(negedge clk);
        araddr  = `GV_AXIL_ADDR_W'h000;
        arvalid = 1'b1;
        reset_pulse(name, width);
        first_cycle_read(name);
        watch({"after the ", name, " reset"});
    endtask

    // READ IN THE FIRST CYCLE AFTER RESET
    // The read is presented with rst_n rising. Its address must be taken in
    // the cycle the ports open, and nothing else may be driven before then.
    task automatic first_cycle_read(input string name);
        int cycle;
        araddr  = `GV_AXIL_ADDR_W'h000;
        arvalid = 1'b1;
        cycle = 1;
        @(negedge clk);
        while (s_axil_arready !== 1'b1 && cycle < OPEN_CYCLE + 100) begin
            if (control !== 12'd0) begin
                fault($sformatf("%s, cycle %0d after reset: control outputs %b before the ports open", name,
                                cycle, control));
            end
            @(negedge clk);
            cycle++;
        end
        if (cycle != OPEN_CYCLE) begin
            fault($sformatf("%s: read taken in cycle %0d after reset, expected %0d", name, cycle, OPEN_CYCLE));
        end
        if (s_axil_arready === 1'b1) reads_taken++;
        @(posedge clk);
        #0.5 arvalid = 1'b0;
        cycle = 0;
        @(negedge clk);
        while (s_axil_rvalid !== 1'b1 && cycle < 100) begin
            @(negedge clk);
            cycle++;
        end
        if (s_axil_rvalid !== 1'b1 || s_axil_rdata !== ID_VALUE) begin
            fault($sformatf("%s: ID read in the first cycle after reset returned %h", name, s_axil_rdata));
        end
        @(posedge clk);
        #0.5;
    endtask

    // IDLE WATCH
    task automatic watch(input string name);
        for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
            @(negedge clk);
            if ($isunknown(control)) begin
                fault($sformatf("%s, cycle %0d: control outputs %b", name, cycle, control));
            end
            if (m_axi_awvalid === 1'b1 || m_axi_wvalid === 1'b1 || m_axi_arvalid === 1'b1
                || s_axil_bvalid === 1'b1 || s_axil_rvalid === 1'b1 || irq === 1'b1) begin
                fault($sformatf("%s, cycle %0d: a request or interrupt without any access", name, cycle));
            end
        end
    endtask

    // REGISTER READ
    // The task returns half a nanosecond after the edge, as the write does.
    // A write presented at the edge itself is taken in that edge by the RTL
    // and in the next by the netlist, and the RTL took it twice, because the
    // write task saw the handshake only when the readies rose again.
    task automatic read_register(input [`GV_AXIL_ADDR_W-1:0] address, output [31:0] data);
        int wait_cycles;
        @(negedge clk);
        araddr  = address;
        arvalid = 1'b1;
        wait_cycles = 0;
        do begin
            @(posedge clk);
            wait_cycles++;
        end while (s_axil_arready !== 1'b1 && wait_cycles < 100);
        if (s_axil_arready === 1'b1) reads_taken++;
        @(negedge clk);
        arvalid = 1'b0;
        wait_cycles = 0;
        while (s_axil_rvalid !== 1'b1 && wait_cycles < 100) begin
            @(negedge clk);
            wait_cycles++;
        end
        data = (s_axil_rvalid === 1'b1) ? s_axil_rdata : 32'hxxxx_xxxx;
        @(posedge clk);
        #0.5;
    endtask

    // REGISTER WRITE
    // The address and data are presented at once, from the current time,
    // and the task returns just after the edge that takes the response.
    task automatic write_register(input [`GV_AXIL_ADDR_W-1:0] address, input [31:0] data);
        bit address_taken;
        bit data_taken;
        bit address_now;
        bit data_now;
        int wait_cycles;
        awaddr  = address;
        awvalid = 1'b1;
        wdata   = data;
        wvalid  = 1'b1;
        address_taken = 1'b0;
        data_taken = 1'b0;
        wait_cycles = 0;
        while (!(address_taken && data_taken) && wait_cycles < 200) begin
            @(negedge clk);
            address_now = awvalid && s_axil_awready === 1'b1;
            data_now    = wvalid && s_axil_wready === 1'b1;
            @(posedge clk);
            #0.5;
            if (address_now) begin
                address_taken = 1'b1;
                awvalid = 1'b0;
            end
            if (data_now) begin
                data_taken = 1'b1;
                wvalid = 1'b0;
            end
            wait_cycles++;
        end
        awvalid = 1'b0;
        wvalid  = 1'b0;
        if (address_taken && data_taken) writes_taken++;
        wait_cycles = 0;
        do begin
            @(negedge clk);
            wait_cycles++;
        end while (s_axil_bvalid !== 1'b1 && wait_cycles < 200);
        if (s_axil_bvalid !== 1'b1 || s_axil_bresp !== 2'd0) begin
            fault($sformatf("write of %h to %h answered %b with response %b", data, address, s_axil_bvalid,
                            s_axil_bresp));
        end
        @(posedge clk);
        #0.5;
    endtask

    // MEMORY
    // A flat memory of 16-byte words behind the master port. It takes every
    // address at once, answers reads in order one beat a cycle and writes
    // with WSTRB, and loses its queues, not its contents, in reset.
    typedef struct {
        bit [`GV_AXI_ID_W-1:0] id;
        longint                address;
        int                    beats;
    } burst_t;

    typedef struct {
        logic [`GV_AXI_DATA_W-1:0] data;
        logic [`GV_AXI_STRB_W-1:0] strobe;
        logic                      last;
    } beat_t;

    logic [`GV_AXI_DATA_W-1:0] memory [longint];
    burst_t                    read_queue[$];
    burst_t                    write_queue[$];
    beat_t                     data_queue[$];
    bit [`GV_AXI_ID_W-1:0]     response_queue[$];
    int                        read_beat;
    int                        write_beat;
    int                        unwritten_reads;
    int                        read_bursts;
    int                        write_bursts;

    function automatic logic [7:0] peek(input longint address);
        longint word = address >> 4;
        return memory.exists(word) ? memory[word][(address & 15) * 8 +: 8] : 8'hxx;
    endfunction

    function automatic void poke(input longint address, input logic [7:0] value);
        longint word = address >> 4;
        if (!memory.exists(word)) memory[word] = {`GV_AXI_DATA_W{1'b0}};
        memory[word][(address & 15) * 8 +: 8] = value;
    endfunction

    always @(posedge clk) begin : memory_port
        beat_t  beat;
        longint word;
        if (rst_n !== 1'b1) begin
            read_queue.delete();
            write_queue.delete();
            data_queue.delete();
            response_queue.delete();
            read_beat = 0;
            write_beat = 0;
            mem_rvalid <= 1'b0;
            mem_bvalid <= 1'b0;
        end else begin
            // handshakes of this edge
            if (m_axi_arvalid === 1'b1) begin
                read_queue.push_back('{m_axi_arid, longint'(m_axi_araddr), int'(m_axi_arlen) + 1});
                read_bursts++;
            end
            if (m_axi_awvalid === 1'b1) begin
                write_queue.push_back('{m_axi_awid, longint'(m_axi_awaddr), int'(m_axi_awlen) + 1});
                write_bursts++;
            end
            if (m_axi_wvalid === 1'b1) data_queue.push_back('{m_axi_wdata, m_axi_wstrb, m_axi_wlast});
            if (mem_rvalid && m_axi_rready === 1'b1) begin
                read_beat++;
                if (read_beat == read_queue[0].beats) begin
                    void'(read_queue.pop_front());
                    read_beat = 0;
                end
            end
            if (mem_bvalid && m_axi_bready === 1'b1) void'(response_queue.pop_front());

            // writes
            while (write_queue.size() > 0 && data_queue.size() > 0) begin
                beat = data_queue.pop_front();
                word = (write_queue[0].address >> 4) + write_beat;
                if (!memory.exists(word)) memory[word] = {`GV_AXI_DATA_W{1'bx}};
                for (int b = 0; b < `GV_AXI_STRB_W; b++) begin
                    if (beat.strobe[b]) memory[word][b * 8 +: 8] = beat.data[b * 8 +: 8];
                end
                write_beat++;
                if (beat.last !== (write_beat == write_queue[0].beats)) begin
                    fault($sformatf("write burst to %h: WLAST %b at beat %0d of %0d", write_queue[0].address,
                                    beat.last, write_beat, write_queue[0].beats));
                end
                if (write_beat == write_queue[0].beats) begin
                    response_queue.push_back(write_queue[0].id);
                    void'(write_queue.pop_front());
                    write_beat = 0;
                end
            end

            // next read beat and write response
            mem_rvalid <= read_queue.size() > 0;
            if (read_queue.size() > 0) begin
                word = (read_queue[0].address >> 4) + read_beat;
                if (!memory.exists(word)) unwritten_reads++;
                mem_rid   <= read_queue[0].id;
                mem_rdata <= memory.exists(word) ? memory[word] : {`GV_AXI_DATA_W{1'b0}};
                mem_rlast <= read_beat + 1 == read_queue[0].beats;
            end
            mem_bvalid <= response_queue.size() > 0;
            if (response_queue.size() > 0) mem_bid <= response_queue[0];
        end
    end

    // PORT VALUES
    // Out of reset every control output must be known in every cycle, and
    // every field of a transfer in the cycles its valid is high. Write data
    // counts only in the bytes that WSTRB marks, as the output DMA writes
    // only the bytes of the frame.
    bit powered_on;

    function automatic bit strobed_unknown(input logic [`GV_AXI_DATA_W-1:0] data,
                                           input logic [`GV_AXI_STRB_W-1:0] strobe);
        for (int b = 0; b < `GV_AXI_STRB_W; b++) begin
            if (strobe[b] === 1'b1 && $isunknown(data[b * 8 +: 8])) return 1'b1;
        end
        return 1'b0;
    endfunction

    always @(negedge clk) begin
        if (powered_on && rst_n === 1'b1) begin
            if ($isunknown(control)) fault($sformatf("control outputs %b out of reset", control));
            if (m_axi_arvalid === 1'b1 && $isunknown({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize,
                                                      m_axi_arburst})) begin
                fault($sformatf("read address %h, ID %h, length %h with ARVALID", m_axi_araddr, m_axi_arid,
                                m_axi_arlen));
            end
            if (m_axi_awvalid === 1'b1 && $isunknown({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize,
                                                      m_axi_awburst})) begin
                fault($sformatf("write address %h, ID %h, length %h with AWVALID", m_axi_awaddr, m_axi_awid,
                                m_axi_awlen));
            end
            if (m_axi_wvalid === 1'b1 && ($isunknown({m_axi_wstrb, m_axi_wlast})
                                          || strobed_unknown(m_axi_wdata, m_axi_wstrb))) begin
                fault($sformatf("write data %h, strobes %h, WLAST %b with WVALID", m_axi_wdata, m_axi_wstrb,
                                m_axi_wlast));
            end
            if (s_axil_rvalid === 1'b1 && $isunknown({s_axil_rdata, s_axil_rresp})) begin
                fault($sformatf("register read data %h, response %b with RVALID", s_axil_rdata, s_axil_rresp));
            end
            if (s_axil_bvalid === 1'b1 && $isunknown(s_axil_bresp)) begin
                fault($sformatf("register write response %b with BVALID", s_axil_bresp));
            end
        end
    end

    // FRAMES
    // Stream 0 encodes two 48x32 frames, an IDR and a P frame, at constant
    // QP. The second frame is the first moved by two columns and one row, so
    // that the inter path finds a vector.
    localparam FRAME_WIDTH  = 48;
    localparam FRAME_HEIGHT = 32;
    localparam FRAMES       = 2;
    localparam SOURCE_STRIDE = 64;
    localparam RECON_STRIDE  = 64;     // 16 times the width in macroblocks, rounded up to 64
    localparam FRAME_QP      = 28;
    localparam RING_SIZE     = 32'h1_0000;
    localparam ENCODE_CYCLES = 200000;
    localparam [`GV_AXIL_ADDR_W-1:0] STREAM_PAGE = 16'h1000;

    // stream page offsets of the register header
    localparam [7:0] S_ENABLE = 8'h00, S_CMD = 8'h04, S_CFG_STATUS = 8'h10, S_CFG_SIZE = 8'h20,
                     S_CFG_SEQ = 8'h24, S_CFG_RC = 8'h2C, S_CFG_RING_BASE_LO = 8'h4C,
                     S_CFG_RING_SIZE = 8'h54, S_JOB_SRC_Y_LO = 8'h60, S_JOB_SRC_UV_LO = 8'h68,
                     S_JOB_SRC_STRIDE = 8'h70, S_JOB_REC_Y_LO = 8'h74, S_JOB_REC_UV_LO = 8'h7C,
                     S_JOB_TAG = 8'h84, S_JOB_PUSH = 8'h88, S_CPL_HEAD = 8'h90, S_CPL_BYTES = 8'h94,
                     S_CPL_OFFSET = 8'h98, S_CPL_INFO = 8'h9C, S_CPL_REF_TAG = 8'hA0, S_CPL_POP = 8'hA4,
                     S_RING_WR_PTR = 8'hB4;

    typedef struct {
        logic [31:0] head;
        logic [31:0] bytes;
        logic [31:0] offset;
        logic [31:0] info;
        logic [31:0] ref_tag;
    } record_t;

    record_t     records [2][FRAMES];
    logic [7:0]  streams [2][$];
    logic [7:0]  recons  [2][FRAMES][$];
    logic [31:0] ring_end [2];
    longint      push_cycle [2];
    longint      first_read [2];
    longint      cycle_count;
    longint      rise_cycle;
    int          run_now;

    // Cycles are counted as in the interface note, 1 being the first cycle
    // with rst_n high.
    always @(posedge clk) begin
        cycle_count++;
        if (rst_n === 1'b1 && m_axi_arvalid === 1'b1 && first_read[run_now] == 0) begin
            first_read[run_now] = cycle_count - rise_cycle;
        end
    end

    always @(posedge rst_n) rise_cycle = cycle_count;

    function automatic longint source_y(input int frame);
        return 40'h00_0010_0000 + 40'h1_0000 * frame;
    endfunction

    function automatic longint source_uv(input int frame);
        return source_y(frame) + 40'h8000;
    endfunction

    function automatic longint recon_y(input int run, input int frame);
        return 40'h00_0020_0000 + 40'h10_0000 * run + 40'h1_0000 * frame;
    endfunction

    function automatic longint recon_uv(input int run, input int frame);
        return recon_y(run, frame) + 40'h8000;
    endfunction

    function automatic longint ring_base(input int run);
        return 40'h00_0040_0000 + 40'h10_0000 * run;
    endfunction

    // a gradient with texture, moved by two columns and one row a frame
    function automatic logic [7:0] pixel(input int frame, input int plane, input int x, input int y);
        int u = x + 2 * frame;
        int v = y + frame;
        if (plane == 0) return 8'(32 + ((u * 3 + v * 5) & 8'h7f) + (((u ^ v) & 4) << 4) + ((u * v) & 7));
        return 8'(96 + ((u * 7 + v * 3 + plane * 40) & 8'h3f));
    endfunction

    task automatic load_sources();
        for (int frame = 0; frame < FRAMES; frame++) begin
            for (int y = 0; y < FRAME_HEIGHT; y++) begin
                for (int x = 0; x < SOURCE_STRIDE; x++) begin
                    poke(source_y(frame) + y * SOURCE_STRIDE + x, pixel(frame, 0, x, y));
                    if (y < FRAME_HEIGHT / 2) begin
                        poke(source_uv(frame) + y * SOURCE_STRIDE + x, pixel(frame, 1 + (x & 1), x / 2, y));
                    end
                end
            end
        end
    endtask

    function automatic [`GV_AXIL_ADDR_W-1:0] stream_register(input [7:0] offset);
        return STREAM_PAGE + offset;
    endfunction

    // The shadow is committed as reset left it, with rst_n rising, so that
    // the configuration check, whose size term reads a register that a
    // one-cycle pulse leaves unknown until cycle 4, is taken as early as the
    // ports allow. It must fail on the size.
    task automatic early_commit();
        write_register(stream_register(S_CMD), 32'd1);
    endtask

    task automatic check_early_commit(input string name);
        logic [31:0] value;
        read_register(stream_register(S_CFG_STATUS), value);
        if (value !== 32'h0021_0001) begin
            fault($sformatf("%s: CFG_STATUS %h after the first COMMIT, expected generation 1 rejected on the size",
                            name, value));
        end
    endtask

    // Only the fields without a usable reset value are written: size,
    // level, QP and the ring. Every write is presented as soon as the
    // previous one has been answered.
    task automatic push_frames(input int run);
        write_register(stream_register(S_CFG_SIZE), FRAME_WIDTH | (FRAME_HEIGHT << 16));
        write_register(stream_register(S_CFG_SEQ), 32'd30);
        write_register(stream_register(S_CFG_RC), (FRAME_QP << 8) | (51 << 24));
        write_register(stream_register(S_CFG_RING_BASE_LO), ring_base(run));
        write_register(stream_register(S_CFG_RING_SIZE), RING_SIZE);
        write_register(stream_register(S_CMD), 32'd1);
        write_register(stream_register(S_ENABLE), 32'd1);
        write_register(stream_register(S_JOB_SRC_STRIDE), SOURCE_STRIDE);
        for (int frame = 0; frame < FRAMES; frame++) begin
            write_register(stream_register(S_JOB_SRC_Y_LO), source_y(frame));
            write_register(stream_register(S_JOB_SRC_UV_LO), source_uv(frame));
            write_register(stream_register(S_JOB_REC_Y_LO), recon_y(run, frame));
            write_register(stream_register(S_JOB_REC_UV_LO), recon_uv(run, frame));
            write_register(stream_register(S_JOB_TAG), frame + 1);
            write_register(stream_register(S_JOB_PUSH), 32'd1);
            if (frame == 0) push_cycle[run] = cycle_count - rise_cycle;
        end
    endtask

    // Polls the record queue, then keeps each record, the ring bytes it
    // names and the frame's reconstruction.
    task automatic collect_frames(input int run, input string name);
        logic [31:0] value;
        int frame;
        longint start;
        frame = 0;
        start = cycle_count;
        while (frame < FRAMES && cycle_count - start < ENCODE_CYCLES) begin
            read_register(stream_register(S_CPL_HEAD), value);
            if (value[22] !== 1'b1) begin
                if (value[22] !== 1'b0) fault($sformatf("%s: CPL_HEAD %h", name, value));
                repeat (100) @(posedge clk);
                continue;
            end
            records[run][frame].head = value;
            read_register(stream_register(S_CPL_BYTES), records[run][frame].bytes);
            read_register(stream_register(S_CPL_OFFSET), records[run][frame].offset);
            read_register(stream_register(S_CPL_INFO), records[run][frame].info);
            read_register(stream_register(S_CPL_REF_TAG), records[run][frame].ref_tag);
            @(posedge clk);
            #0.5;
            write_register(stream_register(S_CPL_POP), 32'd1);
            frame++;
        end
        if (frame < FRAMES) begin
            fault($sformatf("%s: %0d of %0d records after %0d cycles", name, frame, FRAMES, ENCODE_CYCLES));
            return;
        end
        read_register(stream_register(S_RING_WR_PTR), ring_end[run]);
        $display("tb_gls_reset: %s: first push answered in cycle %0d, first read burst in cycle %0d, both records read by cycle %0d, %0d read and %0d write bursts so far, %0d beats read from unwritten memory",
                 name, push_cycle[run], first_read[run], cycle_count - rise_cycle, read_bursts, write_bursts,
                 unwritten_reads);

        streams[run].delete();
        for (int f = 0; f < FRAMES; f++) begin
            for (longint b = 0; b < records[run][f].bytes && b < RING_SIZE; b++) begin
                streams[run].push_back(peek(ring_base(run) + records[run][f].offset + b));
            end
            recons[run][f].delete();
            for (int y = 0; y < FRAME_HEIGHT; y++) begin
                for (int x = 0; x < FRAME_WIDTH; x++) recons[run][f].push_back(peek(recon_y(run, f) + y * RECON_STRIDE + x));
            end
            for (int y = 0; y < FRAME_HEIGHT / 2; y++) begin
                for (int x = 0; x < FRAME_WIDTH; x++) recons[run][f].push_back(peek(recon_uv(run, f) + y * RECON_STRIDE + x));
            end
        end
    endtask

    // Each record must be known and as the specification gives it, and the
    // frame's bytes and reconstruction known.
    task automatic check_frames(input int run, input string name);
        longint position;
        for (int f = 0; f < FRAMES; f++) begin
            record_t r = records[run][f];
            if ($isunknown({r.head, r.bytes, r.offset, r.info, r.ref_tag})) begin
                fault($sformatf("%s, frame %0d: record %h %h %h %h %h not known", name, f, r.head, r.bytes,
                                r.offset, r.info, r.ref_tag));
                continue;
            end
            if (r.head[15:0] != f + 1 || r.head[19:16] != 4'd0 || r.head[20] != (f > 0 && BuildInter != 0)
                || r.head[21] != (f == 0) || r.head[31:24] != 8'd2) begin
                fault($sformatf("%s, frame %0d: CPL_HEAD %h, expected tag %0d, DONE, %s, generation 2", name, f,
                                r.head, f + 1, f == 0 ? "IDR" : BuildInter != 0 ? "P frame" : "I frame"));
            end
            if (r.bytes == 0 || r.offset != (f == 0 ? 0 : records[run][f - 1].offset + records[run][f - 1].bytes)) begin
                fault($sformatf("%s, frame %0d: CPL_BYTES %0d at CPL_OFFSET %0d", name, f, r.bytes, r.offset));
            end
            if (r.info[5:0] != FRAME_QP || r.info[15:8] != 8'd0 || r.info[16] || r.info[17] != (f > 0)
                || (f > 0 && r.ref_tag[15:0] != f)) begin
                fault($sformatf("%s, frame %0d: CPL_INFO %h, CPL_REF_TAG %h", name, f, r.info, r.ref_tag));
            end
        end
        if (ring_end[run] !== records[run][FRAMES - 1].offset + records[run][FRAMES - 1].bytes) begin
            fault($sformatf("%s: RING_WR_PTR %h after the last frame", name, ring_end[run]));
        end

        position = 0;
        for (int f = 0; f < FRAMES; f++) begin
            logic [7:0] header = streams[run][position + 4];
            if ({streams[run][position], streams[run][position + 1], streams[run][position + 2],
                 streams[run][position + 3]} !== 32'h0000_0001 || header[4:0] !== (f == 0 ? 5'd7 : 5'd1)) begin
                fault($sformatf("%s, frame %0d: begins %h %h %h %h %h", name, f, streams[run][position],
                                streams[run][position + 1], streams[run][position + 2], streams[run][position + 3],
                                header));
            end
            position += records[run][f].bytes;
        end
        for (int b = 0; b < streams[run].size(); b++) begin
            if ($isunknown(streams[run][b])) begin
                fault($sformatf("%s: stream byte %0d unknown", name, b));
                break;
            end
        end
        for (int f = 0; f < FRAMES; f++) begin
            for (int b = 0; b < recons[run][f].size(); b++) begin
                if ($isunknown(recons[run][f][b])) begin
                    fault($sformatf("%s, frame %0d: reconstruction byte %0d unknown or not written", name, f, b));
                    break;
                end
            end
        end
    endtask

    task automatic compare_frames();
        if (streams[0] !== streams[1]) begin
            fault($sformatf("the frames after power-on wrote %0d bytes, after the %0d-cycle reset %0d, and differ",
                            streams[0].size(), REFERENCE_CYCLES, streams[1].size()));
        end
        for (int f = 0; f < FRAMES; f++) begin
            if (records[0][f] !== records[1][f]) begin
                fault($sformatf("frame %0d: record %h %h %h %h %h after power-on, %h %h %h %h %h after the reference reset",
                                f, records[0][f].head, records[0][f].bytes, records[0][f].offset, records[0][f].info,
                                records[0][f].ref_tag, records[1][f].head, records[1][f].bytes, records[1][f].offset,
                                records[1][f].info, records[1][f].ref_tag));
            end
            if (recons[0][f] !== recons[1][f]) fault($sformatf("frame %0d: reconstructions differ", f));
        end
    endtask

    // UNKNOWN VALUES AFTER POWER-ON
    // With +unknown_vcd=FILE the design is dumped from time 0 to cycle
    // DUMP_CYCLES after the power-on pulse, for dv/scripts/unknown_report.py,
    // and the run ends there. Dumping slows the whole run, so the checks run
    // without it.
    localparam DUMP_CYCLES = 60;
    string dump_file;

    initial begin
        if ($value$plusargs("unknown_vcd=%s", dump_file)) begin
            $dumpfile(dump_file);
            $dumpvars(0, u_dut);
            wait (rst_n === 1'b1);
            repeat (DUMP_CYCLES) @(posedge clk);
            @(negedge clk);
            $dumpoff;
            $display("DUMP tb_gls_reset: %0d cycles after a %0d-cycle power-on pulse", DUMP_CYCLES, POWER_ON_CYCLES);
            $finish;
        end
    end

    initial begin
        bad_cycles = 0;
        load_sources();

        // FROM UNKNOWN VALUES
        for (int cycle = 1; cycle <= POWER_ON_CYCLES; cycle++) begin
            @(negedge clk);
            if (control !== 12'd0) fault($sformatf("power-on, cycle %0d of reset: control outputs %b", cycle, control));
        end
        @(posedge clk);
        #0.5 rst_n = 1'b1;
        powered_on = 1'b1;
        fork
            first_cycle_read("power-on");
            early_commit();
        join
        check_early_commit("after power-on");
        push_frames(0);
        collect_frames(0, "after power-on");
        check_frames(0, "after power-on");
        watch("after power-on");
        read_register(`GV_AXIL_ADDR_W'h004, read_data);
        if ($isunknown(read_data) || read_data[4:0] != BuildStreams || read_data[8] != BuildInter) begin
            fault($sformatf("CAPS register read %h, expected %0d streams and inter path %0d", read_data,
                            BuildStreams, BuildInter));
        end

        // IN MID-RUN
        mid_run_reset("one-cycle mid-run", 1);
        mid_run_reset("two-cycle mid-run", 2);
        mid_run_reset("three-cycle mid-run", 3);

        // A SECOND PULSE IN THE CYCLE THE PORTS WOULD OPEN
        // The count restarts, so the ports open in cycle 5 after the second pulse.
        reset_pulse("first of two", 1);
        for (int cycle = 1; cycle < OPEN_CYCLE - 1; cycle++) begin
            @(negedge clk);
            if (control !== 12'd0) begin
                fault($sformatf("first of two, cycle %0d after reset: control outputs %b", cycle, control));
            end
        end
        mid_run_reset("second of two", 1);

        // THE SAME FRAMES AFTER A RESET OF THE MINIMUM WIDTH
        reset_pulse("reference", REFERENCE_CYCLES);
        run_now = 1;
        early_commit();
        check_early_commit("after the reference reset");
        push_frames(1);
        collect_frames(1, "after the reference reset");
        check_frames(1, "after the reference reset");
        compare_frames();

        if (write_responses != writes_taken || read_responses != reads_taken) begin
            fault($sformatf("%0d write responses to %0d writes taken, %0d read responses to %0d reads taken",
                            write_responses, writes_taken, read_responses, reads_taken));
        end

        if (bad_cycles == 0) begin
            $display("PASS tb_gls_reset: outputs low through a %0d-cycle reset at power-on and 1, 2, 3 and 1 + 1-cycle resets in mid-run, first-cycle reads taken in cycle %0d, control outputs known for %0d cycles after each, two frames pushed from cycle 1 after power-on known and equal to those after a %0d-cycle reset (%0d stream bytes)",
                     POWER_ON_CYCLES, OPEN_CYCLE, WATCH_CYCLES, REFERENCE_CYCLES, streams[0].size());
        end else begin
            $display("FAIL tb_gls_reset: %0d faults", bad_cycles);
        end
        $finish;
    end

endmodule
