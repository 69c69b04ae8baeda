// In-loop deblocking filter with delayed reference writeback
`include "gv_defs.vh"

module gv_dbf (
    input  wire                              clk,
    input  wire                              rst_in_n,
    input  wire [`GV_NUM_SLOTS*`GV_D_W-1:0]  desc_flat,
    input  wire [`GV_NUM_SLOTS-1:0]          slot_kill,
    output wire [`GV_NUM_SLOTS-1:0]          busy,

    input  wire                              in_valid,
    output wire                              in_ready,
    input  wire [`GV_TOK_W-1:0]              in_tok,
    input  wire                              in_buf,
    input  wire [`GV_F_W-1:0]                in_par,
    output wire                              rec_rd_en,
    output wire                              rec_rd_buf,
    output wire                              rec_rd_chroma,
    output wire [3:0]                        rec_rd_row,
    input  wire [127:0]                      rec_rd_data,
    output wire                              in_release,

    output wire                              m_awvalid,
    input  wire                              m_awready,
    input  wire                              m_awgrant,
    output wire [`GV_ADDR_W-1:0]             m_awaddr,
    output wire [7:0]                        m_awlen,
    output wire                              m_wvalid,
    input  wire                              m_wready,
    output wire [127:0]                      m_wdata,
    output wire [15:0]                       m_wstrb,
    output wire                              m_wlast,
    input  wire                              m_bvalid,
    output wire                              m_bready,
    input  wire [1:0]                        m_bresp,

    output wire                              err_valid,
    output wire [`GV_SLOT_W-1:0]             err_slot,
    output wire                              done_valid,
    output wire [`GV_SLOT_W-1:0]             done_slot,
    output wire [3:0]                        done_status
);

    // UNIT RESET
    wire rst_n;

    gv_rst_pipe u_rst_pipe (
        .clk       (clk),
        .rst_in_n  (rst_in_n),
        .rst_out_n (rst_n)
    );

    localparam NSLOT   = `GV_NUM_SLOTS;
    localparam COLS    = 32;              // previous MB in columns 0..15, current MB in 16..31
    localparam TOP_W   = 1 + 4 + 80 + 6 + 1 + 14;
    localparam NOPS    = 192;
    localparam NSTEPS  = 52;

    localparam S_IDLE   = 3'd0;
    localparam S_LOAD   = 3'd1;
    localparam S_FILTER = 3'd2;
    localparam S_WAIT   = 3'd3;
    localparam S_OUT    = 3'd4;
    localparam S_ISSUE  = 3'd5;
    localparam S_SHIFT  = 3'd6;

    integer i;
    integer b;

    // WORKING ARRAYS
    // Luma rows -4..15 sit in gv_dbf_work, addressed by row and column
    reg [7:0] chroma_reg [0:16*COLS-1];   // interleaved rows -2..7, indexed {row, byte}

    // MACROBLOCK STATE
    reg [2:0]              state_reg;
    reg [`GV_SLOT_W-1:0]   slot_reg;
    reg [`GV_MBX_W-1:0]    x_reg;
    reg [`GV_MBY_W-1:0]    y_reg;
    reg                    buf_reg;
    reg [`GV_F_W-1:0]      par_reg;
    reg [`GV_F_W-1:0]      left_par_reg;
    reg [TOP_W-1:0]        top_par_reg;
    reg [5:0]              left_qpc_reg;
    reg [7:0]              count_reg;
    reg                    issue_second_reg;

    // only a few descriptor and token fields matter here
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`GV_D_W-1:0] desc     = desc_flat[slot_reg*`GV_D_W +: `GV_D_W];
    wire [`GV_TOK_W-1:0] tok_unused = in_tok;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [6:0]         wmb      = desc[`GV_D_WMB_LSB +: 7];
    wire [6:0]         hmb      = desc[`GV_D_HMB_LSB +: 7];
    wire [1:0]         idc      = desc[`GV_D_DBF_IDC_LSB +: 2];
    wire [3:0]         alpha_d2 = desc[`GV_D_DBF_ALPHA_LSB +: 4];
    wire [3:0]         beta_d2  = desc[`GV_D_DBF_BETA_LSB +: 4];
    wire [4:0]         cqp_ofs  = desc[`GV_D_CQP_OFS_LSB +: 5];
    wire               killed   = slot_kill[slot_reg];
    wire               last_col = (x_reg == wmb - 7'd1);
    wire               last_row = (y_reg == hmb - 7'd1);

    wire [`GV_SLOT_W-1:0] in_slot   = in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];
    wire                  in_killed = slot_kill[in_slot];
    wire                  take      = (state_reg == S_IDLE) && in_valid;

    assign in_ready = (state_reg == S_IDLE);

    // PARAMETER FIELDS
    wire        cur_intra = par_reg[`GV_F_INTRA] || par_reg[`GV_F_PCM];
    wire        cur_pcm   = par_reg[`GV_F_PCM];
    wire [5:0]  cur_qp    = cur_pcm ? 6'd0 : par_reg[`GV_F_QP_LSB +: 6];
    wire [13:0] cur_slice = par_reg[`GV_F_SLICE_LSB +: 14];
    wire [15:0] cur_nz    = par_reg[`GV_F_NZ_LSB +: 16];
    wire        left_intra = left_par_reg[`GV_F_INTRA] || left_par_reg[`GV_F_PCM];
    wire [5:0]  left_qp    = left_par_reg[`GV_F_PCM] ? 6'd0 : left_par_reg[`GV_F_QP_LSB +: 6];
    wire [13:0] left_slice = left_par_reg[`GV_F_SLICE_LSB +: 14];
    wire [15:0] left_nz    = left_par_reg[`GV_F_NZ_LSB +: 16];

    // top entry: intra, nz of blocks 12..15, their vectors, qp, pcm, slice
    wire        top_intra = top_par_reg[TOP_W-1];
    wire [3:0]  top_nz    = top_par_reg[TOP_W-2 -: 4];
    wire [79:0] top_mv    = top_par_reg[TOP_W-6 -: 80];
    wire [5:0]  top_qp    = top_par_reg[TOP_W-86 -: 6];
    wire [13:0] top_slice = top_par_reg[13:0];
    wire [TOP_W-1:0] cur_top = {cur_intra, cur_nz[15:12], par_reg[`GV_F_MV_LSB + 12*20 +: 80], cur_qp, cur_pcm, cur_slice};

    wire left_ok  = (x_reg != 7'd0) && (idc != 2'd1) && !(idc == 2'd2 && left_slice != cur_slice);
    wire top_ok   = (y_reg != 7'd0) && (idc != 2'd1) && !(idc == 2'd2 && top_slice != cur_slice);
    wire inner_ok = (idc != 2'd1);

    wire [5:0] cur_qpc;
    wire [5:0] top_qpc;

    gv_dbf_cqp u_cur_qpc (
        .qp     (cur_qp),
        .offset (cqp_ofs),
        .qpc    (cur_qpc)
    );

    gv_dbf_cqp u_top_qpc (
        .qp     (top_qp),
        .offset (cqp_ofs),
        .qpc    (top_qpc)
    );

    // FILTER OPERATION DECODE
    wire [7:0] op        = count_reg;
    wire       op_chroma = (op >= 8'd128);
    wire       op_horiz  = op_chroma ? op[5] : op[6];
    wire [1:0] op_edge   = op_chroma ? {op[4], 1'b0} : op[5:4];
    wire [3:0] op_line   = op[3:0];
    wire       op_plane  = op[0];
    wire [2:0] op_cline  = op[3:1];
    wire [1:0] op_block  = op_chroma ? op_cline[2:1] : op_line[3:2];
    wire       mb_edge   = (op_edge == 2'd0);

    wire [3:0] q_index   = op_horiz ? {op_edge, op_block} : {op_block, op_edge};
    wire [3:0] p_index   = op_horiz ? {op_edge - 2'd1, op_block} : {op_block, op_edge - 2'd1};
    wire [3:0] left_idx  = {op_block, 2'd3};

    wire        p_intra = !mb_edge ? cur_intra : op_horiz ? top_intra : left_intra;
    wire        p_nz    = !mb_edge ? cur_nz[p_index] : op_horiz ? top_nz[op_block] : left_nz[left_idx];
    wire [19:0] p_mv    = !mb_edge ? par_reg[`GV_F_MV_LSB + p_index*20 +: 20]
                        : op_horiz ? top_mv[op_block*20 +: 20]
                        : left_par_reg[`GV_F_MV_LSB + left_idx*20 +: 20];
    wire [19:0] q_mv    = par_reg[`GV_F_MV_LSB + q_index*20 +: 20];
    wire        q_nz    = cur_nz[q_index];
    wire        edge_on = !mb_edge ? inner_ok : op_horiz ? top_ok : left_ok;

    wire signed [10:0] mv_dx = $signed({q_mv[9], q_mv[9:0]}) - $signed({p_mv[9], p_mv[9:0]});
    wire signed [10:0] mv_dy = $signed({q_mv[19], q_mv[19:10]}) - $signed({p_mv[19], p_mv[19:10]});
    wire        mv_far  = (mv_dx >= 11'sd4) || (mv_dx <= -11'sd4) || (mv_dy >= 11'sd4) || (mv_dy <= -11'sd4);

    reg [2:0] op_bs;

    always @(*) begin
        if (!edge_on) begin
            op_bs = 3'd0;
        end else if (p_intra || cur_intra) begin
            op_bs = mb_edge ? 3'd4 : 3'd3;
        end else if (p_nz || q_nz) begin
            op_bs = 3'd2;
        end else if (mv_far) begin
            op_bs = 3'd1;
        end else begin
            op_bs = 3'd0;
        end
    end

    wire [5:0] p_qp = op_chroma ? (!mb_edge ? cur_qpc : op_horiz ? top_qpc : left_qpc_reg)
                                : (!mb_edge ? cur_qp : op_horiz ? top_qp : left_qp);
    wire [5:0] q_qp = op_chroma ? cur_qpc : cur_qp;
    wire [6:0] qp_avg = ({1'b0, p_qp} + {1'b0, q_qp} + 7'd1) >> 1;
    wire signed [8:0] index_a_raw = $signed({2'b00, qp_avg}) + $signed({{4{alpha_d2[3]}}, alpha_d2, 1'b0});
    wire signed [8:0] index_b_raw = $signed({2'b00, qp_avg}) + $signed({{4{beta_d2[3]}}, beta_d2, 1'b0});
    wire [5:0] index_a = (index_a_raw < 9'sd0) ? 6'd0 : (index_a_raw > 9'sd51) ? 6'd51 : index_a_raw[5:0];
    wire [5:0] index_b = (index_b_raw < 9'sd0) ? 6'd0 : (index_b_raw > 9'sd51) ? 6'd51 : index_b_raw[5:0];

    wire [7:0] tab_alpha;
    wire [4:0] tab_beta;
    wire [4:0] tab_tc1;
    wire [4:0] tab_tc2;
    wire [4:0] tab_tc3;

    gv_dbf_tab u_tab (
        .index_a (index_a),
        .index_b (index_b),
        .alpha   (tab_alpha),
        .beta    (tab_beta),
        .tc0_bs1 (tab_tc1),
        .tc0_bs2 (tab_tc2),
        .tc0_bs3 (tab_tc3)
    );

    // SAMPLE POSITIONS
    // luma lines take p3..q3; chroma lines take p1..q1 and repeat the outer pair
    reg [9:0] pos [0:7];
    reg [4:0] luma_col;
    reg [4:0] luma_row;

    always @(*) begin
        luma_row = 5'd0;
        luma_col = 5'd0;
        for (i = 0; i < 8; i = i + 1) begin
            if (!op_chroma) begin
                if (op_horiz) begin
                    luma_row = {1'b0, op_edge, 2'b00} + i[4:0];
                    pos[i]   = {luma_row, 5'd16 + {1'b0, op_line}};
                end else begin
                    luma_col = 5'd12 + {1'b0, op_edge, 2'b00} + i[4:0];
                    pos[i]   = {5'd4 + {1'b0, op_line}, luma_col};
                end
            end else begin
                if (op_horiz) begin
                    luma_row = {2'b00, op_edge[1], 2'b00} + ((i < 2) ? 5'd0 : (i > 5) ? 5'd3 : i[4:0] - 5'd2);
                    pos[i]   = {luma_row, 5'd16 + {1'b0, op_cline, op_plane}};
                end else begin
                    luma_col = 5'd12 + {op_edge[1], 3'b000} + {((i < 2) ? 3'd0 : (i > 5) ? 3'd3 : i[2:0] - 3'd2), op_plane};
                    pos[i]   = {5'd2 + {2'b00, op_cline}, luma_col};
                end
            end
        end
    end

    // PIPELINE: READ, THEN FILTER AND WRITE BACK
    reg        f_valid_reg;
    reg        f_chroma_reg;
    reg [2:0]  f_bs_reg;
    reg [7:0]  f_alpha_reg;
    reg [4:0]  f_beta_reg;
    reg [4:0]  f_tc0_reg;
    reg [63:0] f_chroma_line_reg;
    reg        f_vert_reg;
    reg [9:0]  f_pos_reg [0:7];
    wire [63:0] f_line_out;
    wire [127:0] work_rd_data;
    wire [63:0] f_line = f_chroma_reg ? f_chroma_line_reg : work_rd_data[63:0];
    wire       op_fire = (state_reg == S_FILTER) && (count_reg < NOPS);

    always @(posedge clk) begin
        if (!rst_n) begin
            f_valid_reg <= 1'b0;
        end else begin
            f_valid_reg <= op_fire && !killed;
        end
    end

    always @(posedge clk) begin
        f_chroma_reg <= op_chroma;
        f_bs_reg     <= op_bs;
        f_alpha_reg  <= tab_alpha;
        f_beta_reg   <= tab_beta;
        f_tc0_reg    <= (op_bs == 3'd1) ? tab_tc1 : (op_bs == 3'd2) ? tab_tc2 : tab_tc3;
        f_vert_reg   <= op_horiz;
        for (i = 0; i < 8; i = i + 1) begin
            f_pos_reg[i]                <= pos[i];
            f_chroma_line_reg[i*8 +: 8] <= chroma_reg[{pos[i][8:5], pos[i][4:0]}];
        end
    end

    gv_dbf_filter u_filter (
        .bs       (f_bs_reg),
        .chroma   (f_chroma_reg),
        .alpha    (f_alpha_reg),
        .beta     (f_beta_reg),
        .tc0      (f_tc0_reg),
        .line_in  (f_line),
        .line_out (f_line_out)
    );

    // LOAD, OUTPUT AND SHIFT ADDRESSING
    reg        ld_valid_reg;
    reg [4:0]  ld_row_reg;
    reg        lb_valid_reg;
    reg [2:0]  lb_row_reg;
    wire       ld_issue  = (state_reg == S_LOAD) && (count_reg < 8'd24);
    // The line buffer is read after the luma rows are in, so that only one
    // client writes the luma array in any cycle.
    wire       lb_issue  = (state_reg == S_LOAD) && (count_reg >= 8'd16) && (count_reg < 8'd22) && (y_reg != 7'd0);
    wire [9:0] x_times6  = {1'b0, x_reg, 2'b00} + {2'b00, x_reg, 1'b0};

    assign rec_rd_en     = ld_issue;
    assign rec_rd_buf    = buf_reg;
    assign rec_rd_chroma = (count_reg >= 8'd16);
    assign rec_rd_row    = count_reg[3:0];

    wire [127:0] lb_rd_data;
    wire [TOP_W-1:0] top_rd_data;
    reg          top_load_reg;

    // output steps: previous MB (0..23), rows above this MB (24..27), this MB at the row end (28..51)
    wire [5:0] step      = count_reg[5:0];
    wire       region_a  = (step < 6'd24);
    wire       region_c  = (step >= 6'd28);
    wire [4:0] out_line  = region_c ? step[4:0] - 5'd28 : step[4:0];
    wire       is_luma   = (out_line < 5'd16) || (out_line >= 5'd24 && out_line < 5'd27);
    wire [4:0] src_row   = (out_line < 5'd16) ? out_line + 5'd4
                         : (out_line < 5'd24) ? out_line - 5'd14
                         : (out_line < 5'd27) ? out_line - 5'd23
                         : 5'd1;
    wire [4:0] src_col   = region_a ? 5'd0 : 5'd16;
    wire [2:0] out_mbx   = region_a ? x_reg[2:0] - 3'd1 : x_reg[2:0];
    wire       row_used  = (out_line < 5'd16) ? (last_row || out_line < 5'd13) : (last_row || out_line < 5'd23);
    wire       step_on   = region_a ? (x_reg != 7'd0 && row_used)
                         : region_c ? (last_col && row_used)
                         : (y_reg != 7'd0);
    wire       lb_row    = (out_line >= 5'd12 && out_line < 5'd16) || (out_line >= 5'd22 && out_line < 5'd24);
    wire       lb_step   = !last_row && lb_row && (region_a ? (x_reg != 7'd0) : region_c && last_col);
    wire [2:0] lb_slot   = (out_line < 5'd16) ? {1'b0, out_line[1:0]} : {2'b10, out_line[0]};
    wire [9:0] lb_base   = region_a ? x_times6 - 10'd6 : x_times6;
    wire [4:0] stage_line = out_line;
    wire       out_fire   = (state_reg == S_OUT) && (count_reg < NSTEPS);

    // OUTPUT PIPELINE
    // Luma rows come from the working array a cycle after the step, so every
    // write of the step is taken one cycle later.
    reg         o_luma_reg;
    reg         o_line_wr_reg;
    reg [9:0]   o_line_addr_reg;
    reg         o_stage_wr_reg;
    reg [7:0]   o_stage_addr_reg;
    reg [127:0] o_chroma_reg;
    wire [127:0] out_data = o_luma_reg ? work_rd_data : o_chroma_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            o_line_wr_reg  <= 1'b0;
            o_stage_wr_reg <= 1'b0;
        end else begin
            o_line_wr_reg  <= out_fire && lb_step;
            o_stage_wr_reg <= out_fire && step_on && !killed;
        end
    end

    always @(posedge clk) begin
        o_luma_reg       <= is_luma;
        o_line_addr_reg  <= lb_base + {7'd0, lb_slot};
        o_stage_addr_reg <= {out_mbx[2], stage_line, out_mbx[1:0]};
        for (b = 0; b < 16; b = b + 1) begin
            o_chroma_reg[b*8 +: 8] <= chroma_reg[{src_row[3:0], src_col + b[4:0]}];
        end
    end

    wire [1:0] half_busy;
    wire [4:0] prev_group = x_reg[6:2] - {4'd0, x_reg[1:0] == 2'b00};
    wire       half_prev = prev_group[0];
    wire       half_cur  = x_reg[2];
    wire       halves_free = !(x_reg != 7'd0 && half_busy[half_prev]) && !half_busy[half_cur];

    gv_ram_1r1w #(
        .WIDTH (128),
        .DEPTH (6*`GV_MAX_WIDTH_MBS)
    ) u_line (
        .clk     (clk),
        .wr_en   (o_line_wr_reg),
        .wr_addr (o_line_addr_reg),
        .wr_data (out_data),
        .rd_en   (lb_issue),
        .rd_addr (x_times6 + {7'd0, count_reg[2:0]}),
        .rd_data (lb_rd_data)
    );

    gv_ram_1r1w #(
        .WIDTH (TOP_W),
        .DEPTH (`GV_MAX_WIDTH_MBS)
    ) u_top (
        .clk     (clk),
        .wr_en   (state_reg == S_SHIFT),
        .wr_addr (x_reg),
        .wr_data (cur_top),
        .rd_en   (take),
        .rd_addr (in_tok[`GV_TOK_MBX_LSB +: `GV_MBX_W]),
        .rd_data (top_rd_data)
    );

    // GROUP HAND-OVER
    wire       grp_ready;
    wire       first_issue = (x_reg != 7'd0) && (x_reg[1:0] == 2'b00) && !issue_second_reg;
    wire [4:0] grp_index   = first_issue ? prev_group : x_reg[6:2];
    wire       grp_valid   = (state_reg == S_ISSUE) && !killed && (first_issue || last_col);
    wire [2:0] grp_count   = first_issue ? 3'd4 : {1'b0, x_reg[1:0]} + 3'd1;

    // CONTROL
    reg release_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg        <= S_IDLE;
            count_reg        <= 8'd0;
            ld_valid_reg     <= 1'b0;
            lb_valid_reg     <= 1'b0;
            top_load_reg     <= 1'b0;
            release_reg      <= 1'b0;
            issue_second_reg <= 1'b0;
            slot_reg         <= {`GV_SLOT_W{1'b0}};
            x_reg            <= {`GV_MBX_W{1'b0}};
            y_reg            <= {`GV_MBY_W{1'b0}};
        end else begin
            ld_valid_reg <= ld_issue && !killed;
            lb_valid_reg <= lb_issue && !killed;
            top_load_reg <= take && !in_killed;
            release_reg  <= 1'b0;
            if (state_reg != S_IDLE && killed) begin
                state_reg <= S_IDLE;
            end else begin
                case (state_reg)
                    S_IDLE: begin
                        count_reg        <= 8'd0;
                        issue_second_reg <= 1'b0;
                        if (take && !in_killed) begin
                            state_reg <= S_LOAD;
                            slot_reg  <= in_slot;
                            x_reg     <= in_tok[`GV_TOK_MBX_LSB +: `GV_MBX_W];
                            y_reg     <= in_tok[`GV_TOK_MBY_LSB +: `GV_MBY_W];
                        end
                    end
                    S_LOAD: begin
                        count_reg <= count_reg + 8'd1;
                        if (count_reg == 8'd24) begin
                            release_reg <= 1'b1;
                            count_reg   <= 8'd0;
                            state_reg   <= S_FILTER;
                        end
                    end
                    S_FILTER: begin
                        count_reg <= count_reg + 8'd1;
                        if (count_reg == NOPS + 1) begin
                            count_reg <= 8'd0;
                            state_reg <= S_WAIT;
                        end
                    end
                    S_WAIT: begin
                        if (halves_free) begin
                            state_reg <= S_OUT;
                        end
                    end
                    S_OUT: begin
                        count_reg <= count_reg + 8'd1;
                        if (count_reg == NSTEPS) begin
                            count_reg <= 8'd0;
                            state_reg <= S_ISSUE;
                        end
                    end
                    S_ISSUE: begin
                        if (!(first_issue || last_col) || (grp_valid && grp_ready)) begin
                            if (first_issue && last_col) begin
                                issue_second_reg <= 1'b1;
                            end else begin
                                state_reg <= S_SHIFT;
                            end
                        end
                    end
                    default: begin
                        state_reg <= S_IDLE;
                    end
                endcase
            end
        end
    end

    assign in_release = release_reg && !killed;

    always @(posedge clk) begin
        if (take) begin
            buf_reg <= in_buf;
            par_reg <= in_par;
        end
        if (top_load_reg) begin
            top_par_reg <= top_rd_data;
        end
        if (state_reg == S_SHIFT) begin
            left_par_reg <= par_reg;
            left_qpc_reg <= cur_qpc;
        end
    end

    // LUMA ARRAY
    // Loads, line-buffer rows and filtered lines never meet in one cycle
    wire         ld_luma  = ld_valid_reg && (ld_row_reg < 5'd16);
    wire         lb_luma  = lb_valid_reg && (lb_row_reg < 3'd4);
    wire         f_luma   = f_valid_reg && !f_chroma_reg;
    wire         filt_rd  = op_fire && !op_chroma;
    wire         out_rd   = out_fire && is_luma;
    wire [4:0]   work_wr_row = ld_luma ? ld_row_reg + 5'd4 : lb_luma ? {2'b00, lb_row_reg} : f_pos_reg[0][9:5];
    wire [4:0]   work_wr_col = (ld_luma || lb_luma) ? 5'd16 : f_pos_reg[0][4:0];
    wire [15:0]  work_wr_lanes = (ld_luma || lb_luma) ? 16'hffff : 16'h007e;
    wire [127:0] work_wr_data = ld_luma ? rec_rd_data : lb_luma ? lb_rd_data : {64'd0, f_line_out};

    gv_dbf_work u_work (
        .clk      (clk),
        .rst_n    (rst_n),
        .swap     (state_reg == S_SHIFT),
        .rd_en    (filt_rd || out_rd),
        .rd_vert  (filt_rd && op_horiz),
        .rd_row   (filt_rd ? pos[0][9:5] : src_row),
        .rd_col   (filt_rd ? pos[0][4:0] : src_col),
        .rd_data  (work_rd_data),
        .wr_en    (ld_luma || lb_luma || f_luma),
        .wr_vert  (f_luma && f_vert_reg),
        .wr_row   (work_wr_row),
        .wr_col   (work_wr_col),
        .wr_lanes (work_wr_lanes),
        .wr_data  (work_wr_data)
    );

    // CHROMA ARRAY
    always @(posedge clk) begin
        if (ld_valid_reg && ld_row_reg >= 5'd16) begin
            for (b = 0; b < 16; b = b + 1) begin
                chroma_reg[{{1'b0, ld_row_reg[2:0]} + 4'd2, 5'd16 + b[4:0]}] <= rec_rd_data[b*8 +: 8];
            end
        end
        if (lb_valid_reg && lb_row_reg >= 3'd4) begin
            for (b = 0; b < 16; b = b + 1) begin
                chroma_reg[{3'd0, lb_row_reg[0], 5'd16 + b[4:0]}] <= lb_rd_data[b*8 +: 8];
            end
        end
        if (f_valid_reg && f_chroma_reg) begin
            for (i = 3; i < 5; i = i + 1) begin
                chroma_reg[{f_pos_reg[i][8:5], f_pos_reg[i][4:0]}] <= f_line_out[i*8 +: 8];
            end
        end
        if (state_reg == S_SHIFT) begin
            for (i = 0; i < 10; i = i + 1) begin
                for (b = 0; b < 16; b = b + 1) begin
                    chroma_reg[{i[3:0], b[4:0]}] <= chroma_reg[{i[3:0], 5'd16 + b[4:0]}];
                end
            end
        end
    end

    always @(posedge clk) begin
        ld_row_reg <= count_reg[4:0];
        lb_row_reg <= count_reg[2:0];
    end

    // WRITEBACK
    wire [`GV_NUM_SLOTS-1:0] wb_busy;

    gv_dbf_wb u_wb (
        .clk            (clk),
        .rst_n          (rst_n),
        .desc_flat      (desc_flat),
        .slot_kill      (slot_kill),
        .busy           (wb_busy),
        .stage_wr_en    (o_stage_wr_reg && !killed),
        .stage_wr_addr  (o_stage_addr_reg),
        .stage_wr_data  (out_data),
        .half_busy      (half_busy),
        .grp_valid      (grp_valid),
        .grp_ready      (grp_ready),
        .grp_slot       (slot_reg),
        .grp_y          (y_reg),
        .grp_index      (grp_index),
        .grp_count      (grp_count),
        .grp_above      (y_reg != 7'd0),
        .grp_last_row   (last_row),
        .grp_frame_last (last_row && last_col && !first_issue),
        .m_awvalid      (m_awvalid),
        .m_awready      (m_awready),
        .m_awgrant      (m_awgrant),
        .m_awaddr       (m_awaddr),
        .m_awlen        (m_awlen),
        .m_wvalid       (m_wvalid),
        .m_wready       (m_wready),
        .m_wdata        (m_wdata),
        .m_wstrb        (m_wstrb),
        .m_wlast        (m_wlast),
        .m_bvalid       (m_bvalid),
        .m_bready       (m_bready),
        .m_bresp        (m_bresp),
        .err_valid      (err_valid),
        .err_slot       (err_slot),
        .done_valid     (done_valid),
        .done_slot      (done_slot),
        .done_status    (done_status)
    );

    genvar gs;
    generate
        for (gs = 0; gs < NSLOT; gs = gs + 1) begin : g_busy
            assign busy[gs] = wb_busy[gs] || (state_reg != S_IDLE && slot_reg == gs);
        end
    endgenerate

endmodule
