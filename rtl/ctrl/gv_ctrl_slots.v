// Frame slot table with unit reports, kills, drain and the choice of free and finished slots
`include "gv_defs.vh"

module gv_ctrl_slots #(
    parameter NUM_STREAMS = 16
) (
    input  wire                                 clk,
    input  wire                                 rst_n,

    // UNIT REPORTS
    input  wire                                 fetch_err_valid,
    input  wire [`GV_SLOT_W-1:0]                fetch_err_slot,
    input  wire                                 dbf_err_valid,
    input  wire [`GV_SLOT_W-1:0]                dbf_err_slot,
    input  wire                                 odma_err_valid,
    input  wire [`GV_SLOT_W-1:0]                odma_err_slot,
    input  wire                                 bsw_done_valid,
    input  wire [`GV_SLOT_W-1:0]                bsw_done_slot,
    input  wire [31:0]                          bsw_done_bits,
    input  wire [7:0]                           bsw_done_oversize,
    input  wire [19:0]                          bsw_done_qp_sum,
    input  wire                                 odma_done_valid,
    input  wire [`GV_SLOT_W-1:0]                odma_done_slot,
    input  wire [3:0]                           odma_done_status,
    input  wire [31:0]                          odma_done_bytes,
    input  wire [31:0]                          odma_done_offset,
    input  wire                                 dbf_done_valid,
    input  wire [`GV_SLOT_W-1:0]                dbf_done_slot,
    input  wire [3:0]                           dbf_done_status,
    input  wire                                 md_done_valid,
    input  wire [`GV_SLOT_W-1:0]                md_done_slot,
    input  wire [`GV_NUM_SLOTS-1:0]             slot_busy,
    input  wire [`GV_NUM_SLOTS-1:0]             seq_busy,
    input  wire [NUM_STREAMS-1:0]               stream_stopping,

    // DISPATCH
    output reg  [`GV_SLOT_W-1:0]                free_slot,
    output reg                                  free_found,
    input  wire                                 disp_write,
    input  wire [`GV_SLOT_W-1:0]                disp_slot,
    input  wire [`GV_STREAM_W-1:0]              disp_stream,
    input  wire [`GV_D_W-1:0]                   disp_desc,
    output wire [`GV_NUM_SLOTS-1:0]             slot_used,
    output wire [`GV_NUM_SLOTS-1:0]             slot_kill,
    output wire [`GV_NUM_SLOTS*`GV_D_W-1:0]     desc_flat,
    output wire [`GV_NUM_SLOTS*`GV_MBN_W-1:0]   slot_mbs,

    // COMPLETION
    output reg                                  cpl_found,
    output wire [19:0]                          cpl_pick_qp_sum,
    input  wire                                 cpl_start,
    input  wire                                 cpl_free,
    output wire [`GV_SLOT_W-1:0]                cpl_slot,
    output reg  [3:0]                           cpl_status,
    output wire [`GV_STREAM_W-1:0]              cpl_stream,
    output wire                                 cpl_intra,
    output wire [`GV_MBN_W-1:0]                 cpl_nmb,
    output wire [31:0]                          cpl_bits,
    output wire [31:0]                          cpl_bytes,
    output wire [31:0]                          cpl_offset,
    output wire [7:0]                           cpl_oversize
);

    localparam NS  = NUM_STREAMS;
    localparam NSL = `GV_NUM_SLOTS;
    localparam SW  = `GV_STREAM_W;
    localparam SIW = (NS > 1) ? $clog2(NS) : 1;
    localparam NSP = 1 << SIW;

    integer k;
    genvar  g;

    // SLOT STATE
    reg  [NSL-1:0]          slot_used_reg;
    reg  [SW-1:0]           slot_stream_reg [0:NSL-1];
    reg  [NSL-1:0]          slot_kill_reg;
    reg  [NSL-1:0]          slot_err_reg;
    reg  [NSL-1:0]          got_bsw_reg;
    reg  [NSL-1:0]          got_odma_reg;
    reg  [NSL-1:0]          got_dbf_reg;
    reg  [31:0]             bsw_bits_reg  [0:NSL-1];
    reg  [7:0]              oversize_reg  [0:NSL-1];
    reg  [19:0]             qp_sum_reg    [0:NSL-1];
    reg  [3:0]              odma_stat_reg [0:NSL-1];
    reg  [31:0]             bytes_reg     [0:NSL-1];
    reg  [31:0]             offset_reg    [0:NSL-1];
    reg  [1:0]              drain_reg     [0:NSL-1];
    reg  [`GV_MBN_W-1:0]    mbs_reg       [0:NSL-1];
    reg  [`GV_D_W-1:0]      desc_reg      [0:NSL-1];
    reg  [`GV_SLOT_W-1:0]   cpl_slot_reg;
    wire [SIW-1:0]          slot_sidx     [0:NSL-1];

    generate
        for (g = 0; g < NSL; g = g + 1) begin : g_flat
            assign desc_flat[g*`GV_D_W +: `GV_D_W]     = desc_reg[g];
            assign slot_mbs[g*`GV_MBN_W +: `GV_MBN_W] = mbs_reg[g];
            assign slot_sidx[g]                        = slot_stream_reg[g][SIW-1:0];
        end
    endgenerate

    assign slot_used = slot_used_reg;
    assign slot_kill = slot_kill_reg & slot_used_reg;

    // STOP FLAGS BY SLOT
    // The flags are padded to NSP entries with repeats of the first ones, so that the stream index of a
    // slot never passes the end in a build whose stream count is not a power of two.
    wire [NSP-1:0] stopping_pad;

    generate
        for (g = 0; g < NSP; g = g + 1) begin : g_pad
            assign stopping_pad[g] = stream_stopping[g % NS];
        end
    endgenerate

    // FREE AND FINISHED SLOTS
    reg [NSL-1:0]         slot_ready;
    reg [`GV_SLOT_W-1:0]  cpl_pick;
    reg [`GV_SLOT_W-1:0]  cpl_next;

    always @(*) begin
        for (k = 0; k < NSL; k = k + 1) begin
            slot_ready[k] = slot_used_reg[k] &&
                            (slot_kill_reg[k] ? (drain_reg[k] == 2'd2) :
                                                (got_bsw_reg[k] && got_odma_reg[k] && got_dbf_reg[k]));
        end
    end

    // Finished slots are taken in turn, starting after the slot completed last. Taken lowest first, a
    // slot refilled and finished again within one turn of the engine could keep a higher one waiting.
    always @(*) begin
        free_slot  = {`GV_SLOT_W{1'b0}};
        free_found = 1'b0;
        cpl_pick   = {`GV_SLOT_W{1'b0}};
        cpl_next   = {`GV_SLOT_W{1'b0}};
        cpl_found  = 1'b0;
        for (k = NSL - 1; k >= 0; k = k - 1) begin
            if (!slot_used_reg[k]) begin
                free_slot  = k[`GV_SLOT_W-1:0];
                free_found = 1'b1;
            end
        end
        for (k = NSL; k >= 1; k = k - 1) begin
            cpl_next = cpl_slot_reg + k[`GV_SLOT_W-1:0];
            if (slot_ready[cpl_next]) begin
                cpl_pick  = cpl_next;
                cpl_found = 1'b1;
            end
        end
    end

    assign cpl_pick_qp_sum = qp_sum_reg[cpl_pick];

    // SLOT BEING COMPLETED
    always @(posedge clk) begin
        if (!rst_n) begin
            cpl_slot_reg <= {`GV_SLOT_W{1'b0}};
        end else if (cpl_start) begin
            cpl_slot_reg <= cpl_pick;
        end
    end

    assign cpl_slot     = cpl_slot_reg;
    assign cpl_stream   = slot_stream_reg[cpl_slot_reg];
    assign cpl_intra    = !desc_reg[cpl_slot_reg][`GV_D_PFRAME];
    assign cpl_nmb      = desc_reg[cpl_slot_reg][`GV_D_NMB_LSB +: `GV_MBN_W];
    assign cpl_bits     = bsw_bits_reg[cpl_slot_reg];
    assign cpl_bytes    = bytes_reg[cpl_slot_reg];
    assign cpl_offset   = offset_reg[cpl_slot_reg];
    assign cpl_oversize = oversize_reg[cpl_slot_reg];

    // Status, bus error first
    always @(*) begin
        if (slot_kill_reg[cpl_slot_reg]) begin
            cpl_status = slot_err_reg[cpl_slot_reg] ? `GV_ST_BUS_ERROR : `GV_ST_ABORTED;
        end else if (odma_stat_reg[cpl_slot_reg] == `GV_ST_OVERFLOW) begin
            cpl_status = `GV_ST_OVERFLOW;
        end else begin
            cpl_status = `GV_ST_DONE;
        end
    end

    // SLOT TRACKING
    always @(posedge clk) begin
        if (!rst_n) begin
            slot_used_reg <= {NSL{1'b0}};
            slot_kill_reg <= {NSL{1'b0}};
            slot_err_reg  <= {NSL{1'b0}};
            got_bsw_reg   <= {NSL{1'b0}};
            got_odma_reg  <= {NSL{1'b0}};
            got_dbf_reg   <= {NSL{1'b0}};
            for (k = 0; k < NSL; k = k + 1) begin
                slot_stream_reg[k] <= {SW{1'b0}};
                drain_reg[k]       <= 2'd0;
                mbs_reg[k]         <= {`GV_MBN_W{1'b0}};
                desc_reg[k]        <= {`GV_D_W{1'b0}};
                odma_stat_reg[k]   <= 4'd0;
            end
        end else begin
            for (k = 0; k < NSL; k = k + 1) begin
                // reports of live slots
                if (bsw_done_valid && (bsw_done_slot == k[`GV_SLOT_W-1:0]) && slot_used_reg[k] && !slot_kill_reg[k]) begin
                    got_bsw_reg[k]  <= 1'b1;
                    bsw_bits_reg[k] <= bsw_done_bits;
                    oversize_reg[k] <= bsw_done_oversize;
                    qp_sum_reg[k]   <= bsw_done_qp_sum;
                end
                if (odma_done_valid && (odma_done_slot == k[`GV_SLOT_W-1:0]) && slot_used_reg[k] && !slot_kill_reg[k]) begin
                    got_odma_reg[k]  <= 1'b1;
                    odma_stat_reg[k] <= odma_done_status;
                    bytes_reg[k]     <= odma_done_bytes;
                    offset_reg[k]    <= odma_done_offset;
                end
                if (dbf_done_valid && (dbf_done_slot == k[`GV_SLOT_W-1:0]) && slot_used_reg[k] && !slot_kill_reg[k]) begin
                    got_dbf_reg[k] <= 1'b1;
                end

                // kill on bus error or stream stop
                // An error response marks the slot also when it is already killed, so that
                // the record of a frame drained by an abort or reset still reads BUS_ERROR.
                if (slot_used_reg[k] &&
                    ((fetch_err_valid && (fetch_err_slot == k[`GV_SLOT_W-1:0])) ||
                     (dbf_err_valid && (dbf_err_slot == k[`GV_SLOT_W-1:0])) ||
                     (odma_err_valid && (odma_err_slot == k[`GV_SLOT_W-1:0])) ||
                     (odma_done_valid && (odma_done_slot == k[`GV_SLOT_W-1:0]) && (odma_done_status == `GV_ST_BUS_ERROR)) ||
                     (dbf_done_valid && (dbf_done_slot == k[`GV_SLOT_W-1:0]) && (dbf_done_status == `GV_ST_BUS_ERROR)))) begin
                    slot_kill_reg[k] <= 1'b1;
                    slot_err_reg[k]  <= 1'b1;
                end
                if (slot_used_reg[k] && stopping_pad[slot_sidx[k]]) begin
                    slot_kill_reg[k] <= 1'b1;
                end

                // drain count of killed slots
                if (!slot_kill_reg[k] || slot_busy[k] || seq_busy[k]) begin
                    drain_reg[k] <= 2'd0;
                end else if (drain_reg[k] != 2'd2) begin
                    drain_reg[k] <= drain_reg[k] + 2'd1;
                end

                // MD progress
                if (md_done_valid && (md_done_slot == k[`GV_SLOT_W-1:0])) begin
                    mbs_reg[k] <= mbs_reg[k] + 1'b1;
                end
            end

            // dispatch into a free slot
            if (disp_write) begin
                slot_used_reg[disp_slot]   <= 1'b1;
                slot_kill_reg[disp_slot]   <= 1'b0;
                slot_err_reg[disp_slot]    <= 1'b0;
                got_bsw_reg[disp_slot]     <= 1'b0;
                got_odma_reg[disp_slot]    <= 1'b0;
                got_dbf_reg[disp_slot]     <= 1'b0;
                slot_stream_reg[disp_slot] <= disp_stream;
                drain_reg[disp_slot]       <= 2'd0;
                mbs_reg[disp_slot]         <= {`GV_MBN_W{1'b0}};
                desc_reg[disp_slot]        <= disp_desc;
            end

            // completion frees the slot
            if (cpl_free) begin
                slot_used_reg[cpl_slot_reg] <= 1'b0;
                slot_kill_reg[cpl_slot_reg] <= 1'b0;
                slot_err_reg[cpl_slot_reg]  <= 1'b0;
                got_bsw_reg[cpl_slot_reg]   <= 1'b0;
                got_odma_reg[cpl_slot_reg]  <= 1'b0;
                got_dbf_reg[cpl_slot_reg]   <= 1'b0;
            end
        end
    end

endmodule
