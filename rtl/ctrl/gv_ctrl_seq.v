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
    reg  [`GV_SLOT_W-1:0] order_mem [0:`GV_NUM_SLOTS-1];
    reg  [2:0]            wr_ptr_reg;
    reg  [2:0]            rd_ptr_reg;
    reg  [`GV_NUM_SLOTS-1:0] queued_reg;

    // POSITION IN THE HEAD FRAME
    reg  [`GV_MBX_W-1:0]  mb_x_reg;
    reg  [`GV_MBY_W-1:0]  mb_y_reg;
    reg  [`GV_MBN_W-1:0]  mb_n_reg;
    reg                   shown_reg;   // token presented and not yet taken

    wire                  have_frame = (wr_ptr_reg != rd_ptr_reg);
    wire [`GV_SLOT_W-1:0] head_slot  = order_mem[rd_ptr_reg[1:0]];
    wire [`GV_MBX_W-1:0]  wmb        = desc_flat[head_slot*`GV_D_W + `GV_D_WMB_LSB +: `GV_MBX_W];
    wire [`GV_MBN_W-1:0]  nmb        = desc_flat[head_slot*`GV_D_W + `GV_D_NMB_LSB +: `GV_MBN_W];
    wire                  head_kill  = slot_kill[head_slot];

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

    always @(posedge clk) begin
        if (!rst_n) begin
            wr_ptr_reg <= 3'd0;
            rd_ptr_reg <= 3'd0;
            queued_reg <= {`GV_NUM_SLOTS{1'b0}};
            mb_x_reg   <= {`GV_MBX_W{1'b0}};
            mb_y_reg   <= {`GV_MBY_W{1'b0}};
            mb_n_reg   <= {`GV_MBN_W{1'b0}};
            shown_reg  <= 1'b0;
        end else begin
            if (start) begin
                order_mem[wr_ptr_reg[1:0]] <= start_slot;
                wr_ptr_reg <= wr_ptr_reg + 3'd1;
            end

            shown_reg <= tok_valid && !tok_ready;

            if (frame_end) begin
                rd_ptr_reg <= rd_ptr_reg + 3'd1;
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

            queued_reg <= (queued_reg | ({{(`GV_NUM_SLOTS-1){1'b0}}, start} << start_slot)) &
                          ~({{(`GV_NUM_SLOTS-1){1'b0}}, frame_end} << head_slot);
        end
    end

endmodule
