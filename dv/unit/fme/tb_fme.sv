// Unit test of quarter-pel refinement and the prediction buffers against a C model
`timescale 1ns / 1ps
`include "gv_defs.vh"

module tb_fme;

    import "DPI-C" function void fme_frame(input int width_mbs, input int height_mbs, input int seed, input int smooth);
    import "DPI-C" function int fme_ref_y(input int x, input int y);
    import "DPI-C" function int fme_ref_c(input int x, input int y);
    import "DPI-C" function int fme_src_y(input int x, input int y);
    import "DPI-C" function void fme_set_ime(input int part, input int mvx, input int mvy);
    import "DPI-C" function void fme_set_sub(input int sub);
    import "DPI-C" function void fme_set_pred(input int x, input int y);
    import "DPI-C" function void fme_mb(input int mbx, input int mby, input int qp);
    import "DPI-C" function int fme_cost(input int c);
    import "DPI-C" function int fme_mv_x(input int c, input int blk);
    import "DPI-C" function int fme_mv_y(input int c, input int blk);
    import "DPI-C" function int fme_pred_luma(input int c, input int y, input int x);
    import "DPI-C" function int fme_pred_chroma(input int c, input int y, input int x);

    localparam WATCHDOG    = 300000;
    localparam CYCLE_LIMIT = 560;

    reg clk;
    reg rst_n;

    reg  [`GV_NUM_SLOTS*`GV_D_W-1:0] desc_flat;
    reg  [`GV_NUM_SLOTS-1:0]         slot_kill;
    wire [`GV_NUM_SLOTS-1:0]         busy;
    reg                              in_valid;
    wire                             in_ready;
    reg  [`GV_TOK_W-1:0]             in_tok;
    reg  [`GV_SRC_SLOT_W-1:0]        in_src_slot;
    reg  [`GV_IR_W-1:0]              in_res;
    wire                             src_rd_en;
    wire [`GV_SRC_SLOT_W-1:0]        src_rd_slot;
    wire                             src_rd_chroma;
    wire [3:0]                       src_rd_row;
    reg  [127:0]                     src_rd_data;
    wire                             win_rd_en;
    wire                             win_rd_chroma;
    wire [6:0]                       win_rd_dy;
    wire [7:0]                       win_rd_dx;
    reg  [255:0]                     win_rd_data;
    wire                             win_done;
    wire                             out_valid;
    reg                              out_ready;
    wire [`GV_TOK_W-1:0]             out_tok;
    wire [`GV_SRC_SLOT_W-1:0]        out_src_slot;
    wire [`GV_FR_W-1:0]              out_res;
    wire                             out_buf;
    reg                              pred_rd_en;
    reg                              pred_rd_buf;
    reg  [1:0]                       pred_rd_cand;
    reg                              pred_rd_chroma;
    reg  [3:0]                       pred_rd_row;
    wire [127:0]                     pred_rd_data;
    reg                              pred_release;

    gv_fme u_dut (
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
        .src_rd_en      (src_rd_en),
        .src_rd_slot    (src_rd_slot),
        .src_rd_chroma  (src_rd_chroma),
        .src_rd_row     (src_rd_row),
        .src_rd_data    (src_rd_data),
        .win_rd_en      (win_rd_en),
        .win_rd_chroma  (win_rd_chroma),
        .win_rd_dy      (win_rd_dy),
        .win_rd_dx      (win_rd_dx),
        .win_rd_data    (win_rd_data),
        .win_done       (win_done),
        .out_valid      (out_valid),
        .out_ready      (out_ready),
        .out_tok        (out_tok),
        .out_src_slot   (out_src_slot),
        .out_res        (out_res),
        .out_buf        (out_buf),
        .pred_rd_en     (pred_rd_en),
        .pred_rd_buf    (pred_rd_buf),
        .pred_rd_cand   (pred_rd_cand),
        .pred_rd_chroma (pred_rd_chroma),
        .pred_rd_row    (pred_rd_row),
        .pred_rd_data   (pred_rd_data),
        .pred_release   (pred_release)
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

    longint cycle;
    int     errors;
    int     checked_mbs;
    int     checked_i_mbs;
    int     win_done_count;
    int     worst_cycles;
    int     worst_sub;
    int     measured_mbs;

    int     frame_wmb;
    int     frame_slot;
    bit     frame_p;
    int     frame_qp;
    bit     ready_random;
    int     cur_mbx;
    int     cur_mby;
    int     src_mbx [8];
    int     src_mby [8];
    int     out_count;
    longint accept_cycle [$];
    int     mb_sub [$];
    int     md_queue [$];
    typedef bit [7:0] image_t [0:4*24*16-1];
    image_t expect_images [$];       // predictions of the MBs handed to the MD model
    int     md_done;
    int     md_hold;                 // extra cycles before MD reads a buffer
    int     killed_drops;
    bit     kill_waiting;            // kill a token that waits at the input
    bit     kill_on_satd;            // kill in a cycle that holds a SATD result

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG) begin
            $fatal(1, "watchdog: FME test hung at cycle %0d", cycle);
        end
    end

    // SOURCE AND WINDOW PORTS
    // The window answers GV_WIN_FME_RD_LAT cycles after a request, random data in between
    reg [255:0] win_stage [1:`GV_WIN_FME_RD_LAT-1];

    always @(posedge clk) begin
        if (src_rd_en) begin
            for (int c = 0; c < 16; c++) begin
                src_rd_data[c*8 +: 8] <= fme_src_y(16 * src_mbx[src_rd_slot] + c, 16 * src_mby[src_rd_slot] + src_rd_row);
            end
        end else begin
            src_rd_data <= {4{$urandom}};
        end
        // The request is registered, so its value before the first reset edge is arbitrary
        if (rst_n && win_rd_en) begin
            automatic int dy = $signed(win_rd_dy);
            automatic int dx = $signed(win_rd_dx);
            if (dx < -48 || dx > 32 || (!win_rd_chroma && (dy < -20 || dy > 35)) ||
                (win_rd_chroma && (dy < -10 || dy > 17))) begin
                $error("window read out of range: chroma %0d row %0d column %0d", win_rd_chroma, dy, dx);
                errors++;
            end
            for (int c = 0; c < 32; c++) begin
                win_stage[1][c*8 +: 8] <= win_rd_chroma ? fme_ref_c(16 * cur_mbx + dx + c, 8 * cur_mby + dy)
                                                      : fme_ref_y(16 * cur_mbx + dx + c, 16 * cur_mby + dy);
            end
        end else begin
            win_stage[1] <= {8{$urandom}};
        end
        for (int d = 2; d < `GV_WIN_FME_RD_LAT; d++) begin
            win_stage[d] <= win_stage[d-1];
        end
        win_rd_data <= win_stage[`GV_WIN_FME_RD_LAT-1];
    end

    always @(posedge clk) begin
        if (rst_n && win_done) win_done_count++;
    end

    // Every lane pick retires a step in flight, so none may follow a kill
    always @(posedge clk) begin
        if (rst_n && u_dut.pick_valid && !u_dut.u_seq.busy_reg[u_dut.pick_tag]) begin
            $error("lane pick of step tag %0d, which is not in flight", u_dut.pick_tag);
            errors++;
        end
    end

    // RESULT CHECK
    task automatic check_result(int mbn);
        int bad = 0;
        if (!frame_p) begin
            if (out_res !== '0) begin
                $error("I MB %0d carries a nonzero result", mbn);
                bad++;
            end
            checked_i_mbs++;
            errors += bad;
            return;
        end
        fme_mb(mbn % frame_wmb, mbn / frame_wmb, frame_qp);
        for (int c = 0; c < 4; c++) begin
            int base = `GV_FR_CAND_LSB + c * `GV_FC_W;
            if (out_res[base + `GV_FC_COST_LSB +: 18] != fme_cost(c)) begin
                $error("MB %0d candidate %0d cost %0d, expected %0d", mbn, c, out_res[base + `GV_FC_COST_LSB +: 18], fme_cost(c));
                bad++;
            end
            for (int b = 0; b < 16; b++) begin
                int x = $signed(out_res[base + `GV_FC_MV_LSB + 20 * b +: 10]);
                int y = $signed(out_res[base + `GV_FC_MV_LSB + 20 * b + 10 +: 10]);
                if (x != fme_mv_x(c, b) || y != fme_mv_y(c, b)) begin
                    $error("MB %0d candidate %0d block %0d vector (%0d,%0d), expected (%0d,%0d)",
                           mbn, c, b, x, y, fme_mv_x(c, b), fme_mv_y(c, b));
                    bad++;
                end
            end
        end
        if (out_res[`GV_FR_CAND_LSB + 3 * `GV_FC_W + `GV_FC_SUB_LSB +: 8] != mb_sub[mbn]) begin
            $error("MB %0d sub-types not passed on", mbn);
            bad++;
        end
        errors += bad;
        checked_mbs++;
    endtask

    always @(posedge clk) begin
        if (rst_n && out_valid && out_ready) begin
            automatic int mbn = out_tok[`GV_TOK_MBN_LSB +: `GV_MBN_W];
            if (mbn != out_count || out_src_slot != mbn % 8) begin
                $error("output MB %0d source slot %0d, expected MB %0d", mbn, out_src_slot, out_count);
                errors++;
            end
            check_result(mbn);
            if (frame_p && !ready_random) begin
                automatic longint spent = cycle - accept_cycle[mbn];
                $display("FME: MB %0d with sub-types %h took %0d cycles", mbn, mb_sub[mbn], spent);
                if (spent > worst_cycles) begin
                    worst_cycles = spent;
                    worst_sub    = mb_sub[mbn];
                end
                measured_mbs++;
            end
            if (frame_p) begin
                image_t image;
                for (int c = 0; c < 4; c++) begin
                    for (int r = 0; r < 24; r++) begin
                        for (int x = 0; x < 16; x++) begin
                            image[(c*24 + r)*16 + x] = (r < 16) ? fme_pred_luma(c, r, x) : fme_pred_chroma(c, r - 16, x);
                        end
                    end
                end
                expect_images.push_back(image);
                md_queue.push_back(mbn * 2 + out_buf);
            end
            out_count++;
        end
        out_ready <= ready_random ? ($urandom % 3 != 0) : 1'b1;
    end

    // MODE DECISION MODEL: reads every row of both candidates' predictions, then releases
    task automatic md_process();
        forever begin
            pred_rd_en   <= 1'b0;
            pred_release <= 1'b0;
            @(posedge clk);
            if (md_queue.size() != 0) begin
                automatic int entry = md_queue[0];
                automatic int mbn = entry / 2;
                automatic bit which = entry % 2;
                repeat (md_hold + $urandom % 40) @(posedge clk);
                // Mode decision drops a killed MB without reading or releasing its buffer
                if (slot_kill[frame_slot]) begin
                    void'(md_queue.pop_front());
                    void'(expect_images.pop_front());
                    killed_drops++;
                    continue;
                end
                for (int c = 0; c < 4; c++) begin
                    for (int r = 0; r < 24; r++) begin
                        pred_rd_en     <= 1'b1;
                        pred_rd_buf    <= which;
                        pred_rd_cand   <= c[1:0];
                        pred_rd_chroma <= (r >= 16);
                        pred_rd_row    <= (r >= 16) ? 4'(r - 16) : 4'(r);
                        @(posedge clk);
                        pred_rd_en <= 1'b0;
                        @(negedge clk);
                        for (int x = 0; x < 16; x++) begin
                            automatic int expect_value = expect_images[0][(c*24 + r)*16 + x];
                            if (pred_rd_data[x*8 +: 8] != expect_value[7:0]) begin
                                $error("MB %0d candidate %0d %s row %0d byte %0d: %0d, expected %0d", mbn, c,
                                       (r < 16) ? "luma" : "chroma", (r < 16) ? r : r - 16, x,
                                       pred_rd_data[x*8 +: 8], expect_value);
                                errors++;
                            end
                        end
                    end
                end
                void'(md_queue.pop_front());
                void'(expect_images.pop_front());
                pred_release <= 1'b1;
                @(posedge clk);
                pred_release <= 1'b0;
                md_done++;
            end
        end
    endtask

    // FRAME DRIVER
    task automatic wait_transfer();
        bit taken;
        do begin
            @(negedge clk);
            taken = in_ready;
            @(posedge clk);
        end while (!taken);
    endtask

    // Random IME result: vectors inside the search range, random sub-types and predictor
    task automatic make_ime(int mbn, int sub_mode, output reg [`GV_IR_W-1:0] res);
        int sub;
        res = '0;
        for (int p = 0; p < `GV_NUM_PART; p++) begin
            int x = 4 * (int'($urandom % 65) - 32);
            int y = 4 * (int'($urandom % 33) - 16);
            if ($urandom % 3 == 0) begin
                x = 4 * ((p % 2 == 0) ? -32 : 32);
                y = 4 * ((p % 3 == 0) ? -16 : 16);
            end else if ($urandom % 2 == 0) begin
                x = 12;
                y = -8;
            end
            res[`GV_IR_PART_LSB + p * `GV_IPART_W +: 10]      = x[9:0];
            res[`GV_IR_PART_LSB + p * `GV_IPART_W + 10 +: 10] = y[9:0];
            res[`GV_IR_PART_LSB + p * `GV_IPART_W + 20 +: 16] = $urandom;
            fme_set_ime(p, x, y);
        end
        sub = (sub_mode < 0) ? ($urandom % 256) : sub_mode;
        res[`GV_IR_SUB_LSB +: 8] = sub[7:0];
        fme_set_sub(sub);
        mb_sub.push_back(sub);
        begin
            int px = int'($urandom % 281) - 140;
            int py = int'($urandom % 153) - 76;
            res[`GV_IR_PRED_LSB +: 10]      = px[9:0];
            res[`GV_IR_PRED_LSB + 10 +: 10] = py[9:0];
            fme_set_pred(px, py);
        end
        res[`GV_IR_ESKIP]             = $urandom;
        res[`GV_IR_SKIPMV_LSB +: 20]  = $urandom;
    endtask

    task automatic run_frame(int slot, bit pframe, int wmb, int hmb, int qp, int seed, bit smooth,
                             int sub_mode, bit random_ready, int kill_at);
        int total = wmb * hmb;
        reg [`GV_TOK_W-1:0] token;
        reg [`GV_IR_W-1:0]  res;
        reg [`GV_D_W-1:0]   desc;
        frame_wmb      = wmb;
        frame_slot     = slot;
        frame_p        = pframe;
        frame_qp       = qp;
        ready_random   = random_ready;
        out_count      = 0;
        md_done        = 0;
        win_done_count = 0;
        accept_cycle.delete();
        mb_sub.delete();
        fme_frame(wmb, hmb, seed, smooth);
        desc = {15{$urandom}};
        desc[`GV_D_PFRAME]       = pframe;
        desc[`GV_D_QP_LSB +: 6]  = qp[5:0];
        desc[`GV_D_WMB_LSB +: 7] = wmb[6:0];
        desc_flat[slot*`GV_D_W +: `GV_D_W] = desc;
        for (int n = 0; n < total; n++) begin
            token = '0;
            token[`GV_TOK_SLOT_LSB +: `GV_SLOT_W] = slot[1:0];
            token[`GV_TOK_MBX_LSB +: `GV_MBX_W]   = 7'(n % wmb);
            token[`GV_TOK_MBY_LSB +: `GV_MBY_W]   = 7'(n / wmb);
            token[`GV_TOK_MBN_LSB +: `GV_MBN_W]   = 14'(n);
            make_ime(n, sub_mode, res);
            // Only one MB is in FME at a time, so the model inputs of this MB stay valid until it is checked
            wait (out_count == n);
            while ($urandom % 4 == 0) @(posedge clk);
            in_valid    <= 1'b1;
            in_tok      <= token;
            in_res      <= pframe ? res : '0;
            in_src_slot <= 3'(n % 8);
            if (n == kill_at && kill_waiting) begin
                // Both buffers are held by MD, so the token waits at the input until the kill
                repeat (300) @(posedge clk);
                if (u_dut.buf_busy != 2'b11 || in_ready) begin
                    $error("kill test expected both buffers held and the input stalled");
                    errors++;
                end
                slot_kill[slot] <= 1'b1;
                @(negedge clk);
                if (!in_ready) begin
                    $error("killed token not dropped at once");
                    errors++;
                end
                @(posedge clk);
                in_valid <= 1'b0;
                repeat (2) @(posedge clk);
                if (busy[slot] || u_dut.buf_busy != 2'b00) begin
                    $error("killed slot still busy or holding buffers");
                    errors++;
                end
                wait (md_queue.size() == 0);
                slot_kill[slot] <= 1'b0;
                repeat (3) @(posedge clk);
                return;
            end
            wait_transfer();
            in_valid <= 1'b0;
            accept_cycle.push_back(cycle);
            src_mbx[n % 8] = n % wmb;
            src_mby[n % 8] = n / wmb;
            cur_mbx = n % wmb;
            cur_mby = n / wmb;
            if (n == kill_at) begin
                if (kill_on_satd) begin
                    do @(negedge clk); while (!u_dut.satd_valid[0]);
                end else begin
                    repeat (100 + $urandom % 150) @(posedge clk);
                end
                if (u_dut.buf_busy == 2'b00) begin
                    $error("kill test expected a buffer held by MD");
                    errors++;
                end
                // Set at the falling edge so that the flush meets the SATD result at the next rising edge
                if (kill_on_satd) begin
                    slot_kill[slot] = 1'b1;
                end else begin
                    slot_kill[slot] <= 1'b1;
                end
                repeat (3) @(posedge clk);
                if (busy[slot] || u_dut.buf_busy != 2'b00) begin
                    $error("killed slot still busy or holding buffers");
                    errors++;
                end
                wait (md_queue.size() == 0);
                slot_kill[slot] <= 1'b0;
                repeat (3) @(posedge clk);
                if (out_count != kill_at || win_done_count != kill_at) begin
                    $error("killed frame: %0d MBs out, %0d window releases", out_count, win_done_count);
                    errors++;
                end
                return;
            end
            // The checker computes this MB's model result when it comes out
            wait (out_count == n + 1);
        end
        wait (md_queue.size() == 0);
        repeat (5) @(posedge clk);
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
        rst_n          = 1'b0;
        desc_flat      = '0;
        slot_kill      = '0;
        in_valid       = 1'b0;
        in_tok         = '0;
        in_res         = '0;
        in_src_slot    = '0;
        pred_rd_en     = 1'b0;
        pred_rd_buf    = 1'b0;
        pred_rd_cand   = 2'd0;
        pred_rd_chroma = 1'b0;
        pred_rd_row    = 4'd0;
        pred_release   = 1'b0;
        ready_random   = 0;
        md_hold        = 0;
        killed_drops   = 0;
        kill_waiting   = 0;
        kill_on_satd   = 0;
        repeat (5) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        fork
            md_process();
        join_none

        // Sub-types all 8x8, then all 4x4 (the longest schedule), output always ready
        run_frame(0, 1, 2, 2, 26, 1, 1, 8'h00, 0, -1);
        run_frame(1, 1, 2, 2, 30, 2, 0, 8'hff, 0, -1);
        // Random sub-types and content with backpressure, QP extremes
        run_frame(2, 1, 3, 2, 0, 3, 0, -1, 1, -1);
        run_frame(3, 1, 2, 2, 51, 4, 1, -1, 1, -1);
        run_frame(0, 1, 1, 3, 20, 5, 0, -1, 0, -1);
        // I frame and a kill in mid-MB
        run_frame(1, 0, 2, 2, 26, 6, 0, -1, 1, -1);
        md_hold = 2000;
        run_frame(2, 1, 2, 2, 26, 7, 0, -1, 1, 1);
        kill_waiting = 1;
        run_frame(0, 1, 2, 2, 26, 9, 0, -1, 1, 2);
        kill_waiting = 0;
        md_hold = 0;
        if (killed_drops != 3) begin
            $error("MD model dropped %0d killed MBs, expected 3", killed_drops);
            errors++;
        end
        // Kill while a SATD result leaves the lanes
        md_hold = 2000;
        kill_on_satd = 1;
        run_frame(1, 1, 2, 2, 26, 10, 0, -1, 1, 1);
        kill_on_satd = 0;
        md_hold = 0;
        if (killed_drops != 4) begin
            $error("MD model dropped %0d killed MBs, expected 4", killed_drops);
            errors++;
        end
        run_frame(3, 1, 2, 1, 26, 8, 1, -1, 1, -1);

        $display("FME: %0d P MBs and %0d I MBs checked", checked_mbs, checked_i_mbs);
        $display("FME: worst %0d cycles per MB over %0d measured MBs (sub-types %h), limit %0d",
                 worst_cycles, measured_mbs, worst_sub, CYCLE_LIMIT);
        if (worst_cycles > CYCLE_LIMIT) begin
            $error("FME takes %0d cycles per MB", worst_cycles);
            errors++;
        end
        if (errors == 0 && checked_mbs > 20) begin
            $display("PASS tb_fme");
        end else begin
            $error("tb_fme failed with %0d errors", errors);
        end
        $finish;
    end

endmodule
