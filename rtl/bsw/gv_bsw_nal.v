// Emulation prevention, NAL size checks and output beats
`include "gv_defs.vh"

module gv_bsw_nal (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [`GV_NUM_SLOTS*`GV_D_W-1:0] desc_flat,
    input  wire [`GV_NUM_SLOTS-1:0]      slot_kill,
    output wire [`GV_NUM_SLOTS-1:0]      busy,

    input  wire                          byte_valid,
    output wire                          byte_ready,
    input  wire [12:0]                   byte_data,

    input  wire                          info_valid,
    output wire                          info_ready,
    input  wire [19:0]                   info_qp_sum,

    output reg                           bs_valid,
    input  wire                          bs_ready,
    output reg  [127:0]                  bs_data,
    output reg  [4:0]                    bs_nbytes,
    output reg                           bs_last,
    output reg  [`GV_SLOT_W-1:0]         bs_slot,

    output wire                          done_valid,
    output reg  [`GV_SLOT_W-1:0]         done_slot,
    output reg  [31:0]                   done_bits,
    output reg  [7:0]                    done_oversize,
    output reg  [19:0]                   done_qp_sum,
    output reg  [15:0]                   done_ep_bytes
);

    // ENTRY FIELDS
    wire [`GV_SLOT_W-1:0] entry_slot   = byte_data[12:11];
    wire                  entry_last   = byte_data[10];
    wire                  entry_raw    = byte_data[9];
    wire                  entry_header = byte_data[8];
    wire [7:0]            entry_byte   = byte_data[7:0];
    wire                  entry_killed = slot_kill[entry_slot];

    wire [15:0] slice_max = desc_flat[entry_slot*`GV_D_W + `GV_D_SLICE_MAX_LSB +: 16];

    reg [127:0]            beat_reg;
    reg [4:0]              beat_count_reg;
    reg [`GV_SLOT_W-1:0]   beat_slot_reg;
    reg [1:0]              zeros_reg;
    reg [28:0]             frame_bytes_reg;
    reg [16:0]             nal_bytes_reg;
    reg [7:0]              oversize_reg;
    reg [15:0]             ep_bytes_reg;
    reg [`GV_SLOT_W-1:0]   frame_slot_reg;   // slot of the counted bytes

    wire frame_killed = slot_kill[frame_slot_reg] && (frame_bytes_reg != 29'd0);
    wire beat_killed = slot_kill[beat_slot_reg] && (beat_count_reg != 5'd0);
    wire out_free    = !bs_valid || bs_ready;
    wire beat_room   = (beat_count_reg != 5'd16);

    // EMULATION PREVENTION
    wire insert      = !entry_raw && (zeros_reg == 2'd2) && (entry_byte <= 8'd3);
    wire nal_over    = (slice_max != 16'd0) && (nal_bytes_reg > {1'b0, slice_max});

    wire drop_entry  = byte_valid && entry_killed;
    wire do_marker   = byte_valid && !entry_killed && entry_last && out_free && info_valid && !beat_killed;
    wire flush_full  = !beat_room && out_free && !beat_killed;
    wire do_byte     = byte_valid && !entry_killed && !entry_last && (beat_room || flush_full) && !beat_killed;
    wire pop_byte    = do_byte && !insert;

    assign byte_ready = drop_entry || do_marker || pop_byte;
    assign info_ready = (drop_entry && entry_last) || do_marker;

    wire [7:0] put_byte = insert ? 8'h03 : entry_byte;

    genvar s;
    generate
        for (s = 0; s < `GV_NUM_SLOTS; s = s + 1) begin : g_busy
            assign busy[s] = ((beat_count_reg != 5'd0) && (beat_slot_reg == s)) ||
                             (bs_valid && (bs_slot == s));
        end
    endgenerate

    // BEAT ASSEMBLY
    // A full beat leaves in the same cycle as the next byte enters at position 0, so the output
    // keeps one byte a cycle.
    always @(posedge clk) begin
        if (!rst_n || beat_killed) begin
            beat_count_reg <= 5'd0;
        end else if (do_marker) begin
            beat_count_reg <= 5'd0;
        end else if (flush_full) begin
            beat_count_reg <= do_byte ? 5'd1 : 5'd0;
        end else if (do_byte) begin
            beat_count_reg <= beat_count_reg + 5'd1;
        end
    end

    always @(posedge clk) begin
        if (do_byte) begin
            beat_reg[8*beat_count_reg[3:0] +: 8] <= put_byte;
            beat_slot_reg <= entry_slot;
        end
    end

    // OUTPUT BEAT
    always @(posedge clk) begin
        if (!rst_n) begin
            bs_valid <= 1'b0;
        end else if (do_marker || flush_full) begin
            bs_valid <= 1'b1;
        end else if (bs_ready) begin
            bs_valid <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (do_marker || flush_full) begin
            bs_data   <= beat_reg;
            bs_nbytes <= beat_count_reg;
            bs_last   <= do_marker;
            bs_slot   <= do_marker ? entry_slot : beat_slot_reg;
        end
    end

    // FRAME COUNTERS
    always @(posedge clk) begin
        if (!rst_n || drop_entry || do_marker || frame_killed) begin
            zeros_reg       <= 2'd0;
            frame_bytes_reg <= 29'd0;
            nal_bytes_reg   <= 17'd0;
            oversize_reg    <= 8'd0;
            ep_bytes_reg    <= 16'd0;
        end else if (do_byte) begin
            frame_slot_reg  <= entry_slot;
            frame_bytes_reg <= frame_bytes_reg + 29'd1;
            if (entry_raw) begin
                zeros_reg <= 2'd0;
                if (entry_header) begin
                    nal_bytes_reg <= 17'd1;
                    if (nal_over && oversize_reg != 8'hff) begin
                        oversize_reg <= oversize_reg + 8'd1;
                    end
                end
            end else begin
                nal_bytes_reg <= nal_bytes_reg + 17'd1;
                if (insert) begin
                    zeros_reg    <= 2'd0;
                    ep_bytes_reg <= ep_bytes_reg + 16'd1;
                end else if (entry_byte == 8'd0) begin
                    zeros_reg <= (zeros_reg == 2'd2) ? 2'd2 : zeros_reg + 2'd1;
                end else begin
                    zeros_reg <= 2'd0;
                end
            end
        end
    end

    // DONE REPORT
    reg done_pulse_reg;

    // A kill in the cycle after the marker still suppresses the report
    assign done_valid = done_pulse_reg && !slot_kill[done_slot];

    always @(posedge clk) begin
        if (!rst_n) begin
            done_pulse_reg <= 1'b0;
        end else begin
            done_pulse_reg <= do_marker;
        end
    end

    always @(posedge clk) begin
        if (do_marker) begin
            done_slot     <= entry_slot;
            done_bits     <= {frame_bytes_reg, 3'd0};
            done_oversize <= (nal_over && oversize_reg != 8'hff) ? oversize_reg + 8'd1 : oversize_reg;
            done_qp_sum   <= info_qp_sum;
            done_ep_bytes <= ep_bytes_reg;
        end
    end

endmodule
