// Cover points of aborts against the pipeline stage that holds the killed frame
`include "gv_defs.vh"

module gv_venc_top_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire [`GV_NUM_SLOTS-1:0]  slot_kill,
    input wire [`GV_NUM_SLOTS-1:0]  fetch_busy,
    input wire [`GV_NUM_SLOTS-1:0]  ime_busy,
    input wire [`GV_NUM_SLOTS-1:0]  fme_busy,
    input wire [`GV_NUM_SLOTS-1:0]  md_busy,
    input wire [`GV_NUM_SLOTS-1:0]  bsw_busy,
    input wire [`GV_NUM_SLOTS-1:0]  dbf_busy,
    input wire [`GV_NUM_SLOTS-1:0]  odma_busy
);

    default clocking cb @(posedge clk); endclocking
    default disable iff (!rst_n);

    reg [`GV_NUM_SLOTS-1:0] kill_prev_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            kill_prev_reg <= {`GV_NUM_SLOTS{1'b0}};
        end else begin
            kill_prev_reg <= slot_kill;
        end
    end

    wire [`GV_NUM_SLOTS-1:0] kill_start = slot_kill & ~kill_prev_reg;

    // ABORT PER STAGE
    c_abort_fetch: cover property (|(kill_start & fetch_busy));
    c_abort_ime:   cover property (|(kill_start & ime_busy));
    c_abort_fme:   cover property (|(kill_start & fme_busy));
    c_abort_md:    cover property (|(kill_start & md_busy));
    c_abort_bsw:   cover property (|(kill_start & bsw_busy));
    c_abort_dbf:   cover property (|(kill_start & dbf_busy));
    c_abort_odma:  cover property (|(kill_start & odma_busy));

endmodule

bind gv_venc_top gv_venc_top_chk u_gv_venc_top_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .slot_kill  (slot_kill),
    .fetch_busy (fetch_busy),
    .ime_busy   (ime_busy),
    .fme_busy   (fme_busy),
    .md_busy    (md_busy),
    .bsw_busy   (bsw_busy),
    .dbf_busy   (dbf_busy),
    .odma_busy  (odma_busy)
);
