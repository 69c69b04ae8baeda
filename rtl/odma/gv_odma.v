// Output DMA from the bitstream beats into per-stream rings
`include "gv_defs.vh"

module gv_odma #(
    parameter NUM_STREAMS = 16
) (
    input  wire                              clk,
    input  wire                              rst_in_n,
    input  wire [`GV_NUM_SLOTS*`GV_D_W-1:0]  desc_flat,
    input  wire [`GV_NUM_SLOTS-1:0]          slot_kill,
    output wire [`GV_NUM_SLOTS-1:0]          busy,

    input  wire                              bs_valid,
    output wire                              bs_ready,
    input  wire [127:0]                      bs_data,
    input  wire [4:0]                        bs_nbytes,
    input  wire                              bs_last,
    input  wire [`GV_SLOT_W-1:0]             bs_slot,

    input  wire [NUM_STREAMS*`GV_ADDR_W-1:0] ring_base_flat,
    input  wire [NUM_STREAMS*32-1:0]         ring_size_flat,
    input  wire [NUM_STREAMS*32-1:0]         ring_rd_ptr_flat,
    output wire [NUM_STREAMS*32-1:0]         ring_wr_ptr_flat,
    input  wire [NUM_STREAMS-1:0]            ring_clear,
    input  wire                              cpl_done_valid,   // a frame of cpl_done_stream completed DONE
    input  wire [`GV_STREAM_W-1:0]           cpl_done_stream,

    output wire                              m_awvalid,
    input  wire                              m_awready,
    input  wire                              m_awgrant,
    output wire [`GV_ADDR_W-1:0]             m_awaddr,
    output wire [7:0]                        m_awlen,
    output wire                              m_wvalid,
    input  wire                              m_wready,
    output wire [127:0]                      m_wdata,
    output wire [15:0]                       m_wstrb,
    output wire                              m_wlast,
    input  wire                              m_bvalid,
    output wire                              m_bready,
    input  wire [1:0]                        m_bresp,

    output reg                               err_valid,
    output reg  [`GV_SLOT_W-1:0]             err_slot,
    output wire                              done_valid,
    output reg  [`GV_SLOT_W-1:0]             done_slot,
    output reg  [3:0]                        done_status,
    output reg  [31:0]                       done_bytes,
    output reg  [31:0]                       done_offset
);

    // UNIT RESET
    wire rst_n;

    gv_rst_pipe u_rst_pipe (
        .clk       (clk),
        .rst_in_n  (rst_in_n),
        .rst_out_n (rst_n)
    );

    localparam STREAM_W   = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
    localparam ONE_STREAM = (NUM_STREAMS == 1);

    localparam [3:0] ST_IDLE    = 4'd0;
    localparam [3:0] ST_START   = 4'd1;
    localparam [3:0] ST_CALC    = 4'd2;
    localparam [3:0] ST_PUT     = 4'd3;
    localparam [3:0] ST_PUSH    = 4'd4;
    localparam [3:0] ST_END     = 4'd5;
    localparam [3:0] ST_SEND    = 4'd6;
    localparam [3:0] ST_DISCARD = 4'd7;
    localparam [3:0] ST_MARK    = 4'd8;

    // Completion entry: marker, slot, stream, overflow, killed, start, end, bytes
    localparam ENTRY_W = 1 + `GV_SLOT_W + STREAM_W + 2 + 32 + 32 + 32;

    reg [3:0]              state_reg;
    reg [3:0]              push_return_reg;  // state after a word is pushed
    reg [3:0]              send_return_reg;  // state after a burst is sent

    // CURRENT BEAT
    reg [127:0]            beat_data_reg;
    reg [4:0]              beat_count_reg;
    reg                    beat_last_reg;
    reg [4:0]              beat_index_reg;

    // CURRENT FRAME
    reg                    frame_active_reg;
    reg [`GV_SLOT_W-1:0]   frame_slot_reg;
    reg [STREAM_W-1:0]     frame_stream_reg;
    reg [`GV_ADDR_W-1:0]   frame_base_reg;
    reg [31:0]             frame_size_reg;
    reg [31:0]             frame_start_reg;
    reg [31:0]             offset_reg;       // next byte in the ring
    reg [31:0]             bytes_reg;
    reg                    overflow_reg;
    reg                    killed_reg;

    // CHUNK OF THE BEAT
    reg [4:0]              chunk_len_reg;
    reg [31:0]             room_reg;
    reg [3:0]              chunk_lane_reg;
    reg [`GV_ADDR_W-1:0]   chunk_addr_reg;

    // WORD AND BURST BUFFERS
    reg [127:0]            word_data_reg;
    reg [15:0]             word_strb_reg;
    reg [`GV_ADDR_W-1:0]   word_addr_reg;
    reg [127:0]            burst_data_reg [0:3];
    reg [15:0]             burst_strb_reg [0:3];
    reg [`GV_ADDR_W-1:0]   burst_addr_reg;
    reg [2:0]              burst_count_reg;
    reg [1:0]              beat_out_reg;
    reg                    aw_done_reg;      // address of the burst taken
    reg                    w_done_reg;       // last beat of the burst taken

    // STREAM STATE
    reg [31:0]             wr_ptr_reg  [0:NUM_STREAMS-1];
    reg [31:0]             held_end_reg [0:NUM_STREAMS-1];  // end of the frame awaiting completion
    reg [NUM_STREAMS-1:0]  pending_reg;      // frame of the stream not yet completed

    wire frame_killed = frame_active_reg && slot_kill[frame_slot_reg];

    // STREAM OF THE INCOMING FRAME
    /* verilator lint_off UNUSEDSIGNAL */
    // A single-stream build uses none of the stream bits
    wire [`GV_STREAM_W-1:0] desc_stream = desc_flat[frame_slot_reg*`GV_D_W + `GV_D_STREAM_LSB +: `GV_STREAM_W];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [STREAM_W-1:0]     new_stream  = (NUM_STREAMS > 1) ? desc_stream[STREAM_W-1:0] : {STREAM_W{1'b0}};

    reg  [31:0]           ring_rd;          // read pointer of the frame's stream, one cycle old
    wire [STREAM_W-1:0]   rd_stream = (state_reg == ST_START) ? new_stream : frame_stream_reg;

    // The single-stream build reads entry 0 outright at every stream lookup,
    // because its one-bit stream index could otherwise address a second entry.
    always @(posedge clk) begin
        ring_rd <= ONE_STREAM ? ring_rd_ptr_flat[31:0] : ring_rd_ptr_flat[rd_stream*32 +: 32];
    end

    // CHUNK SIZE AND ROOM
    // The chunk stays inside one 16-byte word and before the ring end. The
    // room is computed from the read pointer as it was two cycles before the
    // chunk is written (registered once, then sized). The host only moves the
    // read pointer forward, so a pointer written in between can only leave
    // more room than was used.
    // A chunk that does not fit drops the frame as OVERFLOW at once.
    wire [`GV_ADDR_W-1:0] byte_addr  = frame_base_reg + {{(`GV_ADDR_W-32){1'b0}}, offset_reg};
    wire [4:0]            lane_left  = 5'd16 - {1'b0, byte_addr[3:0]};
    wire [4:0]            beat_left  = beat_count_reg - beat_index_reg;
    wire [31:0]           ring_left  = frame_size_reg - offset_reg;
    wire [4:0]            first_cut  = (beat_left < lane_left) ? beat_left : lane_left;
    wire [4:0]            chunk_len  = (ring_left < {27'd0, first_cut}) ? ring_left[4:0] : first_cut;
    wire [31:0]           room_raw   = ring_rd - offset_reg - 32'd1;
    wire [31:0]           room       = room_raw[31] ? room_raw + frame_size_reg : room_raw;
    wire                  ring_bad   = (frame_size_reg == 32'd0) || (offset_reg >= frame_size_reg) ||
                                       (ring_rd >= frame_size_reg);

    wire                  chunk_fits = !ring_bad && ({27'd0, chunk_len_reg} <= room_reg);
    wire [31:0]           next_off   = offset_reg + {27'd0, chunk_len_reg};
    wire                  wrap       = (next_off == frame_size_reg);
    wire                  word_full  = ({1'b0, chunk_lane_reg} + chunk_len_reg == 5'd16) || wrap;
    wire [127:0]          chunk_data = (beat_data_reg >> {beat_index_reg[3:0], 3'd0}) << {chunk_lane_reg, 3'd0};
    wire [15:0]           chunk_strb = (16'hffff >> (5'd16 - chunk_len_reg)) << chunk_lane_reg;

    // BURST BUFFER ACCEPTANCE
    wire burst_empty = (burst_count_reg == 3'd0);
    wire word_joins  = burst_empty ||
                       ((word_addr_reg == burst_addr_reg + {{(`GV_ADDR_W-7){1'b0}}, burst_count_reg, 4'd0}) &&
                        (word_addr_reg[`GV_ADDR_W-1:6] == burst_addr_reg[`GV_ADDR_W-1:6]) &&
                        (burst_count_reg != 3'd4));

    // COMPLETION FIFO
    wire               cfifo_in_valid;
    wire               cfifo_in_ready;
    wire [ENTRY_W-1:0] cfifo_in_data;
    wire               cfifo_out_valid;
    wire               cfifo_out_ready;
    wire [ENTRY_W-1:0] cfifo_out_data;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [3:0]         cfifo_count;      // occupancy not needed
    /* verilator lint_on UNUSEDSIGNAL */

    wire mark_push  = (state_reg == ST_MARK) && cfifo_in_ready;
    wire burst_push = m_awvalid && m_awready;

    assign cfifo_in_valid = mark_push || burst_push;
    assign cfifo_in_data  = {mark_push, frame_slot_reg, frame_stream_reg, overflow_reg, killed_reg || frame_killed,
                             frame_start_reg, offset_reg, bytes_reg};

    gv_fifo #(
        .WIDTH (ENTRY_W),
        .DEPTH (8)
    ) u_cfifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (1'b0),
        .in_valid  (cfifo_in_valid),
        .in_ready  (cfifo_in_ready),
        .in_data   (cfifo_in_data),
        .out_valid (cfifo_out_valid),
        .out_ready (cfifo_out_ready),
        .out_data  (cfifo_out_data),
        .count     (cfifo_count)
    );

    // AXI WRITE
    // Beats go out once the address is granted, without waiting for AWREADY
    wire sending = (state_reg == ST_SEND);
    assign m_awvalid = sending && !aw_done_reg;
    assign m_awaddr  = burst_addr_reg;
    assign m_awlen   = {5'd0, burst_count_reg - 3'd1};
    assign m_wvalid  = sending && !w_done_reg && (aw_done_reg || m_awgrant);
    assign m_wdata   = burst_data_reg[beat_out_reg];
    assign m_wstrb   = burst_strb_reg[beat_out_reg];
    assign m_wlast   = ({1'b0, beat_out_reg} == burst_count_reg - 3'd1);

    // INPUT BEATS
    wire beat_dropped = bs_valid && slot_kill[bs_slot];
    wire beat_take    = (state_reg == ST_IDLE) && bs_valid && !slot_kill[bs_slot] && !frame_killed;

    assign bs_ready = ((state_reg == ST_IDLE) && !frame_killed) || (state_reg == ST_DISCARD) || beat_dropped;

    // FRAME STATE MACHINE
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg        <= ST_IDLE;
            push_return_reg  <= ST_CALC;
            send_return_reg  <= ST_CALC;
            frame_active_reg <= 1'b0;
            burst_count_reg  <= 3'd0;
            word_strb_reg    <= 16'd0;
            overflow_reg     <= 1'b0;
            killed_reg       <= 1'b0;
            beat_out_reg     <= 2'd0;
            aw_done_reg      <= 1'b0;
            w_done_reg       <= 1'b0;
        end else begin
            case (state_reg)
                ST_IDLE: begin
                    if (frame_killed) begin
                        killed_reg <= 1'b1;
                        state_reg  <= ST_END;
                    end else if (beat_take) begin
                        beat_data_reg  <= bs_data;
                        beat_count_reg <= bs_nbytes;
                        beat_last_reg  <= bs_last;
                        beat_index_reg <= 5'd0;
                        frame_slot_reg <= bs_slot;
                        state_reg      <= frame_active_reg ? ST_CALC : ST_START;
                    end
                end
                ST_START: begin
                    if (slot_kill[frame_slot_reg]) begin
                        state_reg <= ST_IDLE;
                    end else if (!(ONE_STREAM ? pending_reg[0] : pending_reg[new_stream])) begin
                        frame_active_reg <= 1'b1;
                        frame_stream_reg <= new_stream;
                        overflow_reg     <= 1'b0;
                        killed_reg       <= 1'b0;
                        bytes_reg        <= 32'd0;
                        offset_reg       <= ONE_STREAM ? wr_ptr_reg[0] : wr_ptr_reg[new_stream];
                        word_strb_reg    <= 16'd0;
                        state_reg        <= ST_CALC;
                    end
                end
                ST_CALC: begin
                    if (frame_killed) begin
                        killed_reg <= 1'b1;
                        state_reg  <= ST_END;
                    end else if (beat_index_reg == beat_count_reg) begin
                        state_reg <= beat_last_reg ? ST_END : ST_IDLE;
                    end else begin
                        chunk_len_reg  <= chunk_len;
                        chunk_lane_reg <= byte_addr[3:0];
                        chunk_addr_reg <= {byte_addr[`GV_ADDR_W-1:4], 4'd0};
                        room_reg       <= ring_bad ? 32'd0 : room;
                        state_reg      <= ST_PUT;
                    end
                end
                ST_PUT: begin
                    if (frame_killed) begin
                        killed_reg <= 1'b1;
                        state_reg  <= ST_END;
                    end else if (!chunk_fits) begin
                        overflow_reg    <= 1'b1;
                        word_strb_reg   <= 16'd0;
                        burst_count_reg <= 3'd0;
                        state_reg       <= beat_last_reg ? ST_MARK : ST_DISCARD;
                    end else begin
                        word_data_reg  <= (word_strb_reg == 16'd0) ? chunk_data
                                          : ((word_data_reg & ~strb_bits(chunk_strb)) | (chunk_data & strb_bits(chunk_strb)));
                        word_strb_reg  <= word_strb_reg | chunk_strb;
                        word_addr_reg  <= chunk_addr_reg;
                        offset_reg     <= wrap ? 32'd0 : next_off;
                        bytes_reg      <= bytes_reg + {27'd0, chunk_len_reg};
                        beat_index_reg <= beat_index_reg + chunk_len_reg;
                        if (word_full) begin
                            push_return_reg <= ST_CALC;
                            state_reg       <= ST_PUSH;
                        end else begin
                            state_reg <= ST_CALC;
                        end
                    end
                end
                ST_PUSH: begin
                    if (frame_killed) begin
                        killed_reg      <= 1'b1;
                        word_strb_reg   <= 16'd0;
                        burst_count_reg <= 3'd0;
                        state_reg       <= ST_MARK;
                    end else if (word_joins) begin
                        burst_data_reg[burst_count_reg[1:0]] <= word_data_reg;
                        burst_strb_reg[burst_count_reg[1:0]] <= word_strb_reg;
                        if (burst_empty) begin
                            burst_addr_reg <= word_addr_reg;
                        end
                        burst_count_reg <= burst_count_reg + 3'd1;
                        word_strb_reg   <= 16'd0;
                        state_reg       <= push_return_reg;
                    end else if (cfifo_in_ready) begin
                        send_return_reg <= ST_PUSH;
                        state_reg       <= ST_SEND;
                    end
                end
                ST_END: begin
                    if (killed_reg || frame_killed) begin
                        killed_reg      <= 1'b1;
                        word_strb_reg   <= 16'd0;
                        burst_count_reg <= 3'd0;
                        state_reg       <= ST_MARK;
                    end else if (word_strb_reg != 16'd0) begin
                        push_return_reg <= ST_END;
                        state_reg       <= ST_PUSH;
                    end else if (!burst_empty) begin
                        if (cfifo_in_ready) begin
                            send_return_reg <= ST_END;
                            state_reg       <= ST_SEND;
                        end
                    end else begin
                        state_reg <= ST_MARK;
                    end
                end
                ST_SEND: begin
                    if (burst_push) begin
                        aw_done_reg <= 1'b1;
                    end
                    if (m_wvalid && m_wready) begin
                        beat_out_reg <= m_wlast ? 2'd0 : beat_out_reg + 2'd1;
                        if (m_wlast) begin
                            w_done_reg <= 1'b1;
                        end
                    end
                    if ((aw_done_reg || burst_push) && (w_done_reg || (m_wvalid && m_wready && m_wlast))) begin
                        aw_done_reg     <= 1'b0;
                        w_done_reg      <= 1'b0;
                        burst_count_reg <= 3'd0;
                        state_reg       <= send_return_reg;
                    end else if (!aw_done_reg && !burst_push && frame_killed && !m_awgrant) begin
                        killed_reg      <= 1'b1;
                        word_strb_reg   <= 16'd0;
                        burst_count_reg <= 3'd0;
                        state_reg       <= ST_MARK;
                    end
                end
                ST_DISCARD: begin
                    if (frame_killed) begin
                        killed_reg <= 1'b1;
                        state_reg  <= ST_MARK;
                    end else if (bs_valid && bs_last && !slot_kill[bs_slot]) begin
                        state_reg <= ST_MARK;
                    end
                end
                ST_MARK: begin
                    if (cfifo_in_ready) begin
                        frame_active_reg <= 1'b0;
                        state_reg        <= ST_IDLE;
                    end
                end
                default: begin
                    state_reg <= ST_IDLE;
                end
            endcase
        end
    end

    function [127:0] strb_bits;
        input [15:0] strb;
        integer k;
        begin
            for (k = 0; k < 16; k = k + 1) begin
                strb_bits[8*k +: 8] = {8{strb[k]}};
            end
        end
    endfunction

    always @(posedge clk) begin
        if (state_reg == ST_START) begin
            frame_base_reg  <= ONE_STREAM ? ring_base_flat[`GV_ADDR_W-1:0]
                                          : ring_base_flat[new_stream*`GV_ADDR_W +: `GV_ADDR_W];
            frame_size_reg  <= ONE_STREAM ? ring_size_flat[31:0] : ring_size_flat[new_stream*32 +: 32];
            frame_start_reg <= ONE_STREAM ? wr_ptr_reg[0] : wr_ptr_reg[new_stream];
        end
    end

    // COMPLETION
    wire                  head_marker   = cfifo_out_data[ENTRY_W-1];
    wire [`GV_SLOT_W-1:0] head_slot     = cfifo_out_data[ENTRY_W-2 -: `GV_SLOT_W];
    wire [STREAM_W-1:0]   head_stream   = cfifo_out_data[ENTRY_W-2-`GV_SLOT_W -: STREAM_W];
    wire                  head_overflow = cfifo_out_data[96+1];
    wire                  head_killed   = cfifo_out_data[96];
    wire [31:0]           head_start    = cfifo_out_data[95:64];
    wire [31:0]           head_end      = cfifo_out_data[63:32];
    wire [31:0]           head_bytes    = cfifo_out_data[31:0];
    wire                  head_dead     = head_killed || slot_kill[head_slot];

    // Only bit 1 of the response marks an error (SLVERR, DECERR)
    /* verilator lint_off UNUSEDSIGNAL */
    wire [1:0] bresp_unused = m_bresp;
    /* verilator lint_on UNUSEDSIGNAL */

    reg  error_reg;                       // a B error in the frame at the head
    reg  done_pulse_reg;

    // A kill in the cycle after completion still suppresses the report
    assign done_valid = done_pulse_reg && !slot_kill[done_slot];

    assign m_bready        = cfifo_out_valid && !head_marker;
    assign cfifo_out_ready = cfifo_out_valid && (head_marker || m_bvalid);

    wire finish  = cfifo_out_valid && head_marker;
    wire publish = finish && !head_dead && !head_overflow && !error_reg;

    wire b_error = m_bvalid && m_bready && m_bresp[1];

    always @(posedge clk) begin
        if (!rst_n) begin
            error_reg      <= 1'b0;
            done_pulse_reg <= 1'b0;
        end else begin
            done_pulse_reg <= finish && !head_dead;
            if (finish) begin
                error_reg <= 1'b0;
            end else if (b_error) begin
                error_reg <= 1'b1;
            end
        end
    end

    // ERROR REPORT
    // Every error response is reported, also for a killed slot, so that an abort
    // draining the frame cannot hide it.
    always @(posedge clk) begin
        if (!rst_n) begin
            err_valid <= 1'b0;
            err_slot  <= {`GV_SLOT_W{1'b0}};
        end else begin
            err_valid <= b_error;
            if (b_error) begin
                err_slot <= head_slot;
            end
        end
    end

    always @(posedge clk) begin
        if (finish) begin
            done_slot   <= head_slot;
            done_offset <= head_start;
            done_bytes  <= publish ? head_bytes : 32'd0;
            done_status <= error_reg ? `GV_ST_BUS_ERROR : (head_overflow ? `GV_ST_OVERFLOW : `GV_ST_DONE);
        end
    end

    // WRITE POINTERS
    // A frame whose bytes are all acknowledged can still end BUS_ERROR or
    // ABORTED through another unit, so its end offset is held until the
    // control unit reports the DONE completion, and only then moved into the
    // write pointer. The stream's next frame is dispatched after that report.
    genvar s;
    generate
        for (s = 0; s < NUM_STREAMS; s = s + 1) begin : g_stream
            always @(posedge clk) begin
                if (!rst_n || ring_clear[s]) begin
                    held_end_reg[s] <= 32'd0;
                end else if (publish && head_stream == s) begin
                    held_end_reg[s] <= head_end;
                end
            end

            always @(posedge clk) begin
                if (!rst_n || ring_clear[s]) begin
                    wr_ptr_reg[s] <= 32'd0;
                end else if (cpl_done_valid && cpl_done_stream == s) begin
                    wr_ptr_reg[s] <= held_end_reg[s];
                end
            end

            always @(posedge clk) begin
                if (!rst_n) begin
                    pending_reg[s] <= 1'b0;
                end else if (state_reg == ST_START && !slot_kill[frame_slot_reg] && !pending_reg[s] &&
                             new_stream == s) begin
                    pending_reg[s] <= 1'b1;
                end else if (finish && head_stream == s) begin
                    pending_reg[s] <= 1'b0;
                end
            end

            assign ring_wr_ptr_flat[s*32 +: 32] = wr_ptr_reg[s];
        end
    endgenerate

    // BUSY PER SLOT
    reg [4:0] entries_reg [0:`GV_NUM_SLOTS-1];

    genvar t;
    generate
        for (t = 0; t < `GV_NUM_SLOTS; t = t + 1) begin : g_slot
            wire push_here = cfifo_in_valid && cfifo_in_ready && (frame_slot_reg == t);
            wire pop_here  = cfifo_out_valid && cfifo_out_ready && (head_slot == t);

            always @(posedge clk) begin
                if (!rst_n) begin
                    entries_reg[t] <= 5'd0;
                end else if (push_here && !pop_here) begin
                    entries_reg[t] <= entries_reg[t] + 5'd1;
                end else if (pop_here && !push_here) begin
                    entries_reg[t] <= entries_reg[t] - 5'd1;
                end
            end

            assign busy[t] = (frame_active_reg && (frame_slot_reg == t)) || (entries_reg[t] != 5'd0) ||
                             (state_reg == ST_START && frame_slot_reg == t);
        end
    endgenerate

endmodule
