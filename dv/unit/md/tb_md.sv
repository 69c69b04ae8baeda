`include "gv_defs.vh"

module tb_md #(
    parameter INTER_ENABLE = 1
);

    import "DPI-C" function void md_c_frame(input int seed, input int w, input int h, input int pf, input int qp,
                                            input int cqp, input int idr, input int idrid, input int fnum,
                                            input int idc, input int alpha, input int beta, input int noise,
                                            input int smax, input int epres);
    import "DPI-C" function void md_c_dqp_max(input int dqp);
    import "DPI-C" function int md_c_slices();
    import "DPI-C" function int md_c_oversize_slices();
    import "DPI-C" function int md_c_src(input int p, input int x, input int y);
    import "DPI-C" function int md_c_win(input int chroma, input int mbx, input int mby, input int dy, input int dx,
                                         input int j);
    import "DPI-C" function void md_c_gen_fme(input int mbx, input int mby, input int eskip_mode);
    import "DPI-C" function int md_c_fc_mv(input int c, input int b, input int comp);
    import "DPI-C" function int md_c_fc_cost(input int c);
    import "DPI-C" function int md_c_fc_sub();
    import "DPI-C" function int md_c_fc_pred(input int c, input int chroma, input int row, input int j);
    import "DPI-C" function int md_c_eskip();
    import "DPI-C" function int md_c_skipmv(input int comp);
    import "DPI-C" function int md_c_check(input int mbx, input int mby, input int last, input int rcqp,
                                           input bit [807:0] hdr, input bit [357:0] par,
                                           input bit [27*256-1:0] lvl, input bit [24*128-1:0] rrow,
                                           output int est);
    import "DPI-C" function int md_c_pcm_mbs();
    import "DPI-C" function int md_c_bottom_mv(input int mbx, input int mby, input int k, input int comp);

    `include "gv_md_states.vh"

    // CLOCK AND RESET
    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1 clk = !clk;

    // DUT PORTS
    reg  [`GV_NUM_SLOTS*`GV_D_W-1:0]  desc_flat;
    reg  [`GV_NUM_SLOTS-1:0]          slot_kill;
    wire [`GV_NUM_SLOTS-1:0]          busy;
    reg                               in_valid;
    wire                              in_ready;
    reg  [`GV_TOK_W-1:0]              in_tok;
    reg  [`GV_SRC_SLOT_W-1:0]         in_src_slot;
    reg  [`GV_FR_W-1:0]               in_res;
    reg                               in_buf;
    wire                              pred_rd_en;
    wire                              pred_rd_buf;
    wire [1:0]                        pred_rd_cand;
    wire                              pred_rd_chroma;
    wire [3:0]                        pred_rd_row;
    reg  [127:0]                      pred_rd_data;
    wire                              pred_release;
    wire                              src_rd_en;
    wire [`GV_SRC_SLOT_W-1:0]         src_rd_slot;
    wire                              src_rd_chroma;
    wire [3:0]                        src_rd_row;
    reg  [127:0]                      src_rd_data;
    wire                              src_release;
    wire                              win_rd_valid;
    reg                               win_rd_ready;
    wire                              win_rd_chroma;
    wire [6:0]                        win_rd_dy;
    wire [7:0]                        win_rd_dx;
    reg                               win_rd_rvalid;
    reg  [255:0]                      win_rd_data;
    wire                              win_done;
    reg  [`GV_NUM_SLOTS*`GV_QP_W-1:0] rc_mb_qp;
    wire                              mb_bits_valid;
    wire [`GV_SLOT_W-1:0]             mb_bits_slot;
    wire [12:0]                       mb_bits;
    wire                              done_valid;
    wire [`GV_TOK_W-1:0]              done_tok;
    wire [`GV_MDI_W-1:0]              done_info;
    wire                              bsw_valid;
    reg                               bsw_ready;
    wire [`GV_TOK_W-1:0]              bsw_tok;
    wire                              bsw_buf;
    wire [`GV_R_W-1:0]                bsw_hdr;
    reg                               lvl_rd_en;
    reg                               lvl_rd_buf;
    reg  [`GV_BLK_W-1:0]              lvl_rd_blk;
    wire [255:0]                      lvl_rd_data;
    reg                               bsw_release;
    wire                              dbf_valid;
    reg                               dbf_ready;
    wire [`GV_TOK_W-1:0]              dbf_tok;
    wire                              dbf_buf;
    wire [`GV_F_W-1:0]                dbf_par;
    reg                               rec_rd_en;
    reg                               rec_rd_buf;
    reg                               rec_rd_chroma;
    reg  [3:0]                        rec_rd_row;
    wire [127:0]                      rec_rd_data;
    reg                               dbf_release;

    gv_md #(
        .INTER_ENABLE (INTER_ENABLE)
    ) dut (
        .clk            (clk),
        .rst_in_n       (rst_n),
        .desc_flat      (desc_flat),
        .slot_kill      (slot_kill),
        .busy           (busy),
        .in_valid       (in_valid),
        .in_ready       (in_ready),
        .in_tok         (in_tok),
        .in_src_slot    (in_src_slot),
        .in_res         (in_res),
        .in_buf         (in_buf),
        .pred_rd_en     (pred_rd_en),
        .pred_rd_buf    (pred_rd_buf),
        .pred_rd_cand   (pred_rd_cand),
        .pred_rd_chroma (pred_rd_chroma),
        .pred_rd_row    (pred_rd_row),
        .pred_rd_data   (pred_rd_data),
        .pred_release   (pred_release),
        .src_rd_en      (src_rd_en),
        .src_rd_slot    (src_rd_slot),
        .src_rd_chroma  (src_rd_chroma),
        .src_rd_row     (src_rd_row),
        .src_rd_data    (src_rd_data),
        .src_release    (src_release),
        .win_rd_valid   (win_rd_valid),
        .win_rd_ready   (win_rd_ready),
        .win_rd_chroma  (win_rd_chroma),
        .win_rd_dy      (win_rd_dy),
        .win_rd_dx      (win_rd_dx),
        .win_rd_rvalid  (win_rd_rvalid),
        .win_rd_data    (win_rd_data),
        .win_done       (win_done),
        .rc_mb_qp       (rc_mb_qp),
        .mb_bits_valid  (mb_bits_valid),
        .mb_bits_slot   (mb_bits_slot),
        .mb_bits        (mb_bits),
        .done_valid     (done_valid),
        .done_tok       (done_tok),
        .done_info      (done_info),
        .bsw_valid      (bsw_valid),
        .bsw_ready      (bsw_ready),
        .bsw_tok        (bsw_tok),
        .bsw_buf        (bsw_buf),
        .bsw_hdr        (bsw_hdr),
        .lvl_rd_en      (lvl_rd_en),
        .lvl_rd_buf     (lvl_rd_buf),
        .lvl_rd_blk     (lvl_rd_blk),
        .lvl_rd_data    (lvl_rd_data),
        .bsw_release    (bsw_release),
        .dbf_valid      (dbf_valid),
        .dbf_ready      (dbf_ready),
        .dbf_tok        (dbf_tok),
        .dbf_buf        (dbf_buf),
        .dbf_par        (dbf_par),
        .rec_rd_en      (rec_rd_en),
        .rec_rd_buf     (rec_rd_buf),
        .rec_rd_chroma  (rec_rd_chroma),
        .rec_rd_row     (rec_rd_row),
        .rec_rd_data    (rec_rd_data),
        .dbf_release    (dbf_release)
    );

    // CHECKERS AT POWER-ON
    // The unit registers its reset, so at the first edge its checkers would
    // see the random start state. They are held off until the reset reaches it.
    initial begin
        $assertoff(0, dut);
        @(posedge clk);
        @(negedge clk);
        $asserton(0, dut);
    end

    // TEST STATE
    int      errors = 0;
    int      cycle = 0;
    int      last_progress = 0;
    int      checked = 0;          // MBs of the current frame checked
    int      frame_wmb;
    int      frame_hmb;
    int      frame_slot;
    bit      frame_overlap;        // feed ahead and release each buffer while the next MB is copied
    int      copy_releases = 0;    // releases seen while the output buffers were being filled
    int      frame_killed = 0;
    int      feed_mbx;
    int      feed_mby;
    int      slot_mbx [0:7];       // MB held in each source slot
    int      slot_mby [0:7];
    int      total_mbs = 0;
    longint  md_cycles_sum = 0;
    int      md_cycles_max = 0;
    int      accept_cycle;
    bit      decide_open = 0;      // the first decision of the accepted MB is pending
    longint  decide_sum = 0;
    int      decide_max = 0;
    int      decide_count = 0;
    int      block_start = 0;      // intra 4x4 block, search to choice
    int      block_max = 0;
    int      block_min = 0;
    bit [2:0] i4_state_last = '0;
    int      timed_mbs = 0;
    int      expect_bits [$];
    bit [`GV_MDI_W-1:0] done_q [$];
    int      killed_outputs = 0;
    int      pcm_count = 0;
    int      lone_skip_count = 0;
    int      skip_count = 0;
    int      i16_count = 0;
    int      i4_count = 0;
    int      inter_count = 0;
    int      fed_qp [0:1023];      // rate control QP of each MB of the frame
    int      drained = 0;          // lane 0 blocks entered since the last kill at a coding point
    int      drained_inside = 0;   // those whose nC reads a count of their own macroblock
    int      drained_nc_max = 0;   // largest nC that the neighbour counts gave them
    int      drained_nc_unknown = 0;
    int      drained_dc = 0;       // luma DC blocks entered in lane 1
    bit      scramble = 0;         // counts set out of range at each kill
    int      scrambles = 0;
    int      kills = 0;
    bit [`GV_NUM_SLOTS-1:0] kill_last = '0;
    bit      drop_seen = 0;

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle - last_progress > 20000) begin
            $fatal(1, "watchdog: no macroblock finished for 20000 cycles");
        end
    end

    // SOURCE AND PREDICTION READ PORTS
    // The monitors below sample the DUT only out of reset, because it starts
    // from a random state and its outputs mean nothing before the reset.
    always @(posedge clk) begin
        if (rst_n) begin
            if (src_rd_en) begin
                for (int j = 0; j < 16; j++) begin
                    if (!src_rd_chroma) begin
                        src_rd_data[8*j +: 8] <= md_c_src(0, 16*slot_mbx[src_rd_slot] + j,
                                                          16*slot_mby[src_rd_slot] + src_rd_row);
                    end else begin
                        src_rd_data[8*j +: 8] <= md_c_src(1 + (j % 2), 8*slot_mbx[src_rd_slot] + j/2,
                                                          8*slot_mby[src_rd_slot] + src_rd_row);
                    end
                end
            end
            if (pred_rd_en) begin
                if (pred_rd_buf !== in_buf && !slot_kill[frame_slot]) begin
                    $error("prediction read from buffer %0d, token came with %0d", pred_rd_buf, in_buf);
                    errors++;
                end
                for (int j = 0; j < 16; j++) begin
                    pred_rd_data[8*j +: 8] <= md_c_fc_pred(pred_rd_cand, pred_rd_chroma, pred_rd_row, j);
                end
            end
        end
    end

    // WINDOW PORT SHARED WITH FME
    // FME reads the window in bursts of 2 to 7 cycles, now and then 16 to 31, with 1 to 3 free cycles
    // between them, which leaves MD about one cycle in four
    bit        win_pipe_v [0:1];
    bit [255:0] win_pipe_d [0:1];
    int        fme_busy_left = 0;
    int        fme_free_left = 0;
    always @(posedge clk) begin
        if (fme_busy_left > 0) begin
            fme_busy_left--;
            win_rd_ready <= 1'b0;
        end else if (fme_free_left > 0) begin
            fme_free_left--;
            win_rd_ready <= 1'b1;
        end else begin
            fme_busy_left = ($urandom % 10 == 0) ? 15 + $urandom % 16 : 1 + $urandom % 6;
            fme_free_left = 1 + $urandom % 3;
            win_rd_ready <= 1'b0;
        end
        win_pipe_v[0] <= rst_n && win_rd_valid && win_rd_ready;
        if (rst_n && win_rd_valid && win_rd_ready) begin
            for (int j = 0; j < 32; j++) begin
                win_pipe_d[0][8*j +: 8] <= md_c_win(win_rd_chroma, feed_mbx, feed_mby, $signed(win_rd_dy),
                                                    $signed(win_rd_dx), j);
            end
        end
        win_pipe_v[1] <= win_pipe_v[0];
        win_pipe_d[1] <= win_pipe_d[0];
        win_rd_rvalid <= win_pipe_v[1];
        win_rd_data   <= win_pipe_d[1];
    end

    // DONE AND BITS MONITORS
    always @(posedge clk) begin
        if (rst_n) begin
            if (done_valid) begin
                last_progress <= cycle;
                done_q.push_back(done_info);
                md_cycles_sum += cycle - accept_cycle;
                if (cycle - accept_cycle > md_cycles_max) begin
                    md_cycles_max = cycle - accept_cycle;
                end
                timed_mbs++;
                if (slot_kill[done_tok[1:0]]) begin
                    $error("done broadcast for a killed slot");
                    errors++;
                end
            end
            if (mb_bits_valid) begin
                expect_bits.push_back(mb_bits);
                if (mb_bits_slot != frame_slot) begin
                    $error("mb_bits slot %0d", mb_bits_slot);
                    errors++;
                end
            end
            if (in_valid && in_ready) begin
                accept_cycle <= cycle;
                decide_open  <= 1'b1;
            end

            // Intra 4x4 blocks, from the search state (1) to the choice (4) of the candidate unit
            i4_state_last <= dut.u_cand.u_i4.state_reg;
            if (dut.u_cand.u_i4.state_reg == 3'd1 && i4_state_last != 3'd1) begin
                block_start <= cycle;
            end
            if (dut.u_cand.u_i4.state_reg == 3'd4 && i4_state_last != 3'd4) begin
                if (cycle - block_start > block_max) begin
                    block_max = cycle - block_start;
                end
                if (block_min == 0 || cycle - block_start < block_min) begin
                    block_min = cycle - block_start;
                end
            end

            // First decision, before any second pass for slice fit; S_FINAL is state 19 of the DUT
            if (decide_open && dut.u_seq.state_reg == 5'd19) begin
                decide_open <= 1'b0;
                decide_sum += cycle - accept_cycle;
                decide_count++;
                if (cycle - accept_cycle > decide_max) begin
                    decide_max = cycle - accept_cycle;
                end
            end
            if ((src_release || pred_release) && slot_kill[frame_slot]) begin
                $error("release for a killed slot");
                errors++;
            end
        end else begin
            i4_state_last <= 3'd0;
        end
    end

    // OUTPUT CONSUMER
    bit [807:0]        c_hdr;
    bit [357:0]        c_par;
    bit [27*256-1:0]   c_lvl;
    bit [24*128-1:0]   c_rec;
    bit [`GV_TOK_W-1:0] c_tok;
    int                est;

    task automatic consume_one();
        int mbx;
        int mby;
        int bits_seen;
        bit own_close;
        bit lvl_buf;
        bit rec_buf;
        bit [`GV_MDI_W-1:0] info;
        bit [`GV_MDI_W-1:0] want;
        // Writer side
        while (!bsw_valid && !slot_kill[frame_slot]) @(posedge clk);
        if (slot_kill[frame_slot]) begin
            return;
        end
        repeat ($urandom % 6) @(posedge clk);
        bsw_ready <= 1'b1;
        @(posedge clk);
        while (!bsw_valid && !slot_kill[frame_slot]) @(posedge clk);
        if (slot_kill[frame_slot]) begin
            bsw_ready <= 1'b0;
            return;
        end
        c_tok = bsw_tok;
        c_hdr = bsw_hdr;
        lvl_buf = bsw_buf;
        bsw_ready <= 1'b0;
        for (int b = 0; b <= 27; b++) begin
            lvl_rd_en  <= (b < 27);
            lvl_rd_buf <= lvl_buf;
            lvl_rd_blk <= b[4:0];
            @(posedge clk);
            if (b > 0) begin
                #0 c_lvl[256*(b-1) +: 256] = lvl_rd_data;
            end
        end
        lvl_rd_en <= 1'b0;

        // Deblocking side
        repeat ($urandom % 6) @(posedge clk);
        while (!dbf_valid && !slot_kill[frame_slot]) @(posedge clk);
        dbf_ready <= 1'b1;
        @(posedge clk);
        while (!dbf_valid && !slot_kill[frame_slot]) @(posedge clk);
        c_par = dbf_par;
        rec_buf = dbf_buf;
        if (dbf_tok !== c_tok) begin
            $error("deblocking and writer tokens differ");
            errors++;
        end
        dbf_ready <= 1'b0;
        for (int r = 0; r <= 24; r++) begin
            rec_rd_en     <= (r < 24);
            rec_rd_buf    <= rec_buf;
            rec_rd_chroma <= (r >= 16);
            rec_rd_row    <= (r >= 16) ? r - 16 : r;
            @(posedge clk);
            if (r > 0) begin
                #0 c_rec[128*(r-1) +: 128] = rec_rd_data;
            end
        end
        rec_rd_en <= 1'b0;

        mbx = c_tok[`GV_TOK_MBX_LSB +: 7];
        mby = c_tok[`GV_TOK_MBY_LSB +: 7];
        if (slot_kill[c_tok[1:0]]) begin
            killed_outputs++;
            return;
        end
        errors += md_c_check(mbx, mby, c_tok[`GV_TOK_FRM_LAST], fed_qp[mby*frame_wmb + mbx], c_hdr, c_par, c_lvl,
                             c_rec, est);
        if (c_hdr[`GV_R_PCM]) pcm_count++;
        else if (c_hdr[`GV_R_SKIP]) skip_count++;
        else if (c_hdr[`GV_R_I16]) i16_count++;
        else if (c_hdr[`GV_R_INTRA]) i4_count++;
        else inter_count++;

        // Bits report and done broadcast in MB order
        if (expect_bits.size() == 0) begin
            $error("no mb_bits report for MB (%0d,%0d)", mbx, mby);
            errors++;
        end else begin
            bits_seen = expect_bits.pop_front();
            // A skipped last MB that opens its own slice also pays that slice's closing run of 1
            own_close = c_tok[`GV_TOK_FRM_LAST] && c_hdr[`GV_R_SKIP] && c_hdr[`GV_R_SLICE_START] &&
                        (mbx != 0 || mby != 0);
            if (own_close) lone_skip_count++;
            if (bits_seen != (c_hdr[`GV_R_SKIP] ? 0 : est) + c_hdr[`GV_R_END_BITS_LSB +: 8] + (own_close ? 3 : 0)) begin
                $error("mb_bits %0d for MB (%0d,%0d), record says %0d", bits_seen, mbx, mby, est);
                errors++;
            end
        end
        if (done_q.size() == 0) begin
            $error("no done broadcast for MB (%0d,%0d)", mbx, mby);
            errors++;
        end else begin
            info = done_q.pop_front();
            want = '0;
            want[`GV_MDI_INTER] = !c_hdr[`GV_R_INTRA] && !c_hdr[`GV_R_PCM];
            if (want[`GV_MDI_INTER]) begin
                for (int k = 0; k < 4; k++) begin
                    want[20*k +: 10] = md_c_bottom_mv(mbx, mby, k, 0);
                    want[20*k + 10 +: 10] = md_c_bottom_mv(mbx, mby, k, 1);
                end
            end
            if (info !== want) begin
                $error("done broadcast of MB (%0d,%0d) differs", mbx, mby);
                errors++;
            end
        end

        // Hold the buffer until the next MB starts its copy, unless both buffers are full or none follows
        if (frame_overlap) begin
            for (int t = 0; t < 3000 && checked + 1 < frame_wmb * frame_hmb; t++) begin
                if (dut.u_final.u_out.rec_wr_en || !dut.u_final.u_out.free_valid) begin
                    break;
                end
                @(posedge clk);
            end
            repeat (2 + $urandom % 12) @(posedge clk);
            if (dut.u_final.u_out.rec_wr_en || dut.u_final.u_out.lvl_wr_en) begin
                copy_releases++;
            end
            bsw_release <= 1'b1;
            dbf_release <= 1'b1;
            @(posedge clk);
            bsw_release <= 1'b0;
            dbf_release <= 1'b0;
        end

        // Releases in either order
        if (!frame_overlap) fork
            begin
                repeat ($urandom % 8) @(posedge clk);
                bsw_release <= 1'b1;
                @(posedge clk);
                bsw_release <= 1'b0;
            end
            begin
                repeat ($urandom % 8) @(posedge clk);
                dbf_release <= 1'b1;
                @(posedge clk);
                dbf_release <= 1'b0;
            end
        join
        checked++;
        total_mbs++;
    endtask

    // FRAME DRIVER
    task automatic set_desc(int slot, int w, int h, int pf, int qp, int cqp, int idr, int smax = 0, int epres = 0);
        bit [`GV_D_W-1:0] d;
        d = '0;
        d[`GV_D_IDR] = idr;
        d[`GV_D_PFRAME] = pf;
        d[`GV_D_FRAME_NUM_LSB +: 16] = pf ? 5 : 0;
        d[`GV_D_IDR_ID_LSB +: 16] = 3;
        d[`GV_D_QP_LSB +: 6] = qp;
        d[`GV_D_WIDTH_LSB +: 11] = 16 * w;
        d[`GV_D_HEIGHT_LSB +: 11] = 16 * h;
        d[`GV_D_WMB_LSB +: 7] = w;
        d[`GV_D_HMB_LSB +: 7] = h;
        d[`GV_D_NMB_LSB +: 14] = w * h;
        d[`GV_D_DBF_IDC_LSB +: 2] = 0;
        d[`GV_D_DBF_ALPHA_LSB +: 4] = 4'hE;
        d[`GV_D_DBF_BETA_LSB +: 4] = 4'h1;
        d[`GV_D_CQP_OFS_LSB +: 5] = cqp;
        d[`GV_D_SLICE_MAX_LSB +: 16] = smax;
        d[`GV_D_EP_RES_LSB +: 8] = epres;
        d[`GV_D_DQP_MAX_LSB +: 3] = (qp + w) % 4;
        desc_flat[slot*`GV_D_W +: `GV_D_W] = d;
        md_c_dqp_max((qp + w) % 4);
    endtask

    // Token, FME results and QP of one macroblock; a negative eskip draws the early-skip case at random
    task automatic present_mb(int slot, int n, int w, int h, int pf, int qp, int src_slot, int eskip = -1);
        int qp_mb;
        int eskip_mode;
        feed_mbx = n % w;
        feed_mby = n / w;
        eskip_mode = $urandom % 4;
        if (eskip >= 0) begin
            eskip_mode = eskip;
        end
        in_res = '0;
        if (pf) begin
            md_c_gen_fme(feed_mbx, feed_mby, eskip_mode == 3 ? 0 : eskip_mode);
            for (int c = 0; c < 4; c++) begin
                for (int b = 0; b < 16; b++) begin
                    in_res[c*`GV_FC_W + 20*b +: 10]      = md_c_fc_mv(c, b, 0);
                    in_res[c*`GV_FC_W + 20*b + 10 +: 10] = md_c_fc_mv(c, b, 1);
                end
                in_res[c*`GV_FC_W + `GV_FC_COST_LSB +: 18] = md_c_fc_cost(c);
                if (c == 3) begin
                    in_res[c*`GV_FC_W + `GV_FC_SUB_LSB +: 8] = md_c_fc_sub();
                end
            end
            in_res[`GV_FR_ESKIP] = md_c_eskip();
            in_res[`GV_FR_SKIPMV_LSB +: 10]      = md_c_skipmv(0);
            in_res[`GV_FR_SKIPMV_LSB + 10 +: 10] = md_c_skipmv(1);
        end
        qp_mb = qp;
        if (qp > 2 && qp < 49) begin
            qp_mb = qp + ($urandom % 5) - 2;
        end
        rc_mb_qp[slot*6 +: 6] = qp_mb;
        fed_qp[n] = qp_mb;
        in_tok = '0;
        in_tok[`GV_TOK_SLOT_LSB +: 2] = slot;
        in_tok[`GV_TOK_MBX_LSB +: 7] = feed_mbx;
        in_tok[`GV_TOK_MBY_LSB +: 7] = feed_mby;
        in_tok[`GV_TOK_MBN_LSB +: 14] = n;
        in_tok[`GV_TOK_ROW_FIRST] = (feed_mbx == 0);
        in_tok[`GV_TOK_ROW_LAST] = (feed_mbx == w - 1);
        in_tok[`GV_TOK_FRM_FIRST] = (n == 0);
        in_tok[`GV_TOK_FRM_LAST] = (n == w * h - 1);
        in_src_slot = src_slot;
        slot_mbx[src_slot] = feed_mbx;
        slot_mby[src_slot] = feed_mby;
        in_buf = n % 2;
    endtask

    // pcm_expect: 1 when I_PCM must win in every MB, 0 when it must win in none, -1 unchecked
    // overlap: I frames only, the next MB is fed before the previous one is checked
    task automatic run_frame(int seed, int slot, int w, int h, int pf, int qp, int cqp, int idr, int noise,
                             int kill_at, int smax = 0, int epres = 0, int pcm_expect = -1, int overlap = 0,
                             int kill_point = -1);
        int copy_releases_before;
        int i4_before;
        int n;
        if (pf && INTER_ENABLE == 0) begin
            return;
        end
        frame_wmb = w;
        frame_hmb = h;
        frame_slot = slot;
        checked = 0;
        frame_overlap = (overlap != 0) && !pf;
        copy_releases_before = copy_releases;
        i4_before = i4_count;
        set_desc(slot, w, h, pf, qp, cqp, idr, smax, epres);
        md_c_frame(seed, w, h, pf, qp, $signed(cqp[4:0]), idr, 3, pf ? 5 : 0, 0, -2, 1, noise, smax, epres);
        fork
            begin
                for (n = 0; n < w * h; n++) begin
                    // Each MB waits for the previous check, so the model knows the exact skip vector
                    while (checked < n && !slot_kill[slot] && !frame_overlap) @(posedge clk);
                    // The token inputs change away from the clock edge that accepted the previous MB
                    if (frame_overlap) @(negedge clk);
                    present_mb(slot, n, w, h, pf, qp, n % 8);
                    repeat ($urandom % 3) @(posedge clk);
                    in_valid <= 1'b1;
                    @(posedge clk);
                    while (!in_ready) @(posedge clk);
                    in_valid <= 1'b0;
                    if (n == kill_at && kill_point >= 0) begin
                        kill_at_point(slot, kill_point, kill_target(kill_point));
                    end else if (n == kill_at) begin
                        // Abort in the middle of this MB
                        repeat (40 + $urandom % 100) @(posedge clk);
                        slot_kill[slot] <= 1'b1;
                    end
                end
            end
            begin
                while (checked < w * h && !(slot_kill[slot] && checked >= kill_at)) begin
                    consume_one();
                end
            end
        join
        if (slot_kill[slot]) begin
            // The slot stays killed until every unit has let go of it
            repeat (50) @(posedge clk);
            if (busy[slot]) begin
                $error("busy[%0d] still high after the kill", slot);
                errors++;
            end
            if (bsw_valid || dbf_valid) begin
                $error("outputs of a killed slot still offered");
                errors++;
            end
            slot_kill[slot] <= 1'b0;
            @(posedge clk);
            expect_bits.delete();
            done_q.delete();
            if (kill_point >= 0) begin
                report_drain($sformatf("MB %0d of slot %0d", kill_at, slot), kill_point);
            end
        end
        last_progress = cycle;
        $display("frame done: slot %0d %0dx%0d MBs %s QP %0d noise %0d, %0d MBs checked, %0d slices, %0d oversize, %0d I_PCM",
                 slot, w, h, pf ? "P" : "I", qp, noise, checked, md_c_slices(), md_c_oversize_slices(), md_c_pcm_mbs());
        if (pcm_expect >= 0 && md_c_pcm_mbs() != (pcm_expect != 0 ? w * h : 0)) begin
            $error("%0d I_PCM macroblocks in a frame that expects %s", md_c_pcm_mbs(), pcm_expect != 0 ? "all" : "none");
            errors++;
        end
        if (frame_overlap) begin
            $display("overlapped frame: %0d I4 MBs, %0d releases during a copy", i4_count - i4_before,
                     copy_releases - copy_releases_before);
            if (copy_releases - copy_releases_before < 2 || 2 * (i4_count - i4_before) < w * h) begin
                $error("overlapped frame did not release during copies of Intra 4x4 MBs");
                errors++;
            end
        end
        if (smax != 0 && noise != 0 && !slot_kill[slot] && md_c_slices() < 2) begin
            $error("slice limit %0d gave a single slice", smax);
            errors++;
        end
    endtask

    // Reset in the middle of a macroblock, then an access in the first cycle after it
    task automatic reset_in_mb();
        set_desc(0, 3, 2, 0, 24, 0, 1);
        md_c_frame(11, 3, 2, 0, 24, 0, 1, 3, 0, 0, -2, 1, 8, 0, 0);
        feed_mbx = 0;
        feed_mby = 0;
        slot_mbx[in_src_slot] = 0;
        slot_mby[in_src_slot] = 0;
        rc_mb_qp[5:0] = 24;
        in_tok = '0;
        in_tok[`GV_TOK_FRM_FIRST] = 1'b1;
        in_valid <= 1'b1;
        @(posedge clk);
        while (!in_ready) @(posedge clk);
        in_valid <= 1'b0;
        repeat (60) @(posedge clk);
        if (busy[0] !== 1'b1) begin
            $error("busy[0] low while a macroblock is in progress");
            errors++;
        end
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        if (bsw_valid || dbf_valid || done_valid || src_release || busy != 4'd0) begin
            $error("outputs active during reset");
            errors++;
        end
        rst_n <= 1'b1;
        #0;
        @(posedge clk);
        if (!in_ready) begin
            $error("no token accepted in the first cycle after reset");
            errors++;
        end
        expect_bits.delete();
        done_q.delete();
        last_progress = cycle;
    endtask


    // KILL WITH RESULTS IN FLIGHT
    function automatic bit kill_point(int point);
        bit tq_busy;
        bit rate_busy;
        bit i4_busy;
        bit dc_busy;
        tq_busy   = dut.u_cand.u_code.inflight_reg != 0 && |dut.u_cand.u_code.u_tq.valid_reg;
        rate_busy = |dut.u_cand.u_code.u_rate.g_lane[0].u_len.valid_reg;
        i4_busy   = |dut.u_cand.u_isrch.u_intra.u_intra4.valid_reg;
        dc_busy   = |dut.u_cand.u_code.u_tq.u_dc.valid_reg;
        // Points 3 and 4 put the first cycle of the abort on the issue of a 4x4 trial or search, with nothing
        // else outstanding
        case (point)
            0: return tq_busy && rate_busy && i4_busy;
            1: return dc_busy && i4_busy;
            2: return tq_busy && rate_busy && !dut.u_cand.i16_idle;
            3: return dut.u_seq.state_reg == 5'd16 && dut.u_cand.u_isrch.u_intra.u_intra4.valid_reg[7];
            default: return dut.u_seq.state_reg == 5'd16 && dut.u_cand.u_i4.state_reg == 3'd3 && dut.u_cand.u_i4.judged_reg == dut.u_cand.u_i4.slot_reg;
        endcase
    endfunction

    // The first macroblock of slot kill_slot is killed at the given point while the first macroblock of slot
    // other waits at the input. The frame of the other slot must come out as the model has it without the kill.
    // Points: 0 blocks in the transform, rate and intra 4x4 units, 1 a DC block in the transform beside an
    // intra 4x4 search, 2 blocks in the transform and rate units beside the 16x16 search (early skip), 3 and 4
    // the first 4x4 trial and the search of a block while the others wait for the 4x4 candidate
    task automatic abort_behind(int seed, int kill_slot, int other, int pf, int qp, int point);
        bit hit;
        int n;
        if (pf && INTER_ENABLE == 0) begin
            return;
        end

        // Macroblock to kill
        set_desc(kill_slot, 3, 2, pf, qp, 0, !pf);
        md_c_frame(seed, 3, 2, pf, qp, 0, !pf, 3, pf ? 5 : 0, 0, -2, 1, 8, 0, 0);
        frame_slot = kill_slot;
        present_mb(kill_slot, 0, 3, 2, pf, qp, 6, point == 2 ? 1 : 0);
        in_valid <= 1'b1;
        @(posedge clk);
        while (!in_ready) @(posedge clk);
        in_valid <= 1'b0;

        // The model moves to the other frame once the source rows of the first are loaded
        repeat (30) @(posedge clk);
        frame_wmb = 2;
        frame_hmb = 2;
        frame_slot = other;
        frame_overlap = 0;
        checked = 0;
        set_desc(other, 2, 2, pf, qp, 0, !pf);
        md_c_frame(seed + 1, 2, 2, pf, qp, 0, !pf, 3, pf ? 5 : 0, 0, -2, 1, 8, 0, 0);
        present_mb(other, 0, 2, 2, pf, qp, 0, 0);
        in_valid <= 1'b1;

        hit = 0;
        for (int t = 0; t < 3000 && !hit; t++) begin
            @(posedge clk);
            hit = kill_point(point);
        end
        if (!hit) begin
            $error("kill point %0d not reached", point);
            errors++;
        end
        slot_kill[kill_slot] <= 1'b1;
        @(posedge clk);
        while (!in_ready) @(posedge clk);
        in_valid <= 1'b0;

        fork
            begin
                repeat (50) @(posedge clk);
                if (busy[kill_slot]) begin
                    $error("busy[%0d] still high after the kill", kill_slot);
                    errors++;
                end
                slot_kill[kill_slot] <= 1'b0;
            end
            begin
                for (n = 1; n < 4; n++) begin
                    while (checked < n) @(posedge clk);
                    present_mb(other, n, 2, 2, pf, qp, n);
                    repeat ($urandom % 3) @(posedge clk);
                    in_valid <= 1'b1;
                    @(posedge clk);
                    while (!in_ready) @(posedge clk);
                    in_valid <= 1'b0;
                end
            end
            begin
                while (checked < 4) begin
                    consume_one();
                end
            end
        join
        last_progress = cycle;
        $display("slot %0d killed at point %0d: %0d MBs of slot %0d checked", kill_slot, point, checked, other);
    endtask

    // KILLS AT A CODING POINT
    localparam int KP_CHROMA = 0;          // levels of the first chroma mode
    localparam int KP_I16    = 1;          // AC levels of the first Intra 16x16 mode
    localparam int KP_I4     = 2;          // last trial of an Intra 4x4 block
    localparam int KP_INTER  = 3;          // luma levels of the first FME candidate
    localparam int KP_DC     = 4;          // Intra 16x16 DC block

`ifdef GV_TB_KILL_FIRST
    localparam int FIRST_KILL = `GV_TB_KILL_FIRST;
`else
    localparam int FIRST_KILL = KP_I16;
`endif

    // The point is the cycle before the chosen block, or the last trial of the chosen 4x4 block,
    // leaves for the transform, with the blocks just before it still in flight
    function automatic bit at_point(int point, int target);
        bit issue;
        issue = dut.u_cand.u_code.main_issue && !dut.u_seq.pass_reg && dut.u_seq.cnt_reg == target;
        case (point)
            KP_CHROMA: return issue && dut.u_seq.state_reg == S_CBLK && dut.u_seq.phase_reg == PH_CHROMA;
            KP_I16:    return issue && dut.u_seq.state_reg == S_LBLK && dut.u_seq.phase_reg == PH_I16;
            KP_INTER:  return issue && dut.u_seq.state_reg == S_LBLK && dut.u_seq.phase_reg == PH_INTER;
            KP_DC:     return dut.u_cand.u_code.go_y_reg;
            default:   return dut.u_cand.u_i4.tq_valid && dut.u_cand.u_i4.last_trial &&
                              dut.u_cand.u_i4.blk_reg == target;
        endcase
    endfunction

    function automatic int kill_target(int point);
        return (point == KP_CHROMA) ? 1 + $urandom % 7 : 1 + $urandom % 15;
    endfunction

    task automatic kill_at_point(int slot, int point, int target);
        bit hit;
        hit = 0;
        for (int t = 0; t < 8000 && !hit; t++) begin
            @(negedge clk);
            hit = at_point(point, target);
        end
        if (!hit) begin
            $error("kill point %0d at block %0d not reached", point, target);
            errors++;
        end
        drained = 0;
        drained_inside = 0;
        drained_nc_max = 0;
        drained_nc_unknown = 0;
        drained_dc = 0;
        slot_kill[slot] <= 1'b1;
    endtask

    task automatic report_drain(string what, int point);
        $display("%s killed at a coding point: %0d blocks drained through lane 0, %0d reading counts of their own MB, nC from the counts up to %0d, %0d unknown, %0d luma DC blocks through lane 1",
                 what, drained, drained_inside, drained_nc_max, drained_nc_unknown, drained_dc);
        if (point == KP_DC ? drained_dc == 0 : drained_inside == 0) begin
            $error("no block of the kind the point aims at drained after the kill");
            errors++;
        end
    endtask

    // Blocks entering lane 0 while a killed macroblock drains
    always @(posedge clk) begin
        if (rst_n) begin
            kills += $countones(slot_kill & ~kill_last);
        end
        kill_last <= slot_kill;
        if (rst_n && dut.u_cand.u_code.drop && dut.u_cand.u_code.rt_in_valid[1] && dut.u_cand.u_code.dq_luma) begin
            drained_dc++;
        end
        if (rst_n && dut.u_cand.u_code.drop && dut.u_cand.u_code.rt_in_valid[0]) begin
            drained++;
            if (dut.u_cand.u_code.tq_lvl_tag[7]) begin
                if (dut.u_cand.u_i4.bx != 2'd0 || dut.u_cand.u_i4.by != 2'd0) begin
                    drained_inside++;
                end
                if ($isunknown(dut.u_cand.u_code.i4_nc)) begin
                    drained_nc_unknown++;
                end else if (dut.u_cand.u_code.i4_nc > drained_nc_max) begin
                    drained_nc_max = dut.u_cand.u_code.i4_nc;
                end
            end else begin
                if (dut.u_cand.u_code.lv_chroma ? (dut.u_cand.u_code.lv_cx || dut.u_cand.u_code.lv_cy) :
                    (dut.u_cand.u_code.lv_bx != 2'd0 || dut.u_cand.u_code.lv_by != 2'd0)) begin
                    drained_inside++;
                end
                if ($isunknown(dut.u_cand.u_code.lv_nc)) begin
                    drained_nc_unknown++;
                end else if (dut.u_cand.u_code.lv_nc > drained_nc_max) begin
                    drained_nc_max = dut.u_cand.u_code.lv_nc;
                end
            end
        end
    end

    // COUNTS OUT OF RANGE AT A KILL
    // Nothing writes the candidate counts while a killed macroblock drains, so counts set in the first
    // cycle of the drop stand for counts that no macroblock has written since power-up. They are set to
    // 17 to 31, which makes any read of them before a write show.
    always @(negedge clk) begin
        if (rst_n && scramble && dut.u_cand.u_code.drop && !drop_seen) begin
            for (int k = 0; k < 27; k++) begin
                dut.u_cand.u_code.cand_tc[k] = 5'(17 + (k + scrambles) % 15);
                dut.u_cand.u_code.cand_nc[k] = 6'(31 - (k + scrambles) % 15);
            end
            for (int k = 0; k < 16; k++) begin
                dut.u_cand.u_i4.tc_reg[k] = 5'(31 - (k + scrambles) % 15);
                dut.u_cand.u_i4.nc_reg[k] = 6'(17 + (k + scrambles) % 15);
            end
            scrambles++;
        end
        drop_seen = rst_n && dut.u_cand.u_code.drop;
    end

    // FIRST MACROBLOCK KILLED
    // The first macroblock after reset is killed at a coding point. No macroblock has written the
    // candidate counts yet, so the blocks that drain through the rate lanes find their power-up values.
    task automatic kill_first(int point);
        int pf;
        int target;
        if (point == KP_INTER && INTER_ENABLE == 0) begin
            point = KP_I16;
        end
        pf = (point == KP_INTER);
        target = kill_target(point);
        set_desc(1, 3, 2, pf, 28, 0, !pf);
        md_c_frame(41, 3, 2, pf, 28, 0, !pf, 3, pf ? 5 : 0, 0, -2, 1, 8, 0, 0);
        frame_wmb = 3;
        frame_hmb = 2;
        frame_slot = 1;
        frame_overlap = 0;
        checked = 0;
        present_mb(1, 0, 3, 2, pf, 28, 0);
        in_valid <= 1'b1;
        @(posedge clk);
        while (!in_ready) @(posedge clk);
        in_valid <= 1'b0;

        kill_at_point(1, point, target);
        repeat (50) @(posedge clk);
        if (busy[1]) begin
            $error("busy[1] still high after the kill");
            errors++;
        end
        if (bsw_valid || dbf_valid) begin
            $error("outputs of a killed slot still offered");
            errors++;
        end
        slot_kill[1] <= 1'b0;
        @(posedge clk);
        expect_bits.delete();
        done_q.delete();
        last_progress = cycle;
        report_drain($sformatf("first MB after reset, point %0d block %0d,", point, target), point);
    endtask

    initial begin
        desc_flat = '0;
        slot_kill = '0;
        in_valid = 1'b0;
        in_tok = '0;
        in_res = '0;
        in_buf = 1'b0;
        in_src_slot = '0;
        rc_mb_qp = '0;
        bsw_ready = 1'b0;
        dbf_ready = 1'b0;
        lvl_rd_en = 1'b0;
        lvl_rd_buf = 1'b0;
        lvl_rd_blk = '0;
        rec_rd_en = 1'b0;
        rec_rd_buf = 1'b0;
        rec_rd_chroma = 1'b0;
        rec_rd_row = '0;
        bsw_release = 1'b0;
        dbf_release = 1'b0;
        repeat (5) @(posedge clk);
        rst_n <= 1'b1;
        repeat (3) @(posedge clk);

        kill_first(FIRST_KILL);
        scramble = 1;

        run_frame(1, 0, 4, 3, 0, 28, 0, 1, 8, -1, 0, 0, 0);
        reset_in_mb();
        run_frame(12, 0, 3, 2, 0, 24, 0, 1, 8, -1);
        abort_behind(31, 0, 1, 0, 28, 0);
        abort_behind(32, 1, 2, 1, 30, 0);
        abort_behind(33, 2, 3, 0, 24, 1);
        abort_behind(34, 3, 0, 1, 30, 2);
        abort_behind(35, 0, 1, 0, 26, 3);
        abort_behind(36, 1, 2, 0, 26, 4);

        // Kills at coding points with the counts out of range, each followed by a frame of the same slot
        run_frame(25, 1, 3, 2, 0, 28, 0, 1, 8, 1, 0, 0, -1, 0, KP_CHROMA);
        run_frame(26, 1, 3, 2, 0, 28, 0, 1, 8, -1);
        run_frame(27, 2, 3, 2, 0, 24, 0, 1, 8, 2, 0, 0, -1, 0, KP_I16);
        run_frame(28, 2, 3, 2, 0, 24, 0, 1, 8, -1);
        run_frame(29, 3, 3, 2, 0, 30, 0, 1, 8, 4, 0, 0, -1, 0, KP_I4);
        run_frame(30, 3, 3, 2, 0, 30, 0, 1, 8, -1);
        run_frame(37, 0, 3, 2, 1, 30, 0, 0, 8, 3, 0, 0, -1, 0, KP_INTER);
        run_frame(38, 0, 3, 2, 1, 30, 0, 0, 8, -1);
        run_frame(39, 1, 3, 2, 0, 26, 0, 1, 8, 4, 0, 0, -1, 0, KP_DC);
        run_frame(40, 1, 3, 2, 0, 26, 0, 1, 8, -1);
        run_frame(1, 1, 4, 3, 1, 30, 0, 0, 8, -1, 0, 0, 0);
        run_frame(2, 2, 3, 2, 0, 0, 2, 1, 255, -1);
        run_frame(3, 3, 3, 3, 1, 51, 5'h1E, 0, 4, -1);
        run_frame(9, 0, 6, 2, 1, 40, 0, 0, 0, -1);
        run_frame(4, 0, 5, 2, 0, 51, 0, 0, 16, -1);
        run_frame(5, 1, 4, 2, 1, 12, 0, 0, 20, -1);
        run_frame(6, 2, 4, 3, 1, 26, 0, 0, 8, 5);
        run_frame(7, 3, 3, 2, 0, 20, 0, 1, 8, -1);
        run_frame(19, 2, 4, 2, 0, 26, 0, 1, 8, 3);
        run_frame(20, 3, 3, 2, 0, 0, 0, 1, 254, -1);
        run_frame(21, 0, 3, 2, 1, 0, 0, 0, 253, -1);
        run_frame(13, 0, 5, 3, 0, 30, 0, 1, 8, -1, 200, 4);
        run_frame(14, 1, 5, 3, 1, 34, 0, 0, 8, -1, 60, 2);
        run_frame(15, 2, 4, 2, 0, 8, 0, 1, 40, -1, 40, 0);
        run_frame(16, 3, 6, 2, 1, 44, 0, 0, 8, -1, 30, 1);
        run_frame(17, 0, 8, 2, 1, 30, 0, 0, 0, -1, 7, 0);
        run_frame(18, 1, 8, 2, 1, 30, 0, 0, 0, -1, 9, 2);

        // Noise at QP 24 with the next MB copied while the writer still holds the previous one
        run_frame(24, 1, 4, 3, 0, 24, 0, 1, 120, -1, 0, 0, 0, 1);

        // White noise at QP 0, where no coded candidate beats I_PCM
        run_frame(22, 2, 4, 2, 0, 0, 0, 1, 252, -1, 0, 0, 1);
        run_frame(23, 3, 4, 2, 1, 0, 0, 0, 252, -1, 0, 0, 1);

        $display("md mode counts: skip %0d inter %0d i16 %0d i4 %0d pcm %0d", skip_count, inter_count, i16_count,
                 i4_count, pcm_count);
        $display("md skipped last MBs alone in their slice: %0d", lone_skip_count);
        $display("md first decision: max %0d, mean %0d cycles over %0d MBs (budget 640)", decide_max,
                 decide_sum / (decide_count > 0 ? decide_count : 1), decide_count);
        $display("md intra 4x4 block: min %0d, max %0d cycles (budget 36)", block_min, block_max);
        $display("md cycles per MB: max %0d, mean %0d over %0d MBs (budget 640)", md_cycles_max,
                 md_cycles_sum / (timed_mbs > 0 ? timed_mbs : 1), timed_mbs);
        if (INTER_ENABLE == 0 && (skip_count + inter_count) != 0) begin
            $error("inter macroblocks in a build without the inter path");
            errors++;
        end
        if (decide_max > 640) begin
            $error("first decision of %0d cycles over the budget of 640", decide_max);
            errors++;
        end
        if (killed_outputs > 2) begin
            $error("%0d outputs of the killed slot were offered", killed_outputs);
            errors++;
        end
        // Every kill after the first one sets the counts
        $display("md kills: %0d, %0d of them with the counts set out of range", kills, scrambles);
        if (scrambles != kills - 1 || scrambles < 8) begin
            $error("%0d of %0d kills set the counts out of range", scrambles, kills);
            errors++;
        end
        if (total_mbs < 60) begin
            $error("only %0d MBs were checked", total_mbs);
            errors++;
        end
        if (errors == 0) begin
            $display("PASS tb_md");
        end else begin
            $error("tb_md: %0d errors", errors);
        end
        $finish;
    end

endmodule
