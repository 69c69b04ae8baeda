// Checks bound into gv_rc and its macroblock QP unit
`include "gv_defs.vh"
module gv_rc_chk (
    input wire clk,
    input wire rst_n,
    input wire req_valid,
    input wire req_pend_reg,
    input wire upd_valid,
    input wire upd_pend_reg,
    input wire rsp_valid,
    input wire frame_start
);

    default clocking cb @(posedge clk); endclocking
    default disable iff (!rst_n);

    reg open_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            open_reg <= 1'b0;
        end else if (req_valid) begin
            open_reg <= 1'b1;
        end else if (rsp_valid) begin
            open_reg <= 1'b0;
        end
    end

    // One request and one update may wait, a second one would overwrite it
    a_req_room: assert property (req_valid |-> !req_pend_reg && !open_reg);
    a_upd_room: assert property (upd_valid |-> !upd_pend_reg);
    a_rsp_once: assert property (rsp_valid |-> open_reg);

    // The frame start of a dispatch records the request's parameters, so no request comes between
    reg record_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            record_reg <= 1'b0;
        end else if (rsp_valid) begin
            record_reg <= 1'b1;
        end else if (frame_start) begin
            record_reg <= 1'b0;
        end
    end

    a_req_recorded: assert property (req_valid |-> !record_reg);

endmodule

bind gv_rc gv_rc_chk u_gv_rc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (req_valid),
    .req_pend_reg (req_pend_reg),
    .upd_valid    (upd_valid),
    .upd_pend_reg (upd_pend_reg),
    .rsp_valid    (rsp_valid),
    .frame_start  (frame_start)
);

// Macroblock QP timing checks bound into gv_rc_mb
module gv_rc_mb_chk (
    input wire                                clk,
    input wire                                rst_n,
    input wire [`GV_NUM_SLOTS*`GV_D_W-1:0]    desc_flat,
    input wire [`GV_NUM_SLOTS-1:0]            slot_kill,
    input wire                                frame_start,
    input wire [`GV_SLOT_W-1:0]               frame_slot,
    input wire                                mb_bits_valid,
    input wire [`GV_SLOT_W-1:0]               mb_bits_slot,
    input wire [`GV_NUM_SLOTS*`GV_MBN_W-1:0]  index_flat,
    input wire [`GV_SLOT_W-1:0]               bits_slot_reg,
    input wire [1:0]                          state_reg,
    input wire                                start,
    input wire                                finish,
    input wire [`GV_SLOT_W-1:0]               eng_slot_reg,
    input wire [5:0]                          qp_result
);

    default clocking cb @(posedge clk); endclocking
    default disable iff (!rst_n);

    // NEXT QP FINAL PER SLOT
    reg [`GV_NUM_SLOTS-1:0] ready_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            ready_reg <= '0;
        end else begin
            for (int s = 0; s < `GV_NUM_SLOTS; s++) begin
                if (slot_kill[s]) begin
                    ready_reg[s] <= 1'b0;
                end else if (frame_start && frame_slot == s) begin
                    ready_reg[s] <= 1'b1;
                end else if (start && bits_slot_reg == s) begin
                    ready_reg[s] <= 1'b0;
                end else if (finish && eng_slot_reg == s) begin
                    ready_reg[s] <= 1'b1;
                end
            end
        end
    end

    wire [`GV_MBN_W-1:0] bits_index = index_flat[mb_bits_slot*`GV_MBN_W +: `GV_MBN_W];
    wire [`GV_MBN_W:0]   bits_next  = {1'b0, bits_index} + 1'b1;
    wire [`GV_MBN_W-1:0] bits_n     = desc_flat[mb_bits_slot*`GV_D_W + `GV_D_NMB_LSB +: `GV_MBN_W];
    wire [5:0]           qp_min     = desc_flat[eng_slot_reg*`GV_D_W + `GV_D_QP_MIN_LSB +: 6];
    wire [5:0]           qp_max     = desc_flat[eng_slot_reg*`GV_D_W + `GV_D_QP_MAX_LSB +: 6];

    // MD takes MB i + 1 at the earliest in the cycle after it reports MB i, and the QP of MB i + 1 moves to
    // rc_mb_qp in that cycle, so it must be final when MB i is reported
    a_qp_ready: assert property (mb_bits_valid && !slot_kill[mb_bits_slot] && (bits_next < {1'b0, bits_n}) |->
                                 ready_reg[mb_bits_slot]);

    // One computation at a time
    a_engine_free: assert property (start |-> state_reg == 2'd0);

    a_qp_bounds: assert property (finish && qp_min <= qp_max |-> qp_result >= qp_min && qp_result <= qp_max);

endmodule

bind gv_rc_mb gv_rc_mb_chk u_gv_rc_mb_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .desc_flat     (desc_flat),
    .slot_kill     (slot_kill),
    .frame_start   (frame_start),
    .frame_slot    (frame_slot),
    .mb_bits_valid (mb_bits_valid),
    .mb_bits_slot  (mb_bits_slot),
    .index_flat    ({index_reg[3], index_reg[2], index_reg[1], index_reg[0]}),
    .bits_slot_reg (bits_slot_reg),
    .state_reg     (state_reg),
    .start         (start),
    .finish        (finish),
    .eng_slot_reg  (eng_slot_reg),
    .qp_result     (qp_result)
);
