`timescale 1ns / 1ps
`include "gv_defs.vh"

module tb_dbf;

    localparam NSLOT = `GV_NUM_SLOTS;
    localparam longint REC_Y_BASE  = 40'h10_0000;
    localparam longint REC_UV_BASE = 40'h20_0000;

    // CLOCK AND RESET
    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1 clk = !clk;

    // DUT PORTS
    reg  [NSLOT*`GV_D_W-1:0] desc_flat;
    reg  [NSLOT-1:0]         slot_kill;
    wire [NSLOT-1:0]         busy;
    reg                      in_valid;
    wire                     in_ready;
    reg  [`GV_TOK_W-1:0]     in_tok;
    reg                      in_buf;
    reg  [`GV_F_W-1:0]       in_par;
    wire                     rec_rd_en;
    wire                     rec_rd_buf;
    wire                     rec_rd_chroma;
    wire [3:0]               rec_rd_row;
    reg  [127:0]             rec_rd_data;
    wire                     in_release;
    wire                     m_awvalid;
    reg                      aw_ready_raw;
    reg                      grant_reg;
    wire                     m_awgrant;
    wire                     m_awready;
    wire [`GV_ADDR_W-1:0]    m_awaddr;
    wire [7:0]               m_awlen;
    wire                     m_wvalid;
    reg                      m_wready;
    wire [127:0]             m_wdata;
    wire [15:0]              m_wstrb;
    wire                     m_wlast;
    reg                      m_bvalid;
    wire                     m_bready;
    reg  [1:0]               m_bresp;
    wire                     err_valid;
    wire [`GV_SLOT_W-1:0]    err_slot;
    wire                     done_valid;
    wire [`GV_SLOT_W-1:0]    done_slot;
    wire [3:0]               done_status;

    gv_dbf dut (
        .clk           (clk),
        .rst_in_n      (rst_n),
        .desc_flat     (desc_flat),
        .slot_kill     (slot_kill),
        .busy          (busy),
        .in_valid      (in_valid),
        .in_ready      (in_ready),
        .in_tok        (in_tok),
        .in_buf        (in_buf),
        .in_par        (in_par),
        .rec_rd_en     (rec_rd_en),
        .rec_rd_buf    (rec_rd_buf),
        .rec_rd_chroma (rec_rd_chroma),
        .rec_rd_row    (rec_rd_row),
        .rec_rd_data   (rec_rd_data),
        .in_release    (in_release),
        .m_awvalid     (m_awvalid),
        .m_awready     (m_awready),
        .m_awgrant     (m_awgrant),
        .m_awaddr      (m_awaddr),
        .m_awlen       (m_awlen),
        .m_wvalid      (m_wvalid),
        .m_wready      (m_wready),
        .m_wdata       (m_wdata),
        .m_wstrb       (m_wstrb),
        .m_wlast       (m_wlast),
        .m_bvalid      (m_bvalid),
        .m_bready      (m_bready),
        .m_bresp       (m_bresp),
        .err_valid     (err_valid),
        .err_slot      (err_slot),
        .done_valid    (done_valid),
        .done_slot     (done_slot),
        .done_status   (done_status)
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

    // FRAME UNDER TEST
    int wmb;
    int hmb;
    int stride;
    int idc;
    int alpha_d2;
    int beta_d2;
    int cqp_ofs;
    int errors = 0;
    longint cycle = 0;

    byte unsigned rec_y  [];     // unfiltered, 16*wmb x 16*hmb
    byte unsigned rec_c  [];     // interleaved, 16*wmb x 8*hmb
    byte unsigned ref_y  [];
    byte unsigned ref_c  [];
    int  mb_qp    [];
    bit  mb_intra [];
    bit  mb_pcm   [];
    int  mb_slice [];
    bit  mb_nz    [][16];
    int  mb_mvx   [][16];
    int  mb_mvy   [][16];

    byte unsigned mem [longint];

    always @(posedge clk) cycle <= cycle + 1;

    // REFERENCE DEBLOCKING
    function automatic int clip3(int lo, int hi, int v);
        return (v < lo) ? lo : (v > hi) ? hi : v;
    endfunction

    function automatic int iabs(int v);
        return (v < 0) ? -v : v;
    endfunction

    function automatic int alpha_tab(int index);
        int t[52] = '{0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,4,4,5,6,7,8,9,10,12,13,15,17,20,22,25,28,32,36,40,45,50,56,63,71,80,90,101,113,127,144,162,182,203,226,255,255};
        return t[index];
    endfunction

    function automatic int beta_tab(int index);
        int t[52] = '{0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,2,2,2,3,3,3,3,4,4,4,6,6,7,7,8,8,9,9,10,10,11,11,12,12,13,13,14,14,15,15,16,16,17,17,18,18};
        return t[index];
    endfunction

    function automatic int tc0_tab(int index, int bs);
        int t1[52] = '{0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,1,1,1,1,1,1,1,1,1,1,2,2,2,2,3,3,3,4,4,4,5,6,6,7,8,9,10,11,13};
        int t2[52] = '{0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,1,1,1,1,1,1,1,1,1,1,2,2,2,2,3,3,3,4,4,5,5,6,7,8,8,10,11,12,13,15,17};
        int t3[52] = '{0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,1,1,1,1,1,1,1,1,1,1,2,2,2,2,3,3,3,4,4,4,5,6,6,7,8,9,10,11,13,14,16,18,20,23,25};
        return (bs == 1) ? t1[index] : (bs == 2) ? t2[index] : t3[index];
    endfunction

    function automatic int chroma_qp(int qp);
        int t[22] = '{29,30,31,32,32,33,34,34,35,35,36,36,37,37,37,38,38,38,39,39,39,39};
        int q = clip3(0, 51, qp + cqp_ofs);
        return (q < 30) ? q : t[q - 30];
    endfunction

    function automatic int qp_y(int mb);
        return mb_pcm[mb] ? 0 : mb_qp[mb];
    endfunction

    // bS of the luma sample pair across an edge; q sample at (qx, qy), p sample one step back
    function automatic int bs_of(int qx, int qy, bit vertical);
        int px = vertical ? qx - 1 : qx;
        int py = vertical ? qy : qy - 1;
        int mbp = (py / 16) * wmb + (px / 16);
        int mbq = (qy / 16) * wmb + (qx / 16);
        int bp = ((py % 16) / 4) * 4 + (px % 16) / 4;
        int bq = ((qy % 16) / 4) * 4 + (qx % 16) / 4;
        bit mb_edge = (mbp != mbq);
        bit ip = mb_intra[mbp] || mb_pcm[mbp];
        bit iq = mb_intra[mbq] || mb_pcm[mbq];
        if (mb_edge && (ip || iq)) return 4;
        if (ip || iq) return 3;
        if (mb_nz[mbp][bp] || mb_nz[mbq][bq]) return 2;
        if (iabs(mb_mvx[mbp][bp] - mb_mvx[mbq][bq]) >= 4 || iabs(mb_mvy[mbp][bp] - mb_mvy[mbq][bq]) >= 4) return 1;
        return 0;
    endfunction

    // one line across an edge: s[0..7] = p3..q3, chroma uses s[2..5]
    task automatic filter_line(ref int s[8], input int bs, input int qpav, input bit chroma);
        int index_a = clip3(0, 51, qpav + 2 * alpha_d2);
        int index_b = clip3(0, 51, qpav + 2 * beta_d2);
        int alpha = alpha_tab(index_a);
        int beta = beta_tab(index_b);
        int p3 = s[0], p2 = s[1], p1 = s[2], p0 = s[3], q0 = s[4], q1 = s[5], q2 = s[6], q3 = s[7];
        int ap, aq, tc0, tc, delta;
        if (bs == 0) return;
        if (!(iabs(p0 - q0) < alpha && iabs(p1 - p0) < beta && iabs(q1 - q0) < beta)) return;
        ap = iabs(p2 - p0);
        aq = iabs(q2 - q0);
        if (bs < 4) begin
            tc0 = tc0_tab(index_a, bs);
            tc = chroma ? tc0 + 1 : tc0 + (ap < beta) + (aq < beta);
            delta = clip3(-tc, tc, (((q0 - p0) * 4) + (p1 - q1) + 4) >>> 3);
            s[3] = clip3(0, 255, p0 + delta);
            s[4] = clip3(0, 255, q0 - delta);
            if (!chroma && ap < beta) s[2] = p1 + clip3(-tc0, tc0, (p2 + ((p0 + q0 + 1) >>> 1) - (p1 * 2)) >>> 1);
            if (!chroma && aq < beta) s[5] = q1 + clip3(-tc0, tc0, (q2 + ((p0 + q0 + 1) >>> 1) - (q1 * 2)) >>> 1);
        end else begin
            if (!chroma && ap < beta && iabs(p0 - q0) < ((alpha >> 2) + 2)) begin
                s[3] = (p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >> 3;
                s[2] = (p2 + p1 + p0 + q0 + 2) >> 2;
                s[1] = (2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >> 3;
            end else begin
                s[3] = (2 * p1 + p0 + q1 + 2) >> 2;
            end
            if (!chroma && aq < beta && iabs(p0 - q0) < ((alpha >> 2) + 2)) begin
                s[4] = (p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >> 3;
                s[5] = (p0 + q0 + q1 + q2 + 2) >> 2;
                s[6] = (2 * q3 + 3 * q2 + q1 + q0 + p0 + 4) >> 3;
            end else begin
                s[4] = (2 * q1 + q0 + p1 + 2) >> 2;
            end
        end
    endtask

    function automatic bit edge_allowed(int mb, bit vertical);
        int mbx = mb % wmb;
        int mby = mb / wmb;
        int other;
        if (idc == 1) return 0;
        if (vertical && mbx == 0) return 0;
        if (!vertical && mby == 0) return 0;
        other = vertical ? mb - 1 : mb - wmb;
        if (idc == 2 && mb_slice[other] != mb_slice[mb]) return 0;
        return 1;
    endfunction

    int bs_seen [5];
    int changed = 0;

    task automatic reference_deblock();
        int pw = 16 * wmb;
        int s[8];
        ref_y = rec_y;
        ref_c = rec_c;
        for (int mb = 0; mb < wmb * hmb; mb++) begin
            int x0 = (mb % wmb) * 16;
            int y0 = (mb / wmb) * 16;
            // luma: vertical edges, then horizontal edges
            for (int dir = 0; dir < 2; dir++) begin
                for (int e = 0; e < 4; e++) begin
                    if (idc == 1) continue;
                    if (e == 0 && !edge_allowed(mb, dir == 0)) continue;
                    for (int k = 0; k < 16; k++) begin
                        int qx = (dir == 0) ? x0 + 4 * e : x0 + k;
                        int qy = (dir == 0) ? y0 + k : y0 + 4 * e;
                        int bs = bs_of(qx, qy, dir == 0);
                        int qpp = (dir == 0) ? qp_y((qy / 16) * wmb + (qx - 1) / 16) : qp_y(((qy - 1) / 16) * wmb + qx / 16);
                        int qpav = (qpp + qp_y(mb) + 1) >> 1;
                        for (int j = 0; j < 8; j++) begin
                            s[j] = (dir == 0) ? ref_y[qy * pw + qx - 4 + j] : ref_y[(qy - 4 + j) * pw + qx];
                        end
                        bs_seen[bs]++;
                        filter_line(s, bs, qpav, 0);
                        for (int j = 0; j < 8; j++) begin
                            if (dir == 0) ref_y[qy * pw + qx - 4 + j] = s[j];
                            else ref_y[(qy - 4 + j) * pw + qx] = s[j];
                        end
                    end
                end
            end
            // chroma planes: edges 0 and 4 use the bS of luma edges 0 and 8
            for (int plane = 0; plane < 2; plane++) begin
                for (int dir = 0; dir < 2; dir++) begin
                    for (int e = 0; e < 2; e++) begin
                        if (idc == 1) continue;
                        if (e == 0 && !edge_allowed(mb, dir == 0)) continue;
                        for (int k = 0; k < 8; k++) begin
                            int cx = (dir == 0) ? x0 / 2 + 4 * e : x0 / 2 + k;
                            int cy = (dir == 0) ? y0 / 2 + k : y0 / 2 + 4 * e;
                            int bs = bs_of(2 * cx, 2 * cy, dir == 0);
                            int mbp = (dir == 0) ? (cy / 8) * wmb + (cx - 1) / 8 : ((cy - 1) / 8) * wmb + cx / 8;
                            int qpav = (chroma_qp(qp_y(mbp)) + chroma_qp(qp_y(mb)) + 1) >> 1;
                            for (int j = 0; j < 4; j++) begin
                                s[j + 2] = (dir == 0) ? ref_c[cy * pw + 2 * (cx - 2 + j) + plane]
                                                      : ref_c[(cy - 2 + j) * pw + 2 * cx + plane];
                            end
                            s[0] = s[2]; s[1] = s[2]; s[6] = s[5]; s[7] = s[5];
                            filter_line(s, bs, qpav, 1);
                            for (int j = 0; j < 4; j++) begin
                                if (dir == 0) ref_c[cy * pw + 2 * (cx - 2 + j) + plane] = s[j + 2];
                                else ref_c[(cy - 2 + j) * pw + 2 * cx + plane] = s[j + 2];
                            end
                        end
                    end
                end
            end
        end
        foreach (ref_y[i]) if (ref_y[i] != rec_y[i]) changed++;
        foreach (ref_c[i]) if (ref_c[i] != rec_c[i]) changed++;
    endtask

    // AXI WRITE SLAVE
    typedef struct { longint addr; int beats; int slot; } aw_t;
    aw_t    aw_q[$];
    longint b_due[$];
    int     b_slot_q[$];
    int     b_slot;
    int     b_err_at = -1;       // burst number that answers SLVERR
    int     bursts = 0;
    int     ready_pct = 90;
    int     b_delay_max = 40;
    int     w_beat = 0;
    int     beats_total = 0;

    // SLAVE_FREE sets AWREADY at random. SLAVE_AW_WITH_W raises AWREADY only in a cycle with both
    // AWVALID and WVALID high. SLAVE_W_FIRST takes every beat of a burst, WLAST included, before
    // its address.
    localparam SLAVE_FREE      = 0;
    localparam SLAVE_AW_WITH_W = 1;
    localparam SLAVE_W_FIRST   = 2;

    int     slave_mode = SLAVE_FREE;
    int     w_bursts = 0;                // bursts whose last beat was taken
    int     aw_bursts = 0;               // bursts whose address was taken
    reg     w_ahead = 1'b0;              // a last beat has gone whose address has not
    int     w_first = 0;                 // bursts whose last beat went before their address
    int     aw_with_w = 0;               // addresses taken in a cycle with WVALID high

    // W beats taken ahead of their address
    logic [127:0] early_data_q [$];
    logic [15:0]  early_strb_q [$];
    bit           early_last_q [$];

    assign m_awready = m_awgrant && ((slave_mode == SLAVE_AW_WITH_W) ? (m_awvalid && m_wvalid) :
                                     (slave_mode == SLAVE_W_FIRST)   ? (aw_ready_raw && w_ahead) :
                                                                       aw_ready_raw);

    // One beat against the burst at the head of the address queue
    task automatic take_beat(input logic [127:0] data, input logic [15:0] strb, input bit last);
        automatic longint a = aw_q[0].addr + 16 * w_beat;
        for (int i = 0; i < 16; i++) begin
            if (strb[i]) mem[a + i] = data[i*8 +: 8];
        end
        beats_total++;
        if (last != (w_beat == aw_q[0].beats - 1)) begin
            $error("WLAST on beat %0d of %0d", w_beat, aw_q[0].beats);
            errors++;
        end
        if (w_beat == aw_q[0].beats - 1) begin
            b_slot_q.push_back(aw_q[0].slot);
            void'(aw_q.pop_front());
            w_beat = 0;
            b_due.push_back(cycle + $urandom_range(b_delay_max));
        end else begin
            w_beat++;
        end
    endtask

    function automatic bit addr_ok(longint a);
        longint ylen = longint'(stride) * 16 * hmb;
        longint clen = longint'(stride) * 8 * hmb;
        return (a >= REC_Y_BASE && a + 16 <= REC_Y_BASE + ylen) || (a >= REC_UV_BASE && a + 16 <= REC_UV_BASE + clen);
    endfunction

    // WRITE ARBITER
    // Without the grant model the address is presented at once. With it the grant rises some cycles
    // after AWVALID, and the unit may take back an address of a killed frame while the grant is low.
    bit grant_model = 0;
    int grant_pct = 25;

    assign m_awgrant = grant_model ? grant_reg : 1'b1;

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_ready_raw <= 1'b0;
            m_wready  <= 1'b0;
            m_bvalid  <= 1'b0;
            m_bresp   <= 2'b00;
            aw_q.delete();
            b_due.delete();
            b_slot_q.delete();
            early_data_q.delete();
            early_strb_q.delete();
            early_last_q.delete();
            w_beat = 0;
            w_bursts = 0;
            aw_bursts = 0;
            w_ahead <= 1'b0;
        end else begin
            aw_ready_raw <= ($urandom_range(99) < ready_pct);
            m_wready  <= ($urandom_range(99) < ready_pct);
            if (m_awvalid && m_awready) begin
                if (m_awaddr[5:0] != 6'd0 || m_awlen != 8'd3) begin
                    $error("burst not 64-byte aligned or not four beats: addr %h len %0d", m_awaddr, m_awlen);
                    errors++;
                end
                if (!addr_ok(m_awaddr) || !addr_ok(m_awaddr + 48)) begin
                    $error("write burst outside the reference planes: %h", m_awaddr);
                    errors++;
                end
                aw_q.push_back('{m_awaddr, m_awlen + 1, dut.u_wb.g_slot});
                aw_bursts++;
                if (m_wvalid) begin
                    aw_with_w++;
                end
                while (early_data_q.size() != 0) begin
                    take_beat(early_data_q.pop_front(), early_strb_q.pop_front(), early_last_q.pop_front());
                end
            end
            if (m_wvalid && aw_q.size() == 0 && (!m_awvalid || early_last_q.size() != 0 &&
                                                 early_last_q[early_last_q.size() - 1])) begin
                $error("W beat outside the burst of the address presented");
                errors++;
            end
            if (m_wvalid && m_wready) begin
                if (m_wlast) begin
                    w_bursts++;
                end
                if (aw_q.size() == 0) begin
                    early_data_q.push_back(m_wdata);
                    early_strb_q.push_back(m_wstrb);
                    early_last_q.push_back(m_wlast);
                    if (m_wlast) begin
                        w_first++;
                    end
                end else begin
                    take_beat(m_wdata, m_wstrb, m_wlast);
                end
            end
            w_ahead <= (w_bursts > aw_bursts);
            if (m_bvalid && m_bready) begin
                m_bvalid <= 1'b0;
            end else if (!m_bvalid && b_due.size() > 0 && b_due[0] <= cycle) begin
                void'(b_due.pop_front());
                m_bvalid <= 1'b1;
                m_bresp  <= (bursts == b_err_at) ? ((bursts % 2) ? 2'b11 : 2'b10) : 2'b00;
                b_slot   <= b_slot_q.pop_front();
                bursts++;
            end
        end
    end

    // ERROR REPORTS AND KILLS
    int err_due[$];
    int err_live = 0;
    int err_killed = 0;
    int withdrawn = 0;
    bit kill_on_error = 0;
    bit awvalid_prev = 0;
    bit awgrant_prev = 0;
    bit aw_taken_prev = 0;
    bit kill_prev = 0;

    // RECONSTRUCTION BUFFERS OF THE MD MODEL
    int buf_mb[2];

    // The sample index goes through an int, because Verilator 5.052 read the chroma plane at a wrong
    // index from the same expression written inside the array select.
    always @(posedge clk) begin
        if (rec_rd_en) begin
            automatic int mb = buf_mb[rec_rd_buf];
            automatic int x0 = (mb % wmb) * 16;
            automatic int y0 = (mb / wmb) * 16;
            automatic bit [127:0] row;
            for (int i = 0; i < 16; i++) begin
                automatic int line = rec_rd_chroma ? y0 / 2 + rec_rd_row : y0 + rec_rd_row;
                automatic int index = line * 16 * wmb + x0 + i;
                row[i*8 +: 8] = rec_rd_chroma ? rec_c[index] : rec_y[index];
            end
            rec_rd_data <= row;
        end
    end

    int releases = 0;
    always @(posedge clk) if (in_release) releases++;

    // STIMULUS
    task automatic make_frame(int w, int h, int slices, int pcm_pct, int qp_lo, int qp_hi, int intra_pct);
        int pw = 16 * w;
        int n = w * h;
        int base [];
        wmb = w;
        hmb = h;
        rec_y = new[pw * 16 * h];
        rec_c = new[pw * 8 * h];
        mb_qp = new[n];
        mb_intra = new[n];
        mb_pcm = new[n];
        mb_slice = new[n];
        mb_nz = new[n];
        mb_mvx = new[n];
        mb_mvy = new[n];
        // smooth blocks with small steps so that most edges are filtered
        base = new[(pw / 4) * (16 * h / 4)];
        foreach (base[i]) base[i] = 100 + $urandom_range(40);
        foreach (rec_y[i]) begin
            int x = i % pw;
            int y = i / pw;
            int v = base[(y / 4) * (pw / 4) + x / 4] + $urandom_range(6) - 3;
            if ($urandom_range(99) < 3) v = $urandom_range(255);
            rec_y[i] = clip3(0, 255, v);
        end
        foreach (rec_c[i]) begin
            int x = (i % pw) / 2;
            int y = i / pw;
            int v = base[(y / 2) * (pw / 4) + x / 2] + $urandom_range(4) - 2 + (i % 2) * 8;
            rec_c[i] = clip3(0, 255, v);
        end
        for (int mb = 0; mb < n; mb++) begin
            mb_qp[mb] = $urandom_range(qp_hi, qp_lo);
            mb_intra[mb] = ($urandom_range(99) < intra_pct);
            mb_pcm[mb] = ($urandom_range(99) < pcm_pct);
            if (mb_pcm[mb]) mb_intra[mb] = 1;
            mb_slice[mb] = (mb * slices) / n;
            for (int b = 0; b < 16; b++) begin
                mb_nz[mb][b] = ($urandom_range(99) < 25);
                mb_mvx[mb][b] = (b % 4 == 0 || $urandom_range(1)) ? $signed($urandom_range(24)) - 12 : mb_mvx[mb][b - 1];
                mb_mvy[mb][b] = $urandom_range(3) == 0 ? $signed($urandom_range(12)) - 6 : ((b >= 4) ? mb_mvy[mb][b - 4] : 0);
            end
        end
    endtask

    task automatic set_desc(int slot);
        reg [`GV_D_W-1:0] d;
        d = '0;
        d[`GV_D_PFRAME] = 1'b1;
        d[`GV_D_WIDTH_LSB +: 11] = 16 * wmb;
        d[`GV_D_HEIGHT_LSB +: 11] = 16 * hmb;
        d[`GV_D_WMB_LSB +: 7] = wmb;
        d[`GV_D_HMB_LSB +: 7] = hmb;
        d[`GV_D_NMB_LSB +: 14] = wmb * hmb;
        d[`GV_D_REC_Y_LSB +: 40] = REC_Y_BASE;
        d[`GV_D_REC_UV_LSB +: 40] = REC_UV_BASE;
        d[`GV_D_REC_STR_LSB +: 16] = stride;
        d[`GV_D_DBF_IDC_LSB +: 2] = idc;
        d[`GV_D_DBF_ALPHA_LSB +: 4] = alpha_d2;
        d[`GV_D_DBF_BETA_LSB +: 4] = beta_d2;
        d[`GV_D_CQP_OFS_LSB +: 5] = cqp_ofs;
        desc_flat[slot*`GV_D_W +: `GV_D_W] = d;
    endtask

    function automatic reg [`GV_F_W-1:0] par_of(int mb);
        reg [`GV_F_W-1:0] p;
        p = '0;
        p[`GV_F_QP_LSB +: 6] = mb_qp[mb];
        p[`GV_F_INTRA] = mb_intra[mb];
        p[`GV_F_PCM] = mb_pcm[mb];
        p[`GV_F_SLICE_LSB +: 14] = mb_slice[mb];
        for (int b = 0; b < 16; b++) begin
            p[`GV_F_NZ_LSB + b] = mb_nz[mb][b];
            p[`GV_F_MV_LSB + 20 * b +: 10] = mb_mvx[mb][b];
            p[`GV_F_MV_LSB + 20 * b + 10 +: 10] = mb_mvy[mb][b];
        end
        return p;
    endfunction

    longint mb_start [];
    longint worst_mb;
    longint total_mb_cycles;
    int     total_mbs = 0;

    task automatic run_frame(string name, int slot, int expect_status);
        int n = wmb * hmb;
        int rel0 = releases;
        bit got = 0;
        longint t0;
        longint frame_worst = 0;
        mem.delete();
        // background pattern detects missing or stray writes
        for (longint i = 0; i < longint'(stride) * 16 * hmb; i++) mem[REC_Y_BASE + i] = 8'hA5;
        for (longint i = 0; i < longint'(stride) * 8 * hmb; i++) mem[REC_UV_BASE + i] = 8'h5A;
        reference_deblock();
        set_desc(slot);
        mb_start = new[n];
        // Valid drops at the top of each pass rather than at its end, because Verilator applies two
        // nonblocking writes of one variable in a loop body in code order.
        for (int mb = 0; mb < n; mb++) begin
            int gap = (mb != 0 && $urandom_range(3) == 0) ? $urandom_range(20) : 0;
            in_valid <= 1'b0;
            repeat (gap) @(posedge clk);
            while (releases - rel0 < mb - 1) @(posedge clk);
            in_valid <= 1'b1;
            in_buf <= mb % 2;
            buf_mb[mb % 2] = mb;
            in_tok <= '0;
            in_tok[`GV_TOK_SLOT_LSB +: 2] <= slot;
            in_tok[`GV_TOK_MBX_LSB +: 7] <= mb % wmb;
            in_tok[`GV_TOK_MBY_LSB +: 7] <= mb / wmb;
            in_tok[`GV_TOK_FRM_FIRST] <= (mb == 0);
            in_tok[`GV_TOK_FRM_LAST] <= (mb == n - 1);
            in_par <= par_of(mb);
            @(posedge clk);
            while (!in_ready) @(posedge clk);
            mb_start[mb] = cycle;
            if (mb > 0 && mb_start[mb] - mb_start[mb - 1] > frame_worst && gap == 0) frame_worst = mb_start[mb] - mb_start[mb - 1];
        end
        in_valid <= 1'b0;
        t0 = cycle;
        while (!got) begin
            @(posedge clk);
            if (done_valid) begin
                got = 1;
                if (done_slot != slot) begin
                    $error("%s: done on slot %0d, expected %0d", name, done_slot, slot);
                    errors++;
                end
                if (done_status != expect_status) begin
                    $error("%s: status %0d, expected %0d", name, done_status, expect_status);
                    errors++;
                end
            end
            if (cycle - t0 > 200000) begin
                $fatal(1, "%s: no frame done", name);
            end
        end
        repeat (5) @(posedge clk);
        if (releases - rel0 != n) begin
            $error("%s: %0d releases for %0d MBs", name, releases - rel0, n);
            errors++;
        end
        if (busy != 0) begin
            $error("%s: busy %b after done", name, busy);
            errors++;
        end
        compare(name);
        if (ready_pct >= 90 && b_delay_max <= 40 && frame_worst > worst_mb) worst_mb = frame_worst;
        $display("%s: %0dx%0d MBs, idc %0d, offsets %0d/%0d, cqp %0d, %0d cycles between MBs at most", name, wmb, hmb, idc,
                 alpha_d2, beta_d2, cqp_ofs, frame_worst);
    endtask

    // kill in mid-frame: no done, no release of killed MBs, busy falls, next frame is clean
    // With err_owed, the kill comes while a response is owed and an address waits for its grant,
    // and the next response is an error, which must still be reported.
    task automatic run_killed(int slot, int kill_at, bit err_owed);
        int n = wmb * hmb;
        int rel0 = releases;
        int killed0 = err_killed;
        longint t0;
        set_desc(slot);
        grant_model = err_owed;
        for (int mb = 0; mb < n; mb++) begin
            in_valid <= 1'b0;
            while (releases - rel0 < mb - 1 && mb < kill_at) @(posedge clk);
            if (mb == kill_at) begin
                repeat ($urandom_range(150)) @(posedge clk);
                // the owed response is due two cycles on at the earliest, so that none goes out at this edge
                if (err_owed) begin
                    for (int w = 0; w < 2000 && !(b_due.size() != 0 && b_due[0] > cycle + 1 && m_awvalid && !m_awgrant);
                         w++) begin
                        @(posedge clk);
                    end
                    b_err_at = bursts;
                end
                slot_kill[slot] <= 1'b1;
                @(posedge clk);
            end
            in_valid <= 1'b1;
            in_buf <= mb % 2;
            buf_mb[mb % 2] = mb;
            in_tok <= '0;
            in_tok[`GV_TOK_SLOT_LSB +: 2] <= slot;
            in_tok[`GV_TOK_MBX_LSB +: 7] <= mb % wmb;
            in_tok[`GV_TOK_MBY_LSB +: 7] <= mb / wmb;
            in_par <= par_of(mb);
            @(posedge clk);
            while (!in_ready) @(posedge clk);
        end
        in_valid <= 1'b0;
        t0 = cycle;
        while (busy[slot]) begin
            @(posedge clk);
            if (done_valid && done_slot == slot) begin
                $error("kill: done reported for a killed frame");
                errors++;
            end
            if (cycle - t0 > 20000) $fatal(1, "kill: busy stays high");
        end
        repeat (2) @(posedge clk);
        slot_kill[slot] <= 1'b0;
        grant_model = 0;
        b_err_at = -1;
        if (releases - rel0 > kill_at) begin
            $error("kill: %0d releases, at most %0d expected", releases - rel0, kill_at);
            errors++;
        end
        if (err_owed && err_killed == killed0) begin
            $error("kill: no error response reported after the kill");
            errors++;
        end
        $display("kill at MB %0d: slot quiet %0d cycles after the last token, %0d error reports after the kill",
                 kill_at, cycle - t0, err_killed - killed0);
    endtask

    // error response on a live frame: the report kills the slot in the next cycle, no address rises
    // after that, no done is reported and busy falls
    task automatic run_error_live(string name, int slot, int err_burst);
        int n = wmb * hmb;
        int rel0 = releases;
        int live0 = err_live;
        longint t0;
        set_desc(slot);
        grant_model = 1;
        kill_on_error = 1;
        b_err_at = bursts + err_burst;
        for (int mb = 0; mb < n; mb++) begin
            in_valid <= 1'b0;
            while (releases - rel0 < mb - 1 && !slot_kill[slot]) @(posedge clk);
            in_valid <= 1'b1;
            in_buf <= mb % 2;
            buf_mb[mb % 2] = mb;
            in_tok <= '0;
            in_tok[`GV_TOK_SLOT_LSB +: 2] <= slot;
            in_tok[`GV_TOK_MBX_LSB +: 7] <= mb % wmb;
            in_tok[`GV_TOK_MBY_LSB +: 7] <= mb / wmb;
            in_tok[`GV_TOK_FRM_FIRST] <= (mb == 0);
            in_tok[`GV_TOK_FRM_LAST] <= (mb == n - 1);
            in_par <= par_of(mb);
            @(posedge clk);
            while (!in_ready) @(posedge clk);
        end
        in_valid <= 1'b0;
        t0 = cycle;
        while (!slot_kill[slot] || busy[slot]) begin
            @(posedge clk);
            if (done_valid && done_slot == slot) begin
                $error("%s: done reported for a frame killed at its error report", name);
                errors++;
            end
            if (cycle - t0 > 20000) $fatal(1, "%s: no kill or busy stays high", name);
        end
        if (err_live - live0 != 1) begin
            $error("%s: %0d error reports on the live slot, expected 1", name, err_live - live0);
            errors++;
        end
        repeat (2) @(posedge clk);
        slot_kill[slot] <= 1'b0;
        kill_on_error = 0;
        grant_model = 0;
        b_err_at = -1;
        $display("%s: killed at its error report, slot quiet %0d cycles after the last token", name, cycle - t0);
    endtask

    // reset with writes in flight; the next token is offered in the first cycle after reset
    task automatic run_reset(int slot);
        int n = wmb * hmb;
        set_desc(slot);
        for (int mb = 0; mb < n; mb++) begin
            in_valid <= 1'b1;
            in_buf <= mb % 2;
            buf_mb[mb % 2] = mb;
            in_tok <= '0;
            in_tok[`GV_TOK_SLOT_LSB +: 2] <= slot;
            in_tok[`GV_TOK_MBX_LSB +: 7] <= mb % wmb;
            in_tok[`GV_TOK_MBY_LSB +: 7] <= mb / wmb;
            in_par <= par_of(mb);
            @(posedge clk);
            while (!in_ready) @(posedge clk);
            if (b_due.size() + aw_q.size() > 0 && mb > 5) break;
        end
        in_valid <= 1'b0;
        rst_n <= 1'b0;
        repeat (10) @(posedge clk);
        if (busy != 0) begin
            $error("reset: busy %b during reset", busy);
            errors++;
        end
    endtask

    task automatic compare(string name);
        int pw = 16 * wmb;
        int bad = 0;
        byte unsigned got;
        byte unsigned exp;
        for (int y = 0; y < 16 * hmb; y++) begin
            for (int x = 0; x < stride; x++) begin
                got = mem[REC_Y_BASE + longint'(y) * stride + x];
                exp = (x < pw) ? ref_y[y * pw + x] : 8'hA5;
                if (got !== exp) begin
                    if (bad < 10) $error("%s: luma (%0d,%0d) got %0d expected %0d", name, x, y, got, exp);
                    bad++;
                end
            end
        end
        for (int y = 0; y < 8 * hmb; y++) begin
            for (int x = 0; x < stride; x++) begin
                got = mem[REC_UV_BASE + longint'(y) * stride + x];
                exp = (x < pw) ? ref_c[y * pw + x] : 8'h5A;
                if (got !== exp) begin
                    if (bad < 10) $error("%s: chroma byte (%0d,%0d) got %0d expected %0d", name, x, y, got, exp);
                    bad++;
                end
            end
        end
        if (bad != 0) begin
            errors++;
            $display("%s: %0d bytes differ", name, bad);
        end
    endtask

    // WATCHDOG
    initial begin
        #4000000;
        $fatal(1, "watchdog: test did not finish");
    end

    initial begin
        desc_flat = '0;
        slot_kill = '0;
        in_valid = 1'b0;
        in_tok = '0;
        in_buf = 1'b0;
        in_par = '0;
        worst_mb = 0;
        repeat (5) @(posedge clk);
        rst_n <= 1'b1;
        repeat (5) @(posedge clk);

        // one MB
        stride = 64; idc = 0; alpha_d2 = 0; beta_d2 = 0; cqp_ofs = 0;
        make_frame(1, 1, 1, 0, 20, 40, 30);
        run_frame("1x1", 0, `GV_ST_DONE);

        // 2x3, every bS case, random offsets
        stride = 64; idc = 0; alpha_d2 = 2; beta_d2 = -1; cqp_ofs = 3;
        make_frame(2, 3, 1, 0, 25, 45, 30);
        run_frame("2x3", 1, `GV_ST_DONE);

        // 5x4 with slices and idc 2
        stride = 128; idc = 2; alpha_d2 = -2; beta_d2 = 3; cqp_ofs = -4;
        make_frame(5, 4, 3, 10, 20, 51, 25);
        run_frame("5x4 idc 2", 2, `GV_ST_DONE);

        // 5x4 with slices and idc 0, wide stride
        stride = 4096; idc = 0; alpha_d2 = 6; beta_d2 = 6; cqp_ofs = 12;
        make_frame(5, 4, 3, 10, 30, 51, 25);
        run_frame("5x4 idc 0", 3, `GV_ST_DONE);

        // idc 1 leaves the picture unfiltered
        stride = 128; idc = 1; alpha_d2 = 0; beta_d2 = 0; cqp_ofs = 0;
        make_frame(5, 4, 2, 5, 30, 40, 30);
        run_frame("5x4 idc 1", 0, `GV_ST_DONE);

        // QP 0 and QP 51
        stride = 64; idc = 0; alpha_d2 = 0; beta_d2 = 0; cqp_ofs = 0;
        make_frame(2, 3, 1, 0, 0, 0, 30);
        run_frame("2x3 qp 0", 1, `GV_ST_DONE);
        make_frame(2, 3, 1, 0, 51, 51, 30);
        run_frame("2x3 qp 51", 2, `GV_ST_DONE);

        // a slave that takes an address only with a beat, and one that takes the beats first
        slave_mode = SLAVE_AW_WITH_W;
        stride = 128; idc = 0; alpha_d2 = 1; beta_d2 = -1; cqp_ofs = 2;
        make_frame(5, 4, 2, 5, 25, 45, 30);
        run_frame("5x4 address with a beat", 0, `GV_ST_DONE);
        slave_mode = SLAVE_W_FIRST;
        make_frame(5, 4, 2, 5, 25, 45, 30);
        run_frame("5x4 beats before the address", 1, `GV_ST_DONE);
        slave_mode = SLAVE_FREE;

        // PCM-heavy frame with strong backpressure
        ready_pct = 50; b_delay_max = 120;
        stride = 128; idc = 0; alpha_d2 = -6; beta_d2 = -6; cqp_ofs = -12;
        make_frame(5, 4, 1, 40, 30, 51, 40);
        run_frame("5x4 pcm", 3, `GV_ST_DONE);

        // kill in mid-frame, then a clean frame on the same slot
        stride = 128; idc = 0; alpha_d2 = 0; beta_d2 = 0; cqp_ofs = 0;
        make_frame(5, 4, 1, 0, 25, 40, 30);
        run_killed(1, 9, 0);
        make_frame(5, 4, 2, 5, 25, 45, 30);
        run_frame("5x4 after kill", 1, `GV_ST_DONE);

        // reset with writes in flight, then a full frame from the first cycle after reset
        stride = 128; idc = 0; alpha_d2 = 1; beta_d2 = 1; cqp_ofs = 0;
        make_frame(5, 4, 1, 0, 25, 40, 30);
        run_reset(2);
        make_frame(5, 4, 2, 5, 25, 45, 30);
        rst_n <= 1'b1;
        // the unit leaves its registered reset one cycle later
        @(posedge clk);
        run_frame("5x4 after reset", 3, `GV_ST_DONE);

        // error response on one burst
        ready_pct = 90; b_delay_max = 40;
        stride = 64; idc = 0; alpha_d2 = 0; beta_d2 = 0; cqp_ofs = 0;
        b_err_at = bursts + 7;
        make_frame(2, 3, 1, 0, 25, 40, 30);
        run_frame("2x3 bus error", 0, `GV_ST_BUS_ERROR);
        b_err_at = -1;

        // error response on a live frame, killed at the report, then a clean frame on the slot
        stride = 128; idc = 0; alpha_d2 = 0; beta_d2 = 0; cqp_ofs = 0;
        make_frame(5, 4, 1, 0, 25, 40, 30);
        run_error_live("5x4 error on a live slot", 2, 6);
        make_frame(5, 4, 2, 5, 25, 45, 30);
        run_frame("5x4 after the error", 2, `GV_ST_DONE);

        // error response owed when the slot is killed, then a clean frame on the slot
        make_frame(5, 4, 1, 0, 25, 40, 30);
        run_killed(3, 7, 1);
        make_frame(5, 4, 2, 5, 25, 45, 30);
        run_frame("5x4 after the killed error", 3, `GV_ST_DONE);

        // the same two kills under the slaves that wait for a beat and that take the beats first
        slave_mode = SLAVE_W_FIRST;
        make_frame(5, 4, 1, 0, 25, 40, 30);
        run_error_live("5x4 error on a live slot, beats before the address", 0, 5);
        slave_mode = SLAVE_AW_WITH_W;
        make_frame(5, 4, 1, 0, 25, 40, 30);
        run_killed(1, 7, 1);
        slave_mode = SLAVE_FREE;
        make_frame(5, 4, 2, 5, 25, 45, 30);
        run_frame("5x4 after the kills", 1, `GV_ST_DONE);
        if (withdrawn == 0) begin
            $error("no address of a killed frame was taken back");
            errors++;
        end
        $display("%0d error reports on live slots, %0d on killed slots, %0d addresses taken back", err_live, err_killed,
                 withdrawn);
        $display("%0d addresses taken with a beat, %0d bursts written before their address", aw_with_w, w_first);
        if (aw_with_w < 100 || w_first < 100) begin
            $error("only %0d addresses taken with a beat and %0d bursts written before their address", aw_with_w,
                   w_first);
            errors++;
        end

        $display("DBF worst MB spacing %0d cycles under the nominal profile (budget 400), %0d write beats", worst_mb, beats_total);
        $display("reference bS counts: 0:%0d 1:%0d 2:%0d 3:%0d 4:%0d, %0d samples changed", bs_seen[0], bs_seen[1], bs_seen[2],
                 bs_seen[3], bs_seen[4], changed);
        foreach (bs_seen[i]) begin
            if (bs_seen[i] == 0) begin
                $error("bS %0d never exercised", i);
                errors++;
            end
        end
        if (worst_mb > 400) begin
            $error("MB spacing %0d cycles over the 400-cycle budget", worst_mb);
            errors++;
        end
        if (errors == 0) $display("PASS tb_dbf");
        else $display("FAIL tb_dbf: %0d errors", errors);
        $finish;
    end

    // GRANT OF THE WRITE ARBITER
    always @(posedge clk) begin
        if (!rst_n || !m_awvalid || (m_awvalid && m_awready)) begin
            grant_reg <= 1'b0;
        end else if (grant_model && $urandom_range(99) < grant_pct) begin
            grant_reg <= 1'b1;
        end
    end

    // ERROR REPORTS
    // Every SLVERR or DECERR response is reported in the next cycle with the slot of its burst,
    // whether the slot is live or killed.
    always @(posedge clk) begin
        if (!rst_n) begin
            err_due.delete();
        end else begin
            if (err_valid) begin
                if (err_due.size() == 0) begin
                    $error("error report for slot %0d with no error response", err_slot);
                    errors++;
                end else begin
                    if (err_slot != err_due[0]) begin
                        $error("error report for slot %0d, response of slot %0d", err_slot, err_due[0]);
                        errors++;
                    end
                    void'(err_due.pop_front());
                end
                if (slot_kill[err_slot]) err_killed++;
                else err_live++;
            end else if (err_due.size() != 0) begin
                $error("no error report in the cycle after the response of slot %0d", err_due[0]);
                errors++;
                err_due.delete();
            end
            if (m_bvalid && m_bready && m_bresp[1]) begin
                err_due.push_back(b_slot);
            end
        end
    end

    // No address of a killed frame rises from the cycle after the kill is seen, and an address is
    // taken back only while the grant is low.
    always @(posedge clk) begin
        if (rst_n) begin
            if (m_awvalid && !awvalid_prev && kill_prev) begin
                $error("address raised for killed slot %0d", dut.u_wb.g_slot);
                errors++;
            end
            if (awvalid_prev && !m_awvalid && !aw_taken_prev) begin
                withdrawn++;
                if (awgrant_prev) begin
                    $error("granted address taken back");
                    errors++;
                end
            end
        end
        awvalid_prev  = m_awvalid;
        awgrant_prev  = m_awgrant;
        aw_taken_prev = m_awvalid && m_awready;
        kill_prev     = slot_kill[dut.u_wb.g_slot];
    end

    // Kill at the error report, registered as the control unit does
    always @(posedge clk) begin
        if (rst_n && kill_on_error && err_valid) begin
            slot_kill[err_slot] <= 1'b1;
        end
    end

endmodule
