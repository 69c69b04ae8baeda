// Fetch unit: source prefetch, reference window cache and MB token hand-off to IME
`include "gv_defs.vh"

module gv_fetch #(
    parameter INTER_ENABLE = 1
) (
    input  wire                              clk,
    input  wire                              rst_in_n,
    input  wire [`GV_NUM_SLOTS*`GV_D_W-1:0]  desc_flat,
    input  wire [`GV_NUM_SLOTS-1:0]          slot_kill,
    output wire [`GV_NUM_SLOTS-1:0]          busy,
    output wire                              err_valid,
    output wire [`GV_SLOT_W-1:0]             err_slot,

    input  wire                              tok_valid,
    output wire                              tok_ready,
    input  wire [`GV_TOK_W-1:0]              tok_data,

    output wire                              m_axi_arvalid,
    input  wire                              m_axi_arready,
    output wire [`GV_AXI_ID_W-1:0]           m_axi_arid,
    output wire [`GV_ADDR_W-1:0]             m_axi_araddr,
    output wire [7:0]                        m_axi_arlen,
    output wire [2:0]                        m_axi_arsize,
    output wire [1:0]                        m_axi_arburst,
    input  wire                              m_axi_rvalid,
    output wire                              m_axi_rready,
    input  wire [`GV_AXI_ID_W-1:0]           m_axi_rid,
    input  wire [`GV_AXI_DATA_W-1:0]         m_axi_rdata,
    input  wire [1:0]                        m_axi_rresp,
    input  wire                              m_axi_rlast,

    output wire                              out_valid,
    input  wire                              out_ready,
    output wire [`GV_TOK_W-1:0]              out_tok,
    output wire [`GV_SRC_SLOT_W-1:0]         out_src_slot,
    input  wire                              src_release,

    input  wire                              ime_src_rd_en,
    input  wire [`GV_SRC_SLOT_W-1:0]         ime_src_rd_slot,
    input  wire                              ime_src_rd_chroma,
    input  wire [3:0]                        ime_src_rd_row,
    output wire [127:0]                      ime_src_rd_data,
    input  wire                              fme_src_rd_en,
    input  wire [`GV_SRC_SLOT_W-1:0]         fme_src_rd_slot,
    input  wire                              fme_src_rd_chroma,
    input  wire [3:0]                        fme_src_rd_row,
    output wire [127:0]                      fme_src_rd_data,
    input  wire                              md_src_rd_en,
    input  wire [`GV_SRC_SLOT_W-1:0]         md_src_rd_slot,
    input  wire                              md_src_rd_chroma,
    input  wire [3:0]                        md_src_rd_row,
    output wire [127:0]                      md_src_rd_data,

    input  wire                              ime_win_rd_en,
    input  wire [5:0]                        ime_win_rd_dy,
    output wire [639:0]                      ime_win_rd_data,
    input  wire                              ime_win_done,
    input  wire                              fme_win_rd_en,
    input  wire                              fme_win_rd_chroma,
    input  wire [6:0]                        fme_win_rd_dy,
    input  wire [7:0]                        fme_win_rd_dx,
    output wire [255:0]                      fme_win_rd_data,
    input  wire                              fme_win_done,
    input  wire                              md_win_rd_valid,
    output wire                              md_win_rd_ready,
    input  wire                              md_win_rd_chroma,
    input  wire [6:0]                        md_win_rd_dy,
    input  wire [7:0]                        md_win_rd_dx,
    output wire                              md_win_rd_rvalid,
    output wire [255:0]                      md_win_rd_data,
    input  wire                              md_win_done
);

    // UNIT RESET
    wire rst_n;

    gv_rst_pipe u_rst_pipe (
        .clk       (clk),
        .rst_in_n  (rst_in_n),
        .rst_out_n (rst_n)
    );

    localparam NSLOT     = `GV_NUM_SLOTS;
    localparam NSRC      = 8;
    localparam SRC_FULL  = 24;
    localparam NHIST     = 16;
    localparam Q_W       = `GV_TOK_W + `GV_SRC_SLOT_W + 1 + 2 + 8 + 8;
    localparam SREQ_W    = 7 + 5 + 3 + 3;
    localparam WREQ_W    = 7 + 5 + 3 + 8;
    localparam INTER     = (INTER_ENABLE != 0);

    integer i;
    integer k;

    // INCOMING TOKEN
    wire [`GV_SLOT_W-1:0] tok_slot   = tok_data[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];
    wire [`GV_MBX_W-1:0]  tok_x      = tok_data[`GV_TOK_MBX_LSB +: `GV_MBX_W];
    wire [`GV_MBY_W-1:0]  tok_y      = tok_data[`GV_TOK_MBY_LSB +: `GV_MBY_W];
    // a few descriptor fields are used, and groups of four columns drop the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`GV_D_W-1:0]    tok_desc   = desc_flat[tok_slot*`GV_D_W +: `GV_D_W];
    wire [6:0]            tok_wmb    = tok_desc[`GV_D_WMB_LSB +: 7];
    wire                  tok_pframe = tok_desc[`GV_D_PFRAME] && INTER;
    wire                  tok_killed = slot_kill[tok_slot];
    wire                  tok_leader = (tok_x[1:0] == 2'b00);
    wire [6:0]            tok_left   = tok_wmb - tok_x;
    wire [2:0]            tok_count  = (tok_left > 7'd4) ? 3'd4 : tok_left[2:0];
    wire [6:0]            tok_reach  = (tok_x + 7'd3 > tok_wmb - 7'd1) ? tok_wmb - 7'd1 : tok_x + 7'd3;
    wire [6:0]            tok_start  = (tok_x < 7'd3) ? 7'd0 : tok_x - 7'd3;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [4:0]            tok_gmax   = tok_reach[6:2];
    wire [4:0]            tok_gmin   = tok_start[6:2];
    wire                  tok_newrow = (tok_x == 7'd0);

    // SOURCE SLOTS
    reg [NSRC-1:0]        src_free_reg;
    reg [`GV_SLOT_W-1:0]  src_owner_reg [0:NSRC-1];
    reg [4:0]             src_landed_reg [0:NSRC-1];
    reg [2:0]             src_alloc_reg;
    reg [2:0]             src_group_base_reg;
    reg                   alloc_ok;
    reg [2:0]             slot_index;
    reg [2:0]             rel_probe;

    always @(*) begin
        alloc_ok = 1'b1;
        for (k = 0; k < 4; k = k + 1) begin
            slot_index = src_alloc_reg + k[2:0];
            if (k < tok_count && !src_free_reg[slot_index]) begin
                alloc_ok = 1'b0;
            end
        end
    end

    // WINDOW GROUP SEQUENCE
    reg [7:0] seq_next_reg;
    reg [7:0] row_base_reg;
    reg [4:0] last_group_reg;

    wire       tok_new_group = tok_pframe && (tok_newrow || tok_gmax != last_group_reg);
    wire [7:0] tok_row_base  = tok_newrow ? seq_next_reg : row_base_reg;
    wire [7:0] tok_first     = tok_pframe ? tok_row_base + {3'd0, tok_gmin} : seq_next_reg;
    wire [7:0] tok_last      = tok_pframe ? tok_row_base + {3'd0, tok_gmax} : seq_next_reg;
    wire [6:0] tok_gleft     = tok_wmb - {tok_gmax, 2'b00};
    wire [2:0] tok_gcount    = (tok_gleft > 7'd4) ? 3'd4 : tok_gleft[2:0];

    // ACCEPT OR DROP
    wire q_in_ready;
    wire sreq_in_ready;
    wire wreq_in_ready;
    wire tok_live = tok_valid && !tok_killed && q_in_ready
                    && (!tok_leader || (alloc_ok && sreq_in_ready))
                    && (!tok_new_group || wreq_in_ready);

    assign tok_ready = tok_killed || tok_live;

    wire [`GV_SRC_SLOT_W-1:0] tok_src_slot = tok_leader ? src_alloc_reg : src_group_base_reg + {1'b0, tok_x[1:0]};
    wire                      sreq_push    = tok_live && tok_leader;
    wire                      wreq_push    = tok_live && tok_new_group;

    always @(posedge clk) begin
        if (!rst_n) begin
            seq_next_reg   <= 8'd0;
            row_base_reg   <= 8'd0;
            last_group_reg <= 5'd0;
        end else if (wreq_push) begin
            seq_next_reg   <= seq_next_reg + 8'd1;
            last_group_reg <= tok_gmax;
            if (tok_newrow) begin
                row_base_reg <= seq_next_reg;
            end
        end
    end

    // REQUEST QUEUES
    wire                  sreq_valid;
    wire                  sreq_ready;
    wire [`GV_SLOT_W-1:0] sreq_slot;
    wire [SREQ_W-1:0]     sreq_data;
    wire [NSLOT-1:0]      sreq_busy;
    wire                  wreq_valid;
    wire                  wreq_ready;
    wire [`GV_SLOT_W-1:0] wreq_slot;
    wire [WREQ_W-1:0]     wreq_data;
    wire [NSLOT-1:0]      wreq_busy;

    /* verilator lint_off PINCONNECTEMPTY */
    // a request queue needs no head of dropped entries
    gv_fetch_q #(
        .WIDTH (SREQ_W),
        .DEPTH (2)
    ) u_sreq (
        .clk         (clk),
        .rst_n       (rst_n),
        .slot_kill   (slot_kill),
        .in_valid    (sreq_push),
        .in_ready    (sreq_in_ready),
        .in_slot     (tok_slot),
        .in_data     ({tok_y, tok_x[6:2], src_alloc_reg, tok_count}),
        .out_present (),
        .out_valid   (sreq_valid),
        .out_ready   (sreq_ready),
        .out_slot    (sreq_slot),
        .out_data    (sreq_data),
        .busy        (sreq_busy)
    );

    gv_fetch_q #(
        .WIDTH (WREQ_W),
        .DEPTH (4)
    ) u_wreq (
        .clk         (clk),
        .rst_n       (rst_n),
        .slot_kill   (slot_kill),
        .in_valid    (wreq_push),
        .in_ready    (wreq_in_ready),
        .in_slot     (tok_slot),
        .in_data     ({tok_y, tok_gmax, tok_gcount, seq_next_reg}),
        .out_present (),
        .out_valid   (wreq_valid),
        .out_ready   (wreq_ready),
        .out_slot    (wreq_slot),
        .out_data    (wreq_data),
        .busy        (wreq_busy)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // TOKEN QUEUE
    wire             q_present;
    wire             q_valid;
    wire [Q_W-1:0]   q_data;
    wire [NSLOT-1:0] q_busy;
    wire             q_pop;

    gv_fetch_q #(
        .WIDTH (Q_W),
        .DEPTH (8)
    ) u_tokq (
        .clk       (clk),
        .rst_n     (rst_n),
        .slot_kill (slot_kill),
        .in_valid  (tok_live),
        .in_ready  (q_in_ready),
        .in_slot   (tok_slot),
        .in_data   ({tok_data, tok_src_slot, tok_pframe, tok_row_base[1:0], tok_first, tok_last}),
        .out_present (q_present),
        .out_valid (q_valid),
        .out_ready (q_pop),
        /* verilator lint_off PINCONNECTEMPTY */
        // the slot is read from the token
        .out_slot  (),
        /* verilator lint_on PINCONNECTEMPTY */
        .out_data  (q_data),
        .busy      (q_busy)
    );

    wire [`GV_TOK_W-1:0]      q_tok      = q_data[Q_W-1 -: `GV_TOK_W];
    wire [`GV_SRC_SLOT_W-1:0] q_src      = q_data[19 +: `GV_SRC_SLOT_W];
    wire                      q_pframe   = q_data[18];
    wire [1:0]                q_row_base = q_data[16 +: 2];
    wire [7:0]                q_first    = q_data[8 +: 8];
    wire [7:0]                q_last     = q_data[0 +: 8];
    wire [`GV_SLOT_W-1:0]     q_slot     = q_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];

    // WINDOW GROUPS PRESENT
    wire [3:0]  group_ready;
    wire [31:0] group_seq;
    reg         win_ok;
    reg [7:0]   need_seq;
    wire [7:0]  need_span = q_last - q_first;

    always @(*) begin
        win_ok = 1'b1;
        for (k = 0; k < 3; k = k + 1) begin
            need_seq = q_first + k[7:0];
            if (k[7:0] <= need_span) begin
                if (!group_ready[need_seq[1:0]] || group_seq[need_seq[1:0]*8 +: 8] != need_seq) begin
                    win_ok = 1'b0;
                end
            end
        end
    end

    // HISTORY OF HANDED MACROBLOCKS
    reg [`GV_SLOT_W-1:0]  hist_slot_reg  [0:NHIST-1];
    reg [`GV_MBX_W-1:0]   hist_x_reg     [0:NHIST-1];
    reg [1:0]             hist_base_reg  [0:NHIST-1];   // group entry of the row's first group
    reg [7:0]             hist_first_reg [0:NHIST-1];
    reg [4:0]             hist_wr_reg;
    reg [4:0]             ptr_reg  [0:2];   // current MB of IME, FME and MD
    reg [4:0]             ptr_next [0:2];
    reg [NHIST-1:0]       hist_live_reg;
    reg [NHIST-1:0]       hist_live;
    reg [4:0]             held;
    reg [4:0]             probe;
    reg                   found;
    reg [4:0]             behind   [0:2];
    reg [3:0]             oldest_ptr;
    reg [4:0]             oldest_dist;
    wire [2:0]            done_in = {md_win_done, fme_win_done, ime_win_done};

    // Each reader pointer moves to its next live entry in the cycle after a done or a kill, because
    // readers never pulse done for a killed MB. It points at a killed entry for one cycle at most.
    // Killed entries stay marked after the kill ends, so a new frame on the same slot never revives them.
    always @(*) begin
        for (k = 0; k < NHIST; k = k + 1) begin
            hist_live[k] = hist_live_reg[k] && !slot_kill[hist_slot_reg[k]];
        end
        for (i = 0; i < 3; i = i + 1) begin
            held        = hist_wr_reg - ptr_reg[i];
            ptr_next[i] = hist_wr_reg;
            found       = 1'b0;
            for (k = 0; k < NHIST; k = k + 1) begin
                probe = ptr_reg[i] + k[4:0];
                if (!found && k[4:0] < held && hist_live[probe[3:0]] && !(k == 0 && done_in[i])) begin
                    found       = 1'b1;
                    ptr_next[i] = probe;
                end
            end
            behind[i] = held;
        end
        oldest_ptr  = ptr_reg[0][3:0];
        oldest_dist = behind[0];
        for (i = 1; i < 3; i = i + 1) begin
            if (behind[i] > oldest_dist) begin
                oldest_ptr  = ptr_reg[i][3:0];
                oldest_dist = behind[i];
            end
        end
    end

    wire hist_room = INTER ? (oldest_dist < NHIST) : 1'b1;

    // HAND-OFF
    wire head_ready = q_valid && (src_landed_reg[q_src] == SRC_FULL)
                      && (!q_pframe || win_ok) && hist_room;

    assign out_valid    = head_ready;
    assign out_tok      = q_tok;
    assign out_src_slot = q_src;
    assign q_pop        = head_ready && out_ready;

    wire handed = head_ready && out_ready;

    always @(posedge clk) begin
        if (!rst_n) begin
            hist_wr_reg   <= 5'd0;
            hist_live_reg <= {NHIST{1'b0}};
            for (i = 0; i < 3; i = i + 1) begin
                ptr_reg[i] <= 5'd0;
            end
        end else begin
            hist_live_reg <= hist_live;
            if (handed && INTER) begin
                hist_wr_reg                     <= hist_wr_reg + 5'd1;
                hist_live_reg[hist_wr_reg[3:0]] <= 1'b1;
            end
            for (i = 0; i < 3; i = i + 1) begin
                ptr_reg[i] <= ptr_next[i];
            end
        end
    end

    always @(posedge clk) begin
        if (handed) begin
            hist_slot_reg[hist_wr_reg[3:0]]  <= q_slot;
            hist_x_reg[hist_wr_reg[3:0]]     <= q_tok[`GV_TOK_MBX_LSB +: `GV_MBX_W];
            hist_base_reg[hist_wr_reg[3:0]]  <= q_row_base;
            hist_first_reg[hist_wr_reg[3:0]] <= q_first;
        end
    end

    wire [7:0] oldest_seq = (oldest_dist != 5'd0) ? hist_first_reg[oldest_ptr]
                          : q_present ? q_first : seq_next_reg;

    // SOURCE SLOT STATE
    wire                       src_wr_en;
    wire [7:0]                 src_wr_addr;
    wire [127:0]               src_wr_data;
    reg  [2:0]                 rel_index;
    reg                        rel_found;

    // the oldest held slot is the first one in use after the allocation pointer, since slots are taken in ring order
    always @(*) begin
        rel_index = src_alloc_reg;
        rel_found = 1'b0;
        for (k = 0; k < NSRC; k = k + 1) begin
            rel_probe = src_alloc_reg + k[2:0];
            if (!rel_found && !src_free_reg[rel_probe] && !slot_kill[src_owner_reg[rel_probe]]) begin
                rel_found = 1'b1;
                rel_index = rel_probe;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            src_free_reg       <= {NSRC{1'b1}};
            src_alloc_reg      <= 3'd0;
            src_group_base_reg <= 3'd0;
            for (i = 0; i < NSRC; i = i + 1) begin
                src_owner_reg[i]  <= {`GV_SLOT_W{1'b0}};
                src_landed_reg[i] <= 5'd0;
            end
        end else begin
            for (i = 0; i < NSRC; i = i + 1) begin
                if (!src_free_reg[i] && slot_kill[src_owner_reg[i]]) begin
                    src_free_reg[i] <= 1'b1;
                end
                if (src_wr_en && src_wr_addr[7:5] == i[2:0]) begin
                    src_landed_reg[i] <= src_landed_reg[i] + 5'd1;
                end
            end
            if (src_release && rel_found) begin
                src_free_reg[rel_index] <= 1'b1;
            end
            if (sreq_push) begin
                src_alloc_reg      <= src_alloc_reg + tok_count;
                src_group_base_reg <= src_alloc_reg;
                for (k = 0; k < 4; k = k + 1) begin
                    if (k < tok_count) begin
                        src_free_reg[src_alloc_reg + k[2:0]]   <= 1'b0;
                        src_owner_reg[src_alloc_reg + k[2:0]]  <= tok_slot;
                        src_landed_reg[src_alloc_reg + k[2:0]] <= 5'd0;
                    end
                end
            end
        end
    end

    // SOURCE BUFFER COPIES
    gv_ram_1r1w #(
        .WIDTH (128),
        .DEPTH (256)
    ) u_src_ime (
        .clk     (clk),
        .wr_en   (src_wr_en),
        .wr_addr (src_wr_addr),
        .wr_data (src_wr_data),
        .rd_en   (ime_src_rd_en),
        .rd_addr ({ime_src_rd_slot, ime_src_rd_chroma, ime_src_rd_row}),
        .rd_data (ime_src_rd_data)
    );

    gv_ram_1r1w #(
        .WIDTH (128),
        .DEPTH (256)
    ) u_src_fme (
        .clk     (clk),
        .wr_en   (src_wr_en),
        .wr_addr (src_wr_addr),
        .wr_data (src_wr_data),
        .rd_en   (fme_src_rd_en),
        .rd_addr ({fme_src_rd_slot, fme_src_rd_chroma, fme_src_rd_row}),
        .rd_data (fme_src_rd_data)
    );

    gv_ram_1r1w #(
        .WIDTH (128),
        .DEPTH (256)
    ) u_src_md (
        .clk     (clk),
        .wr_en   (src_wr_en),
        .wr_addr (src_wr_addr),
        .wr_data (src_wr_data),
        .rd_en   (md_src_rd_en),
        .rd_addr ({md_src_rd_slot, md_src_rd_chroma, md_src_rd_row}),
        .rd_data (md_src_rd_data)
    );

    // READ MASTER
    wire [NSLOT-1:0] rd_busy;
    wire [NSLOT-1:0] err_clear;
    wire             win_wr_en;
    wire [3:0]       win_wr_bank;
    wire [6:0]       win_wr_row;
    wire [127:0]     win_wr_data;

    genvar gs;
    generate
        for (gs = 0; gs < NSLOT; gs = gs + 1) begin : g_clear
            assign err_clear[gs] = tok_live && tok_slot == gs && tok_data[`GV_TOK_FRM_FIRST];
        end
    endgenerate

    gv_fetch_rd #(
        .INTER_ENABLE (INTER_ENABLE)
    ) u_rd (
        .clk             (clk),
        .rst_n           (rst_n),
        .desc_flat       (desc_flat),
        .slot_kill       (slot_kill),
        .busy            (rd_busy),
        .err_valid       (err_valid),
        .err_slot        (err_slot),
        .err_clear       (err_clear),
        .src_req_valid   (sreq_valid),
        .src_req_ready   (sreq_ready),
        .src_req_slot    (sreq_slot),
        .src_req_y       (sreq_data[SREQ_W-1 -: 7]),
        .src_req_group   (sreq_data[SREQ_W-8 -: 5]),
        .src_req_base    (sreq_data[5:3]),
        .src_req_count   (sreq_data[2:0]),
        .win_req_valid   (wreq_valid),
        .win_req_ready   (wreq_ready),
        .win_req_slot    (wreq_slot),
        .win_req_y       (wreq_data[WREQ_W-1 -: 7]),
        .win_req_group   (wreq_data[WREQ_W-8 -: 5]),
        .win_req_count   (wreq_data[10:8]),
        .win_req_seq     (wreq_data[7:0]),
        .win_oldest_seq  (oldest_seq),
        .win_group_ready (group_ready),
        .win_group_seq   (group_seq),
        .src_wr_en       (src_wr_en),
        .src_wr_addr     (src_wr_addr),
        .src_wr_data     (src_wr_data),
        .win_wr_en       (win_wr_en),
        .win_wr_bank     (win_wr_bank),
        .win_wr_row      (win_wr_row),
        .win_wr_data     (win_wr_data),
        .m_axi_arvalid   (m_axi_arvalid),
        .m_axi_arready   (m_axi_arready),
        .m_axi_arid      (m_axi_arid),
        .m_axi_araddr    (m_axi_araddr),
        .m_axi_arlen     (m_axi_arlen),
        .m_axi_arsize    (m_axi_arsize),
        .m_axi_arburst   (m_axi_arburst),
        .m_axi_rvalid    (m_axi_rvalid),
        .m_axi_rready    (m_axi_rready),
        .m_axi_rid       (m_axi_rid),
        .m_axi_rdata     (m_axi_rdata),
        .m_axi_rresp     (m_axi_rresp),
        .m_axi_rlast     (m_axi_rlast)
    );

    // WINDOW CACHE
    generate
        if (INTER_ENABLE != 0) begin : g_win
            wire [3:0] ime_at = ptr_reg[0][3:0];
            wire [3:0] fme_at = ptr_reg[1][3:0];
            wire [3:0] md_at  = ptr_reg[2][3:0];
            // readers need the picture width only
            /* verilator lint_off UNUSEDSIGNAL */
            wire [`GV_D_W-1:0] ime_desc = desc_flat[hist_slot_reg[ime_at]*`GV_D_W +: `GV_D_W];
            wire [`GV_D_W-1:0] fme_desc = desc_flat[hist_slot_reg[fme_at]*`GV_D_W +: `GV_D_W];
            wire [`GV_D_W-1:0] md_desc  = desc_flat[hist_slot_reg[md_at]*`GV_D_W +: `GV_D_W];
            /* verilator lint_on UNUSEDSIGNAL */

            gv_fetch_win u_win (
                .clk        (clk),
                .rst_n      (rst_n),
                .wr_en      (win_wr_en),
                .wr_bank    (win_wr_bank),
                .wr_row     (win_wr_row),
                .wr_data    (win_wr_data),
                .ime_en     (ime_win_rd_en),
                .ime_dy     (ime_win_rd_dy),
                .ime_mbx    (hist_x_reg[ime_at]),
                .ime_wmb    (ime_desc[`GV_D_WMB_LSB +: 7]),
                .ime_base   (hist_base_reg[ime_at]),
                .ime_data   (ime_win_rd_data),
                .fme_en     (fme_win_rd_en),
                .fme_chroma (fme_win_rd_chroma),
                .fme_dy     (fme_win_rd_dy),
                .fme_dx     (fme_win_rd_dx),
                .fme_mbx    (hist_x_reg[fme_at]),
                .fme_wmb    (fme_desc[`GV_D_WMB_LSB +: 7]),
                .fme_base   (hist_base_reg[fme_at]),
                .fme_data   (fme_win_rd_data),
                .md_valid   (md_win_rd_valid),
                .md_ready   (md_win_rd_ready),
                .md_chroma  (md_win_rd_chroma),
                .md_dy      (md_win_rd_dy),
                .md_dx      (md_win_rd_dx),
                .md_mbx     (hist_x_reg[md_at]),
                .md_wmb     (md_desc[`GV_D_WMB_LSB +: 7]),
                .md_base    (hist_base_reg[md_at]),
                .md_rvalid  (md_win_rd_rvalid),
                .md_data    (md_win_rd_data)
            );
        end else begin : g_no_win
            // without the inter path the window ports are tied off
            /* verilator lint_off UNUSEDSIGNAL */
            wire unused_ports = &{1'b0, ime_win_rd_en, ime_win_rd_dy, fme_win_rd_en, fme_win_rd_chroma, fme_win_rd_dy,
                                  fme_win_rd_dx, md_win_rd_valid, md_win_rd_chroma, md_win_rd_dy, md_win_rd_dx,
                                  win_wr_en, win_wr_bank, win_wr_row, win_wr_data, hist_x_reg[0], hist_base_reg[0]};
            /* verilator lint_on UNUSEDSIGNAL */
            assign ime_win_rd_data  = 640'd0;
            assign fme_win_rd_data  = 256'd0;
            assign md_win_rd_ready  = 1'b1;
            assign md_win_rd_rvalid = 1'b0;
            assign md_win_rd_data   = 256'd0;
        end
    endgenerate

    // BUSY
    reg [NSLOT-1:0] hist_busy;
    reg [NSLOT-1:0] src_busy;
    reg [3:0]       hist_index;

    always @(*) begin
        hist_busy = {NSLOT{1'b0}};
        src_busy  = {NSLOT{1'b0}};
        for (k = 0; k < NHIST; k = k + 1) begin
            hist_index = oldest_ptr + k[3:0];
            if (k < oldest_dist && hist_live_reg[hist_index]) begin
                hist_busy[hist_slot_reg[hist_index]] = 1'b1;
            end
        end
        for (k = 0; k < NSRC; k = k + 1) begin
            if (!src_free_reg[k]) begin
                src_busy[src_owner_reg[k]] = 1'b1;
            end
        end
    end

    generate
        for (gs = 0; gs < NSLOT; gs = gs + 1) begin : g_busy
            assign busy[gs] = rd_busy[gs] || q_busy[gs] || sreq_busy[gs] || wreq_busy[gs] || hist_busy[gs] || src_busy[gs];
        end
    endgenerate

endmodule
