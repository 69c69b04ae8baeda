// Reference writeback of the deblocking filter: group staging, write bursts and frame completion
`include "gv_defs.vh"

module gv_dbf_wb (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [`GV_NUM_SLOTS*`GV_D_W-1:0]  desc_flat,
    input  wire [`GV_NUM_SLOTS-1:0]          slot_kill,
    output wire [`GV_NUM_SLOTS-1:0]          busy,

    // staging writes
    input  wire                              stage_wr_en,
    input  wire [7:0]                        stage_wr_addr,
    input  wire [127:0]                      stage_wr_data,
    output wire [1:0]                        half_busy,

    // finished groups
    input  wire                              grp_valid,
    output wire                              grp_ready,
    input  wire [`GV_SLOT_W-1:0]             grp_slot,
    input  wire [`GV_MBY_W-1:0]              grp_y,
    input  wire [4:0]                        grp_index,
    input  wire [2:0]                        grp_count,
    input  wire                              grp_above,
    input  wire                              grp_last_row,
    input  wire                              grp_frame_last,

    // write client
    output reg                               m_awvalid,
    input  wire                              m_awready,
    input  wire                              m_awgrant,
    output reg  [`GV_ADDR_W-1:0]             m_awaddr,
    output wire [7:0]                        m_awlen,
    output wire                              m_wvalid,
    input  wire                              m_wready,
    output wire [127:0]                      m_wdata,
    output wire [15:0]                       m_wstrb,
    output wire                              m_wlast,
    input  wire                              m_bvalid,
    output wire                              m_bready,
    input  wire [1:0]                        m_bresp,

    output reg                               err_valid,
    output reg  [`GV_SLOT_W-1:0]             err_slot,
    output reg                               done_valid,
    output reg  [`GV_SLOT_W-1:0]             done_slot,
    output reg  [3:0]                        done_status
);

    localparam NSLOT    = `GV_NUM_SLOTS;
    localparam GRP_W    = 2 + 7 + 5 + 3 + 3;
    localparam NLINES   = 28;
    localparam MAX_B    = 16;

    integer i;

    // GROUP QUEUE
    wire             q_valid;
    wire [GRP_W-1:0] q_data;
    reg              q_pop;
    reg  [1:0]       half_set;
    reg  [1:0]       half_clr;
    reg  [1:0]       half_busy_reg;

    gv_fifo #(
        .WIDTH (GRP_W),
        .DEPTH (2)
    ) u_groups (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (1'b0),
        .in_valid  (grp_valid),
        .in_ready  (grp_ready),
        .in_data   ({grp_slot, grp_y, grp_index, grp_count, grp_above, grp_last_row, grp_frame_last}),
        .out_valid (q_valid),
        .out_ready (q_pop),
        .out_data  (q_data),
        /* verilator lint_off PINCONNECTEMPTY */
        // occupancy is not needed for a two-entry queue
        .count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    wire [`GV_SLOT_W-1:0] g_slot       = q_data[GRP_W-1 -: 2];
    wire [`GV_MBY_W-1:0]  g_y          = q_data[GRP_W-3 -: 7];
    wire [4:0]            g_index      = q_data[GRP_W-10 -: 5];
    wire [2:0]            g_count      = q_data[5:3];
    wire                  g_above      = q_data[2];
    wire                  g_last_row   = q_data[1];
    wire                  g_frame_last = q_data[0];
    wire                  g_killed     = slot_kill[g_slot];
    // only the reconstruction addresses and stride are used
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`GV_D_W-1:0]    g_desc       = desc_flat[g_slot*`GV_D_W +: `GV_D_W];
    /* verilator lint_on UNUSEDSIGNAL */

    always @(*) begin
        half_set = 2'b00;
        if (grp_valid && grp_ready) begin
            half_set[grp_index[0]] = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            half_busy_reg <= 2'b00;
        end else begin
            half_busy_reg <= (half_busy_reg | half_set) & ~half_clr;
        end
    end

    assign half_busy = half_busy_reg;

    // LINE WALK
    localparam S_IDLE = 2'd0;
    localparam S_AW   = 2'd1;
    localparam S_W    = 2'd2;
    localparam S_NEXT = 2'd3;

    reg [1:0]  state_reg;
    reg [4:0]  line_reg;
    reg [2:0]  beat_reg;          // beats read from staging
    reg [2:0]  sent_reg;          // beats accepted on W
    reg        frame_end_reg;

    // lines of a group: luma 0..15, chroma 16..23, luma rows 13..15 above 24..26, chroma row 7 above 27
    function line_used;
        input [4:0] line;
        input       above;
        input       last_row;
        begin
            if (line < 5'd16) begin
                line_used = last_row || (line < 5'd13);
            end else if (line < 5'd24) begin
                line_used = last_row || (line < 5'd23);
            end else begin
                line_used = above;
            end
        end
    endfunction

    wire [10:0] luma_row = (line_reg < 5'd16) ? {g_y, 4'd0} + {7'd0, line_reg[3:0]}
                                              : {g_y, 4'd0} - 11'd3 + {9'd0, line_reg[1:0]};
    wire [10:0] cr_row   = (line_reg < 5'd24) ? {1'b0, g_y, 3'd0} + {8'd0, line_reg[2:0]}
                                              : {1'b0, g_y, 3'd0} - 11'd1;
    wire        is_chroma = (line_reg >= 5'd16 && line_reg < 5'd24) || line_reg == 5'd27;
    wire [10:0] pic_row   = is_chroma ? cr_row : luma_row;
    wire [`GV_ADDR_W-1:0] plane = is_chroma ? g_desc[`GV_D_REC_UV_LSB +: `GV_ADDR_W]
                                            : g_desc[`GV_D_REC_Y_LSB +: `GV_ADDR_W];
    wire [15:0] stride    = g_desc[`GV_D_REC_STR_LSB +: 16];
    wire        cur_used  = line_used(line_reg, g_above, g_last_row);

    reg [26:0]            row_offset_reg;
    reg [`GV_ADDR_W-1:0]  plane_reg;
    reg                   addr_ready_reg;

    // W PREFETCH FROM STAGING
    // Beats are read once the address is granted, when it can no longer be taken back, and go out
    // without waiting for AWREADY.
    wire         wq_in_ready;
    wire         wq_valid;
    wire [144:0] wq_data;
    wire [2:0]   wq_count;
    reg          rd_pending_reg;
    reg  [1:0]   rd_beat_reg;
    wire [127:0] stage_rd_data;
    wire         rd_issue = (state_reg == S_W) && (beat_reg < 3'd4) && wq_in_ready
                            && ({1'b0, wq_count} + {2'd0, rd_pending_reg} < 4'd3);

    gv_ram_1r1w #(
        .WIDTH (128),
        .DEPTH (256)
    ) u_stage (
        .clk     (clk),
        .wr_en   (stage_wr_en),
        .wr_addr (stage_wr_addr),
        .wr_data (stage_wr_data),
        .rd_en   (rd_issue),
        .rd_addr ({g_index[0], line_reg, beat_reg[1:0]}),
        .rd_data (stage_rd_data)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            rd_pending_reg <= 1'b0;
        end else begin
            rd_pending_reg <= rd_issue;
        end
    end

    always @(posedge clk) begin
        rd_beat_reg <= beat_reg[1:0];
    end

    // beats past the picture's right edge carry no strobes
    wire [15:0] rd_strb = ({1'b0, rd_beat_reg} < g_count) ? 16'hFFFF : 16'h0000;

    gv_fifo #(
        .WIDTH (145),
        .DEPTH (4)
    ) u_wq (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (1'b0),
        .in_valid  (rd_pending_reg),
        .in_ready  (wq_in_ready),
        .in_data   ({rd_beat_reg == 2'd3, rd_strb, stage_rd_data}),
        .out_valid (wq_valid),
        .out_ready (m_wready),
        .out_data  (wq_data),
        .count     (wq_count)
    );

    assign m_wvalid = wq_valid;
    assign m_wdata  = wq_data[127:0];
    assign m_wstrb  = wq_data[143:128];
    assign m_wlast  = wq_data[144];
    assign m_awlen  = 8'd3;

    wire w_fire = wq_valid && m_wready;

    // B ATTRIBUTION
    reg  [4:0]           b_out_reg [0:NSLOT-1];
    reg  [4:0]           b_total_reg;
    wire                 bq_valid;
    wire                 bq_in_ready;
    wire [1:0]           bq_slot;
    wire                 aw_fire = m_awvalid && m_awready;

    gv_fifo #(
        .WIDTH (2),
        .DEPTH (MAX_B)
    ) u_bq (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (1'b0),
        .in_valid  (aw_fire),
        .in_ready  (bq_in_ready),
        .in_data   (g_slot),
        .out_valid (bq_valid),
        .out_ready (m_bvalid),
        .out_data  (bq_slot),
        /* verilator lint_off PINCONNECTEMPTY */
        // the outstanding count is kept per slot instead
        .count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign m_bready = 1'b1;

    // ERROR REPORT
    // Every error response is reported, also for a killed slot, so that an abort
    // draining the frame cannot hide it.
    wire b_error = m_bvalid && bq_valid && (m_bresp >= 2'b10);

    always @(posedge clk) begin
        if (!rst_n) begin
            err_valid <= 1'b0;
            err_slot  <= {`GV_SLOT_W{1'b0}};
        end else begin
            err_valid <= b_error;
            if (b_error) begin
                err_slot <= bq_slot;
            end
        end
    end

    // WALK STATE
    always @(*) begin
        q_pop    = 1'b0;
        half_clr = 2'b00;
        if (state_reg == S_NEXT && (line_reg == NLINES - 1 || (g_killed && sent_reg == 3'd0))) begin
            q_pop                = 1'b1;
            half_clr[g_index[0]] = 1'b1;
        end
        if (state_reg == S_IDLE && q_valid && g_killed) begin
            q_pop                = 1'b1;
            half_clr[g_index[0]] = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg      <= S_IDLE;
            line_reg       <= 5'd0;
            beat_reg       <= 3'd0;
            sent_reg       <= 3'd0;
            m_awvalid      <= 1'b0;
            addr_ready_reg <= 1'b0;
            frame_end_reg  <= 1'b0;
        end else begin
            frame_end_reg <= 1'b0;
            case (state_reg)
                S_IDLE: begin
                    line_reg       <= 5'd0;
                    addr_ready_reg <= 1'b0;
                    if (q_valid && !g_killed) begin
                        state_reg <= S_AW;
                    end
                end
                S_AW: begin
                    if (g_killed && !(m_awvalid && m_awgrant)) begin
                        m_awvalid <= 1'b0;
                        state_reg <= S_NEXT;
                    end else if (!cur_used && !m_awvalid) begin
                        state_reg <= S_NEXT;
                    end else if (!addr_ready_reg) begin
                        addr_ready_reg <= 1'b1;
                    end else if (!m_awvalid && bq_in_ready) begin
                        m_awvalid <= 1'b1;
                    end else if (m_awvalid && m_awgrant) begin
                        if (m_awready) begin
                            m_awvalid <= 1'b0;
                        end
                        beat_reg  <= 3'd0;
                        sent_reg  <= 3'd0;
                        state_reg <= S_W;
                    end
                end
                S_W: begin
                    if (m_awready) begin
                        m_awvalid <= 1'b0;
                    end
                    if (rd_issue) begin
                        beat_reg <= beat_reg + 3'd1;
                    end
                    if (w_fire) begin
                        sent_reg <= sent_reg + 3'd1;
                    end
                    if ((sent_reg == 3'd4 || (w_fire && sent_reg == 3'd3)) && (!m_awvalid || m_awready)) begin
                        sent_reg  <= 3'd0;
                        state_reg <= S_NEXT;
                    end
                end
                default: begin
                    addr_ready_reg <= 1'b0;
                    if (line_reg == NLINES - 1 || g_killed) begin
                        state_reg     <= S_IDLE;
                        frame_end_reg <= g_frame_last && !g_killed;
                    end else begin
                        line_reg  <= line_reg + 5'd1;
                        state_reg <= S_AW;
                    end
                end
            endcase
        end
    end

    // address in two steps so the row multiply has a cycle of its own
    always @(posedge clk) begin
        row_offset_reg <= pic_row * stride;
        plane_reg      <= plane + {{(`GV_ADDR_W-11){1'b0}}, g_index, 6'd0};
        if (state_reg == S_AW && addr_ready_reg && !m_awvalid) begin
            m_awaddr <= plane_reg + {{(`GV_ADDR_W-27){1'b0}}, row_offset_reg};
        end
    end

    // FRAME COMPLETION
    reg [NSLOT-1:0]      end_seen_reg;
    reg [NSLOT-1:0]      err_reg;
    reg [`GV_SLOT_W-1:0] end_slot_reg;
    reg [NSLOT-1:0]      ready_to_report;
    reg                  report;
    reg [`GV_SLOT_W-1:0] report_slot;

    always @(posedge clk) begin
        if (frame_end_reg == 1'b0) begin
            end_slot_reg <= g_slot;
        end
    end

    // one report per cycle, lowest slot first
    always @(*) begin
        report      = 1'b0;
        report_slot = {`GV_SLOT_W{1'b0}};
        for (i = NSLOT - 1; i >= 0; i = i - 1) begin
            ready_to_report[i] = end_seen_reg[i] && (b_out_reg[i] == 5'd0) && !slot_kill[i];
            if (ready_to_report[i]) begin
                report      = 1'b1;
                report_slot = i[`GV_SLOT_W-1:0];
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            b_total_reg  <= 5'd0;
            end_seen_reg <= {NSLOT{1'b0}};
            err_reg      <= {NSLOT{1'b0}};
            done_valid   <= 1'b0;
            done_slot    <= {`GV_SLOT_W{1'b0}};
            done_status  <= `GV_ST_DONE;
            for (i = 0; i < NSLOT; i = i + 1) begin
                b_out_reg[i] <= 5'd0;
            end
        end else begin
            b_total_reg <= b_total_reg + {4'd0, aw_fire} - {4'd0, m_bvalid && bq_valid};
            done_valid  <= report;
            done_slot   <= report_slot;
            done_status <= err_reg[report_slot] ? `GV_ST_BUS_ERROR : `GV_ST_DONE;
            for (i = 0; i < NSLOT; i = i + 1) begin
                b_out_reg[i] <= b_out_reg[i]
                                + {4'd0, aw_fire && g_slot == i[1:0]}
                                - {4'd0, m_bvalid && bq_valid && bq_slot == i[1:0]};
                if (b_error && bq_slot == i[1:0]) begin
                    err_reg[i] <= 1'b1;
                end
                if (frame_end_reg && end_slot_reg == i[1:0]) begin
                    end_seen_reg[i] <= 1'b1;
                end
                if (slot_kill[i] || (report && report_slot == i[1:0])) begin
                    end_seen_reg[i] <= 1'b0;
                    err_reg[i]      <= 1'b0;
                end
            end
        end
    end

    // BUSY
    genvar gs;
    generate
        for (gs = 0; gs < NSLOT; gs = gs + 1) begin : g_busy
            assign busy[gs] = (b_out_reg[gs] != 5'd0) || end_seen_reg[gs]
                              || (frame_end_reg && end_slot_reg == gs)
                              || (q_valid && g_slot == gs);
        end
    endgenerate

endmodule
