// Burst shape, handshake and kill checks bound into gv_odma
`include "gv_defs.vh"

module gv_odma_chk #(
    parameter NUM_STREAMS = 16,
    parameter STREAM_W    = 4
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire [`GV_NUM_SLOTS-1:0]  slot_kill,
    input wire                      bs_valid,
    input wire                      bs_ready,
    input wire [4:0]                bs_nbytes,
    input wire                      m_awvalid,
    input wire                      m_awready,
    input wire                      m_awgrant,
    input wire [`GV_ADDR_W-1:0]     m_awaddr,
    input wire [7:0]                m_awlen,
    input wire                      m_wvalid,
    input wire                      m_wready,
    input wire [127:0]              m_wdata,
    input wire [15:0]               m_wstrb,
    input wire                      m_wlast,
    input wire                      m_bvalid,
    input wire                      m_bready,
    input wire [1:0]                m_bresp,
    input wire                      err_valid,
    input wire                      done_valid,
    input wire [`GV_SLOT_W-1:0]     done_slot,
    input wire [3:0]                done_status,
    input wire [31:0]               done_bytes,
    input wire [NUM_STREAMS*32-1:0] ring_wr_ptr_flat,
    input wire [NUM_STREAMS-1:0]    ring_clear,
    input wire                      cpl_done_valid,
    input wire [NUM_STREAMS*`GV_ADDR_W-1:0] ring_base_flat,
    input wire [NUM_STREAMS*32-1:0] ring_size_flat,
    input wire [NUM_STREAMS*32-1:0] ring_rd_ptr_flat,
    input wire [STREAM_W-1:0]       frame_stream_reg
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

    int failures = 0;     // read by the unit testbench

    // BURSTS
    a_aw_block:  assert property (m_awvalid |-> m_awaddr[3:0] == 4'd0 && m_awlen <= 8'd3 &&
                                  ({1'b0, m_awaddr[5:4]} + m_awlen[2:0]) <= 3'd3)
        else begin failures++; $error("%m"); end
    // an address of a killed frame is taken back only while the arbiter does not present it
    a_aw_stable: assert property (m_awvalid && !m_awready |=> m_awvalid ? ($stable(m_awaddr) && $stable(m_awlen))
                                                                        : !$past(m_awgrant))
        else begin failures++; $error("%m"); end
    a_w_stable:  assert property (m_wvalid && !m_wready |=> m_wvalid && $stable(m_wdata) && $stable(m_wstrb) &&
                                  $stable(m_wlast))
        else begin failures++; $error("%m"); end
    a_w_strobe:  assert property (m_wvalid |-> m_wstrb != 16'd0)
        else begin failures++; $error("%m"); end
    a_err_report: assert property (m_bvalid && m_bready && m_bresp[1] |=> err_valid)
        else begin failures++; $error("%m"); end

    // BEATS OF THE BURST
    // Beats go only while the address is granted or taken, and from the first such cycle.
    reg aw_taken_reg;
    reg w_finished_reg;

    wire aw_taken_next   = aw_taken_reg || (m_awvalid && m_awready);
    wire w_finished_next = w_finished_reg || (m_wvalid && m_wready && m_wlast);

    always @(posedge clk) begin
        if (!rst_n || (aw_taken_next && w_finished_next)) begin
            aw_taken_reg   <= 1'b0;
            w_finished_reg <= 1'b0;
        end else begin
            aw_taken_reg   <= aw_taken_next;
            w_finished_reg <= w_finished_next;
        end
    end

    a_w_granted: assert property (m_wvalid |-> !w_finished_reg && (aw_taken_reg || (m_awvalid && m_awgrant)))
        else begin failures++; $error("%m"); end
    a_w_offered: assert property (m_awvalid && m_awgrant && !w_finished_reg |-> m_wvalid)
        else begin failures++; $error("%m"); end

    // INPUT AND COMPLETION
    a_bs_size:   assert property (bs_valid |-> bs_nbytes <= 5'd16)
        else begin failures++; $error("%m"); end
    a_done_live: assert property (done_valid |-> !slot_kill[done_slot])
        else begin failures++; $error("%m"); end
    a_drop_zero: assert property (done_valid && done_status != `GV_ST_DONE |-> done_bytes == 32'd0)
        else begin failures++; $error("%m"); end

    // WRITE POINTERS
    // Only a DONE completion or a ring clear moves a write pointer.
    a_ptr_moves: assert property ($past(rst_n) && ring_wr_ptr_flat != $past(ring_wr_ptr_flat)
                                  |-> $past(cpl_done_valid || ring_clear != '0))
        else begin failures++; $error("%m"); end

    // RING ROOM
    // Every strobed byte of a write beat lies in the free part of its ring,
    // from the published write pointer up to two bytes before the host read
    // pointer, so no write reaches the read pointer. A beat before the
    // address is taken goes to the address presented.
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

    wire [`GV_ADDR_W-1:0] beat_addr = (m_awvalid ? m_awaddr : burst_addr_reg) + {beat_reg, 4'd0};
    wire [`GV_ADDR_W-1:0] ring_base = ring_base_flat[frame_stream_reg*`GV_ADDR_W +: `GV_ADDR_W];
    wire [31:0]           ring_size = ring_size_flat[frame_stream_reg*32 +: 32];
    wire [31:0]           ring_rd   = ring_rd_ptr_flat[frame_stream_reg*32 +: 32];
    wire [31:0]           ring_wr   = ring_wr_ptr_flat[frame_stream_reg*32 +: 32];
    wire [31:0]           used_len  = (ring_rd >= ring_wr) ? ring_rd - ring_wr : ring_rd + ring_size - ring_wr;
    wire [31:0]           free_len  = (used_len == 32'd0) ? ring_size - 32'd1 : used_len - 32'd1;
    wire [15:0]           lane_bad;

    genvar lane;
    generate
        for (lane = 0; lane < 16; lane = lane + 1) begin : g_lane
            wire [`GV_ADDR_W-1:0] place  = beat_addr + lane - ring_base;
            wire [31:0]           offset = place[31:0];
            wire [31:0]           ahead  = (offset >= ring_wr) ? offset - ring_wr : offset + ring_size - ring_wr;
            assign lane_bad[lane] = m_wstrb[lane] && ((place >= {8'd0, ring_size}) || (ahead >= free_len));
        end
    endgenerate

    a_ring_room: assert property (m_wvalid && m_wready |-> lane_bad == 16'd0)
        else begin failures++; $error("%m"); end

endmodule

`ifndef GV_FORMAL_INVARIANTS
bind gv_odma gv_odma_chk #(
    .NUM_STREAMS (NUM_STREAMS),
    .STREAM_W    (STREAM_W)
) u_gv_odma_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .slot_kill        (slot_kill),
    .bs_valid         (bs_valid),
    .bs_ready         (bs_ready),
    .bs_nbytes        (bs_nbytes),
    .m_awvalid        (m_awvalid),
    .m_awready        (m_awready),
    .m_awgrant        (m_awgrant),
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
    .err_valid        (err_valid),
    .done_valid       (done_valid),
    .done_slot        (done_slot),
    .done_status      (done_status),
    .done_bytes       (done_bytes),
    .ring_wr_ptr_flat (ring_wr_ptr_flat),
    .ring_clear       (ring_clear),
    .cpl_done_valid   (cpl_done_valid),
    .ring_base_flat   (ring_base_flat),
    .ring_size_flat   (ring_size_flat),
    .ring_rd_ptr_flat (ring_rd_ptr_flat),
    .frame_stream_reg (frame_stream_reg)
);
`endif

// INDUCTION INVARIANTS
// Written as single expressions, so that the formal harness reads this module too.
module gv_odma_inv #(
    parameter NUM_STREAMS = 16,
    parameter STREAM_W    = 4
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [3:0]             state_reg,
    input wire [3:0]             push_return_reg,
    input wire [3:0]             send_return_reg,
    input wire                   frame_active_reg,
    input wire                   overflow_reg,
    input wire                   killed_reg,
    input wire [`GV_ADDR_W-1:0]  byte_addr,
    input wire [15:0]            word_strb_reg,
    input wire [`GV_ADDR_W-1:0]  word_addr_reg,
    input wire [2:0]             burst_count_reg,
    input wire [1:0]             beat_out_reg,
    input wire                   aw_done_reg,
    input wire                   w_done_reg,
    input wire [4:0]             chunk_len_reg,
    input wire [3:0]             chunk_lane_reg,
    input wire [`GV_ADDR_W-1:0]  chunk_addr_reg,
    input wire [NUM_STREAMS-1:0] pending_reg,
    input wire [STREAM_W-1:0]    frame_stream_reg,
    input wire [2:0]             cfifo_wr_ptr,
    input wire [2:0]             cfifo_rd_ptr,
    input wire [3:0]             cfifo_count
);

    localparam [3:0] ST_IDLE    = 4'd0;
    localparam [3:0] ST_START   = 4'd1;
    localparam [3:0] ST_CALC    = 4'd2;
    localparam [3:0] ST_PUT     = 4'd3;
    localparam [3:0] ST_PUSH    = 4'd4;
    localparam [3:0] ST_END     = 4'd5;
    localparam [3:0] ST_SEND    = 4'd6;
    localparam [3:0] ST_DISCARD = 4'd7;
    localparam [3:0] ST_MARK    = 4'd8;

    wire sending = (state_reg == ST_SEND);
    wire empty   = (word_strb_reg == 16'd0) && (burst_count_reg == 3'd0);
    wire frame   = frame_active_reg && !overflow_reg;
    wire waiting = (state_reg == ST_PUSH) || sending;
    wire own     = pending_reg[(NUM_STREAMS == 1) ? 0 : frame_stream_reg];

    // STATES
    a_inv_state:   assert property (@(posedge clk) disable iff (!rst_n) state_reg <= ST_MARK);
    a_inv_active:  assert property (@(posedge clk) disable iff (!rst_n)
                                    (state_reg == ST_IDLE) || (state_reg == ST_START) || frame_active_reg);
    a_inv_start:   assert property (@(posedge clk) disable iff (!rst_n) (state_reg != ST_START) || !frame_active_reg);
    a_inv_return:  assert property (@(posedge clk) disable iff (!rst_n)
                                    (!sending || (send_return_reg == ST_PUSH) || (send_return_reg == ST_END)) &&
                                    ((push_return_reg == ST_CALC) || (push_return_reg == ST_END)));
    a_inv_killed:  assert property (@(posedge clk) disable iff (!rst_n)
                                    !killed_reg || !frame_active_reg || (state_reg == ST_END) || (state_reg == ST_MARK));
    a_inv_dropped: assert property (@(posedge clk) disable iff (!rst_n)
                                    !overflow_reg || !frame_active_reg || (state_reg == ST_DISCARD) ||
                                    (state_reg == ST_MARK));
    a_inv_pending: assert property (@(posedge clk) disable iff (!rst_n) !frame_active_reg || own);

    // WORD AND BURST BUFFERS
    // A dropped or finished frame holds no bytes, and a partial word ends just before the next byte.
    a_inv_empty:   assert property (@(posedge clk) disable iff (!rst_n) frame || empty);
    a_inv_drained: assert property (@(posedge clk) disable iff (!rst_n)
                                    ((state_reg != ST_MARK) && (state_reg != ST_DISCARD)) || empty);
    a_inv_flush:   assert property (@(posedge clk) disable iff (!rst_n)
                                    !sending || (send_return_reg != ST_END) || (word_strb_reg == 16'd0));
    a_inv_burst:   assert property (@(posedge clk) disable iff (!rst_n)
                                    (burst_count_reg <= 3'd4) && (!sending || (burst_count_reg != 3'd0)) &&
                                    ({1'b0, beat_out_reg} < burst_count_reg || beat_out_reg == 2'd0));
    a_inv_beats:   assert property (@(posedge clk) disable iff (!rst_n)
                                    (sending || (!aw_done_reg && !w_done_reg && (beat_out_reg == 2'd0))) &&
                                    (!w_done_reg || (beat_out_reg == 2'd0)) && !(aw_done_reg && w_done_reg));
    a_inv_partial: assert property (@(posedge clk) disable iff (!rst_n)
                                    !frame || (word_strb_reg == 16'd0) || waiting ||
                                    ((word_addr_reg == {byte_addr[`GV_ADDR_W-1:4], 4'd0}) &&
                                     ((word_strb_reg & (16'hFFFF << byte_addr[3:0])) == 16'd0)));
    a_inv_chunk:   assert property (@(posedge clk) disable iff (!rst_n)
                                    !frame || (state_reg != ST_PUT) ||
                                    ((chunk_lane_reg == byte_addr[3:0]) &&
                                     (chunk_addr_reg == {byte_addr[`GV_ADDR_W-1:4], 4'd0}) &&
                                     ({1'b0, chunk_lane_reg} + chunk_len_reg <= 5'd16)));

    // COMPLETION FIFO
    a_inv_fifo:    assert property (@(posedge clk) disable iff (!rst_n)
                                    (cfifo_count <= 4'd8) &&
                                    (({1'b0, cfifo_wr_ptr - cfifo_rd_ptr} == cfifo_count) ||
                                     ((cfifo_count == 4'd8) && (cfifo_wr_ptr == cfifo_rd_ptr))));

endmodule

bind gv_odma gv_odma_inv #(
    .NUM_STREAMS (NUM_STREAMS),
    .STREAM_W    (STREAM_W)
) u_gv_odma_inv (
    .clk              (clk),
    .rst_n            (rst_n),
    .state_reg        (state_reg),
    .push_return_reg  (push_return_reg),
    .send_return_reg  (send_return_reg),
    .frame_active_reg (frame_active_reg),
    .overflow_reg     (overflow_reg),
    .killed_reg       (killed_reg),
    .byte_addr        (byte_addr),
    .word_strb_reg    (word_strb_reg),
    .word_addr_reg    (word_addr_reg),
    .burst_count_reg  (burst_count_reg),
    .beat_out_reg     (beat_out_reg),
    .aw_done_reg      (aw_done_reg),
    .w_done_reg       (w_done_reg),
    .chunk_len_reg    (chunk_len_reg),
    .chunk_lane_reg   (chunk_lane_reg),
    .chunk_addr_reg   (chunk_addr_reg),
    .pending_reg      (pending_reg),
    .frame_stream_reg (frame_stream_reg),
    .cfifo_wr_ptr     (u_cfifo.wr_ptr_reg),
    .cfifo_rd_ptr     (u_cfifo.rd_ptr_reg),
    .cfifo_count      (u_cfifo.count_reg)
);
