// Queue in flops that drops the entries of a killed frame slot where they stand
`include "gv_defs.vh"

module gv_fetch_q #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [`GV_NUM_SLOTS-1:0]     slot_kill,
    input  wire                         in_valid,
    output wire                         in_ready,
    input  wire [`GV_SLOT_W-1:0]        in_slot,
    input  wire [WIDTH-1:0]             in_data,
    output wire                         out_present,   // head entry, live or dropped
    output wire                         out_valid,
    input  wire                         out_ready,
    output wire [`GV_SLOT_W-1:0]        out_slot,
    output wire [WIDTH-1:0]             out_data,
    output reg  [`GV_NUM_SLOTS-1:0]     busy
);

    localparam NSLOT = `GV_NUM_SLOTS;

    integer i;

    reg [WIDTH-1:0]       data_reg [0:DEPTH-1];
    reg [`GV_SLOT_W-1:0]  slot_reg [0:DEPTH-1];
    reg [DEPTH-1:0]       live_reg;
    reg [PTR_W:0]         wr_reg;
    reg [PTR_W:0]         rd_reg;

    wire [PTR_W-1:0] wr_at = wr_reg[PTR_W-1:0];
    wire [PTR_W-1:0] rd_at = rd_reg[PTR_W-1:0];
    wire [PTR_W:0]   used  = wr_reg - rd_reg;
    wire             head  = (wr_reg != rd_reg);
    wire             dead  = !live_reg[rd_at] || slot_kill[slot_reg[rd_at]];
    wire             push  = in_valid && in_ready;

    // A dead head leaves without a transfer, one entry a cycle
    wire pop = head && (dead || out_ready);

    assign in_ready    = (used != DEPTH[PTR_W:0]);
    assign out_present = head;
    assign out_valid   = head && !dead;
    assign out_slot    = slot_reg[rd_at];
    assign out_data    = data_reg[rd_at];

    // POINTERS AND LIVE BITS
    always @(posedge clk) begin
        if (!rst_n) begin
            wr_reg   <= {(PTR_W+1){1'b0}};
            rd_reg   <= {(PTR_W+1){1'b0}};
            live_reg <= {DEPTH{1'b0}};
        end else begin
            for (i = 0; i < DEPTH; i = i + 1) begin
                if (slot_kill[slot_reg[i]]) begin
                    live_reg[i] <= 1'b0;
                end
            end
            if (pop) begin
                rd_reg          <= rd_reg + 1'b1;
                live_reg[rd_at] <= 1'b0;
            end
            if (push) begin
                wr_reg          <= wr_reg + 1'b1;
                live_reg[wr_at] <= !slot_kill[in_slot];
            end
        end
    end

    // STORAGE
    always @(posedge clk) begin
        if (push) begin
            data_reg[wr_at] <= in_data;
            slot_reg[wr_at] <= in_slot;
        end
    end

    // BUSY
    always @(*) begin
        busy = {NSLOT{1'b0}};
        for (i = 0; i < DEPTH; i = i + 1) begin
            if (live_reg[i]) begin
                busy[slot_reg[i]] = 1'b1;
            end
        end
    end

endmodule
