// CAVLC and Exp-Golomb bitstream writer
`include "gv_defs.vh"

module gv_bsw (
    input  wire                             clk,
    input  wire                             rst_in_n,
    input  wire [`GV_NUM_SLOTS*`GV_D_W-1:0] desc_flat,
    input  wire [`GV_NUM_SLOTS-1:0]         slot_kill,
    output wire [`GV_NUM_SLOTS-1:0]         busy,

    input  wire                             in_valid,
    output wire                             in_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The writer needs only the slot, the MB number and the frame flags
    input  wire [`GV_TOK_W-1:0]             in_tok,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             in_buf,
    input  wire [`GV_R_W-1:0]               in_hdr,
    output wire                             lvl_rd_en,
    output wire                             lvl_rd_buf,
    output wire [`GV_BLK_W-1:0]             lvl_rd_blk,
    input  wire [255:0]                     lvl_rd_data,
    output wire                             in_release,

    output wire                             bs_valid,
    input  wire                             bs_ready,
    output wire [127:0]                     bs_data,
    output wire [4:0]                       bs_nbytes,
    output wire                             bs_last,
    output wire [`GV_SLOT_W-1:0]            bs_slot,

    output wire                             done_valid,
    output wire [`GV_SLOT_W-1:0]            done_slot,
    output wire [31:0]                      done_bits,
    output wire [7:0]                       done_oversize,
    output wire [19:0]                      done_qp_sum
);

    // UNIT RESET
    wire rst_n;

    gv_rst_pipe u_rst_pipe (
        .clk       (clk),
        .rst_in_n  (rst_in_n),
        .rst_out_n (rst_n)
    );

    `include "gv_bsw_states.vh"

    // RECORD
    reg [`GV_R_W-1:0]     hdr_reg;
    reg [`GV_MBN_W-1:0]   mbn_reg;
    reg                   frame_first_reg;
    reg                   buf_reg;
    reg [`GV_SLOT_W-1:0]  slot_reg;
    reg [4:0]             state_reg;
    reg [4:0]             step_reg;
    reg                   pend_close_reg;
    reg                   pend_sps_reg;
    reg                   pend_slice_reg;
    reg                   pend_mb_reg;
    reg                   pend_final_reg;
    reg                   final_reg;      // closing the frame's last slice
    reg [19:0]            qp_sum_reg;
    reg [2:0]             pos_reg;        // bit position in the NAL modulo 8
    reg [12:0]            mb_bits_reg;
    reg [127:0]           pcm_reg;        // sample bytes of one level block
    integer               i;

    /* verilator lint_off UNUSEDSIGNAL */
    // Read by the bound checker only
    reg                   mb_check_reg;
    reg [12:0]            mb_check_bits_reg;
    reg [12:0]            mb_check_est_reg;
    reg                   end_check_reg;
    reg [7:0]             end_check_bits_reg;
    reg [7:0]             end_check_est_reg;
    /* verilator lint_on UNUSEDSIGNAL */

    // RECORD FIELDS OF THE SEQUENCER
    wire        d_pframe   = desc_flat[slot_reg*`GV_D_W + `GV_D_PFRAME];
    wire        r_skip     = hdr_reg[`GV_R_SKIP];
    wire        r_intra    = hdr_reg[`GV_R_INTRA];
    wire        r_i16      = hdr_reg[`GV_R_I16];
    wire        r_pcm      = hdr_reg[`GV_R_PCM];
    wire [4:0]  r_mb_type  = hdr_reg[`GV_R_MBTYPE_LSB +: 5];
    wire [5:0]  r_cbp      = hdr_reg[`GV_R_CBP_LSB +: 6];
    wire        r_start    = hdr_reg[`GV_R_SLICE_START];
    wire [4:0]  r_nmvd     = hdr_reg[`GV_R_NMVD_LSB +: 5];
    wire        frame_first = frame_first_reg;

    wire        is_i4   = r_intra && !r_i16 && !r_pcm;
    wire        is_p8x8 = d_pframe && !r_intra && ((r_mb_type == `GV_MBT_P8X8) || (r_mb_type == 5'd4));

    // ELEMENT REGISTER
    reg                   elem_valid_reg;
    reg [63:0]            elem_bits_reg;
    reg [6:0]             elem_len_reg;
    reg                   elem_raw_reg;
    reg                   elem_last_reg;
    reg [`GV_SLOT_W-1:0]  elem_slot_reg;

    wire                  resid_elem_valid;
    wire [63:0]           resid_elem_bits;
    wire [6:0]            resid_elem_len;
    wire                  pack_ready;
    wire                  abort = (state_reg != ST_IDLE) && slot_kill[slot_reg];

    wire elem_space = (!elem_valid_reg || (pack_ready && !resid_elem_valid)) && !resid_elem_valid;

    // CANDIDATE ELEMENT
    wire        cand_valid;
    wire [63:0] cand_bits;
    wire [6:0]  cand_len;
    wire        cand_raw;
    wire        cand_last;
    wire [1:0]  cand_class;

    gv_bsw_elem u_elem (
        .state       (state_reg),
        .step        (step_reg),
        .desc        (desc_flat[slot_reg*`GV_D_W +: `GV_D_W]),
        .hdr         (hdr_reg),
        .mbn         (mbn_reg),
        .frame_first (frame_first_reg),
        .final_slice (final_reg),
        .pos         (pos_reg),
        .pcm         (pcm_reg),
        .qp_sum      (qp_sum_reg),
        .cand_valid  (cand_valid),
        .cand_bits   (cand_bits),
        .cand_len    (cand_len),
        .cand_raw    (cand_raw),
        .cand_last   (cand_last),
        .cand_class  (cand_class)
    );

    wire take = cand_valid && elem_space && !abort;
    wire go   = (!cand_valid || elem_space) && !abort;

    // RESIDUAL BLOCK WALK
    wire [`GV_BLK_W-1:0] walk_blk = (step_reg == 5'd0) ? `GV_BLK_I16DC :
                                    (step_reg <= 5'd16) ? step_reg - 5'd1 : step_reg;
    wire       walk_coded  = (step_reg == 5'd0)  ? r_i16 :
                             (step_reg <= 5'd16) ? r_cbp[{1'b0, walk_blk[3:2]}] :
                             (step_reg <= 5'd18) ? (r_cbp[5:4] != 2'd0) :
                                                   (r_cbp[5:4] == 2'd2);
    wire       walk_dc     = (walk_blk == `GV_BLK_CBDC) || (walk_blk == `GV_BLK_CRDC);
    wire       walk_ac     = (walk_blk >= `GV_BLK_CBAC0) || (r_i16 && walk_blk < 5'd16);
    wire [6*32-1:0]   nc_all     = {30'd0, hdr_reg[`GV_R_NC_LSB +: 6*`GV_NUM_BLK]};
    wire [5*32-1:0]   total_all  = {25'd0, hdr_reg[`GV_R_TC_LSB +: 5*`GV_NUM_BLK]};
    wire signed [5:0] walk_nc    = nc_all[6*walk_blk +: 6];
    wire [4:0]        walk_total = total_all[5*walk_blk +: 5];
    wire       resid_idle;
    wire       resid_done;
    wire       resid_start = (state_reg == ST_BLOCK) && walk_coded && resid_idle && !elem_valid_reg && !abort;
    wire       resid_rd_en;
    wire       resid_rd_buf;
    wire [`GV_BLK_W-1:0] resid_rd_blk;
    wire       resid_load;
    wire [6:0] resid_load_len;

    wire pcm_rd_en = (state_reg == ST_PCM_READ) && !abort;

    assign lvl_rd_en  = resid_rd_en || pcm_rd_en;
    assign lvl_rd_buf = pcm_rd_en ? buf_reg : resid_rd_buf;
    assign lvl_rd_blk = pcm_rd_en ? step_reg : resid_rd_blk;

    gv_bsw_resid u_resid (
        .clk             (clk),
        .rst_n           (rst_n),
        .abort           (abort),
        .start           (resid_start),
        .start_buf       (buf_reg),
        .start_blk       (walk_blk),
        .start_nc        (walk_nc),
        .start_total     (walk_total),
        .start_chroma_dc (walk_dc),
        .start_ac        (walk_ac),
        .idle            (resid_idle),
        .done            (resid_done),
        .load            (resid_load),
        .load_len        (resid_load_len),
        .lvl_rd_en       (resid_rd_en),
        .lvl_rd_buf      (resid_rd_buf),
        .lvl_rd_blk      (resid_rd_blk),
        .lvl_rd_data     (lvl_rd_data),
        .elem_valid      (resid_elem_valid),
        .elem_ready      (pack_ready),
        .elem_bits       (resid_elem_bits),
        .elem_len        (resid_elem_len)
    );

    // SEQUENCER
    wire accept = (state_reg == ST_IDLE) && in_valid;
    wire keep   = accept && !slot_kill[in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]];

    assign in_ready   = (state_reg == ST_IDLE);
    assign in_release = (state_reg == ST_MB_END) && !abort;

    reg [4:0] state_next;
    reg [4:0] step_next;

    always @(*) begin
        state_next = state_reg;
        step_next  = step_reg;
        case (state_reg)
            ST_IDLE: begin
                if (keep) begin
                    state_next = ST_DISPATCH;
                end
            end
            ST_DISPATCH: begin
                step_next = 5'd0;
                if (pend_close_reg) begin
                    state_next = ST_CLOSE;
                end else if (pend_sps_reg) begin
                    state_next = ST_SPS;
                end else if (pend_slice_reg) begin
                    state_next = ST_SLICE;
                end else if (pend_mb_reg) begin
                    state_next = r_skip ? ST_MB_END : (d_pframe ? ST_SKIP_RUN : ST_MB_TYPE);
                end else if (pend_final_reg) begin
                    state_next = ST_CLOSE;
                end else begin
                    state_next = ST_IDLE;
                end
            end
            ST_CLOSE: begin
                if (go) begin
                    state_next = ST_TRAIL;
                end
            end
            ST_TRAIL: begin
                if (go) begin
                    state_next = final_reg ? ST_END : ST_DISPATCH;
                end
            end
            ST_SPS: begin
                if (go) begin
                    step_next = step_reg + 5'd1;
                    if (step_reg == 5'd7) begin
                        state_next = ST_PPS;
                        step_next  = 5'd0;
                    end
                end
            end
            ST_PPS: begin
                if (go) begin
                    step_next = step_reg + 5'd1;
                    if (step_reg == 5'd3) begin
                        state_next = ST_DISPATCH;
                    end
                end
            end
            ST_SLICE: begin
                if (go) begin
                    step_next = step_reg + 5'd1;
                    if (step_reg == 5'd8) begin
                        state_next = ST_DISPATCH;
                    end
                end
            end
            ST_SKIP_RUN: begin
                if (go) begin
                    state_next = ST_MB_TYPE;
                end
            end
            ST_MB_TYPE: begin
                if (go) begin
                    state_next = r_pcm   ? ST_PCM_PAD :
                                 is_p8x8 ? ST_SUB :
                                 is_i4   ? ST_I4 :
                                 r_intra ? ST_CHROMA : ST_MVD;
                end
            end
            ST_PCM_PAD: begin
                if (go) begin
                    state_next = ST_PCM_READ;
                end
            end
            ST_PCM_READ: begin
                if (!abort) begin
                    state_next = ST_PCM_LOAD;
                end
            end
            ST_PCM_LOAD: begin
                state_next = ST_PCM_LOW;
            end
            ST_PCM_LOW: begin
                if (go) begin
                    state_next = ST_PCM_HIGH;
                end
            end
            ST_PCM_HIGH: begin
                if (go) begin
                    step_next  = step_reg + 5'd1;
                    state_next = (step_reg == 5'd23) ? ST_MB_END : ST_PCM_READ;
                end
            end
            ST_SUB: begin
                if (go) begin
                    step_next = step_reg + 5'd1;
                    if (step_reg == 5'd3) begin
                        state_next = ST_MVD;
                        step_next  = 5'd0;
                    end
                end
            end
            ST_I4: begin
                if (go) begin
                    step_next = step_reg + 5'd1;
                    if (step_reg == 5'd15) begin
                        state_next = ST_CHROMA;
                        step_next  = 5'd0;
                    end
                end
            end
            ST_CHROMA: begin
                if (go) begin
                    state_next = ST_CBP;
                end
            end
            ST_MVD: begin
                if (go) begin
                    step_next = step_reg + 5'd1;
                    if (step_reg + 5'd1 >= r_nmvd) begin
                        state_next = ST_CBP;
                        step_next  = 5'd0;
                    end
                end
            end
            ST_CBP: begin
                if (go) begin
                    state_next = ST_DQP;
                end
            end
            ST_DQP: begin
                if (go) begin
                    state_next = ST_BLOCK;
                    step_next  = 5'd0;
                end
            end
            ST_BLOCK: begin
                if (resid_start) begin
                    state_next = ST_BLOCK_WT;
                end else if (!walk_coded) begin
                    step_next  = step_reg + 5'd1;
                    state_next = (step_reg == 5'd26) ? ST_MB_END : ST_BLOCK;
                end
            end
            ST_BLOCK_WT: begin
                if (resid_done) begin
                    step_next  = step_reg + 5'd1;
                    state_next = (step_reg == 5'd26) ? ST_MB_END : ST_BLOCK;
                end
            end
            ST_MB_END: begin
                state_next = ST_DISPATCH;
            end
            ST_END: begin
                if (go) begin
                    state_next = ST_IDLE;
                end
            end
            default: begin
                state_next = ST_IDLE;
            end
        endcase
        if (abort) begin
            state_next = ST_IDLE;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg      <= ST_IDLE;
            step_reg       <= 5'd0;
            pend_close_reg <= 1'b0;
            pend_sps_reg   <= 1'b0;
            pend_slice_reg <= 1'b0;
            pend_mb_reg    <= 1'b0;
            pend_final_reg <= 1'b0;
            final_reg      <= 1'b0;
            qp_sum_reg     <= 20'd0;
            pos_reg        <= 3'd0;
            mb_bits_reg    <= 13'd0;
        end else begin
            state_reg <= state_next;
            step_reg  <= step_next;

            if (keep) begin
                pend_close_reg <= in_hdr[`GV_R_SLICE_START] && !in_tok[`GV_TOK_FRM_FIRST];
                pend_sps_reg   <= in_tok[`GV_TOK_FRM_FIRST] &&
                                  desc_flat[in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W]*`GV_D_W + `GV_D_IDR];
                pend_slice_reg <= in_hdr[`GV_R_SLICE_START] || in_tok[`GV_TOK_FRM_FIRST];
                pend_mb_reg    <= 1'b1;
                pend_final_reg <= in_tok[`GV_TOK_FRM_LAST];
                final_reg      <= 1'b0;
                mb_bits_reg    <= 13'd0;
                qp_sum_reg     <= (in_tok[`GV_TOK_FRM_FIRST] ? 20'd0 : qp_sum_reg) +
                                  {14'd0, in_hdr[`GV_R_QP_LSB +: 6]};
            end

            if (state_reg == ST_TRAIL && go) begin
                if (pend_close_reg) begin
                    pend_close_reg <= 1'b0;
                end else begin
                    pend_final_reg <= 1'b0;
                end
            end
            if (state_reg == ST_DISPATCH && !pend_close_reg && !pend_sps_reg && !pend_slice_reg &&
                !pend_mb_reg && pend_final_reg) begin
                final_reg <= 1'b1;
            end
            if (state_reg == ST_PPS && go && step_reg == 5'd3) begin
                pend_sps_reg <= 1'b0;
            end
            if (state_reg == ST_SLICE && go && step_reg == 5'd8) begin
                pend_slice_reg <= 1'b0;
            end
            if (state_reg == ST_MB_END) begin
                pend_mb_reg <= 1'b0;
            end

            // Bit position and MB bit count
            if (take) begin
                pos_reg <= cand_raw ? 3'd0 : pos_reg + cand_len[2:0];
                if (cand_class == CL_MB) begin
                    mb_bits_reg <= mb_bits_reg + {6'd0, cand_len};
                end
            end else if (resid_load) begin
                pos_reg     <= pos_reg + resid_load_len[2:0];
                mb_bits_reg <= mb_bits_reg + {6'd0, resid_load_len};
            end
        end
    end

    always @(posedge clk) begin
        if (keep) begin
            hdr_reg         <= in_hdr;
            mbn_reg         <= in_tok[`GV_TOK_MBN_LSB +: `GV_MBN_W];
            frame_first_reg <= in_tok[`GV_TOK_FRM_FIRST];
            buf_reg  <= in_buf;
            slot_reg <= in_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W];
        end
        if (state_reg == ST_PCM_LOAD) begin
            for (i = 0; i < 16; i = i + 1) begin
                pcm_reg[8*i +: 8] <= lvl_rd_data[16*i +: 8];
            end
        end
    end

    // CHECK POINTS
    always @(posedge clk) begin
        if (!rst_n) begin
            mb_check_reg  <= 1'b0;
            end_check_reg <= 1'b0;
        end else begin
            mb_check_reg  <= (state_reg == ST_MB_END) && !abort;
            end_check_reg <= (state_reg == ST_CLOSE) && go && !(final_reg && r_start && !frame_first);
        end
    end

    always @(posedge clk) begin
        if (state_reg == ST_MB_END) begin
            mb_check_bits_reg <= mb_bits_reg;
            mb_check_est_reg  <= hdr_reg[`GV_R_EST_BITS_LSB +: 13];
        end
        if (state_reg == ST_CLOSE) begin
            end_check_bits_reg <= cand_valid ? {1'b0, cand_len} : 8'd0;
            end_check_est_reg  <= hdr_reg[`GV_R_END_BITS_LSB +: 8];
        end
    end

    // ELEMENT REGISTER
    always @(posedge clk) begin
        if (!rst_n) begin
            elem_valid_reg <= 1'b0;
        end else if (take) begin
            elem_valid_reg <= 1'b1;
        end else if ((pack_ready && !resid_elem_valid) || slot_kill[elem_slot_reg]) begin
            elem_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (take) begin
            elem_bits_reg <= cand_bits;
            elem_len_reg  <= cand_len;
            elem_raw_reg  <= cand_raw;
            elem_last_reg <= cand_last;
            elem_slot_reg <= slot_reg;
        end
    end

    // PACKER AND OUTPUT
    wire                  pack_valid = resid_elem_valid || elem_valid_reg;
    wire [63:0]           pack_bits  = resid_elem_valid ? resid_elem_bits : elem_bits_reg;
    wire [6:0]            pack_len   = resid_elem_valid ? resid_elem_len : elem_len_reg;
    wire                  pack_raw   = !resid_elem_valid && elem_raw_reg;
    wire                  pack_last  = !resid_elem_valid && elem_last_reg;
    wire [`GV_SLOT_W-1:0] pack_slot  = resid_elem_valid ? slot_reg : elem_slot_reg;
    wire [`GV_NUM_SLOTS-1:0] pack_busy;
    wire [`GV_NUM_SLOTS-1:0] nal_busy;

    wire        byte_in_valid;
    wire        byte_in_ready;
    wire [12:0] byte_in_data;
    wire        byte_out_valid;
    wire        byte_out_ready;
    wire [12:0] byte_out_data;
    wire        info_in_valid;
    wire        info_in_ready;
    wire [19:0] info_in_qp_sum;
    wire        info_out_valid;
    wire        info_out_ready;
    wire [19:0] info_out_qp_sum;
    /* verilator lint_off UNUSEDSIGNAL */
    // Occupancies are not needed, and the emulation prevention count is read by the unit testbench
    wire [3:0]  byte_count;
    wire [1:0]  info_count;
    wire [15:0] done_ep_bytes;
    /* verilator lint_on UNUSEDSIGNAL */

    gv_bsw_pack u_pack (
        .clk         (clk),
        .rst_n       (rst_n),
        .slot_kill   (slot_kill),
        .busy        (pack_busy),
        .elem_valid  (pack_valid),
        .elem_ready  (pack_ready),
        .elem_bits   (pack_bits),
        .elem_len    (pack_len),
        .elem_raw    (pack_raw),
        .elem_last   (pack_last),
        .elem_slot   (pack_slot),
        .byte_valid  (byte_in_valid),
        .byte_ready  (byte_in_ready),
        .byte_data   (byte_in_data),
        .info_valid  (info_in_valid),
        .info_ready  (info_in_ready),
        .info_qp_sum (info_in_qp_sum)
    );

    gv_fifo #(
        .WIDTH (13),
        .DEPTH (8)
    ) u_byte_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (1'b0),
        .in_valid  (byte_in_valid),
        .in_ready  (byte_in_ready),
        .in_data   (byte_in_data),
        .out_valid (byte_out_valid),
        .out_ready (byte_out_ready),
        .out_data  (byte_out_data),
        .count     (byte_count)
    );

    gv_fifo #(
        .WIDTH (20),
        .DEPTH (2)
    ) u_info_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (1'b0),
        .in_valid  (info_in_valid),
        .in_ready  (info_in_ready),
        .in_data   (info_in_qp_sum),
        .out_valid (info_out_valid),
        .out_ready (info_out_ready),
        .out_data  (info_out_qp_sum),
        .count     (info_count)
    );

    gv_bsw_nal u_nal (
        .clk           (clk),
        .rst_n         (rst_n),
        .desc_flat     (desc_flat),
        .slot_kill     (slot_kill),
        .busy          (nal_busy),
        .byte_valid    (byte_out_valid),
        .byte_ready    (byte_out_ready),
        .byte_data     (byte_out_data),
        .info_valid    (info_out_valid),
        .info_ready    (info_out_ready),
        .info_qp_sum   (info_out_qp_sum),
        .bs_valid      (bs_valid),
        .bs_ready      (bs_ready),
        .bs_data       (bs_data),
        .bs_nbytes     (bs_nbytes),
        .bs_last       (bs_last),
        .bs_slot       (bs_slot),
        .done_valid    (done_valid),
        .done_slot     (done_slot),
        .done_bits     (done_bits),
        .done_oversize (done_oversize),
        .done_qp_sum   (done_qp_sum),
        .done_ep_bytes (done_ep_bytes)
    );

    // BUSY PER SLOT
    reg [3:0] fifo_slot_count [0:`GV_NUM_SLOTS-1];
    wire      fifo_push = byte_in_valid && byte_in_ready;
    wire      fifo_pop  = byte_out_valid && byte_out_ready;

    genvar s;
    generate
        for (s = 0; s < `GV_NUM_SLOTS; s = s + 1) begin : g_busy
            wire push_here = fifo_push && (byte_in_data[12:11] == s);
            wire pop_here  = fifo_pop && (byte_out_data[12:11] == s);

            always @(posedge clk) begin
                if (!rst_n) begin
                    fifo_slot_count[s] <= 4'd0;
                end else if (push_here && !pop_here) begin
                    fifo_slot_count[s] <= fifo_slot_count[s] + 4'd1;
                end else if (pop_here && !push_here) begin
                    fifo_slot_count[s] <= fifo_slot_count[s] - 4'd1;
                end
            end

            assign busy[s] = ((state_reg != ST_IDLE) && (slot_reg == s)) ||
                             (elem_valid_reg && (elem_slot_reg == s)) ||
                             (resid_elem_valid && (slot_reg == s)) ||
                             pack_busy[s] || (fifo_slot_count[s] != 4'd0) || nal_busy[s];
        end
    endgenerate

endmodule
