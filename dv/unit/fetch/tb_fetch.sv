`timescale 1ns / 1ps
`include "gv_defs.vh"

module tb_fetch #(
    parameter INTER = 1
);

    localparam NSLOT = `GV_NUM_SLOTS;

    // CLOCK AND RESET
    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1 clk = !clk;

    longint cycle = 0;
    always @(posedge clk) cycle <= cycle + 1;

    int errors = 0;

    // DUT PORTS
    reg  [NSLOT*`GV_D_W-1:0] desc_flat;
    reg  [NSLOT-1:0]         slot_kill;
    wire [NSLOT-1:0]         busy;
    wire                     err_valid;
    wire [`GV_SLOT_W-1:0]    err_slot;
    reg                      tok_valid;
    wire                     tok_ready;
    reg  [`GV_TOK_W-1:0]     tok_data;
    wire                     arvalid;
    reg                      arready;
    wire [3:0]               arid;
    wire [39:0]              araddr;
    wire [7:0]               arlen;
    wire [2:0]               arsize;
    wire [1:0]               arburst;
    reg                      rvalid;
    wire                     rready;
    reg  [3:0]               rid;
    reg  [127:0]             rdata;
    reg  [1:0]               rresp;
    reg                      rlast;
    wire                     out_valid;
    reg                      out_ready;
    wire [`GV_TOK_W-1:0]     out_tok;
    wire [2:0]               out_src_slot;
    reg                      src_release;
    reg                      ime_src_rd_en;
    reg  [2:0]               ime_src_rd_slot;
    reg                      ime_src_rd_chroma;
    reg  [3:0]               ime_src_rd_row;
    wire [127:0]             ime_src_rd_data;
    reg                      fme_src_rd_en;
    reg  [2:0]               fme_src_rd_slot;
    reg                      fme_src_rd_chroma;
    reg  [3:0]               fme_src_rd_row;
    wire [127:0]             fme_src_rd_data;
    reg                      md_src_rd_en;
    reg  [2:0]               md_src_rd_slot;
    reg                      md_src_rd_chroma;
    reg  [3:0]               md_src_rd_row;
    wire [127:0]             md_src_rd_data;
    reg                      ime_win_rd_en;
    reg  [5:0]               ime_win_rd_dy;
    wire [639:0]             ime_win_rd_data;
    reg                      ime_win_done;
    reg                      fme_win_rd_en;
    reg                      fme_win_rd_chroma;
    reg  [6:0]               fme_win_rd_dy;
    reg  [7:0]               fme_win_rd_dx;
    wire [255:0]             fme_win_rd_data;
    reg                      fme_win_done;
    reg                      md_win_rd_valid;
    wire                     md_win_rd_ready;
    reg                      md_win_rd_chroma;
    reg  [6:0]               md_win_rd_dy;
    reg  [7:0]               md_win_rd_dx;
    wire                     md_win_rd_rvalid;
    wire [255:0]             md_win_rd_data;
    reg                      md_win_done;

    gv_fetch #(
        .INTER_ENABLE (INTER)
    ) dut (
        .clk               (clk),
        .rst_in_n          (rst_n),
        .desc_flat         (desc_flat),
        .slot_kill         (slot_kill),
        .busy              (busy),
        .err_valid         (err_valid),
        .err_slot          (err_slot),
        .tok_valid         (tok_valid),
        .tok_ready         (tok_ready),
        .tok_data          (tok_data),
        .m_axi_arvalid     (arvalid),
        .m_axi_arready     (arready),
        .m_axi_arid        (arid),
        .m_axi_araddr      (araddr),
        .m_axi_arlen       (arlen),
        .m_axi_arsize      (arsize),
        .m_axi_arburst     (arburst),
        .m_axi_rvalid      (rvalid),
        .m_axi_rready      (rready),
        .m_axi_rid         (rid),
        .m_axi_rdata       (rdata),
        .m_axi_rresp       (rresp),
        .m_axi_rlast       (rlast),
        .out_valid         (out_valid),
        .out_ready         (out_ready),
        .out_tok           (out_tok),
        .out_src_slot      (out_src_slot),
        .src_release       (src_release),
        .ime_src_rd_en     (ime_src_rd_en),
        .ime_src_rd_slot   (ime_src_rd_slot),
        .ime_src_rd_chroma (ime_src_rd_chroma),
        .ime_src_rd_row    (ime_src_rd_row),
        .ime_src_rd_data   (ime_src_rd_data),
        .fme_src_rd_en     (fme_src_rd_en),
        .fme_src_rd_slot   (fme_src_rd_slot),
        .fme_src_rd_chroma (fme_src_rd_chroma),
        .fme_src_rd_row    (fme_src_rd_row),
        .fme_src_rd_data   (fme_src_rd_data),
        .md_src_rd_en      (md_src_rd_en),
        .md_src_rd_slot    (md_src_rd_slot),
        .md_src_rd_chroma  (md_src_rd_chroma),
        .md_src_rd_row     (md_src_rd_row),
        .md_src_rd_data    (md_src_rd_data),
        .ime_win_rd_en     (ime_win_rd_en),
        .ime_win_rd_dy     (ime_win_rd_dy),
        .ime_win_rd_data   (ime_win_rd_data),
        .ime_win_done      (ime_win_done),
        .fme_win_rd_en     (fme_win_rd_en),
        .fme_win_rd_chroma (fme_win_rd_chroma),
        .fme_win_rd_dy     (fme_win_rd_dy),
        .fme_win_rd_dx     (fme_win_rd_dx),
        .fme_win_rd_data   (fme_win_rd_data),
        .fme_win_done      (fme_win_done),
        .md_win_rd_valid   (md_win_rd_valid),
        .md_win_rd_ready   (md_win_rd_ready),
        .md_win_rd_chroma  (md_win_rd_chroma),
        .md_win_rd_dy      (md_win_rd_dy),
        .md_win_rd_dx      (md_win_rd_dx),
        .md_win_rd_rvalid  (md_win_rd_rvalid),
        .md_win_rd_data    (md_win_rd_data),
        .md_win_done       (md_win_done)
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

    // FRAME SETUP PER SLOT
    typedef struct {
        int     w;
        int     h;
        int     wmb;
        int     hmb;
        bit     pframe;
        longint src_y;
        longint src_uv;
        int     src_str;
        longint ref_y;
        longint ref_uv;
        int     ref_str;
    } frame_t;

    frame_t frm [NSLOT];
    byte unsigned mem [longint];

    function automatic int clip(int v, int lo, int hi);
        return (v < lo) ? lo : (v > hi) ? hi : v;
    endfunction

    task automatic setup_frame(int slot, int w, int h, bit pframe, int index);
        frame_t f;
        reg [`GV_D_W-1:0] d;
        longint region = 64'h100_0000 * (index + 1);
        f.w = w;
        f.h = h;
        f.wmb = (w + 15) / 16;
        f.hmb = (h + 15) / 16;
        f.pframe = pframe;
        f.src_str = ((w + 63) / 64) * 64 + 64 * $urandom_range(40);
        f.ref_str = ((16 * f.wmb + 63) / 64) * 64 + 64 * $urandom_range(40);
        f.src_y = region;
        f.src_uv = region + longint'(f.src_str) * h;
        f.ref_y = region + 64'h80_0000;
        f.ref_uv = f.ref_y + longint'(f.ref_str) * 16 * f.hmb;
        frm[slot] = f;
        for (int y = 0; y < h; y++) for (int x = 0; x < w; x++) mem[f.src_y + longint'(y) * f.src_str + x] = $urandom;
        for (int y = 0; y < h / 2; y++) for (int x = 0; x < w; x++) mem[f.src_uv + longint'(y) * f.src_str + x] = $urandom;
        for (int y = 0; y < 16 * f.hmb; y++) for (int x = 0; x < 16 * f.wmb; x++) mem[f.ref_y + longint'(y) * f.ref_str + x] = $urandom;
        for (int y = 0; y < 8 * f.hmb; y++) for (int x = 0; x < 16 * f.wmb; x++) mem[f.ref_uv + longint'(y) * f.ref_str + x] = $urandom;
        d = '0;
        d[`GV_D_PFRAME] = pframe;
        d[`GV_D_WIDTH_LSB +: 11] = w;
        d[`GV_D_HEIGHT_LSB +: 11] = h;
        d[`GV_D_WMB_LSB +: 7] = f.wmb;
        d[`GV_D_HMB_LSB +: 7] = f.hmb;
        d[`GV_D_NMB_LSB +: 14] = f.wmb * f.hmb;
        d[`GV_D_SRC_Y_LSB +: 40] = f.src_y;
        d[`GV_D_SRC_UV_LSB +: 40] = f.src_uv;
        d[`GV_D_SRC_STR_LSB +: 16] = f.src_str;
        d[`GV_D_REF_Y_LSB +: 40] = f.ref_y;
        d[`GV_D_REF_UV_LSB +: 40] = f.ref_uv;
        d[`GV_D_REC_STR_LSB +: 16] = f.ref_str;
        desc_flat[slot*`GV_D_W +: `GV_D_W] = d;
    endtask

    // EXPECTED VALUES FROM THE MEMORY IMAGE
    function automatic byte unsigned src_luma(int slot, int x, int y);
        frame_t f = frm[slot];
        return mem[f.src_y + longint'(clip(y, 0, f.h - 1)) * f.src_str + clip(x, 0, f.w - 1)];
    endfunction

    function automatic byte unsigned src_chroma(int slot, int c, int y);
        frame_t f = frm[slot];
        int cc = (c >= f.w) ? f.w - 2 + (c % 2) : c;
        return mem[f.src_uv + longint'(clip(y, 0, f.h / 2 - 1)) * f.src_str + cc];
    endfunction

    function automatic byte unsigned ref_luma(int slot, int x, int y);
        frame_t f = frm[slot];
        return mem[f.ref_y + longint'(clip(y, 0, 16 * f.hmb - 1)) * f.ref_str + clip(x, 0, 16 * f.wmb - 1)];
    endfunction

    function automatic byte unsigned ref_chroma(int slot, int c, int y);
        frame_t f = frm[slot];
        int pw = 16 * f.wmb;
        int cc = (c < 0) ? ((c % 2 == 0) ? 0 : 1) : (c >= pw) ? pw - 2 + (c % 2) : c;
        return mem[f.ref_uv + longint'(clip(y, 0, 8 * f.hmb - 1)) * f.ref_str + cc];
    endfunction

    // AXI READ MEMORY
    typedef struct { int id; longint addr; int beats; longint due; int slot; bit err; } burst_t;
    burst_t q_src[$];
    burst_t q_ref[$];
    int     outstanding = 0;
    int     ar_count = 0;
    int     ar_src = 0;
    int     ar_ref = 0;
    int     beat_src = 0;
    int     beat_ref = 0;
    int     cur_id = -1;
    int     err_ref_burst = -1;   // reference burst number that answers SLVERR
    int     err_src_burst = -1;   // source burst number that answers SLVERR
    int     lat_min = 20;
    int     lat_max = 120;

    function automatic bit in_plane(longint a, int nbytes, longint base, int str, int rows, int cols);
        longint off;
        if (a < base) return 0;
        off = a - base;
        return (off / str < rows) && ((off % str) + nbytes <= ((cols + 15) / 16) * 16) && ((off % str) < cols);
    endfunction

    function automatic int owner_of(int id, longint a, int nbytes);
        for (int s = 0; s < NSLOT; s++) begin
            frame_t f = frm[s];
            if (id == 0) begin
                if (in_plane(a, nbytes, f.src_y, f.src_str, f.h, f.w)) return s;
                if (in_plane(a, nbytes, f.src_uv, f.src_str, f.h / 2, f.w)) return s;
            end else begin
                if (in_plane(a, nbytes, f.ref_y, f.ref_str, 16 * f.hmb, 16 * f.wmb)) return s;
                if (in_plane(a, nbytes, f.ref_uv, f.ref_str, 8 * f.hmb, 16 * f.wmb)) return s;
            end
        end
        return -1;
    endfunction

    always @(posedge clk) begin
        if (!rst_n) begin
            arready <= 1'b0;
            rvalid  <= 1'b0;
            rlast   <= 1'b0;
            q_src.delete();
            q_ref.delete();
            outstanding = 0;
            beat_src = 0;
            beat_ref = 0;
        end else begin
            arready <= ($urandom_range(99) >= 10);
            if (arvalid && arready) begin
                automatic burst_t b;
                b.id = arid;
                b.addr = araddr;
                b.beats = arlen + 1;
                b.due = cycle + $urandom_range(lat_max, lat_min);
                b.slot = owner_of(arid, araddr, 16 * (arlen + 1));
                b.err = 0;
                if (arsize != 3'b100 || arburst != 2'b01 || arlen > 3 || araddr[5:0] != 0) begin
                    $error("read burst format: id %0d addr %h len %0d size %0d", arid, araddr, arlen, arsize);
                    errors++;
                end
                if ((araddr >> 12) != ((araddr + 16 * (arlen + 1) - 1) >> 12)) begin
                    $error("read burst crosses 4 KB: %h", araddr);
                    errors++;
                end
                if (b.slot < 0) begin
                    $error("read outside the source planes or the reference buffer: id %0d addr %h len %0d", arid, araddr, arlen);
                    errors++;
                end
                if (arid == 1) begin
                    if (ar_ref == err_ref_burst) b.err = 1;
                    ar_ref++;
                    q_ref.push_back(b);
                end else begin
                    if (ar_src == err_src_burst) b.err = 1;
                    ar_src++;
                    q_src.push_back(b);
                end
                ar_count++;
                outstanding++;
                if (outstanding > 16) begin
                    $error("%0d reads outstanding", outstanding);
                    errors++;
                end
            end

            // responses: each beat comes from a due burst of either ID, so the IDs interleave
            if (rvalid && rready && rlast) outstanding--;
            rvalid <= 1'b0;
            rlast  <= 1'b0;
            if (!rvalid || rready) begin
                automatic bit can_src = (q_src.size() > 0) && (q_src[0].due <= cycle);
                automatic bit can_ref = (q_ref.size() > 0) && (q_ref[0].due <= cycle);
                if ((can_src || can_ref) && $urandom_range(99) >= 10) begin
                    automatic bit pick_ref = can_ref && (!can_src || $urandom_range(1));
                    automatic burst_t b = pick_ref ? q_ref[0] : q_src[0];
                    automatic int beat = pick_ref ? beat_ref : beat_src;
                    rvalid <= 1'b1;
                    rid <= b.id;
                    for (int i = 0; i < 16; i++) rdata[i*8 +: 8] <= mem.exists(b.addr + 16 * beat + i) ? mem[b.addr + 16 * beat + i] : 8'hEE;
                    rresp <= (b.err && beat == b.beats - 1) ? 2'b10 : 2'b00;
                    rlast <= (beat == b.beats - 1);
                    if (beat == b.beats - 1) begin
                        if (pick_ref) begin
                            void'(q_ref.pop_front());
                            beat_ref = 0;
                        end else begin
                            void'(q_src.pop_front());
                            beat_src = 0;
                        end
                    end else if (pick_ref) begin
                        beat_ref++;
                    end else begin
                        beat_src++;
                    end
                end
            end
        end
    end

    // ERROR REPORTS
    int err_reports [NSLOT];
    always @(posedge clk) begin
        if (rst_n && err_valid) err_reports[err_slot]++;
    end

    int     err_live = 0;             // reports of a live or a killed slot
    int     err_killed = 0;
    bit     kill_on_error = 0;        // the report kills its slot, as the control unit does
    longint err_beat_at = -10;
    bit     arvalid_prev = 0;
    bit     arready_prev = 0;
    bit     [NSLOT-1:0] kill_prev = '0;

    // PIPELINE MODELS
    typedef struct { int slot; int x; int y; int src; } mb_t;
    mb_t fme_q[$];
    mb_t md_q[$];
    int  ime_time = 100;
    bit  ime_hold = 0;
    int  fme_reads = 40;
    int  md_reads = 16;
    int  md_yields = 0;
    int  mbs_done = 0;
    int  mbs_handed = 0;
    longint lead_sum = 0;
    longint stall_sum = 0;
    int  lead_count = 0;
    bit  measure = 0;

    int ime_cur = -1;
    int fme_cur = -1;
    int md_cur = -1;

    // the models stand in for IME, FME and MD, so their queues count toward the slot's busy
    function automatic bit model_holds(int slot);
        if (ime_cur == slot || fme_cur == slot || md_cur == slot) return 1;
        foreach (fme_q[i]) if (fme_q[i].slot == slot) return 1;
        foreach (md_q[i]) if (md_q[i].slot == slot) return 1;
        return 0;
    endfunction

    // an MD request held in the window's request stage while FME reads one of its banks
    generate
        if (INTER != 0) begin : g_yields
            always @(posedge clk) begin
                if (rst_n && dut.g_win.u_win.md_s1_valid_reg && !dut.g_win.u_win.md_fire) md_yields++;
            end
        end
    endgenerate

    longint valid_since = -1;
    always @(posedge clk) begin
        if (out_valid && out_ready) valid_since <= -1;
        else if (out_valid && valid_since < 0) valid_since <= cycle;
    end

    function automatic bit killed(int slot);
        return slot_kill[slot];
    endfunction

    task automatic check_src(string who, int slot, int x, int y, int chroma, int row, reg [127:0] data);
        for (int i = 0; i < 16; i++) begin
            automatic byte unsigned exp = chroma ? src_chroma(slot, 16 * x + i, 8 * y + row) : src_luma(slot, 16 * x + i, 16 * y + row);
            if (data[i*8 +: 8] !== exp) begin
                $error("%s source slot %0d MB (%0d,%0d) %s row %0d byte %0d: got %0d expected %0d", who, slot, x, y,
                       chroma ? "chroma" : "luma", row, i, data[i*8 +: 8], exp);
                errors++;
                return;
            end
        end
    endtask

    // IME: source through its port, all 48 window rows, then the token moves on
    initial begin : ime_model
        out_ready = 0;
        ime_src_rd_en = 0;
        ime_win_rd_en = 0;
        ime_win_done = 0;
        ime_src_rd_slot = 0;
        ime_src_rd_chroma = 0;
        ime_src_rd_row = 0;
        ime_win_rd_dy = 0;
        @(posedge rst_n);
        forever begin
            mb_t m;
            automatic longint t_free = cycle;
            automatic longint t_valid = -1;
            longint t_start;
            @(posedge clk);
            while (ime_hold) @(posedge clk);
            out_ready <= 1'b1;
            forever begin
                @(posedge clk);
                if (out_valid && t_valid < 0) t_valid = cycle;
                if (out_valid && out_ready) break;
            end
            out_ready <= 1'b0;
            m.slot = out_tok[`GV_TOK_SLOT_LSB +: 2];
            m.x = out_tok[`GV_TOK_MBX_LSB +: 7];
            m.y = out_tok[`GV_TOK_MBY_LSB +: 7];
            m.src = out_src_slot;
            ime_cur = m.slot;
            mbs_handed++;
            // lead: the token was ready before IME asked; stall: IME asked first
            if (measure) begin
                if (valid_since >= 0 && valid_since <= t_free) lead_sum += t_free - valid_since;
                else stall_sum += cycle - t_free - 2;
                lead_count++;
            end
            t_start = cycle;
            for (int r = 0; r < 24 && !killed(m.slot); r++) begin
                ime_src_rd_en <= 1'b1;
                ime_src_rd_slot <= m.src;
                ime_src_rd_chroma <= (r >= 16);
                ime_src_rd_row <= r % 16;
                @(posedge clk);
                ime_src_rd_en <= 1'b0;
                @(posedge clk);
                #0.1;
                if (!killed(m.slot)) check_src("IME", m.slot, m.x, m.y, r >= 16, r % 16, ime_src_rd_data);
            end
            if (INTER == 0) begin
                ime_win_rd_en <= 1'b1;
                ime_win_rd_dy <= 5;
                @(posedge clk);
                ime_win_rd_en <= 1'b0;
                @(posedge clk);
                @(posedge clk);
                #0.1;
                if (ime_win_rd_data !== 640'd0 || fme_win_rd_data !== 256'd0 || md_win_rd_data !== 256'd0) begin
                    $error("window ports not zero without the inter path");
                    errors++;
                end
            end
            if (frm[m.slot].pframe) begin
                for (int dy = 0; dy < 48 && !killed(m.slot); dy++) begin
                    ime_win_rd_en <= 1'b1;
                    ime_win_rd_dy <= dy;
                    @(posedge clk);
                    ime_win_rd_en <= 1'b0;
                    @(posedge clk);
                    @(posedge clk);
                    #0.1;
                    if (!killed(m.slot)) begin
                        for (int i = 0; i < 80; i++) begin
                            automatic byte unsigned exp = ref_luma(m.slot, 16 * m.x - 32 + i, 16 * m.y - 16 + dy);
                            if (ime_win_rd_data[i*8 +: 8] !== exp) begin
                                $error("IME window slot %0d MB (%0d,%0d) dy %0d sample %0d: got %0d expected %0d", m.slot, m.x,
                                       m.y, dy, i, ime_win_rd_data[i*8 +: 8], exp);
                                errors++;
                                break;
                            end
                        end
                    end
                end
            end
            while (cycle - t_start < ime_time && !killed(m.slot)) @(posedge clk);
            if (!killed(m.slot)) begin
                ime_win_done <= 1'b1;
                @(posedge clk);
                ime_win_done <= 1'b0;
                while (fme_q.size() >= 2) @(posedge clk);
                fme_q.push_back(m);
            end
            ime_cur = -1;
        end
    end

    // FME: source rows and random window reads, edges and corners included
    initial begin : fme_model
        fme_src_rd_en = 0;
        fme_win_rd_en = 0;
        fme_win_done = 0;
        fme_src_rd_slot = 0;
        fme_src_rd_chroma = 0;
        fme_src_rd_row = 0;
        fme_win_rd_chroma = 0;
        fme_win_rd_dy = 0;
        fme_win_rd_dx = 0;
        @(posedge rst_n);
        forever begin
            mb_t m;
            @(posedge clk);
            if (fme_q.size() == 0) continue;
            m = fme_q.pop_front();
            if (killed(m.slot)) continue;
            fme_cur = m.slot;
            for (int r = 0; r < 24 && !killed(m.slot); r += 5) begin
                fme_src_rd_en <= 1'b1;
                fme_src_rd_slot <= m.src;
                fme_src_rd_chroma <= (r >= 16);
                fme_src_rd_row <= r % 16;
                @(posedge clk);
                fme_src_rd_en <= 1'b0;
                @(posedge clk);
                #0.1;
                if (!killed(m.slot)) check_src("FME", m.slot, m.x, m.y, r >= 16, r % 16, fme_src_rd_data);
            end
            if (frm[m.slot].pframe) begin
                for (int n = 0; n < fme_reads && !killed(m.slot); n++) begin
                    automatic int chroma = (n % 3 == 2);
                    automatic int dy = chroma ? $urandom_range(17 + 10) - 10 : $urandom_range(35 + 20) - 20;
                    automatic int dx = $urandom_range(80) - 48;
                    if (n < 4) begin
                        dx = (n % 2) ? 32 : -48;
                        dy = (n < 2) ? -20 : 35;
                        chroma = 0;
                    end else if (n < 8) begin
                        dx = (n % 2) ? 32 : -48;
                        dy = (n < 6) ? -10 : 17;
                        chroma = 1;
                    end
                    fme_win_rd_en <= 1'b1;
                    fme_win_rd_chroma <= chroma;
                    fme_win_rd_dy <= dy;
                    fme_win_rd_dx <= dx;
                    @(posedge clk);
                    fme_win_rd_en <= 1'b0;
                    repeat (`GV_WIN_FME_RD_LAT) @(posedge clk);
                    #0.1;
                    if (!killed(m.slot)) begin
                        for (int i = 0; i < 32; i++) begin
                            automatic byte unsigned exp = chroma ? ref_chroma(m.slot, 16 * m.x + dx + i, 8 * m.y + dy)
                                                       : ref_luma(m.slot, 16 * m.x + dx + i, 16 * m.y + dy);
                            if (fme_win_rd_data[i*8 +: 8] !== exp) begin
                                $error("FME window slot %0d MB (%0d,%0d) %s dy %0d dx %0d byte %0d: got %0d expected %0d", m.slot,
                                       m.x, m.y, chroma ? "chroma" : "luma", dy, dx, i, fme_win_rd_data[i*8 +: 8], exp);
                                errors++;
                                break;
                            end
                        end
                    end
                end
            end
            if (!killed(m.slot)) begin
                fme_win_done <= 1'b1;
                @(posedge clk);
                fme_win_done <= 1'b0;
                while (md_q.size() >= 2) @(posedge clk);
                md_q.push_back(m);
            end
            fme_cur = -1;
        end
    end

    // MD: source rows, skip-compensation reads that yield to FME, then both releases
    initial begin : md_model
        md_src_rd_en = 0;
        md_win_rd_valid = 0;
        md_win_done = 0;
        src_release = 0;
        md_src_rd_slot = 0;
        md_src_rd_chroma = 0;
        md_src_rd_row = 0;
        md_win_rd_chroma = 0;
        md_win_rd_dy = 0;
        md_win_rd_dx = 0;
        @(posedge rst_n);
        forever begin
            mb_t m;
            @(posedge clk);
            if (md_q.size() == 0) continue;
            m = md_q.pop_front();
            if (killed(m.slot)) continue;
            md_cur = m.slot;
            for (int r = 0; r < 24 && !killed(m.slot); r += 3) begin
                md_src_rd_en <= 1'b1;
                md_src_rd_slot <= m.src;
                md_src_rd_chroma <= (r >= 16);
                md_src_rd_row <= r % 16;
                @(posedge clk);
                md_src_rd_en <= 1'b0;
                @(posedge clk);
                #0.1;
                if (!killed(m.slot)) check_src("MD", m.slot, m.x, m.y, r >= 16, r % 16, md_src_rd_data);
            end
            if (frm[m.slot].pframe) begin
                for (int n = 0; n < md_reads && !killed(m.slot); n++) begin
                    automatic int chroma = (n % 2 == 1);
                    automatic int dy = chroma ? $urandom_range(17 + 10) - 10 : $urandom_range(35 + 20) - 20;
                    automatic int dx = $urandom_range(80) - 48;
                    md_win_rd_valid <= 1'b1;
                    md_win_rd_chroma <= chroma;
                    md_win_rd_dy <= dy;
                    md_win_rd_dx <= dx;
                    @(posedge clk);
                    while (!md_win_rd_ready) @(posedge clk);
                    md_win_rd_valid <= 1'b0;
                    @(posedge clk);
                    while (!md_win_rd_rvalid) @(posedge clk);
                    #0.1;
                    if (!killed(m.slot)) begin
                        for (int i = 0; i < 32; i++) begin
                            automatic byte unsigned exp = chroma ? ref_chroma(m.slot, 16 * m.x + dx + i, 8 * m.y + dy)
                                                       : ref_luma(m.slot, 16 * m.x + dx + i, 16 * m.y + dy);
                            if (md_win_rd_data[i*8 +: 8] !== exp) begin
                                $error("MD window slot %0d MB (%0d,%0d) %s dy %0d dx %0d byte %0d: got %0d expected %0d", m.slot,
                                       m.x, m.y, chroma ? "chroma" : "luma", dy, dx, i, md_win_rd_data[i*8 +: 8], exp);
                                errors++;
                                break;
                            end
                        end
                    end
                end
            end
            if (!killed(m.slot)) begin
                md_win_done <= 1'b1;
                src_release <= 1'b1;
                @(posedge clk);
                md_win_done <= 1'b0;
                src_release <= 1'b0;
                mbs_done++;
            end
            md_cur = -1;
        end
    end

    // CONTROL MODEL
    task automatic send_frame(int slot, int stop_after);
        frame_t f = frm[slot];
        int n = f.wmb * f.hmb;
        for (int mb = 0; mb < n && mb < stop_after; mb++) begin
            tok_valid <= 1'b1;
            tok_data <= '0;
            tok_data[`GV_TOK_SLOT_LSB +: 2] <= slot;
            tok_data[`GV_TOK_MBX_LSB +: 7] <= mb % f.wmb;
            tok_data[`GV_TOK_MBY_LSB +: 7] <= mb / f.wmb;
            tok_data[`GV_TOK_MBN_LSB +: 14] <= mb;
            tok_data[`GV_TOK_ROW_FIRST] <= (mb % f.wmb == 0);
            tok_data[`GV_TOK_ROW_LAST] <= (mb % f.wmb == f.wmb - 1);
            tok_data[`GV_TOK_FRM_FIRST] <= (mb == 0);
            tok_data[`GV_TOK_FRM_LAST] <= (mb == n - 1);
            @(posedge clk);
            while (!tok_ready) @(posedge clk);
            if (killed(slot)) break;
        end
        // dropped once here, since Verilator applies two nonblocking writes of one variable in a loop body out of order
        tok_valid <= 1'b0;
    endtask

    task automatic wait_quiet(string name, int target);
        longint t0 = cycle;
        while (mbs_done < target) begin
            @(posedge clk);
            if (cycle - t0 > 400000) $fatal(1, "%s: only %0d of %0d MBs finished", name, mbs_done, target);
        end
    endtask

    // abort in the middle of a window group fill and wait until the slot is quiet
    task automatic kill_slot(int slot);
        longint t0;
        int quiet = 0;
        slot_kill[slot] <= 1'b1;
        t0 = cycle;
        while (quiet < 2) begin
            @(posedge clk);
            quiet = (busy[slot] || model_holds(slot)) ? 0 : quiet + 1;
            if (cycle - t0 > 20000) $fatal(1, "slot %0d busy after kill", slot);
        end
        $display("slot %0d quiet %0d cycles after the kill", slot, cycle - t0);
        slot_kill[slot] <= 1'b0;
    endtask

    // Reads of the slot still owed, the last of them answered with an error
    function automatic int owed_reads(int slot);
        int n = 0;
        foreach (q_src[i]) if (q_src[i].slot == slot) n++;
        foreach (q_ref[i]) if (q_ref[i].slot == slot) n++;
        return n;
    endfunction

    function automatic bit plant_owed_error(int slot);
        for (int i = q_ref.size() - 1; i >= 0; i--) begin
            if (q_ref[i].slot == slot) begin
                q_ref[i].err = 1;
                return 1;
            end
        end
        for (int i = q_src.size() - 1; i >= 0; i--) begin
            if (q_src[i].slot == slot) begin
                q_src[i].err = 1;
                return 1;
            end
        end
        return 0;
    endfunction

    // Error response on a live frame, which the report kills in the next cycle, or (owed) on a frame
    // killed with reads still owed. Either way the slot is reported once and goes quiet.
    task automatic error_frame(string name, int slot, bit pframe, int index, bit owed);
        int reports0 = err_reports[slot];
        int live0 = err_live;
        int killed0 = err_killed;
        setup_frame(slot, 80, 48, pframe, index);
        if (!owed) begin
            err_src_burst = ar_src + 30;
            kill_on_error = 1;
        end
        fork
            send_frame(slot, 1 << 20);
            begin
                automatic longint t0 = cycle;
                automatic int quiet = 0;
                if (owed) begin
                    while (owed_reads(slot) < 3) begin
                        @(posedge clk);
                        if (cycle - t0 > 200000) $fatal(1, "%s: no reads owed", name);
                    end
                    slot_kill[slot] <= 1'b1;
                    @(posedge clk);
                    if (!plant_owed_error(slot)) begin
                        $error("%s: no read owed at the kill", name);
                        errors++;
                    end
                end
                while (!slot_kill[slot]) begin
                    @(posedge clk);
                    if (cycle - t0 > 200000) $fatal(1, "%s: no error report", name);
                end
                t0 = cycle;
                while (quiet < 2) begin
                    @(posedge clk);
                    quiet = (busy[slot] || model_holds(slot)) ? 0 : quiet + 1;
                    if (cycle - t0 > 20000) $fatal(1, "%s: slot %0d busy after kill", name, slot);
                end
                slot_kill[slot] <= 1'b0;
            end
        join
        kill_on_error = 0;
        err_src_burst = -1;
        if (err_reports[slot] - reports0 != 1 || (owed ? err_killed - killed0 : err_live - live0) != 1) begin
            $error("%s: %0d error reports, %0d of them on the killed slot, expected one", name,
                   err_reports[slot] - reports0, err_killed - killed0);
            errors++;
        end
        while (fme_q.size() + md_q.size() > 0) @(posedge clk);
        repeat (300) @(posedge clk);
        $display("%s: reported once, slot quiet", name);
    endtask

    // build without the inter path: I frames, a source error and a reset
    task automatic intra_only();
        int target;
        setup_frame(0, 40, 24, 0, 0);
        setup_frame(1, 72, 50, 0, 1);
        setup_frame(2, 200, 40, 0, 3);
        send_frame(0, 1 << 20);
        send_frame(1, 1 << 20);
        send_frame(2, 1 << 20);
        target = 3 * 2 + 5 * 4 + 13 * 3;
        wait_quiet("intra frames", target);
        setup_frame(3, 80, 48, 0, 6);
        err_src_burst = ar_src + 20;
        fork
            send_frame(3, 1 << 20);
            begin
                while (err_reports[3] == 0) @(posedge clk);
                repeat (20) @(posedge clk);
                kill_slot(3);
            end
        join
        err_src_burst = -1;
        if (err_reports[3] != 1) begin
            $error("%0d error reports for slot 3, expected one", err_reports[3]);
            errors++;
        end
        repeat (300) @(posedge clk);
        target = mbs_done;
        ime_hold = 1;
        setup_frame(0, 64, 32, 0, 8);
        fork
            send_frame(0, 1 << 20);
        join_none
        while (outstanding < 6) @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        disable fork;
        tok_valid <= 1'b0;
        repeat (10) @(posedge clk);
        setup_frame(1, 48, 40, 0, 9);
        rst_n <= 1'b1;
        ime_hold = 0;
        // the unit leaves its registered reset one cycle later
        @(posedge clk);
        send_frame(1, 1 << 20);
        target += 3 * 3;
        wait_quiet("after reset", target);
        error_frame("source error on a live I frame", 3, 0, 20, 0);
        error_frame("source error owed at the kill of an I frame", 3, 0, 21, 1);
        for (int s = 0; s < NSLOT; s++) begin
            if (s != 3 && err_reports[s] != 0) begin
                $error("unexpected error report on slot %0d", s);
                errors++;
            end
        end
        if (errors == 0) $display("PASS tb_fetch");
        else $display("FAIL tb_fetch: %0d errors", errors);
        $finish;
    endtask

    // WATCHDOG
    initial begin
        #8000000;
        $fatal(1, "watchdog: test did not finish");
    end

    initial begin
        automatic int target = 0;
        int ar0;
        desc_flat = '0;
        slot_kill = '0;
        tok_valid = 0;
        tok_data = '0;
        foreach (err_reports[i]) err_reports[i] = 0;
        repeat (5) @(posedge clk);
        rst_n <= 1'b1;
        repeat (5) @(posedge clk);

        if (INTER == 0) begin
            intra_only();
        end

        // I frame, odd size, then P frames back to back on other slots
        setup_frame(0, 40, 24, 0, 0);
        setup_frame(1, 72, 50, 1, 1);
        setup_frame(2, 16, 16, 1, 2);
        setup_frame(3, 200, 40, 1, 3);
        fork
            begin
                send_frame(0, 1 << 20);
                send_frame(1, 1 << 20);
                send_frame(2, 1 << 20);
                send_frame(3, 1 << 20);
            end
        join
        target = 3 * 2 + 5 * 4 + 1 + 13 * 3;
        wait_quiet("mixed frames", target);
        $display("mixed frames: %0d MBs checked, %0d read bursts", target, ar_count);

        // kill a P frame while a window group is being filled, then run the next frame
        setup_frame(0, 136, 48, 1, 4);
        fork
            send_frame(0, 30);
            begin
                while (mbs_handed < target + 4) @(posedge clk);
                while (!(arvalid && arid == 1)) @(posedge clk);
                kill_slot(0);
            end
        join
        while (fme_q.size() + md_q.size() > 0) @(posedge clk);
        repeat (300) @(posedge clk);
        target = mbs_done;
        setup_frame(1, 96, 34, 1, 5);
        send_frame(1, 1 << 20);
        target += 6 * 3;
        wait_quiet("after kill", target);
        $display("frame after the kill: done");

        // kill while a window group request waits to start, then a P frame must still finish
        setup_frame(3, 136, 48, 1, 10);
        fork
            send_frame(3, 40);
            begin
                while (!(dut.wreq_valid && !dut.u_rd.win_act_reg)) @(posedge clk);
                kill_slot(3);
            end
        join
        while (fme_q.size() + md_q.size() > 0) @(posedge clk);
        repeat (300) @(posedge clk);
        target = mbs_done;
        setup_frame(0, 64, 40, 1, 11);
        send_frame(0, 1 << 20);
        target += 4 * 3;
        wait_quiet("after a kill with a waiting request", target);
        $display("frame after a kill with a waiting window request: done");

        // kill a frame whose tokens wait behind a live token that IME does not take yet
        ime_hold = 1;
        setup_frame(1, 32, 16, 0, 12);
        setup_frame(2, 64, 16, 0, 13);
        target = mbs_done;
        send_frame(1, 1 << 20);
        send_frame(2, 1 << 20);
        begin
            automatic longint t0 = cycle;
            while (!(out_valid && out_tok[`GV_TOK_SLOT_LSB +: 2] == 1 && ime_cur < 0 && outstanding == 0)) begin
                @(posedge clk);
                if (cycle - t0 > 20000) $fatal(1, "no live token waiting at the head");
            end
            if (!busy[2]) begin
                $error("slot 2 not busy while its tokens wait");
                errors++;
            end
            t0 = cycle;
            kill_slot(2);
            if (cycle - t0 > 8) begin
                $error("slot 2 quiet %0d cycles after its kill behind a waiting token", cycle - t0);
                errors++;
            end
            if (!(out_valid && out_tok[`GV_TOK_SLOT_LSB +: 2] == 1)) begin
                $error("the live token ahead of the killed ones was lost");
                errors++;
            end
        end
        ime_hold = 0;
        target += 2;
        wait_quiet("after a kill behind a waiting token", target);
        $display("frame ahead of a killed frame: done");

        // kill a frame whose source request waits behind a live one
        setup_frame(1, 32, 32, 0, 18);
        setup_frame(2, 32, 16, 0, 19);
        target = mbs_done;
        send_frame(1, 1 << 20);
        send_frame(2, 1 << 20);
        begin
            automatic longint t0 = cycle;
            while (!(dut.sreq_busy[2] && dut.sreq_busy[1] && dut.u_rd.src_act_reg)) begin
                @(posedge clk);
                if (cycle - t0 > 20000) $fatal(1, "no source request waiting behind a live one");
            end
            t0 = cycle;
            kill_slot(2);
            if (cycle - t0 > 8) begin
                $error("slot 2 quiet %0d cycles after its kill behind a live source request", cycle - t0);
                errors++;
            end
        end
        target += 4;
        wait_quiet("after a kill behind a live source request", target);
        $display("frame ahead of a killed source request: done");

        // kill the middle one of three P frames in flight, so readers skip its MBs between live ones, and
        // reuse the slot while its dead MBs still lie ahead of FME
        fme_reads = 150;
        setup_frame(1, 32, 32, 1, 14);
        setup_frame(2, 32, 32, 1, 15);
        setup_frame(3, 48, 32, 1, 16);
        target = mbs_done;
        fork
            begin
                send_frame(1, 1 << 20);
                send_frame(2, 1 << 20);
                while (!slot_kill[2]) @(posedge clk);
                while (slot_kill[2]) @(posedge clk);
                if (!model_holds(1)) begin
                    $error("slot 1 finished before slot 2 was reused");
                    errors++;
                end
                setup_frame(2, 48, 16, 1, 17);
                send_frame(2, 1 << 20);
                send_frame(3, 1 << 20);
            end
            begin
                automatic longint t0 = cycle;
                while (!(ime_cur == 2 && model_holds(1))) begin
                    @(posedge clk);
                    if (cycle - t0 > 200000) $fatal(1, "the middle frame never met the first in the readers");
                end
                kill_slot(2);
            end
        join
        target += 4 + 3 + 6;
        wait_quiet("after a kill between live frames", target);
        fme_reads = 40;
        $display("frames around a killed P frame: done");

        // bus error on a reference read: reported once, then the slot is killed
        setup_frame(2, 80, 48, 1, 6);
        err_ref_burst = ar_ref + 100;
        fork
            send_frame(2, 1 << 20);
            begin
                automatic longint t0 = cycle;
                while (err_reports[2] == 0) begin
                    @(posedge clk);
                    if (cycle - t0 > 200000) $fatal(1, "no error report");
                end
                repeat (20) @(posedge clk);
                kill_slot(2);
            end
        join
        err_ref_burst = -1;
        if (err_reports[2] != 1) begin
            $error("%0d error reports for slot 2, expected one", err_reports[2]);
            errors++;
        end
        while (fme_q.size() + md_q.size() > 0) @(posedge clk);
        repeat (300) @(posedge clk);
        target = mbs_done;

        // reset while reads are outstanding, then a token in the first cycle after reset
        ime_hold = 1;
        setup_frame(0, 64, 32, 1, 8);
        fork
            send_frame(0, 1 << 20);
        join_none
        while (outstanding < 6) @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        disable fork;
        tok_valid <= 1'b0;
        repeat (10) @(posedge clk);
        if (busy != 0) begin
            $error("busy %b during reset", busy);
            errors++;
        end
        setup_frame(1, 48, 40, 1, 9);
        rst_n <= 1'b1;
        ime_hold = 0;
        // the unit leaves its registered reset one cycle later
        @(posedge clk);
        send_frame(1, 1 << 20);
        target += 3 * 3;
        wait_quiet("after reset", target);
        $display("frame after a reset in mid-traffic: done");

        // throughput: IME at its budget, memory at the throughput profile
        ime_time = 560;
        fme_reads = 30;
        md_reads = 10;
        setup_frame(3, 320, 64, 1, 7);
        ar0 = ar_count;
        measure = 1;
        lead_sum = 0;
        stall_sum = 0;
        lead_count = 0;
        send_frame(3, 1 << 20);
        target += 20 * 4;
        wait_quiet("throughput", target);
        measure = 0;
        $display("throughput frame 20x4 MBs: %0.2f read bursts per MB (budget 27)", real'(ar_count - ar0) / 80.0);
        $display("fetch leads IME by %0.1f cycles per MB on average, IME waited %0.1f cycles per MB",
                 real'(lead_sum) / lead_count, real'(stall_sum) / lead_count);
        if (real'(ar_count - ar0) / 80.0 > 27.0) begin
            $error("read bursts per MB over the budget");
            errors++;
        end
        // bank contention: long MD read runs overlap the FME reads of the next MB
        ime_time = 100;
        fme_reads = 40;
        md_reads = 120;
        md_yields = 0;
        setup_frame(0, 96, 48, 1, 11);
        send_frame(0, 1 << 20);
        target += 6 * 3;
        wait_quiet("bank contention", target);
        $display("bank contention: MD yielded to FME in %0d cycles", md_yields);
        if (INTER != 0 && md_yields == 0) begin
            $error("FME and MD never contended for a bank");
            errors++;
        end

        error_frame("source error on a live P frame", 2, 1, 20, 0);
        error_frame("read error owed at the kill of a P frame", 2, 1, 21, 1);

        for (int s = 0; s < NSLOT; s++) begin
            if (s != 2 && err_reports[s] != 0) begin
                $error("unexpected error report on slot %0d", s);
                errors++;
            end
        end
        repeat (50) @(posedge clk);
        if (busy != 0) begin
            $error("busy %b at the end", busy);
            errors++;
        end
        if (errors == 0) $display("PASS tb_fetch");
        else $display("FAIL tb_fetch: %0d errors", errors);
        $finish;
    end

    // KILL AT THE REPORT, REPORT TIMING AND READS AFTER A KILL
    // A report follows its error beat by one cycle, and no read of a killed slot is presented from the
    // cycle after the kill is seen.
    always @(posedge clk) begin
        if (rst_n && kill_on_error && err_valid) begin
            slot_kill[err_slot] <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst_n) begin
            if (err_valid) begin
                if (cycle != err_beat_at + 1) begin
                    $error("error report %0d cycles after the error beat", cycle - err_beat_at);
                    errors++;
                end
                if (slot_kill[err_slot]) err_killed++;
                else err_live++;
            end
            if (rvalid && rready && rresp[1]) begin
                err_beat_at = cycle;
            end
            if (arvalid && !(arvalid_prev && !arready_prev)) begin
                automatic int owner = owner_of(arid, araddr, 16 * (arlen + 1));
                if (owner >= 0 && kill_prev[owner]) begin
                    $error("read %h presented for slot %0d after its kill", araddr, owner);
                    errors++;
                end
            end
        end
        arvalid_prev = arvalid;
        arready_prev = arready;
        kill_prev    = slot_kill;
    end

endmodule
