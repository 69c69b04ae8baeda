// Ring overrun proof harness around gv_odma with small rings
`include "gv_defs.vh"

module gv_odma_ring_fv #(
    parameter NUM_STREAMS = 1,
    parameter SIZE0       = 64,
    parameter SIZE1       = 128,
    parameter BASE        = 40'h7F_FFFF_FFC0
) (
    input wire                              clk,
    input wire                              rst_in_n,
    input wire [`GV_NUM_SLOTS-1:0]          slot_kill,
    input wire                              bs_valid,
    input wire [127:0]                      bs_data,
    input wire [4:0]                        bs_nbytes,
    input wire                              bs_last,
    input wire [`GV_SLOT_W-1:0]             bs_slot,
    input wire [NUM_STREAMS*8-1:0]          host_rd,
    input wire [NUM_STREAMS-1:0]            ring_clear,
    input wire                              cpl_done_valid,
    input wire [`GV_STREAM_W-1:0]           cpl_done_stream,
    input wire [NUM_STREAMS-1:0]            owed_drop,
    input wire                              m_awready,
    input wire                              m_wready,
    input wire                              m_bvalid,
    input wire [1:0]                        m_bresp,
    input wire [3:0]                        watch_lane
);

    // The unit registers its reset, so the harness follows the registered copy
    reg rst_n = 1'b0;

    always @(posedge clk) begin
        rst_n <= rst_in_n;
    end

    localparam NS = NUM_STREAMS;

    integer k;

    // RINGS AND HOST READ POINTERS
    // Every ring sits at one base near the top of the address space, and a
    // read pointer has the eight bits a ring of up to 256 bytes needs.
    wire [NS*`GV_ADDR_W-1:0] ring_base_flat   = {NS{BASE}};
    wire [NS*32-1:0]         ring_rd_ptr_flat;

    // DUT
    wire [`GV_NUM_SLOTS*`GV_D_W-1:0] desc_flat;
    wire [`GV_NUM_SLOTS-1:0]         busy;
    wire                             bs_ready;
    wire [NS*32-1:0]                 ring_size_flat;
    wire [NS*32-1:0]                 ring_wr_ptr_flat;
    wire                             m_awvalid;
    wire [`GV_ADDR_W-1:0]            m_awaddr;
    wire [7:0]                       m_awlen;
    wire                             m_wvalid;
    wire [127:0]                     m_wdata;
    wire [15:0]                      m_wstrb;
    wire                             m_wlast;
    wire                             m_bready;
    wire                             done_valid;
    wire [`GV_SLOT_W-1:0]            done_slot;
    wire [3:0]                       done_status;
    wire [31:0]                      done_bytes;
    wire [31:0]                      done_offset;

    gv_odma #(
        .NUM_STREAMS (NS)
    ) u_dut (
        .clk              (clk),
        .rst_in_n         (rst_in_n),
        .desc_flat        (desc_flat),
        .slot_kill        (slot_kill),
        .busy             (busy),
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
        .cpl_done_valid   (cpl_done_valid),
        .cpl_done_stream  (cpl_done_stream),
        .m_awvalid        (m_awvalid),
        .m_awready        (m_awready),
        .m_awgrant        (1'b1),
        .m_awaddr         (m_awaddr),
        .m_awlen          (m_awlen),
        .m_wvalid         (m_wvalid),
        .m_wready         (m_wready),
        .m_wdata          (m_wdata),
        .m_wstrb          (m_wstrb),
        .m_wlast          (m_wlast),
        .m_bvalid         (m_bvalid),
        .m_bready         (m_bready),
        .m_bresp          (m_bresp),
        .done_valid       (done_valid),
        .done_slot        (done_slot),
        .done_status      (done_status),
        .done_bytes       (done_bytes),
        .done_offset      (done_offset)
    );

    // FIXED RING SIZES AND SLOT OWNERS
    // Slot k always carries stream k modulo NUM_STREAMS (one or two), so the
    // descriptor holds only the stream field.
    `define FV_STREAM(slot) ((slot) & (NS - 1))
    `define FV_DIST(from, to, size) (((to) >= (from)) ? ((to) - (from)) : ((to) + (size) - (from)))

    genvar g;
    genvar t;
    generate
        for (g = 0; g < `GV_NUM_SLOTS; g = g + 1) begin : g_desc
            assign desc_flat[g*`GV_D_W +: `GV_D_W] = `FV_STREAM(g);
        end
        for (g = 0; g < NS; g = g + 1) begin : g_size
            assign ring_size_flat[g*32 +: 32]   = (g == 0) ? SIZE0 : SIZE1;
            assign ring_rd_ptr_flat[g*32 +: 32] = {24'd0, host_rd[g*8 +: 8]};
        end
    endgenerate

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
    reg                       bs_valid_q;
    reg                       bs_ready_q;
    reg  [4:0]                bs_nbytes_q;
    reg                       bs_last_q;
    reg  [`GV_SLOT_W-1:0]     bs_slot_q;
    reg  [`GV_NUM_SLOTS-1:0]  kill_q;
    reg  [`GV_NUM_SLOTS-1:0]  busy_q;
    reg  [NS*32-1:0]          rd_q;
    reg  [NS*32-1:0]          wr_q;
    reg                       bvalid_q;
    reg                       bready_q;
    reg  [1:0]                bresp_q;

    always @(posedge clk) begin
        bs_valid_q  <= bs_valid;
        bs_ready_q  <= bs_ready;
        bs_nbytes_q <= bs_nbytes;
        bs_last_q   <= bs_last;
        bs_slot_q   <= bs_slot;
        kill_q      <= slot_kill;
        busy_q      <= busy;
        rd_q        <= ring_rd_ptr_flat;
        wr_q        <= ring_wr_ptr_flat;
        bvalid_q    <= m_bvalid;
        bready_q    <= m_bready;
        bresp_q     <= m_bresp;
    end

    // FRAME BOOKKEEPING OF THE ENVIRONMENT
    wire                     bs_fire   = bs_valid && bs_ready;
    wire                     beat_live = bs_fire && !slot_kill[bs_slot];
    reg                      in_frame_reg;     // a frame has beats left to send
    reg  [`GV_SLOT_W-1:0]    open_slot_reg;
    reg  [`GV_NUM_SLOTS-1:0] live_reg;         // frame sent and not yet completed
    reg  [NS-1:0]            owed_reg;         // DONE reported, completion not yet given
    reg  [NS-1:0]            stream_open;
    reg  [NS-1:0]            stream_busy;
    reg  [`GV_STREAM_W-1:0]  cur_stream_reg;   // stream of the frame the DMA works on
    reg  [7:0]               wlast_count_reg;  // bursts written and not yet answered

    always @(*) begin
        stream_open = owed_reg;
        stream_busy = {NS{1'b0}};
        for (k = 0; k < `GV_NUM_SLOTS; k = k + 1) begin
            if (live_reg[k]) begin
                stream_open[`FV_STREAM(k)] = 1'b1;
            end
            if (busy[k] || slot_kill[k]) begin
                stream_busy[`FV_STREAM(k)] = 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            in_frame_reg    <= 1'b0;
            open_slot_reg   <= {`GV_SLOT_W{1'b0}};
            live_reg        <= {`GV_NUM_SLOTS{1'b0}};
            owed_reg        <= {NS{1'b0}};
            cur_stream_reg  <= {`GV_STREAM_W{1'b0}};
            wlast_count_reg <= 8'd0;
        end else begin
            if (beat_live) begin
                in_frame_reg   <= !bs_last;
                open_slot_reg  <= bs_slot;
                cur_stream_reg <= `FV_STREAM(bs_slot);
                live_reg[bs_slot] <= 1'b1;
            end else if (in_frame_reg && slot_kill[open_slot_reg]) begin
                in_frame_reg <= 1'b0;
            end
            for (k = 0; k < `GV_NUM_SLOTS; k = k + 1) begin
                if ((done_valid && (done_slot == k)) || (slot_kill[k] && !busy[k])) begin
                    live_reg[k] <= 1'b0;
                end
            end
            for (k = 0; k < NS; k = k + 1) begin
                if (done_valid && (done_status == `GV_ST_DONE) && (`FV_STREAM(done_slot) == k)) begin
                    owed_reg[k] <= 1'b1;
                end else if ((cpl_done_valid && (cpl_done_stream == k)) || owed_drop[k]) begin
                    owed_reg[k] <= 1'b0;
                end
            end
            wlast_count_reg <= wlast_count_reg + ((m_wvalid && m_wready && m_wlast) ? 8'd1 : 8'd0)
                                               - ((m_bvalid && m_bready) ? 8'd1 : 8'd0);
        end
    end

    // HOST READ POINTER MOVES
    wire [NS-1:0] rd_forward;

    generate
        for (g = 0; g < NS; g = g + 1) begin : g_host
            wire [31:0] size  = ring_size_flat[g*32 +: 32];
            wire [31:0] moved = `FV_DIST(rd_q[g*32 +: 32], ring_rd_ptr_flat[g*32 +: 32], size);
            wire [31:0] avail = `FV_DIST(rd_q[g*32 +: 32], wr_q[g*32 +: 32], size);
            assign rd_forward[g] = (moved <= avail);
        end
    endgenerate

    // ENVIRONMENT RULES
    always @(*) begin
        if (rst_n && !first_reg) begin
            // bitstream beats hold until taken, unless their slot is killed
            if (bs_valid_q && !bs_ready_q && !kill_q[bs_slot_q]) begin
                assume (bs_valid && (bs_nbytes == bs_nbytes_q) &&
                        (bs_last == bs_last_q) && (bs_slot == bs_slot_q));
            end

            // slot_kill stays until the slot has drained
            for (k = 0; k < `GV_NUM_SLOTS; k = k + 1) begin
                if (kill_q[k] && (busy_q[k] || busy[k])) begin
                    assume (slot_kill[k]);
                end
            end

            // the host read pointer only moves forward up to RING_WR_PTR
            for (k = 0; k < NS; k = k + 1) begin
                if (ring_clear[k]) begin
                    assume (ring_rd_ptr_flat[k*32 +: 32] == 32'd0);
                end else begin
                    assume (rd_forward[k]);
                end
            end

            // write responses follow their last data beat and hold until taken
            if (bvalid_q && !bready_q) begin
                assume (m_bvalid && (m_bresp == bresp_q));
            end
        end
        if (!rst_n) begin
            assume (ring_rd_ptr_flat == {(NS*32){1'b0}});
        end
        for (k = 0; k < NS; k = k + 1) begin
            assume (ring_rd_ptr_flat[k*32 +: 32] < ring_size_flat[k*32 +: 32]);
            // a ring is changed only on a stopped stream
            if (ring_clear[k]) begin
                assume (!stream_open[k] && !stream_busy[k]);
            end
        end
        if (m_bvalid) begin
            assume (wlast_count_reg != 8'd0);
        end
        assume (bs_nbytes <= 5'd16);

        // a frame starts after the previous frame of its stream has completed
        if (bs_valid && !slot_kill[bs_slot]) begin
            if (in_frame_reg && !slot_kill[open_slot_reg]) begin
                assume (bs_slot == open_slot_reg);
            end else begin
                assume (!live_reg[bs_slot] && !stream_open[`FV_STREAM(bs_slot)]);
            end
        end

        // the control unit completes DONE only after the DMA reported DONE
        if (cpl_done_valid) begin
            assume (cpl_done_stream < NS);
            assume (owed_reg[cpl_done_stream]);
        end
    end


    // WRITE BEAT POSITION
    // A beat may go before its address is taken, and then goes to the address presented
    reg  [`GV_ADDR_W-1:0] burst_addr_reg;
    reg  [7:0]            beat_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            beat_reg <= 8'd0;
        end else begin
            if (m_awvalid) begin
                burst_addr_reg <= m_awaddr;
            end
            if (m_wvalid && m_wready) begin
                beat_reg <= m_wlast ? 8'd0 : beat_reg + 8'd1;
            end
        end
    end

    // NO WRITE REACHES THE HOST READ POINTER
    wire [`GV_ADDR_W-1:0] beat_addr = (m_awvalid ? m_awaddr : burst_addr_reg) + {beat_reg, 4'd0};
    wire [`GV_ADDR_W-1:0] cur_base  = ring_base_flat[cur_stream_reg*`GV_ADDR_W +: `GV_ADDR_W];
    wire [31:0]           cur_size  = ring_size_flat[cur_stream_reg*32 +: 32];
    wire [31:0]           cur_rd    = ring_rd_ptr_flat[cur_stream_reg*32 +: 32];
    wire [31:0]           cur_wr    = ring_wr_ptr_flat[cur_stream_reg*32 +: 32];
    wire [31:0]           beat_ofs  = beat_addr[31:0] - cur_base[31:0];
    wire                  beat_in   = (beat_addr >= cur_base) && (beat_addr - cur_base < cur_size);
    wire [31:0]           free_raw  = `FV_DIST(cur_wr, cur_rd, cur_size) + cur_size - 32'd1;
    wire [31:0]           free_len  = (free_raw >= cur_size) ? free_raw - cur_size : free_raw;

    // One lane chosen freely and held is checked, which covers every lane
    // and keeps the proof small.
    reg  [3:0]  watch_lane_q;
    wire [31:0] offset   = beat_ofs + {28'd0, watch_lane};
    wire        lane_bad = m_wstrb[watch_lane] &&
                           (!beat_in || (offset >= cur_size) || (`FV_DIST(cur_wr, offset, cur_size) >= free_len));

    always @(posedge clk) begin
        watch_lane_q <= watch_lane;
    end

    always @(*) begin
        if (!first_reg) begin
            assume (watch_lane == watch_lane_q);
        end
    end

`ifndef FV_REACH
    always @(posedge clk) begin
        if (rst_n && !first_reg && m_wvalid && m_wready) begin
            a_ring_room: assert (!lane_bad);
        end
    end
`endif

`ifdef FV_GUIDE
    // NARROWED ENVIRONMENT
    // A prompt bus, full beats and no kills, so that a wrap and an overflow
    // fit in the depth of a bounded proof.
    always @(*) begin
        assume (m_awready && m_wready && (m_bresp == 2'b00));
        assume (m_bvalid == (wlast_count_reg != 8'd0));
        assume (slot_kill == {`GV_NUM_SLOTS{1'b0}});
        if (bs_valid) begin
            assume (bs_nbytes == 5'd16);
        end
    end
`endif

`ifdef FV_REACH
    // REACHABILITY
    // Run as tasks that must fail. The short one shows a frame written and
    // reported DONE while the host moves its read pointer. The long one
    // shows a frame completing DONE, the next frame writing across the ring
    // end and being dropped as OVERFLOW, and the host moving its read pointer
    // in two cycles running while that frame is written.
    reg [1:0] done_count_reg;
    reg       wrapped_reg;
    reg       overflow_reg;
    reg       moved_q;
    reg       moved_once_reg;
    reg       moved_twice_reg;
    wire      moved = (ring_rd_ptr_flat != rd_q) && u_dut.frame_active_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            done_count_reg  <= 2'd0;
            wrapped_reg     <= 1'b0;
            overflow_reg    <= 1'b0;
            moved_q         <= 1'b0;
            moved_once_reg  <= 1'b0;
            moved_twice_reg <= 1'b0;
        end else begin
            moved_q <= moved;
            if (moved) begin
                moved_once_reg <= 1'b1;
            end
            if (moved && moved_q) begin
                moved_twice_reg <= 1'b1;
            end
            if ((u_dut.state_reg == 4'd3) && u_dut.chunk_fits && !u_dut.frame_killed && u_dut.wrap) begin
                wrapped_reg <= 1'b1;
            end
            if (done_valid && (done_status == `GV_ST_DONE) && (done_bytes != 32'd0) && (done_count_reg != 2'd3)) begin
                done_count_reg <= done_count_reg + 2'd1;
            end
            if (done_valid && (done_status == `GV_ST_OVERFLOW) && (done_count_reg != 2'd0)) begin
                overflow_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (rst_n && !first_reg) begin
`ifdef FV_GUIDE
            assert (!(overflow_reg && wrapped_reg && moved_twice_reg));
`else
            assert (!((done_count_reg != 2'd0) && moved_once_reg));
`endif
        end
    end
`endif

`ifndef FV_REACH
`ifndef FV_GUIDE
    // INDUCTION INVARIANTS
    // With these the room assertion closes by induction. A frame's bytes
    // run from the stream's write pointer up to offset_reg, and every byte
    // held in the word or burst buffers is one of them. The bounded tasks
    // leave them out, because they slow the bounded check down.
    localparam [3:0] ST_IDLE  = 4'd0;
    localparam [3:0] ST_START = 4'd1;
    localparam [3:0] ST_PUT   = 4'd3;
    localparam [3:0] ST_CALC  = 4'd2;
    localparam [3:0] ST_PUSH  = 4'd4;
    localparam [3:0] ST_END   = 4'd5;
    localparam [3:0] ST_SEND  = 4'd6;
    localparam [3:0] ST_DROP  = 4'd7;
    localparam [3:0] ST_MARK  = 4'd8;
    localparam       ENTRY_W  = 1 + `GV_SLOT_W + 1 + 2 + 96;

    wire [31:0]  wr_now    = ring_wr_ptr_flat[31:0];
    wire [31:0]  off_now   = u_dut.offset_reg;
    wire [31:0]  bytes_now = u_dut.bytes_reg;
    wire [32:0]  end_sum   = {1'b0, wr_now} + {1'b0, bytes_now};
    wire [31:0]  end_wrap  = (end_sum >= {1'b0, SIZE0[31:0]}) ? end_sum[31:0] - SIZE0 : end_sum[31:0];
    wire [31:0]  wr_free   = `FV_DIST(wr_now, ring_rd_ptr_flat[31:0], SIZE0) + SIZE0 - 32'd1;
    wire [31:0]  wr_room   = (wr_free >= SIZE0) ? wr_free - SIZE0 : wr_free;
    wire [31:0]  old_free  = `FV_DIST(wr_now, rd_q[31:0], SIZE0) + SIZE0 - 32'd1;
    wire [31:0]  old_room  = (old_free >= SIZE0) ? old_free - SIZE0 : old_free;
    wire         region_ok = (u_dut.frame_start_reg == wr_now) && (off_now < SIZE0) && (bytes_now < SIZE0) &&
                             (off_now == end_wrap) && (bytes_now <= wr_room) && (bytes_now <= old_room) &&
                             (wr_q[31:0] == wr_now) && (rd_q[31:0] < SIZE0);
    wire         frame_ok  = u_dut.frame_active_reg && !u_dut.overflow_reg;

    function lane_written;
        input [`GV_ADDR_W-1:0] addr;
        input [31:0]           off;
        input [31:0]           bytes;
        reg   [`GV_ADDR_W-1:0] place;
        reg   [31:0]           back;
        begin
            place = addr - BASE;
            back  = `FV_DIST(place[31:0], off, SIZE0);
            lane_written = (addr >= BASE) && (place < SIZE0) && (back != 32'd0) && (back <= bytes);
        end
    endfunction

    // completion entries: occupied, marker, end offset and flags
    wire [2:0] fifo_rd    = u_dut.u_cfifo.rd_ptr_reg;
    wire [2:0] fifo_wr    = u_dut.u_cfifo.wr_ptr_reg;
    wire [3:0] fifo_count = u_dut.u_cfifo.count_reg;
    wire [7:0] entry_marker_ok;
    wire [7:0] entry_held;
    wire [7:0] entry_slot [0:`GV_NUM_SLOTS-1];

    generate
        for (g = 0; g < 8; g = g + 1) begin : g_entry
            wire [ENTRY_W-1:0] entry    = u_dut.u_cfifo.mem[g];
            wire [2:0]         age      = g[2:0] - fifo_rd;
            wire               occupied = ({1'b0, age} < fifo_count);
            assign entry_held[g]      = occupied && entry[ENTRY_W-1];
            for (t = 0; t < `GV_NUM_SLOTS; t = t + 1) begin : g_slot
                assign entry_slot[t][g] = occupied && (entry[ENTRY_W-2 -: `GV_SLOT_W] == t);
            end
            assign entry_marker_ok[g] = !entry_held[g] ||
                                        (({1'b0, age} + 4'd1 == fifo_count) &&
                                         (entry[ENTRY_W-1-`GV_SLOT_W-1] == 1'b0) && (entry[63:32] == off_now) &&
                                         (entry[97] == u_dut.overflow_reg) && u_dut.pending_reg[0] &&
                                         !u_dut.frame_active_reg && (u_dut.state_reg == ST_IDLE) && !in_frame_reg &&
                                         live_reg[entry[ENTRY_W-2 -: `GV_SLOT_W]] &&
                                         (entry[97] || entry[96] || region_ok));
        end
    endgenerate

    // lanes in the word and burst buffers
    wire [15:0] word_lane_ok;
    wire [63:0] burst_lane_ok;

    generate
        for (g = 0; g < 16; g = g + 1) begin : g_word_lane
            assign word_lane_ok[g] = !u_dut.word_strb_reg[g] ||
                                     lane_written(u_dut.word_addr_reg + g, off_now, bytes_now);
        end
        for (g = 0; g < 64; g = g + 1) begin : g_burst_lane
            localparam WORD = g / 16;
            localparam LANE = g % 16;
            wire [15:0] strb = u_dut.burst_strb_reg[WORD];
            assign burst_lane_ok[g] = (u_dut.burst_count_reg <= WORD) || !strb[LANE] ||
                                      lane_written(u_dut.burst_addr_reg + (WORD * 16) + LANE, off_now, bytes_now);
        end
    endgenerate

    wire [`GV_NUM_SLOTS-1:0] slot_busy_live;
    wire [`GV_NUM_SLOTS-1:0] slot_entries_ok;

    generate
        for (g = 0; g < `GV_NUM_SLOTS; g = g + 1) begin : g_busy_live
            wire [7:0] mine = entry_slot[g];
            assign slot_busy_live[g]  = !busy[g] || live_reg[g];
            assign slot_entries_ok[g] = (u_dut.entries_reg[g] == {4'd0, mine[0]} + {4'd0, mine[1]} + {4'd0, mine[2]} +
                                         {4'd0, mine[3]} + {4'd0, mine[4]} + {4'd0, mine[5]} + {4'd0, mine[6]} +
                                         {4'd0, mine[7]});
        end
    endgenerate

    wire [3:0] live_count = {3'd0, live_reg[0]} + {3'd0, live_reg[1]} + {3'd0, live_reg[2]} + {3'd0, live_reg[3]};

    always @(posedge clk) begin
        if (!first_reg) begin
            a_inv_reset:   assert (u_dut.rst_n == rst_n);
        end
        if (u_dut.rst_n && !first_reg) begin
            // copies of the same registers
            a_inv_rd:      assert (u_dut.ring_rd == rd_q[31:0]);
            a_inv_stream:  assert (cur_stream_reg == 0);

            a_inv_data:    assert ((beat_reg == {6'd0, u_dut.beat_out_reg}) &&
                                   ((u_dut.state_reg != ST_SEND) || !u_dut.aw_done_reg ||
                                    (burst_addr_reg == u_dut.burst_addr_reg)));

            // the frame's bytes
            a_inv_frame:   assert (!u_dut.frame_active_reg ||
                                   ((u_dut.frame_size_reg == SIZE0) && (u_dut.frame_base_reg == BASE) &&
                                    (u_dut.frame_stream_reg == 1'b0)));
            a_inv_region:  assert (!frame_ok || region_ok);
            a_inv_put:     assert (!frame_ok || (u_dut.state_reg != ST_PUT) ||
                                   (({27'd0, u_dut.chunk_len_reg} <= SIZE0 - off_now) &&
                                    ({1'b0, bytes_now} + {1'b0, u_dut.room_reg} <= {1'b0, wr_room}) &&
                                    ({1'b0, bytes_now} + {1'b0, u_dut.room_reg} <= {1'b0, old_room})));
            a_inv_word:    assert (!frame_ok || (word_lane_ok == 16'hFFFF));
            a_inv_lanes:   assert (!frame_ok || (burst_lane_ok == {64{1'b1}}));

            // completion of the frame and the write pointer it publishes
            a_inv_marker:  assert (entry_marker_ok == 8'hFF);
            a_inv_one:     assert ((entry_held & (entry_held - 8'd1)) == 8'd0);
            a_inv_done:    assert (!u_dut.done_pulse_reg ||
                                   (!u_dut.pending_reg[0] && (fifo_count == 4'd0) && !u_dut.frame_active_reg &&
                                    (u_dut.state_reg == ST_IDLE) && !in_frame_reg && live_reg[u_dut.done_slot] &&
                                    ((u_dut.done_status != `GV_ST_DONE) ||
                                     ((u_dut.held_end_reg[0] == off_now) && region_ok))));
            a_inv_owed:    assert (!owed_reg[0] ||
                                   ((u_dut.held_end_reg[0] == off_now) && region_ok && !u_dut.pending_reg[0] &&
                                    !u_dut.frame_active_reg && (u_dut.state_reg == ST_IDLE) && !in_frame_reg &&
                                    (live_reg == {`GV_NUM_SLOTS{1'b0}})));
            a_inv_live:    assert ((slot_busy_live == {`GV_NUM_SLOTS{1'b1}}) && (live_count <= 4'd1));
            a_inv_owner:   assert ((fifo_count == 4'd0) ||
                                   (u_dut.pending_reg[0] && (u_dut.frame_active_reg || (entry_held != 8'd0))));
            a_inv_entries: assert (slot_entries_ok == {`GV_NUM_SLOTS{1'b1}});
            a_inv_open:    assert (!in_frame_reg ||
                                   ((u_dut.frame_slot_reg == open_slot_reg) && !u_dut.beat_last_reg &&
                                    ((u_dut.state_reg == ST_START) ||
                                     (u_dut.frame_active_reg && (u_dut.state_reg != ST_END) &&
                                      (u_dut.state_reg != ST_MARK) &&
                                      ((u_dut.state_reg != ST_SEND) || (u_dut.send_return_reg != ST_END)) &&
                                      (((u_dut.state_reg != ST_PUSH) && (u_dut.state_reg != ST_SEND)) ||
                                       (u_dut.push_return_reg != ST_END))))));
            a_inv_pointer: assert ((wr_now < SIZE0) && (u_dut.held_end_reg[0] < SIZE0));
        end
    end
`endif
`endif

endmodule
