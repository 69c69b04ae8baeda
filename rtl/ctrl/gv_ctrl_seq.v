// Macroblock token sequencer over the dispatched frames in dispatch order
`include "gv_defs.vh"

module gv_ctrl_seq (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                start,
    input  wire [`GV_SLOT_W-1:0]               start_slot,
    input  wire [`GV_NUM_SLOTS*`GV_D_W-1:0]    desc_flat,
    input  wire [`GV_NUM_SLOTS-1:0]            slot_kill,
    output wire [`GV_NUM_SLOTS-1:0]            busy,
    output wire                                tok_valid,
    input  wire                                tok_ready,
    output wire [`GV_TOK_W-1:0]                tok_data
);

    // ORDER OF FRAMES
    // Dispatch order is kept as an age matrix rather than a queue of slots, so
    // that a killed frame behind the head leaves the order at once and never
    // waits for the frames ahead of it.
    localparam NSL = `GV_NUM_SLOTS;

    reg  [NSL-1:0]        queued_reg;
    reg  [NSL*NSL-1:0]    older_reg;   // bit i*NSL+j: slot i was started before slot j

    // POSITION IN THE HEAD FRAME
    reg  [`GV_MBX_W-1:0]  mb_x_reg;
    reg  [`GV_MBY_W-1:0]  mb_y_reg;
    reg  [`GV_MBN_W-1:0]  mb_n_reg;
    reg                   shown_reg;   // token presented and not yet taken

    reg  [`GV_SLOT_W-1:0] head_slot;
    reg                   ahead;
    integer i;
    integer j;

    // HEAD FRAME
    always @(*) begin
        head_slot = {`GV_SLOT_W{1'b0}};
        for (i = 0; i < NSL; i = i + 1) begin
            ahead = 1'b0;
            for (j = 0; j < NSL; j = j + 1) begin
                if (queued_reg[j] && older_reg[j*NSL+i]) begin
                    ahead = 1'b1;
                end
            end
            if (queued_reg[i] && !ahead) begin
                head_slot = i[`GV_SLOT_W-1:0];
            end
        end
    end

    wire                  have_frame = |queued_reg;
    wire [`GV_MBX_W-1:0]  wmb        = desc_flat[head_slot*`GV_D_W + `GV_D_WMB_LSB +: `GV_MBX_W];
    wire [`GV_MBN_W-1:0]  nmb        = desc_flat[head_slot*`GV_D_W + `GV_D_NMB_LSB +: `GV_MBN_W];
    wire                  head_kill  = slot_kill[head_slot];
    wire [NSL-1:0]        head_bit   = {{(NSL-1){1'b0}}, 1'b1} << head_slot;
    wire [NSL-1:0]        start_bit  = {{(NSL-1){1'b0}}, start} << start_slot;

    wire row_first = (mb_x_reg == {`GV_MBX_W{1'b0}});
    wire row_last  = (mb_x_reg == wmb - 1'b1);
    wire frm_first = (mb_n_reg == {`GV_MBN_W{1'b0}});
    wire frm_last  = (mb_n_reg == nmb - 1'b1);

    assign tok_valid = have_frame && (shown_reg || !head_kill);
    assign busy      = queued_reg;

    assign tok_data = {frm_last, frm_first, row_last, row_first, mb_n_reg, mb_y_reg, mb_x_reg, head_slot};

    wire take     = tok_valid && tok_ready;
    wire drop     = have_frame && !shown_reg && head_kill;
    wire frame_end = (take && (frm_last || head_kill)) || drop;

    // every killed frame but the head leaves the order
    wire [NSL-1:0] strike = slot_kill & queued_reg & ~head_bit;

    always @(posedge clk) begin
        if (!rst_n) begin
            queued_reg <= {NSL{1'b0}};
            older_reg  <= {(NSL*NSL){1'b0}};
            mb_x_reg   <= {`GV_MBX_W{1'b0}};
            mb_y_reg   <= {`GV_MBY_W{1'b0}};
            mb_n_reg   <= {`GV_MBN_W{1'b0}};
            shown_reg  <= 1'b0;
        end else begin
            // a started frame is younger than every queued one
            for (i = 0; i < NSL; i = i + 1) begin
                for (j = 0; j < NSL; j = j + 1) begin
                    if (start_bit[j]) begin
                        older_reg[i*NSL+j] <= queued_reg[i];
                    end
                    if (start_bit[i]) begin
                        older_reg[i*NSL+j] <= 1'b0;
                    end
                end
            end

            shown_reg <= tok_valid && !tok_ready;

            if (frame_end) begin
                mb_x_reg   <= {`GV_MBX_W{1'b0}};
                mb_y_reg   <= {`GV_MBY_W{1'b0}};
                mb_n_reg   <= {`GV_MBN_W{1'b0}};
            end else if (take) begin
                mb_n_reg <= mb_n_reg + 1'b1;
                if (row_last) begin
                    mb_x_reg <= {`GV_MBX_W{1'b0}};
                    mb_y_reg <= mb_y_reg + 1'b1;
                end else begin
                    mb_x_reg <= mb_x_reg + 1'b1;
                end
            end

            queued_reg <= (queued_reg | start_bit) & ~(frame_end ? head_bit : {NSL{1'b0}}) & ~strike;
        end
    end

endmodule
