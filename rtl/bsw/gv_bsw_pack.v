// Bit packer from syntax elements to bytes
`include "gv_defs.vh"

module gv_bsw_pack (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [`GV_NUM_SLOTS-1:0]  slot_kill,
    output wire [`GV_NUM_SLOTS-1:0]  busy,

    input  wire                      elem_valid,
    output wire                      elem_ready,
    input  wire [63:0]               elem_bits,
    input  wire [6:0]                elem_len,
    input  wire                      elem_raw,     // start code and NAL header, byte aligned
    input  wire                      elem_last,    // frame end marker, QP sum in the low bits
    input  wire [`GV_SLOT_W-1:0]     elem_slot,

    output wire                      byte_valid,
    input  wire                      byte_ready,
    output wire [12:0]               byte_data,    // slot (2), last, raw, header, byte

    output wire                      info_valid,
    input  wire                      info_ready,
    output wire [19:0]               info_qp_sum
);

    localparam ACC_W = 72;

    reg [ACC_W-1:0]       acc_reg;
    reg [6:0]             count_reg;
    reg [2:0]             raw_left_reg;
    reg [`GV_SLOT_W-1:0]  slot_reg;

    wire killed      = slot_kill[slot_reg] && (count_reg != 7'd0);
    wire elem_killed = slot_kill[elem_slot];

    // DRAIN ONE BYTE
    wire       drain     = (count_reg >= 7'd8) && byte_ready && !killed;
    wire [6:0] count_low = drain ? count_reg - 7'd8 : count_reg;
    wire [7:0] out_byte = low_byte(acc_reg >> (count_reg - 7'd8));

    // Takes the low byte of the shifted accumulator
    /* verilator lint_off UNUSEDSIGNAL */
    function [7:0] low_byte;
        input [ACC_W-1:0] value;
        begin
            low_byte = value[7:0];
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    // ACCEPT ONE ELEMENT
    wire take_marker = elem_valid && elem_last && !elem_killed && !killed &&
                       (count_reg == 7'd0) && byte_ready && info_ready;
    wire take_raw    = elem_valid && elem_raw && !elem_killed && !killed && (count_low == 7'd0);
    wire take_bits   = elem_valid && !elem_raw && !elem_last && !elem_killed && !killed &&
                       (count_low <= 7'd8);
    wire take_drop   = elem_valid && elem_killed;

    assign elem_ready = take_marker || take_raw || take_bits || take_drop;

    wire [63:0]      len_mask = (elem_len[6]) ? {64{1'b1}} : ((64'd1 << elem_len[5:0]) - 64'd1);
    wire [ACC_W-1:0] acc_low  = acc_reg;
    wire [ACC_W-1:0] acc_add  = (acc_low << elem_len) | {8'd0, elem_bits & len_mask};

    // OUTPUTS
    assign byte_valid  = (count_reg >= 7'd8 && !killed) || take_marker;
    assign byte_data   = take_marker ? {elem_slot, 1'b1, 1'b0, 1'b0, 8'd0}
                                     : {slot_reg, 1'b0, (raw_left_reg != 3'd0), (raw_left_reg == 3'd1), out_byte};
    assign info_valid  = take_marker;
    assign info_qp_sum = elem_bits[19:0];

    genvar s;
    generate
        for (s = 0; s < `GV_NUM_SLOTS; s = s + 1) begin : g_busy
            assign busy[s] = (count_reg != 7'd0) && (slot_reg == s);
        end
    endgenerate

    // ACCUMULATOR
    always @(posedge clk) begin
        if (!rst_n || killed) begin
            count_reg    <= 7'd0;
            raw_left_reg <= 3'd0;
        end else begin
            if (take_raw || take_bits) begin
                count_reg <= count_low + elem_len;
            end else begin
                count_reg <= count_low;
            end
            if (take_raw) begin
                raw_left_reg <= elem_len[5:3];
            end else if (drain && raw_left_reg != 3'd0) begin
                raw_left_reg <= raw_left_reg - 3'd1;
            end
        end
    end

    always @(posedge clk) begin
        if (take_raw || take_bits) begin
            acc_reg  <= acc_add;
            slot_reg <= elem_slot;
        end
    end

endmodule
