// Unit test of integer motion estimation against a C model of the search rules
`timescale 1ns / 1ps
`include "gv_defs.vh"

module tb_ime;

    import "DPI-C" function void ime_frame(input int width_mbs, input int height_mbs, input int seed,
                                           input int content, input int sx, input int sy);
    import "DPI-C" function int ime_ref(input int x, input int y);
    import "DPI-C" function int ime_src(input int x, input int y);
    import "DPI-C" function void ime_md_done(input int mbx, input int mby, input int inter,
                                             input int x12, input int y12, input int x15, input int y15);
    import "DPI-C" function void ime_mb(input int mbx, input int mby, input int qp, input int level,
                                        input int thr);
    import "DPI-C" function int ime_mv_x(input int p);
    import "DPI-C" function int ime_mv_y(input int p);
    import "DPI-C" function int ime_cost(input int p);
    import "DPI-C" function int ime_sub();
    import "DPI-C" function int ime_pred_x();
    import "DPI-C" function int ime_pred_y();
    import "DPI-C" function int ime_skip_x();
    import "DPI-C" function int ime_skip_y();
    import "DPI-C" function int ime_eskip();
    import "DPI-C" function int ime_sub_alone();

    localparam WATCHDOG    = 400000;
    localparam CYCLE_LIMIT = 600;

    reg clk;
    reg rst_n;

    reg  [`GV_NUM_SLOTS*`GV_D_W-1:0] desc_flat;
    reg  [`GV_NUM_SLOTS-1:0]         slot_kill;
    wire [`GV_NUM_SLOTS-1:0]         busy;
    reg                              in_valid;
    wire                             in_ready;
    reg  [`GV_TOK_W-1:0]             in_tok;
    reg  [`GV_SRC_SLOT_W-1:0]        in_src_slot;
    wire                             src_rd_en;
    wire [`GV_SRC_SLOT_W-1:0]        src_rd_slot;
    wire                             src_rd_chroma;
    wire [3:0]                       src_rd_row;
    reg  [127:0]                     src_rd_data;
    wire                             win_rd_en;
    wire [5:0]                       win_rd_dy;
    reg  [639:0]                     win_rd_data;
    wire                             win_done;
    reg                              md_done_valid;
    reg  [`GV_TOK_W-1:0]             md_done_tok;
    reg  [`GV_MDI_W-1:0]             md_done_info;
    wire                             out_valid;
    reg                              out_ready;
    wire [`GV_TOK_W-1:0]             out_tok;
    wire [`GV_SRC_SLOT_W-1:0]        out_src_slot;
    wire [`GV_IR_W-1:0]              out_res;

    gv_ime u_dut (
        .clk           (clk),
        .rst_in_n      (rst_n),
        .desc_flat     (desc_flat),
        .slot_kill     (slot_kill),
        .busy          (busy),
        .in_valid      (in_valid),
        .in_ready      (in_ready),
        .in_tok        (in_tok),
        .in_src_slot   (in_src_slot),
        .src_rd_en     (src_rd_en),
        .src_rd_slot   (src_rd_slot),
        .src_rd_chroma (src_rd_chroma),
        .src_rd_row    (src_rd_row),
        .src_rd_data   (src_rd_data),
        .win_rd_en     (win_rd_en),
        .win_rd_dy     (win_rd_dy),
        .win_rd_data   (win_rd_data),
        .win_done      (win_done),
        .md_done_valid (md_done_valid),
        .md_done_tok   (md_done_tok),
        .md_done_info  (md_done_info),
        .out_valid     (out_valid),
        .out_ready     (out_ready),
        .out_tok       (out_tok),
        .out_src_slot  (out_src_slot),
        .out_res       (out_res)
    );

    // CHECKERS AT POWER-ON
    // The unit registers its reset, so at the first edge its checkers would
    // see the random start state. They are held off until the reset reaches it.
    initial begin
        $assertoff(0, u_dut);
        @(posedge clk);
        @(negedge clk);
        $asserton(0, u_dut);
    end

    initial clk = 1'b0;
    always #1 clk = ~clk;

    // TEST STATE
    longint cycle;
    int     errors;
    int     checked_mbs;
    int     checked_i_mbs;
    int     win_done_count;
    int     worst_cycles;
    int     measured_mbs;

    int     frame_wmb;
    int     frame_hmb;
    int     frame_slot;
    bit     frame_p;
    int     frame_qp;
    int     frame_level;
    int     frame_thr;
    int     kill_mb;                 // MB whose search is killed, -1 for none
    int     frame_content;
    int     frame_sx;
    int     frame_sy;
    int     displaced_mbs;
    int     limited_mbs;             // MBs where the eight-vector limit changed the sub-types
    bit     ready_random;
    int     md_delay_max;

    int     md_count;                // MBs of the frame finished by the MD model
    longint md_count_cycle [$];      // cycle at which each count was reached
    int     out_count;               // MBs handed out by the DUT
    int     accepted;
    longint accept_cycle [$];
    int     src_mbx [8];
    int     src_mby [8];
    int     cur_mbn;
    int     cur_mbx;
    int     cur_mby;
    bit     first_read_seen;
    int     md_queue [$];

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG) begin
            $fatal(1, "watchdog: IME test hung at cycle %0d", cycle);
        end
    end

    // SOURCE AND WINDOW PORTS
    reg [639:0] win_stage;

    always @(posedge clk) begin
        if (src_rd_en) begin
            if (src_rd_chroma) begin
                $error("IME read chroma source");
                errors++;
            end
            for (int c = 0; c < 16; c++) begin
                src_rd_data[c*8 +: 8] <= ime_src(16 * src_mbx[src_rd_slot] + c, 16 * src_mby[src_rd_slot] + src_rd_row);
            end
        end else begin
            src_rd_data <= {$urandom, $urandom, $urandom, $urandom};
        end
        if (win_rd_en) begin
            if (win_rd_dy > 6'd47) begin
                $error("window row %0d out of range", win_rd_dy);
                errors++;
            end
            for (int c = 0; c < 80; c++) begin
                win_stage[c*8 +: 8] <= ime_ref(16 * cur_mbx - 32 + c, 16 * cur_mby - 16 + win_rd_dy);
            end
        end else begin
            win_stage <= {20{$urandom}};
        end
        win_rd_data <= win_stage;
    end

    // HOLD RULE
    function automatic int hold_need(int mbn);
        int mbx = mbn % frame_wmb;
        int mby = mbn / frame_wmb;
        if (mby == 0) return 0;
        if (mbx < frame_wmb - 1) return mbn - frame_wmb + 2;
        return mbn - frame_wmb + 1;
    endfunction

    always @(posedge clk) begin
        if (rst_n && win_rd_en && !first_read_seen) begin
            first_read_seen <= 1'b1;
            if (md_count < hold_need(cur_mbn)) begin
                $error("MB %0d searched before MD finished MB %0d (only %0d done)",
                       cur_mbn, hold_need(cur_mbn) - 1, md_count);
                errors++;
            end
        end
    end

    always @(posedge clk) begin
        if (rst_n && win_done) begin
            win_done_count++;
        end
    end

    // OUTPUT CHECK
    task automatic check_result(int mbn);
        int mbx = mbn % frame_wmb;
        int mby = mbn / frame_wmb;
        int bad = 0;
        if (!frame_p) begin
            if (out_res !== '0) begin
                $error("I MB %0d carries a nonzero result", mbn);
                errors++;
            end
            checked_i_mbs++;
            return;
        end
        ime_mb(mbx, mby, frame_qp, frame_level, frame_thr);
        // A source that is the reference displaced exactly must find that displacement
        if (frame_content == 1) begin
            if ($signed(out_res[`GV_IR_PART_LSB +: 10]) != 4 * frame_sx ||
                $signed(out_res[`GV_IR_PART_LSB + 10 +: 10]) != 4 * frame_sy) begin
                $error("MB %0d missed the displacement (%0d,%0d)", mbn, 4 * frame_sx, 4 * frame_sy);
                bad++;
            end
            displaced_mbs++;
        end
        for (int p = 0; p < `GV_NUM_PART; p++) begin
            int base = `GV_IR_PART_LSB + p * `GV_IPART_W;
            int got_x = $signed(out_res[base +: 10]);
            int got_y = $signed(out_res[base + 10 +: 10]);
            int got_c = out_res[base + 20 +: 16];
            if (got_x != ime_mv_x(p) || got_y != ime_mv_y(p) || got_c != ime_cost(p)) begin
                $error("MB %0d partition %0d: got (%0d,%0d) cost %0d, expected (%0d,%0d) cost %0d",
                       mbn, p, got_x, got_y, got_c, ime_mv_x(p), ime_mv_y(p), ime_cost(p));
                bad++;
            end
        end
        if (out_res[`GV_IR_SUB_LSB +: 8] != ime_sub()) begin
            $error("MB %0d sub-types %h, expected %h", mbn, out_res[`GV_IR_SUB_LSB +: 8], ime_sub());
            bad++;
        end
        if ($signed(out_res[`GV_IR_PRED_LSB +: 10]) != ime_pred_x() ||
            $signed(out_res[`GV_IR_PRED_LSB + 10 +: 10]) != ime_pred_y()) begin
            $error("MB %0d predictor (%0d,%0d), expected (%0d,%0d)", mbn,
                   $signed(out_res[`GV_IR_PRED_LSB +: 10]), $signed(out_res[`GV_IR_PRED_LSB + 10 +: 10]),
                   ime_pred_x(), ime_pred_y());
            bad++;
        end
        if ($signed(out_res[`GV_IR_SKIPMV_LSB +: 10]) != ime_skip_x() ||
            $signed(out_res[`GV_IR_SKIPMV_LSB + 10 +: 10]) != ime_skip_y()) begin
            $error("MB %0d skip vector (%0d,%0d), expected (%0d,%0d)", mbn,
                   $signed(out_res[`GV_IR_SKIPMV_LSB +: 10]), $signed(out_res[`GV_IR_SKIPMV_LSB + 10 +: 10]),
                   ime_skip_x(), ime_skip_y());
            bad++;
        end
        if (frame_level >= 31) begin
            int vectors = 0;
            for (int b = 0; b < 4; b++) begin
                case (out_res[`GV_IR_SUB_LSB + 2 * b +: 2])
                    2'd0: vectors += 1;
                    2'd3: vectors += 4;
                    default: vectors += 2;
                endcase
            end
            if (vectors > 8) begin
                $error("MB %0d carries %0d vectors at level %0d", mbn, vectors, frame_level);
                bad++;
            end
            if (ime_sub_alone() != ime_sub()) limited_mbs++;
        end
        if (out_res[`GV_IR_ESKIP] != ime_eskip()) begin
            $error("MB %0d early skip %0d, expected %0d", mbn, out_res[`GV_IR_ESKIP], ime_eskip());
            bad++;
        end
        errors += bad;
        checked_mbs++;
    endtask

    int eskip_seen;
    int joint_seen;

    always @(posedge clk) begin
        if (rst_n && out_valid && out_ready) begin
            automatic int mbn = out_tok[`GV_TOK_MBN_LSB +: `GV_MBN_W];
            if (out_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W] != frame_slot[1:0] || mbn != out_count) begin
                $error("output token slot %0d MB %0d, expected MB %0d", out_tok[1:0], mbn, out_count);
                errors++;
            end
            if (mbn == kill_mb) begin
                $error("killed MB %0d came out", mbn);
                errors++;
            end
            if (out_src_slot != mbn % 8) begin
                $error("MB %0d source slot %0d", mbn, out_src_slot);
                errors++;
            end
            check_result(mbn);
            if (frame_p && out_res[`GV_IR_ESKIP]) eskip_seen++;
            if (frame_p && out_res[`GV_IR_SUB_LSB +: 8] != 0) joint_seen++;
            if (frame_p && (ready_random == 0)) begin
                automatic longint start = accept_cycle[mbn];
                automatic int need = hold_need(mbn);
                if (need > 0 && md_count_cycle[need - 1] > start) start = md_count_cycle[need - 1];
                if (cycle - start > worst_cycles) worst_cycles = cycle - start;
                measured_mbs++;
            end
            md_queue.push_back(mbn);
            out_count++;
        end
    end

    reg out_valid_prev;

    always @(posedge clk) begin
        out_valid_prev <= out_valid;
        out_ready      <= ready_random ? ($urandom % 3 != 0) : 1'b1;
        if (rst_n && out_valid_prev && !out_valid && !$past(out_ready) && !slot_kill[out_tok[1:0]]) begin
            $error("output valid dropped without a transfer");
            errors++;
        end
    end

    // MODE DECISION MODEL
    task automatic md_process();
        reg [`GV_TOK_W-1:0] done_tok;
        reg [`GV_MDI_W-1:0] done_info;
        forever begin
            md_done_valid <= 1'b0;
            @(posedge clk);
            if (md_queue.size() != 0) begin
                int mbn = md_queue.pop_front();
                int mbx = mbn % frame_wmb;
                int mby = mbn / frame_wmb;
                int inter = ($urandom % 4) != 0;
                int x12 = ($urandom % 5 == 0) ? 0 : int'($urandom % 281) - 140;
                int y12 = ($urandom % 5 == 0) ? 0 : int'($urandom % 153) - 76;
                int x15 = int'($urandom % 281) - 140;
                int y15 = int'($urandom % 153) - 76;
                if (!frame_p) inter = 0;
                repeat ($urandom % (md_delay_max + 1)) @(posedge clk);
                done_tok = '0;
                done_tok[`GV_TOK_SLOT_LSB +: `GV_SLOT_W] = frame_slot[1:0];
                done_tok[`GV_TOK_MBX_LSB +: `GV_MBX_W]   = mbx[6:0];
                done_tok[`GV_TOK_MBY_LSB +: `GV_MBY_W]   = mby[6:0];
                done_tok[`GV_TOK_MBN_LSB +: `GV_MBN_W]   = mbn[13:0];
                done_info = {$urandom, $urandom, $urandom};
                done_info[`GV_MDI_INTER] = inter[0];
                done_info[0 +: 20]  = inter ? {y12[9:0], x12[9:0]} : 20'd0;
                done_info[60 +: 20] = inter ? {y15[9:0], x15[9:0]} : 20'd0;
                md_done_valid <= 1'b1;
                md_done_tok   <= done_tok;
                md_done_info  <= done_info;
                ime_md_done(mbx, mby, inter, inter ? x12 : 0, inter ? y12 : 0, inter ? x15 : 0, inter ? y15 : 0);
                @(posedge clk);
                md_done_valid <= 1'b0;
                md_count++;
                md_count_cycle.push_back(cycle);
            end
        end
    endtask

    // FRAME DRIVER
    task automatic set_desc(int slot, bit pframe, int qp, int level, int thr, int wmb, int hmb);
        reg [`GV_D_W-1:0] d = {15{$urandom}};
        d[`GV_D_PFRAME]                    = pframe;
        d[`GV_D_QP_LSB +: 6]               = qp[5:0];
        d[`GV_D_WMB_LSB +: 7]              = wmb[6:0];
        d[`GV_D_HMB_LSB +: 7]              = hmb[6:0];
        d[`GV_D_NMB_LSB +: 14]             = 14'(wmb * hmb);
        d[`GV_D_LEVEL_LSB +: 8]            = level[7:0];
        d[`GV_D_SKIP_THR_LSB +: 16]        = thr[15:0];
        desc_flat[slot*`GV_D_W +: `GV_D_W] = d;
    endtask

    // Ready is sampled half a cycle before the edge that takes the token
    task automatic wait_transfer();
        bit taken;
        do begin
            @(negedge clk);
            taken = in_ready;
            @(posedge clk);
        end while (!taken);
    endtask

    task automatic run_frame(int slot, bit pframe, int wmb, int hmb, int qp, int level, int thr,
                             int content, int sx, int sy, int seed, int kill_at, bit random_ready,
                             int md_delay);
        int total = wmb * hmb;
        int expected_done;
        reg [`GV_TOK_W-1:0] token;
        frame_wmb    = wmb;
        frame_hmb    = hmb;
        frame_slot   = slot;
        frame_p      = pframe;
        frame_qp     = qp;
        frame_level  = level;
        frame_thr    = thr;
        kill_mb      = kill_at;
        frame_content = content;
        frame_sx     = sx;
        frame_sy     = sy;
        ready_random = random_ready;
        md_delay_max = md_delay;
        md_count     = 0;
        md_count_cycle.delete();
        accept_cycle.delete();
        out_count    = 0;
        win_done_count = 0;
        ime_frame(wmb, hmb, seed, content, sx, sy);
        set_desc(slot, pframe, qp, level, thr, wmb, hmb);
        @(posedge clk);

        // valid stays high from one token to the next unless a gap is drawn, because Verilator applies
        // two nonblocking writes of one variable in a loop body in code order
        for (int n = 0; n < total; n++) begin
            while ($urandom % 5 == 0) begin
                in_valid <= 1'b0;
                @(posedge clk);
            end
            token = '0;
            token[`GV_TOK_SLOT_LSB +: `GV_SLOT_W] = slot[1:0];
            token[`GV_TOK_MBX_LSB +: `GV_MBX_W]   = 7'(n % wmb);
            token[`GV_TOK_MBY_LSB +: `GV_MBY_W]   = 7'(n / wmb);
            token[`GV_TOK_MBN_LSB +: `GV_MBN_W]   = 14'(n);
            token[`GV_TOK_ROW_FIRST]              = (n % wmb == 0);
            token[`GV_TOK_ROW_LAST]               = (n % wmb == wmb - 1);
            token[`GV_TOK_FRM_FIRST]              = (n == 0);
            token[`GV_TOK_FRM_LAST]               = (n == total - 1);
            in_valid    <= 1'b1;
            in_tok      <= token;
            in_src_slot <= 3'(n % 8);
            wait_transfer();
            accept_cycle.push_back(cycle);
            src_mbx[n % 8]  = n % wmb;
            src_mby[n % 8]  = n / wmb;
            cur_mbn         = n;
            cur_mbx         = n % wmb;
            cur_mby         = n / wmb;
            first_read_seen = 1'b0;
            if (n == kill_at) begin
                // Kill in the middle of the search, then offer the rest of the frame while killed
                in_valid <= 1'b0;
                repeat (150 + $urandom % 200) @(posedge clk);
                slot_kill[slot] <= 1'b1;
                @(posedge clk);
                @(posedge clk);
                for (int r = n + 1; r < total; r++) begin
                    token[`GV_TOK_MBN_LSB +: `GV_MBN_W] = 14'(r);
                    token[`GV_TOK_MBX_LSB +: `GV_MBX_W] = 7'(r % wmb);
                    token[`GV_TOK_MBY_LSB +: `GV_MBY_W] = 7'(r / wmb);
                    token[`GV_TOK_FRM_FIRST]            = 1'b0;
                    in_valid <= 1'b1;
                    in_tok   <= token;
                    @(negedge clk);
                    if (!in_ready) begin
                        $error("killed token MB %0d not dropped at once", r);
                        errors++;
                    end
                    @(posedge clk);
                end
                in_valid <= 1'b0;
                @(posedge clk);
                if (busy[slot]) begin
                    $error("busy still high for the killed slot");
                    errors++;
                end
                repeat (20) @(posedge clk);
                if (busy[slot] || out_count != kill_at) begin
                    $error("killed frame: busy %b, %0d MBs out", busy, out_count);
                    errors++;
                end
                expected_done = kill_at;
                wait (md_queue.size() == 0 && md_count == kill_at);
                slot_kill[slot] <= 1'b0;
                repeat (3) @(posedge clk);
                if (win_done_count != expected_done) begin
                    $error("win_done pulses %0d, expected %0d", win_done_count, expected_done);
                    errors++;
                end
                return;
            end
        end
        in_valid <= 1'b0;
        wait (out_count == total && md_count == total);
        repeat (3) @(posedge clk);
        if (win_done_count != total) begin
            $error("win_done pulses %0d, expected %0d", win_done_count, total);
            errors++;
        end
        if (busy != 0) begin
            $error("busy %b after the frame", busy);
            errors++;
        end
    endtask

    initial begin
        cycle          = 0;
        errors         = 0;
        checked_mbs    = 0;
        checked_i_mbs  = 0;
        worst_cycles   = 0;
        measured_mbs   = 0;
        eskip_seen     = 0;
        joint_seen     = 0;
        displaced_mbs  = 0;
        limited_mbs    = 0;
        rst_n          = 1'b0;
        desc_flat      = '0;
        slot_kill      = '0;
        in_valid       = 1'b0;
        in_tok         = '0;
        in_src_slot    = '0;
        md_done_valid  = 1'b0;
        md_done_tok    = '0;
        md_done_info   = '0;
        kill_mb        = -1;
        frame_wmb      = 1;
        ready_random   = 0;
        repeat (5) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        fork
            md_process();
        join_none

        // Known displacement, fast MD, output always ready: measures cycles per MB
        run_frame(0, 1, 3, 2, 26, 30, 0, 1, 5, -3, 11, -1, 0, 2);
        // Random content with backpressure and a slow MD
        run_frame(1, 1, 3, 3, 30, 30, 0, 0, 0, 0, 12, -1, 1, 300);
        // Frames one and two MBs wide, which lean on the hold
        run_frame(2, 1, 1, 4, 20, 30, 0, 2, -7, 4, 13, -1, 1, 150);
        run_frame(3, 1, 2, 3, 28, 31, 0, 2, 3, 9, 14, -1, 0, 200);
        // QP extremes, joint sub-types and early skip
        run_frame(0, 1, 3, 2, 0, 31, 65535, 2, 0, 0, 15, -1, 1, 20);
        run_frame(1, 1, 3, 2, 51, 40, 30, 0, 0, 0, 16, -1, 0, 20);
        run_frame(2, 1, 2, 2, 51, 30, 200, 2, 1, 0, 17, -1, 1, 20);
        // Every 4x4 block on its own vector, where the eight-vector limit decides the sub-types
        run_frame(3, 1, 3, 2, 0, 40, 0, 3, 0, 0, 21, -1, 1, 20);
        run_frame(0, 1, 2, 2, 10, 30, 0, 3, 0, 0, 22, -1, 0, 20);
        // I frame passes through
        run_frame(3, 0, 3, 2, 26, 30, 0, 0, 0, 0, 18, -1, 1, 10);
        // Kill in mid-MB, then a frame in another slot
        run_frame(0, 1, 3, 2, 26, 30, 0, 0, 0, 0, 19, 4, 1, 10);
        run_frame(1, 1, 2, 2, 26, 30, 0, 1, -2, 1, 20, -1, 1, 10);

        $display("IME: %0d P MBs and %0d I MBs checked, %0d early skips, %0d MBs with sub-8x8 types",
                 checked_mbs, checked_i_mbs, eskip_seen, joint_seen);
        $display("IME: %0d MBs found their known displacement, %0d MBs limited to eight vectors",
                 displaced_mbs, limited_mbs);
        $display("IME: worst %0d cycles per MB over %0d measured MBs (limit %0d)",
                 worst_cycles, measured_mbs, CYCLE_LIMIT);
        if (worst_cycles > CYCLE_LIMIT) begin
            $error("IME takes %0d cycles per MB", worst_cycles);
            errors++;
        end
        if (errors == 0 && checked_mbs > 40 && measured_mbs > 10 && eskip_seen > 0 && displaced_mbs >= 10 && limited_mbs > 0) begin
            $display("PASS tb_ime");
        end else begin
            $error("tb_ime failed with %0d errors", errors);
        end
        $finish;
    end

endmodule
