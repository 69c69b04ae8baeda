// AXI read master of the fetch unit: source and window burst engines, tags and response routing
`include "gv_defs.vh"

module gv_fetch_rd #(
    parameter INTER_ENABLE = 1
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [`GV_NUM_SLOTS*`GV_D_W-1:0]    desc_flat,
    input  wire [`GV_NUM_SLOTS-1:0]            slot_kill,
    output wire [`GV_NUM_SLOTS-1:0]            busy,
    output reg                                 err_valid,
    output reg  [`GV_SLOT_W-1:0]               err_slot,
    input  wire [`GV_NUM_SLOTS-1:0]            err_clear,

    // source group requests
    input  wire                                src_req_valid,
    output wire                                src_req_ready,
    input  wire [`GV_SLOT_W-1:0]               src_req_slot,
    input  wire [`GV_MBY_W-1:0]                src_req_y,
    input  wire [4:0]                          src_req_group,
    input  wire [`GV_SRC_SLOT_W-1:0]           src_req_base,
    input  wire [2:0]                          src_req_count,

    // window group requests
    input  wire                                win_req_valid,
    output wire                                win_req_ready,
    input  wire [`GV_SLOT_W-1:0]               win_req_slot,
    input  wire [`GV_MBY_W-1:0]                win_req_y,
    input  wire [4:0]                          win_req_group,
    input  wire [2:0]                          win_req_count,
    input  wire [7:0]                          win_req_seq,
    input  wire [7:0]                          win_oldest_seq,
    output wire [3:0]                          win_group_ready,
    output wire [31:0]                         win_group_seq,

    // buffer writes
    output reg                                 src_wr_en,
    output reg  [7:0]                          src_wr_addr,
    output reg  [127:0]                        src_wr_data,
    output reg                                 win_wr_en,
    output reg  [3:0]                          win_wr_bank,
    output reg  [6:0]                          win_wr_row,
    output reg  [127:0]                        win_wr_data,

    // axi read channels
    output wire                                m_axi_arvalid,
    input  wire                                m_axi_arready,
    output wire [`GV_AXI_ID_W-1:0]             m_axi_arid,
    output wire [`GV_ADDR_W-1:0]               m_axi_araddr,
    output wire [7:0]                          m_axi_arlen,
    output wire [2:0]                          m_axi_arsize,
    output wire [1:0]                          m_axi_arburst,
    input  wire                                m_axi_rvalid,
    output wire                                m_axi_rready,
    input  wire [`GV_AXI_ID_W-1:0]             m_axi_rid,
    input  wire [`GV_AXI_DATA_W-1:0]           m_axi_rdata,
    input  wire [1:0]                          m_axi_rresp,
    input  wire                                m_axi_rlast
);

    localparam NSLOT        = `GV_NUM_SLOTS;
    localparam SRC_ROWS     = 24;
    localparam WIN_ROWS     = 84;
    localparam WIN_LUMA     = 56;
    localparam MAX_OUTSTAND = 16;
    localparam SRC_TAG_W    = 2 + 3 + 5 + 5 + 2;  // slot, base, row, group, beats-1
    localparam WIN_TAG_W    = 2 + 2 + 7;          // slot, ring entry, row

    integer i;

    // DESCRIPTOR FIELDS

    // SOURCE ENGINE
    reg                      src_act_reg;
    reg [`GV_SLOT_W-1:0]     src_slot_reg;
    reg [`GV_MBY_W-1:0]      src_y_reg;
    reg [4:0]                src_group_reg;
    reg [`GV_SRC_SLOT_W-1:0] src_base_reg;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [2:0]                src_count_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [4:0]                src_row_reg;

    // group counts are 1..4 and a few descriptor fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`GV_D_W-1:0] src_desc     = desc_flat[src_slot_reg*`GV_D_W +: `GV_D_W];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [10:0]        src_height   = src_desc[`GV_D_HEIGHT_LSB +: 11];
    wire               src_chroma   = (src_row_reg >= 5'd16);
    wire [3:0]         src_row_idx  = src_row_reg[3:0];
    wire [10:0]        src_luma_row = {src_y_reg, 4'd0} + {7'd0, src_row_idx};
    wire [10:0]        src_cr_row   = {1'b0, src_y_reg, 3'd0} + {7'd0, src_row_idx};
    wire [10:0]        src_luma_max = src_height - 11'd1;
    wire [10:0]        src_cr_max   = {1'b0, src_height[10:1]} - 11'd1;
    wire [10:0]        src_pic_row  = src_chroma ? ((src_cr_row > src_cr_max) ? src_cr_max : src_cr_row)
                                                 : ((src_luma_row > src_luma_max) ? src_luma_max : src_luma_row);
    wire [`GV_ADDR_W-1:0] src_plane = src_chroma ? src_desc[`GV_D_SRC_UV_LSB +: `GV_ADDR_W]
                                                 : src_desc[`GV_D_SRC_Y_LSB +: `GV_ADDR_W];

    reg                      src_a_valid_reg;
    reg [`GV_ADDR_W-1:0]     src_a_base_reg;
    reg [10:0]               src_a_row_reg;
    reg [15:0]               src_a_stride_reg;
    reg [SRC_TAG_W-1:0]      src_a_tag_reg;
    reg                      src_b_valid_reg;
    reg [`GV_ADDR_W-1:0]     src_b_addr_reg;
    reg [SRC_TAG_W-1:0]      src_b_tag_reg;

    wire [26:0] src_a_offset = src_a_row_reg * src_a_stride_reg;
    wire src_b_take;
    wire src_b_free  = !src_b_valid_reg || src_b_take;
    wire src_a_free  = !src_a_valid_reg || src_b_free;
    wire src_killed  = slot_kill[src_slot_reg];
    wire src_issue   = src_act_reg && !src_killed && src_a_free;

    assign src_req_ready = !src_act_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            src_act_reg <= 1'b0;
        end else if (!src_act_reg) begin
            src_act_reg <= src_req_valid;
        end else if (src_killed || (src_issue && src_row_reg == SRC_ROWS - 1)) begin
            src_act_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!src_act_reg) begin
            src_slot_reg  <= src_req_slot;
            src_y_reg     <= src_req_y;
            src_group_reg <= src_req_group;
            src_base_reg  <= src_req_base;
            src_count_reg <= src_req_count;
            src_row_reg   <= 5'd0;
        end else if (src_issue) begin
            src_row_reg <= src_row_reg + 5'd1;
        end
    end

    // address stage A then B, so the row multiply has a cycle of its own
    always @(posedge clk) begin
        if (!rst_n) begin
            src_a_valid_reg <= 1'b0;
            src_b_valid_reg <= 1'b0;
        end else begin
            if (src_a_free) begin
                src_a_valid_reg <= src_issue;
            end
            if (src_b_free) begin
                src_b_valid_reg <= src_a_valid_reg && !slot_kill[src_a_tag_reg[SRC_TAG_W-1 -: 2]];
            end
        end
    end

    always @(posedge clk) begin
        if (src_a_free) begin
            src_a_base_reg   <= src_plane + {{(`GV_ADDR_W-11){1'b0}}, src_group_reg, 6'd0};
            src_a_row_reg    <= src_pic_row;
            src_a_stride_reg <= src_desc[`GV_D_SRC_STR_LSB +: 16];
            src_a_tag_reg    <= {src_slot_reg, src_base_reg, src_row_reg, src_group_reg, src_count_reg[1:0] - 2'd1};
        end
        if (src_b_free) begin
            src_b_addr_reg <= src_a_base_reg + {{(`GV_ADDR_W-27){1'b0}}, src_a_offset};
            src_b_tag_reg  <= src_a_tag_reg;
        end
    end

    // WINDOW ENGINE
    reg                      win_act_reg;
    reg                      win_go_reg;
    reg [`GV_SLOT_W-1:0]     win_slot_reg;
    reg [`GV_MBY_W-1:0]      win_y_reg;
    reg [4:0]                win_group_reg;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [2:0]                win_count_reg;
    reg [7:0]                win_seq_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [6:0]                win_row_reg;

    /* verilator lint_off UNUSEDSIGNAL */
    wire [`GV_D_W-1:0] win_desc    = desc_flat[win_slot_reg*`GV_D_W +: `GV_D_W];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [6:0]         win_hmb     = win_desc[`GV_D_HMB_LSB +: 7];
    wire               win_chroma  = (win_row_reg >= WIN_LUMA);
    wire [6:0]         win_cr_idx  = win_row_reg - WIN_LUMA;
    wire signed [12:0] win_luma_v  = $signed({2'b00, win_y_reg, 4'd0}) - 13'sd20 + $signed({6'd0, win_row_reg});
    wire signed [12:0] win_cr_v    = $signed({3'b000, win_y_reg, 3'd0}) - 13'sd10 + $signed({6'd0, win_cr_idx});
    wire signed [12:0] win_luma_mx = $signed({2'b00, win_hmb, 4'd0}) - 13'sd1;
    wire signed [12:0] win_cr_mx   = $signed({3'b000, win_hmb, 3'd0}) - 13'sd1;
    wire signed [12:0] win_v       = win_chroma ? win_cr_v : win_luma_v;
    wire signed [12:0] win_mx      = win_chroma ? win_cr_mx : win_luma_mx;
    wire [10:0]        win_pic_row = (win_v < 13'sd0) ? 11'd0 : (win_v > win_mx) ? win_mx[10:0] : win_v[10:0];
    wire [`GV_ADDR_W-1:0] win_plane = win_chroma ? win_desc[`GV_D_REF_UV_LSB +: `GV_ADDR_W]
                                                 : win_desc[`GV_D_REF_Y_LSB +: `GV_ADDR_W];
    wire [7:0]         win_ahead   = win_req_seq - win_oldest_seq;

    reg                      win_a_valid_reg;
    reg [`GV_ADDR_W-1:0]     win_a_base_reg;
    reg [10:0]               win_a_row_reg;
    reg [15:0]               win_a_stride_reg;
    reg [1:0]                win_a_len_reg;
    reg [WIN_TAG_W-1:0]      win_a_tag_reg;
    reg                      win_b_valid_reg;
    reg [`GV_ADDR_W-1:0]     win_b_addr_reg;
    reg [1:0]                win_b_len_reg;
    reg [WIN_TAG_W-1:0]      win_b_tag_reg;

    wire [26:0] win_a_offset = win_a_row_reg * win_a_stride_reg;
    wire win_b_take;
    wire win_b_free = !win_b_valid_reg || win_b_take;
    wire win_a_free = !win_a_valid_reg || win_b_free;
    wire win_killed = slot_kill[win_slot_reg];
    wire win_issue  = win_act_reg && win_go_reg && !win_killed && win_a_free;

    // a group may start only once the entry it overwrites is no longer needed
    wire win_start  = !win_act_reg && win_req_valid && !slot_kill[win_req_slot] && (win_ahead < 8'd4)
                      && (INTER_ENABLE != 0);

    // a request of a killed frame is dropped unstarted, since its group would never be needed
    assign win_req_ready = win_start || (!win_act_reg && win_req_valid && slot_kill[win_req_slot]);

    always @(posedge clk) begin
        if (!rst_n) begin
            win_act_reg <= 1'b0;
            win_go_reg  <= 1'b0;
        end else if (!win_act_reg) begin
            win_act_reg <= win_start;
            win_go_reg  <= win_start;
        end else if (win_killed || (win_issue && win_row_reg == WIN_ROWS - 1)) begin
            win_act_reg <= 1'b0;
            win_go_reg  <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!win_act_reg) begin
            win_slot_reg  <= win_req_slot;
            win_y_reg     <= win_req_y;
            win_group_reg <= win_req_group;
            win_count_reg <= win_req_count;
            win_seq_reg   <= win_req_seq;
            win_row_reg   <= 7'd0;
        end else if (win_issue) begin
            win_row_reg <= win_row_reg + 7'd1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            win_a_valid_reg <= 1'b0;
            win_b_valid_reg <= 1'b0;
        end else begin
            if (win_a_free) begin
                win_a_valid_reg <= win_issue;
            end
            if (win_b_free) begin
                win_b_valid_reg <= win_a_valid_reg && !slot_kill[win_a_tag_reg[WIN_TAG_W-1 -: 2]];
            end
        end
    end

    always @(posedge clk) begin
        if (win_a_free) begin
            win_a_base_reg   <= win_plane + {{(`GV_ADDR_W-11){1'b0}}, win_group_reg, 6'd0};
            win_a_row_reg    <= win_pic_row;
            win_a_stride_reg <= win_desc[`GV_D_REC_STR_LSB +: 16];
            win_a_len_reg    <= win_count_reg[1:0] - 2'd1;
            win_a_tag_reg    <= {win_slot_reg, win_seq_reg[1:0], win_row_reg};
        end
        if (win_b_free) begin
            win_b_addr_reg <= win_a_base_reg + {{(`GV_ADDR_W-27){1'b0}}, win_a_offset};
            win_b_len_reg  <= win_a_len_reg;
            win_b_tag_reg  <= win_a_tag_reg;
        end
    end

    // GROUP COMPLETION
    reg [6:0] win_landed_reg [0:3];
    reg [7:0] win_tag_seq_reg [0:3];

    genvar ge;
    generate
        for (ge = 0; ge < 4; ge = ge + 1) begin : g_group
            assign win_group_ready[ge]          = (win_landed_reg[ge] == WIN_ROWS);
            assign win_group_seq[ge*8 +: 8]     = win_tag_seq_reg[ge];
        end
    endgenerate

    // AR ARBITER AND OUTSTANDING COUNT
    reg                   ar_valid_reg;
    reg                   ar_id_reg;
    reg [`GV_ADDR_W-1:0]  ar_addr_reg;
    reg [1:0]             ar_len_reg;
    reg                   ar_prio_reg;
    reg [4:0]             outstanding_reg;
    reg [4:0]             slot_out_reg [0:NSLOT-1];

    wire src_tag_ready;
    wire win_tag_ready;
    wire ar_free   = !ar_valid_reg || m_axi_arready;
    wire room      = (outstanding_reg < MAX_OUTSTAND);
    wire src_cand  = src_b_valid_reg && !slot_kill[src_b_tag_reg[SRC_TAG_W-1 -: 2]] && src_tag_ready;
    wire win_cand  = win_b_valid_reg && !slot_kill[win_b_tag_reg[WIN_TAG_W-1 -: 2]] && win_tag_ready;
    wire pick_win  = win_cand && (!src_cand || ar_prio_reg);
    wire ar_load   = ar_free && room && (src_cand || win_cand);

    // killed candidates leave stage B without a request
    assign src_b_take = (ar_load && !pick_win) || (src_b_valid_reg && slot_kill[src_b_tag_reg[SRC_TAG_W-1 -: 2]]);
    assign win_b_take = (ar_load && pick_win) || (win_b_valid_reg && slot_kill[win_b_tag_reg[WIN_TAG_W-1 -: 2]]);

    assign m_axi_arvalid = rst_n && ar_valid_reg;
    assign m_axi_arid    = ar_id_reg ? `GV_ARID_REF : `GV_ARID_SRC;
    assign m_axi_araddr  = ar_addr_reg;
    assign m_axi_arlen   = {6'd0, ar_len_reg};
    assign m_axi_arsize  = 3'b100;
    assign m_axi_arburst = 2'b01;

    always @(posedge clk) begin
        if (!rst_n) begin
            ar_valid_reg <= 1'b0;
            ar_prio_reg  <= 1'b0;
        end else if (ar_free) begin
            ar_valid_reg <= ar_load;
            if (ar_load) begin
                ar_prio_reg <= !pick_win;
            end
        end
    end

    always @(posedge clk) begin
        if (ar_load) begin
            ar_id_reg   <= pick_win;
            ar_addr_reg <= pick_win ? win_b_addr_reg : src_b_addr_reg;
            ar_len_reg  <= pick_win ? win_b_len_reg : src_b_tag_reg[1:0];
        end
    end

    // TAG QUEUES PER ID
    wire                 src_tag_valid;
    // the burst length travels in the tag for the AR stage only
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SRC_TAG_W-1:0] src_tag;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                 win_tag_valid;
    wire [WIN_TAG_W-1:0] win_tag;
    wire                 r_src = m_axi_rvalid && (m_axi_rid == `GV_ARID_SRC);
    wire                 r_win = m_axi_rvalid && (m_axi_rid == `GV_ARID_REF);

    gv_fifo #(
        .WIDTH (SRC_TAG_W),
        .DEPTH (MAX_OUTSTAND)
    ) u_src_tags (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (1'b0),
        .in_valid  (ar_load && !pick_win),
        .in_ready  (src_tag_ready),
        .in_data   (src_b_tag_reg),
        .out_valid (src_tag_valid),
        .out_ready (r_src && m_axi_rlast),
        .out_data  (src_tag),
        /* verilator lint_off PINCONNECTEMPTY */
        // the outstanding count covers both queues
        .count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    gv_fifo #(
        .WIDTH (WIN_TAG_W),
        .DEPTH (MAX_OUTSTAND)
    ) u_win_tags (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (1'b0),
        .in_valid  (ar_load && pick_win),
        .in_ready  (win_tag_ready),
        .in_data   (win_b_tag_reg),
        .out_valid (win_tag_valid),
        .out_ready (r_win && m_axi_rlast),
        .out_data  (win_tag),
        /* verilator lint_off PINCONNECTEMPTY */
        // the outstanding count covers both queues
        .count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign m_axi_rready = rst_n;

    // SOURCE RESPONSES
    wire [`GV_SLOT_W-1:0]     rs_slot  = src_tag[SRC_TAG_W-1 -: 2];
    wire [`GV_SRC_SLOT_W-1:0] rs_base  = src_tag[SRC_TAG_W-3 -: 3];
    wire [4:0]                rs_row   = src_tag[SRC_TAG_W-6 -: 5];
    wire [4:0]                rs_group = src_tag[SRC_TAG_W-11 -: 5];
    reg  [1:0]                rs_beat_reg;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`GV_D_W-1:0]        rs_desc  = desc_flat[rs_slot*`GV_D_W +: `GV_D_W];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [10:0]               rs_width = rs_desc[`GV_D_WIDTH_LSB +: 11];
    wire [6:0]                rs_wmb   = rs_desc[`GV_D_WMB_LSB +: 7];
    wire [6:0]                rs_mbx   = {rs_group, rs_beat_reg};
    wire [10:0]               rs_fill  = rs_width - {rs_wmb - 7'd1, 4'd0};
    wire                      rs_edge  = (rs_mbx == rs_wmb - 7'd1) && (rs_fill < 11'd16);
    wire                      rs_good  = src_tag_valid && !slot_kill[rs_slot] && (m_axi_rresp < 2'b10);
    reg  [127:0]              rs_data;

    // columns past the source width repeat the last real column (luma) or pair (chroma)
    wire [3:0] rs_last_byte = rs_fill[3:0] - 4'd1;

    genvar gi;
    generate
        for (gi = 0; gi < 16; gi = gi + 1) begin : g_repl
            localparam [4:0] BYTE = gi;

            wire [3:0] from = rs_row[4] ? {rs_last_byte[3:1], BYTE[0]} : rs_last_byte;

            always @(*) begin
                if (rs_edge && ({6'd0, BYTE} >= rs_fill)) begin
                    rs_data[gi*8 +: 8] = m_axi_rdata[from*8 +: 8];
                end else begin
                    rs_data[gi*8 +: 8] = m_axi_rdata[gi*8 +: 8];
                end
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            rs_beat_reg <= 2'd0;
        end else if (r_src) begin
            rs_beat_reg <= m_axi_rlast ? 2'd0 : rs_beat_reg + 2'd1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            src_wr_en <= 1'b0;
        end else begin
            src_wr_en <= r_src && rs_good;
        end
    end

    always @(posedge clk) begin
        src_wr_addr <= {rs_base + {1'b0, rs_beat_reg}, rs_row};
        src_wr_data <= rs_data;
    end

    // WINDOW RESPONSES
    wire [`GV_SLOT_W-1:0] rw_slot  = win_tag[WIN_TAG_W-1 -: 2];
    wire [1:0]            rw_entry = win_tag[WIN_TAG_W-3 -: 2];
    wire [6:0]            rw_row   = win_tag[6:0];
    reg  [1:0]            rw_beat_reg;
    reg                   rw_err_reg;
    wire                  rw_ok    = (m_axi_rresp < 2'b10);  // OKAY or EXOKAY
    wire                  rw_good  = win_tag_valid && !slot_kill[rw_slot] && rw_ok;

    always @(posedge clk) begin
        if (!rst_n) begin
            rw_beat_reg <= 2'd0;
            rw_err_reg  <= 1'b0;
        end else if (r_win) begin
            rw_beat_reg <= m_axi_rlast ? 2'd0 : rw_beat_reg + 2'd1;
            rw_err_reg  <= m_axi_rlast ? 1'b0 : (rw_err_reg || !rw_ok);
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            win_wr_en <= 1'b0;
        end else begin
            win_wr_en <= r_win && rw_good;
        end
    end

    always @(posedge clk) begin
        win_wr_bank <= {rw_entry, rw_beat_reg};
        win_wr_row  <= rw_row;
        win_wr_data <= m_axi_rdata;
    end

    wire rw_burst_done = r_win && m_axi_rlast && rw_good && !rw_err_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (i = 0; i < 4; i = i + 1) begin
                win_landed_reg[i]  <= 7'd0;
                win_tag_seq_reg[i] <= 8'd0;
            end
        end else begin
            for (i = 0; i < 4; i = i + 1) begin
                if (win_start && win_req_seq[1:0] == i[1:0]) begin
                    win_landed_reg[i]  <= 7'd0;
                    win_tag_seq_reg[i] <= win_req_seq;
                end else if (rw_burst_done && rw_entry == i[1:0]) begin
                    win_landed_reg[i] <= win_landed_reg[i] + 7'd1;
                end
            end
        end
    end

    // OUTSTANDING READS PER FRAME SLOT
    wire [`GV_SLOT_W-1:0] load_slot = pick_win ? win_b_tag_reg[WIN_TAG_W-1 -: 2] : src_b_tag_reg[SRC_TAG_W-1 -: 2];
    wire                  done_src  = r_src && m_axi_rlast;
    wire                  done_win  = r_win && m_axi_rlast;

    always @(posedge clk) begin
        if (!rst_n) begin
            outstanding_reg <= 5'd0;
            for (i = 0; i < NSLOT; i = i + 1) begin
                slot_out_reg[i] <= 5'd0;
            end
        end else begin
            outstanding_reg <= outstanding_reg + {4'd0, ar_load} - {4'd0, done_src || done_win};
            for (i = 0; i < NSLOT; i = i + 1) begin
                slot_out_reg[i] <= slot_out_reg[i]
                                   + {4'd0, ar_load && load_slot == i[`GV_SLOT_W-1:0]}
                                   - {4'd0, done_src && rs_slot == i[`GV_SLOT_W-1:0]}
                                   - {4'd0, done_win && rw_slot == i[`GV_SLOT_W-1:0]};
            end
        end
    end

    // ERROR REPORT
    // A killed slot still reports its first error, because an abort draining the frame must not hide it
    reg [NSLOT-1:0] err_sent_reg;
    wire            err_src = r_src && (m_axi_rresp[1] == 1'b1);
    wire            err_win = r_win && (m_axi_rresp[1] == 1'b1);
    wire [`GV_SLOT_W-1:0] err_at = err_src ? rs_slot : rw_slot;

    always @(posedge clk) begin
        if (!rst_n) begin
            err_valid    <= 1'b0;
            err_slot     <= {`GV_SLOT_W{1'b0}};
            err_sent_reg <= {NSLOT{1'b0}};
        end else begin
            err_valid    <= 1'b0;
            err_sent_reg <= err_sent_reg & ~err_clear;
            if ((err_src || err_win) && !err_sent_reg[err_at]) begin
                err_valid            <= 1'b1;
                err_slot             <= err_at;
                err_sent_reg[err_at] <= 1'b1;
            end
        end
    end

    // BUSY
    genvar gs;
    generate
        for (gs = 0; gs < NSLOT; gs = gs + 1) begin : g_busy
            assign busy[gs] = (slot_out_reg[gs] != 5'd0)
                              || (src_act_reg && src_slot_reg == gs)
                              || (win_act_reg && win_slot_reg == gs)
                              || (src_a_valid_reg && src_a_tag_reg[SRC_TAG_W-1 -: 2] == gs)
                              || (src_b_valid_reg && src_b_tag_reg[SRC_TAG_W-1 -: 2] == gs)
                              || (win_a_valid_reg && win_a_tag_reg[WIN_TAG_W-1 -: 2] == gs)
                              || (win_b_valid_reg && win_b_tag_reg[WIN_TAG_W-1 -: 2] == gs);
        end
    endgenerate

endmodule
