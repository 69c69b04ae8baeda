// REGISTER MAP TESTS

// STORAGE REGISTERS OF A STREAM PAGE
// Field bits of each register as the register map gives them. RING_RD_PTR
// is left out, because its writes are checked against the ring size.
string       map_rw_names[$];
int unsigned map_rw_masks[$];

function automatic void map_tables();
    if (map_rw_names.size() != 0) return;
    map_rw_names = '{"GV_S_ENABLE", "GV_S_CFG_SIZE", "GV_S_CFG_SEQ", "GV_S_CFG_DBF", "GV_S_CFG_RC",
                     "GV_S_CFG_RC_LIMIT", "GV_S_CFG_TARGET", "GV_S_CFG_BUCKET", "GV_S_CFG_FULLNESS",
                     "GV_S_CFG_SLICE", "GV_S_CFG_SKIP", "GV_S_CFG_IDR_PERIOD",
                     "GV_S_CFG_RING_BASE_LO", "GV_S_CFG_RING_BASE_HI", "GV_S_CFG_RING_SIZE",
                     "GV_S_JOB_SRC_Y_LO", "GV_S_JOB_SRC_Y_HI", "GV_S_JOB_SRC_UV_LO",
                     "GV_S_JOB_SRC_UV_HI", "GV_S_JOB_SRC_STRIDE", "GV_S_JOB_REC_Y_LO",
                     "GV_S_JOB_REC_Y_HI", "GV_S_JOB_REC_UV_LO", "GV_S_JOB_REC_UV_HI", "GV_S_JOB_TAG"};
    map_rw_masks = '{32'h0000_0001, 32'h07ff_07ff, 32'h0000_1fff, 32'h0000_0ff3, 32'h3f3f_3f03,
                     32'h0000_073f, 32'h00ff_ffff, 32'hffff_ffff, 32'hffff_ffff,
                     32'h00ff_ffff, 32'h0000_ffff, 32'h0000_ffff,
                     32'hffff_ffff, 32'h0000_00ff, 32'hffff_ffff,
                     32'hffff_ffff, 32'h0000_00ff, 32'hffff_ffff,
                     32'h0000_00ff, 32'h0000_ffff, 32'hffff_ffff,
                     32'h0000_00ff, 32'hffff_ffff, 32'h0000_00ff, 32'h0000_ffff};
endfunction

// Read-only registers of a stream page
function automatic void map_ro_names(output string names[$]);
    names = '{"GV_S_STATUS", "GV_S_PROGRESS", "GV_S_CFG_STATUS", "GV_S_CPL_HEAD", "GV_S_CPL_BYTES",
              "GV_S_CPL_OFFSET", "GV_S_CPL_INFO", "GV_S_CPL_REF_TAG", "GV_S_RING_WR_PTR",
              "GV_S_CNT_DONE", "GV_S_CNT_OVERFLOW", "GV_S_CNT_ERROR", "GV_S_CNT_BYTES", "GV_S_REF"};
endfunction

function automatic int unsigned lane_bits(bit [3:0] strb);
    int unsigned bits = 0;
    for (int lane = 0; lane < 4; lane++)
        if (strb[lane]) bits |= 32'hff << (8 * lane);
    return bits;
endfunction

// IRQ_STATUS and IRQ_ENABLE bits of the streams the build has
function automatic int unsigned irq_bits();
    int unsigned bits = 0;
    for (int s = 0; s < BuildStreams; s++) bits |= (32'h1 << s) | (32'h1 << (16 + s));
    return bits;
endfunction

// RAW ACCESSES
// The caller holds the register bus. Delays count edges from the call, so a
// delay of d presents the channel in cycle d + 1. Each handshake is returned
// as the edge, from 1, at which it was sampled. A write response or read data
// seen before its request was taken, or dropped or changed before its ready,
// is a failure.
task automatic raw_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, int aw_delay,
                         int w_delay, int b_hold, output bit [1:0] resp, output int aw_at,
                         output int w_at, output int b_at);
    int waited = 0;
    int b_seen = 0;

    aw_at = -1;
    w_at = -1;
    b_at = -1;
    resp = RESP_DECERR;
    axil.awaddr <= addr;
    axil.wdata <= data;
    axil.wstrb <= strb;
    axil.awvalid <= aw_delay == 0;
    axil.wvalid <= w_delay == 0;
    axil.bready <= b_hold == 0;
    forever begin
        @(posedge clk);
        waited++;
        if (axil.bvalid) begin
            if (aw_at < 0 || w_at < 0)
                check(0, $sformatf("write %h: BVALID at edge %0d before AW and W were taken", addr,
                                   waited));
            if (b_at < 0) begin
                b_at = waited;
                resp = axil.bresp;
            end else if (axil.bresp != resp)
                check(0, $sformatf("write %h: BRESP changed while BREADY was low", addr));
            b_seen++;
        end else if (b_at >= 0)
            check(0, $sformatf("write %h: BVALID dropped before BREADY", addr));
        if (axil.awvalid && axil.awready) aw_at = waited;
        if (axil.wvalid && axil.wready) w_at = waited;
        if (axil.bvalid && axil.bready) break;
        if (waited > 4000) begin
            check(0, $sformatf("write %h: no response in 4,000 cycles", addr));
            break;
        end
        axil.awvalid <= aw_at < 0 && waited >= aw_delay;
        axil.wvalid <= w_at < 0 && waited >= w_delay;
        axil.bready <= b_seen >= b_hold;
    end
    axil.awvalid <= 0;
    axil.wvalid <= 0;
    axil.bready <= 0;
endtask

task automatic raw_read(bit [15:0] addr, int ar_delay, int r_hold, output bit [31:0] data,
                        output bit [1:0] resp, output int ar_at, output int r_at);
    int waited = 0;
    int r_seen = 0;

    ar_at = -1;
    r_at = -1;
    data = 0;
    resp = RESP_DECERR;
    axil.araddr <= addr;
    axil.arvalid <= ar_delay == 0;
    axil.rready <= r_hold == 0;
    forever begin
        @(posedge clk);
        waited++;
        if (axil.rvalid) begin
            if (ar_at < 0)
                check(0, $sformatf("read %h: RVALID at edge %0d before AR was taken", addr, waited));
            if (r_at < 0) begin
                r_at = waited;
                data = axil.rdata;
                resp = axil.rresp;
            end else if (axil.rdata != data || axil.rresp != resp)
                check(0, $sformatf("read %h: R changed while RREADY was low", addr));
            r_seen++;
        end else if (r_at >= 0)
            check(0, $sformatf("read %h: RVALID dropped before RREADY", addr));
        if (axil.arvalid && axil.arready) ar_at = waited;
        if (axil.rvalid && axil.rready) break;
        if (waited > 4000) begin
            check(0, $sformatf("read %h: no response in 4,000 cycles", addr));
            break;
        end
        axil.arvalid <= ar_at < 0 && waited >= ar_delay;
        axil.rready <= r_seen >= r_hold;
    end
    axil.arvalid <= 0;
    axil.rready <= 0;
endtask

// Plain accesses with both channels of a write presented together
task automatic map_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, bit [1:0] expect_resp,
                         string what);
    bit [1:0] resp;
    int aw_at;
    int w_at;
    int b_at;
    master.bus.get();
    raw_write(addr, data, strb, 0, 0, 0, resp, aw_at, w_at, b_at);
    master.bus.put();
    check(resp == expect_resp, $sformatf("%s: write %h = %h strobes %b answered %0d, expected %0d",
                                         what, addr, data, strb, resp, expect_resp));
endtask

task automatic map_read(bit [15:0] addr, output bit [31:0] data, input bit [1:0] expect_resp,
                        input string what);
    bit [1:0] resp;
    int ar_at;
    int r_at;
    master.bus.get();
    raw_read(addr, 0, 0, data, resp, ar_at, r_at);
    master.bus.put();
    check(resp == expect_resp, $sformatf("%s: read %h answered %0d, expected %0d", what, addr, resp,
                                         expect_resp));
endtask

// Reads a register and compares its field bits
task automatic map_expect(bit [15:0] addr, int unsigned mask, int unsigned expected, string what);
    bit [31:0] data;
    map_read(addr, data, RESP_OKAY, what);
    check((data & mask) == (expected & mask),
          $sformatf("%s (%h) reads %h, expected %h under mask %h", what, addr, data,
                    expected & mask, mask));
endtask

// The head record of a stream as the host reads it before a pop
task automatic read_record(int stream, output gv_record record, output int unsigned head);
    int unsigned value;
    record = new();
    host.sread(stream, "GV_S_CPL_HEAD", head);
    record.valid = (head & reg_const("GV_CPL_VALID")) != 0;
    record.tag = gv_regs_cpl_tag(head);
    record.status = gv_regs_cpl_status(head);
    record.p_frame = (head & reg_const("GV_CPL_P_FRAME")) != 0;
    record.idr = (head & reg_const("GV_CPL_IDR")) != 0;
    record.gen = gv_regs_cpl_gen(head);
    host.sread(stream, "GV_S_CPL_BYTES", value);
    record.bytes = value;
    host.sread(stream, "GV_S_CPL_OFFSET", value);
    record.offset = value;
    host.sread(stream, "GV_S_CPL_INFO", value);
    record.avg_qp = gv_regs_cpl_avg_qp(value);
    record.oversize = gv_regs_cpl_oversize(value);
    record.own_released = (value & reg_const("GV_CPL_OWN_RELEASED")) != 0;
    record.ref_released = (value & reg_const("GV_CPL_REF_RELEASED")) != 0;
    host.sread(stream, "GV_S_CPL_REF_TAG", value);
    record.ref_tag = gv_regs_ref_tag(value);
endtask

// A job that the stream rejects at dispatch, with the next tag the
// scoreboard expects. The addresses are 64-byte aligned and no region covers
// them, so any access of the job is a memory model fault.
task automatic stage_rejected_job(int stream);
    int tag = board.state(stream).next_tag;
    host.swrite(stream, "GV_S_JOB_SRC_Y_LO", 32'h4000_0000);
    host.swrite(stream, "GV_S_JOB_SRC_Y_HI", 0);
    host.swrite(stream, "GV_S_JOB_SRC_UV_LO", 32'h4010_0000);
    host.swrite(stream, "GV_S_JOB_SRC_UV_HI", 0);
    host.swrite(stream, "GV_S_JOB_SRC_STRIDE", 64);
    host.swrite(stream, "GV_S_JOB_REC_Y_LO", 32'h4020_0000);
    host.swrite(stream, "GV_S_JOB_REC_Y_HI", 0);
    host.swrite(stream, "GV_S_JOB_REC_UV_LO", 32'h4030_0000);
    host.swrite(stream, "GV_S_JOB_REC_UV_HI", 0);
    host.swrite(stream, "GV_S_JOB_TAG", tag);
endtask

// Hands the scoreboard a job pushed by a raw JOB_PUSH write
task automatic expect_rejected_job(int stream);
    gv_stream_state s = board.state(stream);
    gv_job job = new();
    int unsigned status;
    host.sread(stream, "GV_S_CFG_STATUS", status);
    job.stream = stream;
    job.tag = s.next_tag;
    job.width = 32;
    job.height = 32;
    job.gen = gv_regs_cfg_gen(status);
    job.expect_status = reg_const("GV_ST_CONFIG_ERROR");
    job.push_cycle = mem.cycle;
    s.next_tag++;
    board.pushed(job);
endtask

task automatic wait_records(int stream, int records);
    int unsigned value;
    int polls = 0;
    do begin
        repeat (20) @(posedge clk);
        host.sread(stream, "GV_S_STATUS", value);
        polls++;
    end while (gv_regs_records(value) < records && polls < 200);
    check(gv_regs_records(value) >= records,
          $sformatf("stream %0d holds %0d records, expected %0d", stream, gv_regs_records(value),
                    records));
endtask

task automatic wait_stop_done(int stream);
    int unsigned value;
    int polls = 0;
    do begin
        repeat (10) @(posedge clk);
        host.sread(stream, "GV_S_CMD", value);
        polls++;
    end while ((value & (reg_const("GV_CMD_ABORT") | reg_const("GV_CMD_RESET"))) != 0 && polls < 400);
    check(polls < 400, $sformatf("stream %0d: stop still in progress (CMD %h)", stream, value));
endtask

// UNMAPPED ADDRESSES
// Addresses outside every page, some of them at the offsets of registers in
// case the decoder ignores an address bit. Each must answer SLVERR, and reads
// must return 0.
function automatic void unmapped_addresses(output int unsigned addrs[$]);
    int unsigned offsets[$] = '{reg_const("GV_REG_IRQ_ENABLE"), reg_const("GV_S_CFG_SKIP"),
                                reg_const("GV_S_ENABLE"), reg_const("GV_S_JOB_TAG")};
    addrs = '{32'h0100, 32'h0400, 32'h0800, 32'h0ffc, 32'h2000, 32'hfffc};
    foreach (offsets[i])
        addrs = {addrs, 32'h0100 + offsets[i], 32'h0f00 + offsets[i], 32'h2000 + offsets[i],
                 32'h3000 + offsets[i], 32'h5000 + offsets[i], 32'h9000 + offsets[i],
                 32'h9f00 + offsets[i], 32'hf000 + offsets[i]};
    // pages of streams the build does not have
    for (int s = BuildStreams; s < 16; s++)
        foreach (offsets[i]) addrs.push_back(gv_regs_stream_base(s) + offsets[i]);
endfunction

task automatic check_unmapped(string when);
    int unsigned addrs[$];
    bit [31:0] data;
    unmapped_addresses(addrs);
    foreach (addrs[i]) begin
        bit [15:0] addr = 16'(addrs[i]);
        map_write(addr, 32'hffff_ffff, 4'hf, RESP_SLVERR, {when, ", unmapped"});
        map_read(addr, data, RESP_SLVERR, {when, ", unmapped"});
        check(data == 0, $sformatf("%s: unmapped read %h returned %h", when, addr, data));
    end
endtask

// Offsets inside a page that hold no register. The register map does not
// say how they answer, so the responses are only counted. Their writes must
// still leave every register as it was, which the caller checks.
task automatic probe_holes(int stream, output int okay, output int slverr);
    int unsigned holes[$] = '{32'h14, 32'h18, 32'h1c, 32'h58, 32'h5c, 32'h8c, 32'ha8, 32'hac,
                              32'hb8, 32'hbc, 32'hd4, 32'he0, 32'hfc};
    int unsigned global_holes[$] = '{32'h008, 32'h00c, 32'h018, 32'h080, 32'h0fc};
    bit [31:0] data;
    bit [1:0] resp;
    int ar_at;
    int r_at;
    int aw_at;
    int w_at;
    int b_at;
    okay = 0;
    slverr = 0;
    master.bus.get();
    foreach (holes[i]) begin
        bit [15:0] addr = 16'(gv_regs_stream_base(stream) + holes[i]);
        raw_write(addr, 32'hffff_ffff, 4'hf, 0, 0, 0, resp, aw_at, w_at, b_at);
        if (resp == RESP_OKAY) okay++;
        else slverr++;
        raw_read(addr, 0, 0, data, resp, ar_at, r_at);
        if (resp == RESP_OKAY) okay++;
        else slverr++;
        if (resp == RESP_SLVERR) check(data == 0, $sformatf("hole %h answered SLVERR with data %h", addr, data));
    end
    foreach (global_holes[i]) begin
        bit [15:0] addr = 16'(global_holes[i]);
        raw_write(addr, 32'hffff_ffff, 4'hf, 0, 0, 0, resp, aw_at, w_at, b_at);
        if (resp == RESP_OKAY) okay++;
        else slverr++;
        raw_read(addr, 0, 0, data, resp, ar_at, r_at);
        if (resp == RESP_OKAY) okay++;
        else slverr++;
        if (resp == RESP_SLVERR) check(data == 0, $sformatf("hole %h answered SLVERR with data %h", addr, data));
    end
    master.bus.put();
endtask

// READ-ONLY REGISTERS
// A write answers SLVERR and leaves the register as it was.
task automatic check_read_only(int stream, string when);
    string names[$];
    bit [31:0] previous;
    bit [31:0] after;
    map_ro_names(names);
    foreach (names[i]) begin
        string name = names[i];
        bit [15:0] addr = 16'(host.sreg(stream, name));
        map_read(addr, previous, RESP_OKAY, name);
        map_write(addr, ~previous, 4'hf, RESP_SLVERR, {when, ", ", name});
        map_write(addr, 32'h0, 4'hf, RESP_SLVERR, {when, ", ", name});
        map_read(addr, after, RESP_OKAY, name);
        check(after == previous, $sformatf("%s: stream %0d %s was %h, %h after SLVERR writes", when,
                                         stream, name, previous, after));
    end
endtask

task automatic check_global_read_only(string when);
    string names[$] = '{"GV_REG_ID", "GV_REG_CAPS"};
    bit [31:0] previous;
    bit [31:0] after;
    foreach (names[i]) begin
        string name = names[i];
        bit [15:0] addr = 16'(reg_const(name));
        map_read(addr, previous, RESP_OKAY, name);
        map_write(addr, ~previous, 4'hf, RESP_SLVERR, {when, ", ", name});
        map_read(addr, after, RESP_OKAY, name);
        check(after == previous, $sformatf("%s: %s was %h, %h after a SLVERR write", when, name,
                                          previous, after));
    end
endtask

// BYTE STROBES ON ONE STORAGE REGISTER
// All ones, all zeros, a random word, each lane alone, two pairs of lanes
// and no lane, then full writes at the three unaligned addresses and reads
// there. The register is left holding final. With lane0_only set, only the
// strobes that include lane 0 are used (ENABLE, see reg_map_enable_strobe).
task automatic strobe_walk(bit [15:0] addr, int unsigned mask, string what, int unsigned final_value,
                           bit lane0_only = 0);
    bit [3:0] lanes[$] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0101, 4'b1010, 4'b0000};
    int unsigned expected;
    int unsigned value;

    if (lane0_only) lanes = '{4'b0001, 4'b0101, 4'b1001};

    map_write(addr, 32'hffff_ffff, 4'hf, RESP_OKAY, what);
    map_expect(addr, mask, 32'hffff_ffff, {what, " all ones"});
    map_write(addr, 32'h0, 4'hf, RESP_OKAY, what);
    map_expect(addr, mask, 32'h0, {what, " all zeros"});
    expected = 32'(gv_rng::next());
    map_write(addr, expected, 4'hf, RESP_OKAY, what);
    map_expect(addr, mask, expected, {what, " random word"});

    foreach (lanes[i]) begin
        bit [3:0] strb = lanes[i];
        int unsigned bits = lane_bits(strb);
        value = 32'(gv_rng::next());
        map_write(addr, value, strb, RESP_OKAY, what);
        expected = (expected & ~bits) | (value & bits);
        map_expect(addr, mask, expected, $sformatf("%s after strobes %b", what, strb));
    end

    for (int offset = 1; offset < 4; offset++) begin
        bit [31:0] data;
        value = 32'(gv_rng::next());
        map_write(addr + 16'(offset), value, 4'hf, RESP_OKAY, $sformatf("%s at +%0d", what, offset));
        map_expect(addr, mask, value, $sformatf("%s written at +%0d", what, offset));
        map_read(addr + 16'(offset), data, RESP_OKAY, what);
        check((data & mask) == (value & mask),
              $sformatf("%s read at +%0d gives %h, expected %h", what, offset, data, value & mask));
    end

    map_write(addr, final_value, 4'hf, RESP_OKAY, what);
endtask

// Value left in a storage register of the page image, different in every
// register and stream
function automatic int unsigned image_value(int stream, int index);
    int unsigned value = 32'h9e37_79b9 * (stream * 64 + index + 1);
    return value ^ (value >> 13);
endfunction

task automatic check_image(int streams, int unsigned irq_enable, string when);
    map_expect(16'(reg_const("GV_REG_IRQ_ENABLE")), 32'hffff_ffff, irq_enable,
               {when, ", IRQ_ENABLE"});
    for (int s = 0; s < streams; s++)
        foreach (map_rw_names[i]) begin
            string name = map_rw_names[i];
            int unsigned mask = map_rw_masks[i];
            map_expect(16'(host.sreg(s, name)), mask, image_value(s, i),
                       $sformatf("%s, stream %0d %s", when, s, name));
        end
endtask

// IRQ_STATUS BY LANE
// Events of two streams set a completion bit and an error bit each. With
// sixteen streams, streams 1 and 9 put one bit in every byte lane. Each
// lane is cleared alone, and the others must stay set.
task automatic irq_lanes(int first, int second);
    bit [15:0] status_addr = 16'(reg_const("GV_REG_IRQ_STATUS"));
    int unsigned expected = 0;
    int streams[$] = '{first, second};

    foreach (streams[i]) begin
        int s = streams[i];
        host.enable(s);
        stage_rejected_job(s);
        host.swrite(s, "GV_S_JOB_PUSH", 1);
        expect_rejected_job(s);
        host.swrite(s, "GV_S_CMD", reg_const("GV_CMD_COMMIT"));
        expected |= (32'h1 << s) | (32'h1 << (16 + s));
    end
    foreach (streams[i]) wait_records(streams[i], 1);
    map_expect(status_addr, 32'hffff_ffff, expected, "IRQ_STATUS with two events per stream");

    map_write(status_addr, 32'h0, 4'hf, RESP_OKAY, "IRQ_STATUS");
    map_expect(status_addr, 32'hffff_ffff, expected, "IRQ_STATUS after writing 0");
    for (int lane = 0; lane < 4; lane++) begin
        bit [3:0] strb = 4'b0001 << lane;
        // ones in the other lanes must count as 0
        map_write(status_addr, 32'hffff_ffff, strb, RESP_OKAY, "IRQ_STATUS");
        expected &= ~lane_bits(strb);
        map_expect(status_addr, 32'hffff_ffff, expected,
                   $sformatf("IRQ_STATUS after clearing with strobes %b", strb));
    end
endtask

// CMD BY LANE
// A command bit written without the strobe of its lane counts as 0.
task automatic cmd_lanes(int stream);
    bit [15:0] cmd_addr = 16'(host.sreg(stream, "GV_S_CMD"));
    int unsigned value;
    int unsigned gen_before;

    host.sread(stream, "GV_S_CFG_STATUS", value);
    gen_before = gv_regs_cfg_gen(value);
    map_write(cmd_addr, reg_const("GV_CMD_FORCE_IDR") | reg_const("GV_CMD_COMMIT") |
              reg_const("GV_CMD_ABORT"), 4'b1110, RESP_OKAY, "CMD without lane 0");
    host.sread(stream, "GV_S_CMD", value);
    check((value & reg_const("GV_CMD_FORCE_IDR")) == 0,
          $sformatf("stream %0d: FORCE_IDR taken from a lane without its strobe (CMD %h)", stream,
                    value));
    host.sread(stream, "GV_S_CFG_STATUS", value);
    check(gv_regs_cfg_gen(value) == gen_before,
          $sformatf("stream %0d: COMMIT taken from a lane without its strobe (CFG_STATUS %h)",
                    stream, value));
    host.sread(stream, "GV_S_STATUS", value);
    check(gv_regs_stop_cause(value) == 0,
          $sformatf("stream %0d: ABORT taken from a lane without its strobe (STATUS %h)", stream,
                    value));

    map_write(cmd_addr, reg_const("GV_CMD_FORCE_IDR") | 32'hffff_ff00, 4'b0001, RESP_OKAY,
              "CMD FORCE_IDR in lane 0");
    host.sread(stream, "GV_S_CMD", value);
    check((value & reg_const("GV_CMD_FORCE_IDR")) != 0,
          $sformatf("stream %0d: FORCE_IDR with its strobe not pending (CMD %h)", stream, value));
    map_write(cmd_addr, reg_const("GV_CMD_ABORT"), 4'b0001, RESP_OKAY, "CMD ABORT in lane 0");
    wait_stop_done(stream);
    host.sread(stream, "GV_S_STATUS", value);
    check(gv_regs_stop_cause(value) == reg_const("GV_ST_ABORTED") && gv_regs_state(value) == 0,
          $sformatf("stream %0d: STATUS %h after ABORT with its strobe", stream, value));
endtask

// JOB_PUSH, CPL_POP AND THE WRITE-ONLY READS
// With records held and a job staged, reads of JOB_PUSH and CPL_POP answer
// 0 with OKAY and neither push nor pop. A push and a pop written through
// one lane holding 0 still push and pop.
task automatic command_registers(int stream);
    gv_record record;
    int unsigned head;
    int unsigned head_after;
    int unsigned status;
    int unsigned after;
    bit [31:0] data;

    host.enable(stream);
    for (int j = 0; j < 2; j++) begin
        stage_rejected_job(stream);
        map_write(16'(host.sreg(stream, "GV_S_JOB_PUSH")), j == 0 ? 32'h0 : 32'hffff_ffff,
                  j == 0 ? 4'b0100 : 4'b1111, RESP_OKAY, "JOB_PUSH");
        expect_rejected_job(stream);
    end
    wait_records(stream, 2);

    host.sread(stream, "GV_S_STATUS", status);
    host.sread(stream, "GV_S_CPL_HEAD", head);
    map_read(16'(host.sreg(stream, "GV_S_JOB_PUSH")), data, RESP_OKAY, "JOB_PUSH");
    check(data == 0, $sformatf("stream %0d: JOB_PUSH reads %h", stream, data));
    map_read(16'(host.sreg(stream, "GV_S_CPL_POP")), data, RESP_OKAY, "CPL_POP");
    check(data == 0, $sformatf("stream %0d: CPL_POP reads %h", stream, data));
    map_read(16'(host.sreg(stream, "GV_S_CPL_POP") + 2), data, RESP_OKAY, "CPL_POP at +2");
    check(data == 0, $sformatf("stream %0d: CPL_POP at +2 reads %h", stream, data));
    repeat (50) @(posedge clk);
    host.sread(stream, "GV_S_STATUS", after);
    check(after == status, $sformatf("stream %0d: STATUS %h before the reads of JOB_PUSH and CPL_POP, %h after",
                                     stream, status, after));
    host.sread(stream, "GV_S_CPL_HEAD", head_after);
    check(head_after == head, $sformatf("stream %0d: CPL_HEAD %h, %h after the reads", stream, head,
                                        head_after));
    check(gv_regs_records(status) == 2, $sformatf("stream %0d: STATUS %h with two records", stream,
                                                  status));

    // read-only writes with records held
    check_read_only(stream, "records held");

    // a pop through lane 3 holding 0
    read_record(stream, record, head);
    board.completed(stream, record);
    map_write(16'(host.sreg(stream, "GV_S_CPL_POP")), 32'h0, 4'b1000, RESP_OKAY, "CPL_POP");
    host.sread(stream, "GV_S_STATUS", status);
    check(gv_regs_records(status) == 1, $sformatf("stream %0d: STATUS %h after a pop through lane 3",
                                                  stream, status));
    host.pop_all(stream);
    host.enable(stream, 0);
endtask

// PUSHES THAT BREAK THE JOB RULES
// Each misaligned address or stride answers SLVERR and queues nothing. The
// same staging with the fault removed is then accepted.
task automatic misaligned_pushes(int stream);
    string names[$] = '{"GV_S_JOB_SRC_Y_LO", "GV_S_JOB_SRC_UV_LO", "GV_S_JOB_REC_Y_LO",
                        "GV_S_JOB_REC_UV_LO", "GV_S_JOB_SRC_STRIDE", "GV_S_JOB_SRC_STRIDE",
                        "GV_S_JOB_SRC_STRIDE", "GV_S_JOB_SRC_STRIDE"};
    int unsigned bad[$] = '{32'h4000_0020, 32'h4010_0010, 32'h4020_0004, 32'h4030_0001, 0, 32,
                            100, 32'h0000_ffc1};
    int unsigned good[$] = '{32'h4000_0000, 32'h4010_0000, 32'h4020_0000, 32'h4030_0000, 64, 64,
                             64, 64};
    int unsigned status;

    host.enable(stream);
    stage_rejected_job(stream);
    foreach (names[i]) begin
        string name = names[i];
        host.swrite(stream, name, bad[i]);
        host.swrite(stream, "GV_S_JOB_PUSH", 1, RESP_SLVERR);
        host.swrite(stream, name, good[i]);
    end
    repeat (100) @(posedge clk);
    host.sread(stream, "GV_S_STATUS", status);
    check(gv_regs_jobs_held(status) == 0 && gv_regs_records(status) == 0,
          $sformatf("stream %0d: STATUS %h after misaligned pushes", stream, status));
    host.swrite(stream, "GV_S_JOB_PUSH", 1);
    expect_rejected_job(stream);
    wait_records(stream, 1);
    host.pop_all(stream);
    host.enable(stream, 0);
endtask

// SHADOW WRITES WHILE A COMMIT IS PENDING
// Every CFG register and a second COMMIT answer SLVERR and change nothing.
// A stream reset drops the commit, after which the writes are taken again.
task automatic pending_commit(int stream);
    gv_stream_cfg cfg = clip_cfg(0, 28, 32, 32);
    int result;
    int unsigned status;
    int unsigned after;
    int unsigned value;

    host.commit(stream, cfg, result, 0);
    host.sread(stream, "GV_S_CFG_STATUS", status);
    check((status & reg_const("GV_CFG_COMMIT_PENDING")) != 0,
          $sformatf("stream %0d: CFG_STATUS %h after a good COMMIT", stream, status));
    foreach (map_rw_names[i]) begin
        string name = map_rw_names[i];
        int unsigned mask = map_rw_masks[i];
        bit [31:0] previous;
        bit [31:0] now;
        if (name.substr(0, 8) != "GV_S_CFG_") continue;
        map_read(16'(host.sreg(stream, name)), previous, RESP_OKAY, name);
        map_write(16'(host.sreg(stream, name)), ~previous, 4'hf, RESP_SLVERR,
                  {name, " while a commit is pending"});
        map_write(16'(host.sreg(stream, name)), ~previous, 4'b0001, RESP_SLVERR,
                  {name, " through lane 0 while a commit is pending"});
        map_read(16'(host.sreg(stream, name)), now, RESP_OKAY, name);
        check(now == previous, $sformatf("stream %0d: %s %h, %h after SLVERR writes", stream, name,
                                       previous, now));
    end
    host.swrite(stream, "GV_S_CMD", reg_const("GV_CMD_COMMIT"), RESP_SLVERR);
    host.sread(stream, "GV_S_CFG_STATUS", after);
    check(after == status, $sformatf("stream %0d: CFG_STATUS %h, %h after a second COMMIT", stream,
                                     status, after));
    check_read_only(stream, "commit pending");

    host.swrite(stream, "GV_S_CMD", reg_const("GV_CMD_RESET"));
    wait_stop_done(stream);
    host.sread(stream, "GV_S_CFG_STATUS", after);
    check(gv_regs_cfg_gen(after) == 0 && gv_regs_cfg_active_gen(after) == 0 &&
          (after & reg_const("GV_CFG_COMMIT_PENDING")) == 0 &&
          (after & reg_const("GV_CFG_GEN_REJECTED")) != 0,
          $sformatf("stream %0d: CFG_STATUS %h after a stream reset dropped the commit", stream, after));
    host.swrite(stream, "GV_S_CFG_SKIP", 32'h0000_1234);
    host.sread(stream, "GV_S_CFG_SKIP", value);
    check((value & 32'hffff) == 32'h1234, $sformatf("stream %0d: CFG_SKIP %h after the stream reset",
                                                    stream, value));
endtask

// WRITES DURING AN ABORT
// The memory model holds ARREADY, so the frame's first source read waits and
// the abort cannot end. ENABLE and JOB_PUSH then answer SLVERR and change
// nothing. Once the read goes through the frame ends ABORTED, and ENABLE is
// taken again.
task automatic abort_window(int stream);
    gv_stream_cfg cfg = clip_cfg(stream, 28, 32, 32);
    gv_job job;
    gv_job refused;
    int result;
    int unsigned value;
    int waited = 0;

    host.commit(stream, cfg, result, 0);
    host.enable(stream);
    mem.hold_arready = 1;
    host.push(stream, 0, job);
    job.expect_status = reg_const("GV_ST_ABORTED");
    while (axi.arvalid !== 1'b1 && waited < 20000) begin
        @(posedge clk);
        waited++;
    end
    check(axi.arvalid === 1'b1, "no source read of the job to hold");

    host.swrite(stream, "GV_S_CMD", reg_const("GV_CMD_ABORT"));
    repeat (20) @(posedge clk);
    host.sread(stream, "GV_S_STATUS", value);
    check(gv_regs_state(value) == reg_const("GV_STATE_ABORTING") && gv_regs_jobs_held(value) == 1,
          $sformatf("stream %0d: STATUS %h with the abort held", stream, value));
    host.swrite(stream, "GV_S_ENABLE", 1, RESP_SLVERR);
    map_write(16'(host.sreg(stream, "GV_S_ENABLE")), 1, 4'b0001, RESP_SLVERR, "ENABLE during an abort");
    host.sread(stream, "GV_S_ENABLE", value);
    check(value == 0, $sformatf("stream %0d: ENABLE %h after writes during an abort", stream, value));
    host.push(stream, 1, refused, RESP_SLVERR);
    host.sread(stream, "GV_S_STATUS", value);
    check(gv_regs_state(value) == reg_const("GV_STATE_ABORTING") && gv_regs_jobs_held(value) == 1,
          $sformatf("stream %0d: STATUS %h after a push during the abort", stream, value));
    check_read_only(stream, "abort in progress");

    mem.hold_arready = 0;
    wait_records(stream, 1);
    host.pop_all(stream);
    wait_stop_done(stream);
    host.sread(stream, "GV_S_STATUS", value);
    check(gv_regs_state(value) == 0 && gv_regs_stop_cause(value) == reg_const("GV_ST_ABORTED"),
          $sformatf("stream %0d: STATUS %h after the abort", stream, value));
    board.stop_drained(stream);
    host.enable(stream);
    host.enable(stream, 0);
endtask

// RING_RD_PTR
// A value at or above the ring size answers SLVERR and leaves the pointer.
// Strobed writes are taken byte by byte. The values are chosen so that the
// word written and the word that results from the merge are on the same
// side of the size. A stream reset clears the pointer afterwards.
task automatic ring_pointer(int stream);
    gv_stream_state s = board.state(stream);
    bit [15:0] addr = 16'(host.sreg(stream, "GV_S_RING_RD_PTR"));
    int unsigned size = s.cfg.ring_size;
    int unsigned value;

    check(size == 32'h0004_0000, $sformatf("stream %0d ring of %0d bytes", stream, size));
    map_write(addr, size, 4'hf, RESP_SLVERR, "RING_RD_PTR at the ring size");
    map_write(addr, 32'hffff_ffc0, 4'hf, RESP_SLVERR, "RING_RD_PTR far above the ring size");
    map_expect(addr, 32'hffff_ffff, 0, "RING_RD_PTR after SLVERR writes");
    map_write(addr, 32'h0001_2340, 4'hf, RESP_OKAY, "RING_RD_PTR");
    map_expect(addr, 32'hffff_ffff, 32'h0001_2340, "RING_RD_PTR");
    map_write(addr, 32'h0000_5600, 4'b0010, RESP_OKAY, "RING_RD_PTR lane 1");
    map_expect(addr, 32'hffff_ffff, 32'h0001_5640, "RING_RD_PTR after lane 1");
    map_write(addr, 32'h0003_0000, 4'b0100, RESP_OKAY, "RING_RD_PTR lane 2");
    map_expect(addr, 32'hffff_ffff, 32'h0003_5640, "RING_RD_PTR after lane 2");
    map_write(addr, 32'h0004_0000, 4'b0100, RESP_SLVERR, "RING_RD_PTR lane 2 at the size");
    map_write(addr, 32'h0100_0000, 4'b1000, RESP_SLVERR, "RING_RD_PTR lane 3 above the size");
    map_expect(addr, 32'hffff_ffff, 32'h0003_5640, "RING_RD_PTR after SLVERR lane writes");
    map_write(addr, 32'h0000_00c0, 4'b0001, RESP_OKAY, "RING_RD_PTR lane 0");
    map_expect(addr, 32'hffff_ffff, 32'h0003_56c0, "RING_RD_PTR after lane 0");
    map_write(addr + 16'd1, 32'h0000_0080, 4'hf, RESP_OKAY, "RING_RD_PTR at +1");
    map_expect(addr, 32'hffff_ffff, 32'h0000_0080, "RING_RD_PTR written at +1");

    host.swrite(stream, "GV_S_CMD", reg_const("GV_CMD_RESET"));
    wait_stop_done(stream);
    board.stream_reset(stream);
    host.sread(stream, "GV_S_RING_RD_PTR", value);
    check(value == 0, $sformatf("stream %0d: RING_RD_PTR %h after a stream reset", stream, value));
endtask

// An IDR and a P frame of a committed stream, so that the stream check has
// frames and the encoder is seen working after the register traffic
task automatic code_two_frames(int stream);
    gv_stream_cfg cfg = clip_cfg(stream, 28, 32, 32);
    start_services();
    start_stream(stream, cfg);
    push_frame(stream, 0, 1);
    push_frame(stream, 1, 0);
    finish_streams();
    check(board.state(stream).done_frames == 2,
          $sformatf("stream %0d: %0d frames DONE, expected 2", stream, board.state(stream).done_frames));
endtask

// EVERY FIELD OF THE MAP
task automatic test_reg_map_fields();
    int unsigned caps;
    int streams;
    int okay;
    int slverr;
    int last;

    map_tables();
    host.read_reg(reg_const("GV_REG_CAPS"), caps, RESP_OKAY, "CAPS");
    streams = gv_regs_caps_streams(caps);
    check(streams == BuildStreams, $sformatf("CAPS %h in a build of %0d streams", caps, BuildStreams));
    last = streams - 1;
    for (int s = 1; s < 16; s++) begin
        host.clip_path[s] = host.clip_path[0];
        host.clip_width[s] = host.clip_width[0];
        host.clip_height[s] = host.clip_height[0];
        host.clip_frames[s] = host.clip_frames[0];
    end

    // unmapped addresses, holes and read-only writes on the reset state
    check_unmapped("after reset");
    for (int s = 0; s < streams; s += (streams > 1 ? last : 1)) begin
        probe_holes(s, okay, slverr);
        $display("reg_map_fields: holes of the global page and stream %0d answered OKAY %0d times, SLVERR %0d times",
                 s, okay, slverr);
    end
    check_global_read_only("after reset");
    for (int s = 0; s < streams; s += (streams > 1 ? last : 1)) check_read_only(s, "after reset");
    check_global_reset_values(0);
    for (int s = 0; s < streams; s++) check_page_reset_values(s);

    // IRQ_ENABLE
    strobe_walk(16'(reg_const("GV_REG_IRQ_ENABLE")), irq_bits(), "IRQ_ENABLE", 0);
    map_write(16'(reg_const("GV_REG_IRQ_ENABLE")), 32'hffff_ffff, 4'hf, RESP_OKAY, "IRQ_ENABLE");
    map_expect(16'(reg_const("GV_REG_IRQ_ENABLE")), 32'hffff_ffff, irq_bits(),
               "IRQ_ENABLE, bits of absent streams");
    map_write(16'(reg_const("GV_REG_IRQ_ENABLE")), 32'h0, 4'hf, RESP_OKAY, "IRQ_ENABLE");

    // byte strobes and unaligned addresses on every storage register of every page
    for (int s = 0; s < streams; s++)
        foreach (map_rw_names[i]) begin
            string name = map_rw_names[i];
            int unsigned mask = map_rw_masks[i];
            string what = $sformatf("stream %0d %s", s, name);
            strobe_walk(16'(host.sreg(s, name)), mask, what, 0, name == "GV_S_ENABLE");
        end

    // one image over every page, then unmapped writes must leave it
    map_write(16'(reg_const("GV_REG_IRQ_ENABLE")), 32'h5a5a_a5a5, 4'hf, RESP_OKAY, "IRQ_ENABLE");
    for (int s = 0; s < streams; s++)
        foreach (map_rw_names[i]) begin
            string name = map_rw_names[i];
            map_write(16'(host.sreg(s, name)), image_value(s, i), 4'hf, RESP_OKAY, name);
        end
    check_image(streams, 32'h5a5a_a5a5 & irq_bits(), "page image");
    check_unmapped("page image held");
    for (int s = 0; s < streams; s += (streams > 1 ? last : 1)) begin
        probe_holes(s, okay, slverr);
        check_read_only(s, "page image held");
    end
    check_image(streams, 32'h5a5a_a5a5 & irq_bits(), "page image after unmapped and hole writes");

    // clean staging and shadow, streams disabled
    map_write(16'(reg_const("GV_REG_IRQ_ENABLE")), 32'h0, 4'hf, RESP_OKAY, "IRQ_ENABLE");
    for (int s = 0; s < streams; s++)
        foreach (map_rw_names[i]) begin
            string name = map_rw_names[i];
            map_write(16'(host.sreg(s, name)), 0, 4'hf, RESP_OKAY, name);
        end

    // command registers by lane
    irq_lanes(1 % streams, 9 % streams);
    host.pop_all(1 % streams);
    host.pop_all(9 % streams);
    cmd_lanes(3 % streams);
    command_registers(5 % streams);
    misaligned_pushes(2 % streams);

    // SLVERR cases that need stream state
    pending_commit(4 % streams);
    abort_window(0);
    ring_pointer(0);

    for (int s = 0; s < streams; s++) host.wait_idle(s);
    check(mem.read_bursts == 1, $sformatf("%0d read bursts, expected only the held source read",
                                          mem.read_bursts));
    code_two_frames(0);
endtask

// ENABLE UNDER BYTE STROBES
// ENABLE is a storage register, so a write without the strobe of lane 0
// must leave it set.
task automatic test_reg_map_enable_strobe();
    bit [3:0] lanes[$] = '{4'b0010, 4'b0100, 4'b1000, 4'b1110, 4'b0000};
    int streams = BuildStreams;
    int unsigned value;

    for (int s = 0; s < streams; s += (streams > 1 ? streams - 1 : 1)) begin
        bit [15:0] addr = 16'(host.sreg(s, "GV_S_ENABLE"));
        foreach (lanes[i]) begin
            bit [3:0] strb = lanes[i];
            map_write(addr, 32'h1, 4'hf, RESP_OKAY, "ENABLE");
            map_write(addr, 32'h0, strb, RESP_OKAY, "ENABLE without lane 0");
            map_read(addr, value, RESP_OKAY, "ENABLE");
            check(value == 1, $sformatf("stream %0d: ENABLE %h after a write of 0 with strobes %b", s,
                                        value, strb));
            host.sread(s, "GV_S_STATUS", value);
            check(gv_regs_state(value) == reg_const("GV_STATE_RUNNING"),
                  $sformatf("stream %0d: STATUS %h after a write of 0 to ENABLE with strobes %b", s,
                            value, strb));
        end
        map_write(addr, 32'h0, 4'hf, RESP_OKAY, "ENABLE");
    end
    code_two_frames(0);
endtask

// HANDSHAKE TESTS

// Block reset of width cycles with the register bus held by the caller. It
// returns right after the edge at which rst_n is driven high, so a raw
// access started then with a delay of d is presented in cycle d + 1.
task automatic map_block_reset(int width);
    host.epoch++;
    @(posedge clk);
    rst_n <= 0;
    repeat (width) @(posedge clk);
    board.reset_all();
    rst_n <= 1;
endtask

// Idle latencies. With the engine idle, RVALID rises in the sixth cycle
// after the AR handshake and BVALID in the ninth after the later of the AW
// and W handshakes.
task automatic idle_latency(string when);
    bit [15:0] id_addr = 16'(reg_const("GV_REG_ID"));
    bit [15:0] skip_addr = 16'(host.sreg(6 % BuildStreams, "GV_S_CFG_SKIP"));
    bit [31:0] data;
    bit [1:0] resp;
    int ar_at;
    int r_at;
    int aw_at;
    int w_at;
    int b_at;

    master.bus.get();
    for (int i = 0; i < 4; i++) begin
        raw_read(id_addr, i, 0, data, resp, ar_at, r_at);
        check(resp == RESP_OKAY && data == reg_const("GV_ID_VALUE"),
              $sformatf("%s: ID read %h resp %0d", when, data, resp));
        check(r_at - ar_at == 6, $sformatf("%s: RVALID %0d cycles after the AR handshake, expected 6",
                                           when, r_at - ar_at));
        raw_write(skip_addr, 32'h0000_0a00 + i, 4'hf, i, 3 - i, 0, resp, aw_at, w_at, b_at);
        check(resp == RESP_OKAY, $sformatf("%s: CFG_SKIP write answered %0d", when, resp));
        check(b_at - (aw_at > w_at ? aw_at : w_at) == 9,
              $sformatf("%s: BVALID %0d cycles after the later of AW (%0d) and W (%0d), expected 9",
                        when, b_at - (aw_at > w_at ? aw_at : w_at), aw_at, w_at));
    end
    master.bus.put();
endtask

// AW AND W APART
// One channel of a write is presented up to 400 cycles before the other.
// Reads of ID go on meanwhile and must keep to the read bound. The write
// must take effect once, with its own data.
task automatic split_write(int aw_delay, int w_delay, int unsigned value);
    bit [15:0] addr = 16'(host.sreg(6 % BuildStreams, "GV_S_CFG_IDR_PERIOD"));
    bit [15:0] id_addr = 16'(reg_const("GV_REG_ID"));
    bit [1:0] resp;
    int aw_at;
    int w_at;
    int b_at;
    int reads = 0;
    int worst = 0;
    int span = aw_delay > w_delay ? aw_delay : w_delay;

    master.bus.get();
    fork
        raw_write(addr, value, 4'hf, aw_delay, w_delay, 0, resp, aw_at, w_at, b_at);
        begin
            int elapsed = 0;
            while (elapsed + 40 < span) begin
                bit [31:0] id;
                bit [1:0] id_resp;
                int ar_at;
                int r_at;
                raw_read(id_addr, 0, 0, id, id_resp, ar_at, r_at);
                check(id_resp == RESP_OKAY && id == reg_const("GV_ID_VALUE"),
                      $sformatf("ID read beside a split write: %h resp %0d", id, id_resp));
                if (r_at > worst) worst = r_at;
                elapsed += r_at;
                reads++;
            end
        end
    join
    @(negedge clk);
    check(resp == RESP_OKAY, $sformatf("write with AW after %0d and W after %0d answered %0d",
                                       aw_delay, w_delay, resp));
    check(b_at - (aw_at > w_at ? aw_at : w_at) <= RegWriteLatencyMax,
          $sformatf("write answered %0d cycles after its later handshake", b_at - (aw_at > w_at ? aw_at : w_at)));
    check(worst <= RegReadLatencyMax, $sformatf("read beside a split write took %0d cycles", worst));
    master.bus.put();
    map_expect(addr, 32'hffff, value, $sformatf("CFG_IDR_PERIOD after AW at %0d and W at %0d",
                                               aw_delay, w_delay));
    $display("reg_map_handshake: AW presented after %0d, W after %0d: AW taken at %0d, W at %0d, B at %0d, %0d reads beside it",
             aw_delay, w_delay, aw_at, w_at, b_at, reads);
endtask

// A WRITE RESPONSE HELD BY THE HOST
// BREADY stays low for hold cycles once BVALID is up. Meanwhile three more
// writes to the same register are presented, each as soon as the one before
// it is taken, and the register is read. The held response must not change,
// every write taken must be answered once and in order, no response may come
// for a write not taken, and the register must end with the last value. The
// read must give one of the values written. Returns how many of the later
// writes the slave took while the first response was held.
task automatic held_write_response(bit [15:0] addr, int unsigned mask, int hold,
                                   bit [1:0] expect_resp, output int taken_in_hold);
    int unsigned values[4];
    int waited = 0;
    int b_first = -1;
    int current = 0;
    int taken = 0;
    int answered = 0;
    bit aw_done = 0;
    bit w_done = 0;
    bit [1:0] held;
    bit [31:0] data;
    bit [1:0] resp;
    int ar_at;
    int r_at;

    foreach (values[k]) values[k] = (32'h1357_9bdf * (k + 3)) & mask;
    taken_in_hold = 0;
    master.bus.get();
    axil.awaddr <= addr;
    axil.wdata <= values[0];
    axil.wstrb <= 4'hf;
    axil.awvalid <= 1;
    axil.wvalid <= 1;
    axil.bready <= 0;
    fork
        begin
            forever begin
                @(posedge clk);
                waited++;
                if (axil.bvalid) begin
                    if (answered >= taken)
                        check(0, $sformatf("write response %0d with %0d writes taken", answered + 1,
                                           taken));
                    if (answered == 0 && b_first < 0) begin
                        b_first = waited;
                        held = axil.bresp;
                    end else if (answered == 0 && axil.bresp != held)
                        check(0, "held write response changed");
                end else if (b_first >= 0 && answered == 0)
                    check(0, "held write response dropped before BREADY");
                if (axil.awvalid && axil.awready) aw_done = 1;
                if (axil.wvalid && axil.wready) w_done = 1;
                if (aw_done && w_done && taken == current) begin
                    taken++;
                    if (current > 0 && answered == 0) taken_in_hold++;
                end
                if (axil.bvalid && axil.bready) begin
                    if (axil.bresp != expect_resp)
                        check(0, $sformatf("write %0d of %h answered %0d, expected %0d", answered,
                                           addr, axil.bresp, expect_resp));
                    answered++;
                end
                if (answered == 4) break;
                if (waited > 4000 + hold) begin
                    check(0, $sformatf("held write response: %0d writes taken, %0d answered", taken,
                                       answered));
                    break;
                end
                if (taken > current && current < 3 && b_first >= 0) begin
                    current++;
                    aw_done = 0;
                    w_done = 0;
                    axil.wdata <= values[current];
                    axil.awvalid <= 1;
                    axil.wvalid <= 1;
                end else begin
                    axil.awvalid <= !aw_done;
                    axil.wvalid <= !w_done;
                end
                axil.bready <= b_first >= 0 && (waited - b_first >= hold || answered >= 1);
            end
            axil.awvalid <= 0;
            axil.wvalid <= 0;
            axil.bready <= 0;
        end
        begin
            while (b_first < 0 && waited < 4000) @(negedge clk);
            repeat (10) @(posedge clk);
            raw_read(addr, 0, 0, data, resp, ar_at, r_at);
        end
    join
    @(negedge clk);
    master.bus.put();
    if (expect_resp == RESP_OKAY) begin
        bit known = 0;
        foreach (values[k]) if ((data & mask) == values[k]) known = 1;
        check(resp == RESP_OKAY && known,
              $sformatf("read of %h with a write response held gives %h resp %0d", addr, data, resp));
        map_expect(addr, mask, values[3], "register after four writes, the first response held");
    end else
        check(resp == RESP_SLVERR && data == 0,
              $sformatf("read of unmapped %h with a write response held: %h resp %0d", addr, data, resp));
    $display("reg_map_handshake: write response to %h held %0d cycles, %0d later writes taken meanwhile",
             addr, hold, taken_in_hold);
endtask

// READ DATA HELD BY THE HOST
// RREADY stays low for hold cycles once RVALID is up. Meanwhile the register
// is written, and once that write is answered three more reads of it are
// presented, each as soon as the one before it is taken. The held data must
// not change and must be the old value, every read taken must be answered
// once and in order with the new value, and no data may come for a read not
// taken. Returns how many of the later reads the slave took while the first
// data was held.
task automatic held_read_data(bit [15:0] addr, int unsigned mask, int hold, output int taken_in_hold);
    int unsigned old_value;
    int unsigned new_value;
    int waited = 0;
    int r_first = -1;
    int current = 0;
    int taken = 0;
    int answered = 0;
    bit ar_done = 0;
    bit write_done = 0;
    bit [31:0] first_data;
    int aw_at;
    int w_at;
    int b_at;

    map_read(addr, first_data, RESP_OKAY, "register before a held read");
    old_value = first_data & mask;
    new_value = ~old_value & mask;
    taken_in_hold = 0;
    master.bus.get();
    axil.araddr <= addr;
    axil.arvalid <= 1;
    axil.rready <= 0;
    fork
        begin
            forever begin
                @(posedge clk);
                waited++;
                if (axil.rvalid) begin
                    if (answered >= taken)
                        check(0, $sformatf("read data %0d with %0d reads taken", answered + 1, taken));
                    if (answered == 0 && r_first < 0) begin
                        r_first = waited;
                        first_data = axil.rdata;
                    end else if (answered == 0 && axil.rdata != first_data)
                        check(0, "held read data changed");
                end else if (r_first >= 0 && answered == 0)
                    check(0, "held read data dropped before RREADY");
                if (axil.arvalid && axil.arready) begin
                    ar_done = 1;
                    taken++;
                    if (current > 0 && answered == 0) taken_in_hold++;
                end
                if (axil.rvalid && axil.rready) begin
                    if (answered > 0)
                        check(axil.rresp == RESP_OKAY && (axil.rdata & mask) == new_value,
                              $sformatf("read %0d of %h, presented after the write response, gives %h resp %0d, expected %h",
                                        answered, addr, axil.rdata, axil.rresp, new_value));
                    answered++;
                end
                if (answered == 4) break;
                if (waited > 4000 + hold) begin
                    check(0, $sformatf("held read data: %0d reads taken, %0d answered", taken,
                                       answered));
                    break;
                end
                if (ar_done && current < 3 && write_done) begin
                    current++;
                    ar_done = 0;
                    axil.arvalid <= 1;
                end else axil.arvalid <= !ar_done;
                axil.rready <= r_first >= 0 && (waited - r_first >= hold || answered >= 1);
            end
            axil.arvalid <= 0;
            axil.rready <= 0;
        end
        begin
            bit [1:0] write_resp;
            while (r_first < 0 && waited < 4000) @(negedge clk);
            raw_write(addr, new_value, 4'hf, 0, 0, 0, write_resp, aw_at, w_at, b_at);
            check(write_resp == RESP_OKAY, $sformatf("write beside a held read answered %0d",
                                                     write_resp));
            @(negedge clk);
            write_done = 1;
        end
    join
    @(negedge clk);
    master.bus.put();
    check((first_data & mask) == old_value,
          $sformatf("held read of %h gives %h, expected %h", addr, first_data, old_value));
    $display("reg_map_handshake: read data of %h held %0d cycles, %0d later reads taken meanwhile",
             addr, hold, taken_in_hold);
endtask

// A READ AND A WRITE OF ONE REGISTER TOGETHER
// The read is presented offset cycles after the write (before it when
// negative). It must return the old or the new value, the old one when its
// data came before the write was taken, and the new one when it was
// presented after the write response.
task automatic read_meets_write(bit [15:0] addr, int unsigned mask, int offset,
                                inout int old_seen, inout int new_seen);
    int unsigned old_value = 32'(gv_rng::next()) & mask;
    int unsigned new_value = (old_value ^ 32'hffff_ffff) & mask;
    bit [31:0] data;
    bit [1:0] read_resp;
    bit [1:0] write_resp;
    int ar_at;
    int r_at;
    int aw_at;
    int w_at;
    int b_at;
    int accepted;

    map_write(addr, old_value, 4'hf, RESP_OKAY, "old value");
    master.bus.get();
    fork
        raw_write(addr, new_value, 4'hf, offset < 0 ? -offset : 0, offset < 0 ? -offset : 0, 0,
                  write_resp, aw_at, w_at, b_at);
        raw_read(addr, offset > 0 ? offset : 0, 0, data, read_resp, ar_at, r_at);
    join
    @(negedge clk);
    master.bus.put();
    accepted = aw_at > w_at ? aw_at : w_at;
    check(write_resp == RESP_OKAY && read_resp == RESP_OKAY,
          $sformatf("read and write of %h at offset %0d answered %0d and %0d", addr, offset,
                    read_resp, write_resp));
    if ((data & mask) == old_value) old_seen++;
    else if ((data & mask) == new_value) new_seen++;
    else check(0, $sformatf("read of %h at offset %0d gives %h, neither %h nor %h", addr, offset,
                            data, old_value, new_value));
    if (r_at < accepted)
        check((data & mask) == old_value,
              $sformatf("read of %h answered at edge %0d, before the write was taken at %0d, gives %h",
                        addr, r_at, accepted, data));
    if (offset >= b_at)
        check((data & mask) == new_value,
              $sformatf("read of %h presented after the write response gives %h", addr, data));
    map_expect(addr, mask, new_value, "register after a read and a write together");
endtask

// A CPL_HEAD READ AGAINST A POP
// The read must give the head before the pop or the one after it.
task automatic head_meets_pop(int stream, int offset, inout int before_seen, inout int after_seen);
    gv_record record;
    int unsigned head;
    int unsigned next_head;
    gv_stream_state s = board.state(stream);
    bit [31:0] data;
    bit [1:0] read_resp;
    bit [1:0] write_resp;
    int ar_at;
    int r_at;
    int aw_at;
    int w_at;
    int b_at;

    read_record(stream, record, head);
    board.completed(stream, record);
    next_head = s.pending.size() > 0 ?
                (32'(s.pending[0].tag) | (reg_const("GV_ST_CONFIG_ERROR") << 16) |
                 reg_const("GV_CPL_VALID") | (32'(s.pending[0].gen & 255) << 24)) : 0;
    master.bus.get();
    fork
        raw_write(16'(host.sreg(stream, "GV_S_CPL_POP")), 1, 4'hf, offset < 0 ? -offset : 0,
                  offset < 0 ? -offset : 0, 0, write_resp, aw_at, w_at, b_at);
        raw_read(16'(host.sreg(stream, "GV_S_CPL_HEAD")), offset > 0 ? offset : 0, 0, data,
                 read_resp, ar_at, r_at);
    join
    @(negedge clk);
    master.bus.put();
    check(write_resp == RESP_OKAY && read_resp == RESP_OKAY,
          $sformatf("pop and CPL_HEAD read at offset %0d answered %0d and %0d", offset, write_resp,
                    read_resp));
    // with no record left only VALID is given
    if (data == head) before_seen++;
    else if (s.pending.size() > 0 ? data == next_head : (data & reg_const("GV_CPL_VALID")) == 0)
        after_seen++;
    else check(0, $sformatf("CPL_HEAD read against a pop at offset %0d gives %h, neither %h nor %h",
                            offset, data, head, next_head));
endtask

// PROTECTION BITS
// AWPROT and ARPROT are ignored, so every value gives the same answers.
task automatic prot_ignored();
    bit [15:0] skip_addr = 16'(host.sreg(5 % BuildStreams, "GV_S_CFG_SKIP"));
    bit [15:0] id_addr = 16'(reg_const("GV_REG_ID"));
    bit [31:0] data;

    for (int prot = 1; prot < 8; prot++) begin
        axil.awprot <= 3'(prot);
        axil.arprot <= 3'(7 - prot);
        map_write(skip_addr, 32'h0000_3300 + prot, 4'hf, RESP_OKAY, "CFG_SKIP with AWPROT set");
        map_expect(skip_addr, 32'hffff, 32'h0000_3300 + prot, "CFG_SKIP with ARPROT set");
        map_read(id_addr, data, RESP_OKAY, "ID with ARPROT set");
        check(data == reg_const("GV_ID_VALUE"), $sformatf("ID %h with ARPROT %0d", data, 7 - prot));
        map_write(16'h2044, 32'h1, 4'hf, RESP_SLVERR, "unmapped with AWPROT set");
        map_read(16'h2044, data, RESP_SLVERR, "unmapped with ARPROT set");
    end
    axil.awprot <= 0;
    axil.arprot <= 0;
endtask

// ACCESSES AS THE PORTS OPEN
// Each case resets the block and presents a write and a read at given
// cycles, counted from 1 at the first edge that samples rst_n high. No
// handshake may come before cycle 5, and each access must then be carried
// out as in any later cycle.
task automatic open_case(int width, int aw_cycle, int w_cycle, int ar_cycle, int r_hold,
                         int unsigned value);
    bit [15:0] enable_addr = 16'(reg_const("GV_REG_IRQ_ENABLE"));
    bit [15:0] id_addr = 16'(reg_const("GV_REG_ID"));
    bit [31:0] data;
    bit [1:0] read_resp;
    bit [1:0] write_resp;
    int ar_at;
    int r_at;
    int aw_at;
    int w_at;
    int b_at;
    int later;

    master.bus.get();
    map_block_reset(width);
    fork
        raw_write(enable_addr, value, 4'hf, aw_cycle - 1, w_cycle - 1, 0, write_resp, aw_at, w_at, b_at);
        raw_read(id_addr, ar_cycle - 1, r_hold, data, read_resp, ar_at, r_at);
    join
    @(negedge clk);
    master.bus.put();
    later = aw_at > w_at ? aw_at : w_at;
    check(aw_at >= ResetOpenCycles && w_at >= ResetOpenCycles && ar_at >= ResetOpenCycles,
          $sformatf("pulse %0d: AW taken in cycle %0d, W in %0d, AR in %0d, before cycle %0d", width,
                    aw_at, w_at, ar_at, ResetOpenCycles));
    check(write_resp == RESP_OKAY && b_at - later <= RegWriteLatencyMax,
          $sformatf("pulse %0d: IRQ_ENABLE write answered %0d in cycle %0d", width, write_resp, b_at));
    check(read_resp == RESP_OKAY && data == reg_const("GV_ID_VALUE") &&
          r_at - ar_at <= RegReadLatencyMax,
          $sformatf("pulse %0d: ID read gives %h resp %0d in cycle %0d", width, data, read_resp, r_at));
    map_expect(enable_addr, 32'hffff_ffff, value & irq_bits(),
               $sformatf("IRQ_ENABLE written as the ports opened after a %0d-cycle pulse", width));
    $display("reg_map_handshake: pulse %0d, AW in cycle %0d taken %0d, W in %0d taken %0d, B %0d, AR in %0d taken %0d, R %0d",
             width, aw_cycle, aw_at, w_cycle, w_at, b_at, ar_cycle, ar_at, r_at);
endtask

// Accesses taken while an earlier response of the same kind is held, over
// holds of 50 and 450 cycles
task automatic held_responses(output int taken_writes, output int taken_reads);
    bit [15:0] skip_addr = 16'(host.sreg(5 % BuildStreams, "GV_S_CFG_SKIP"));
    bit [15:0] enable_addr = 16'(reg_const("GV_REG_IRQ_ENABLE"));
    int taken;

    taken_writes = 0;
    taken_reads = 0;
    for (int hold = 50; hold <= 450; hold += 400) begin
        held_write_response(skip_addr, 32'hffff, hold, RESP_OKAY, taken);
        taken_writes += taken;
        held_write_response(enable_addr, irq_bits(), hold, RESP_OKAY, taken);
        taken_writes += taken;
        held_write_response(16'h2044, 32'hffff_ffff, hold, RESP_SLVERR, taken);
        taken_writes += taken;
        held_read_data(skip_addr, 32'hffff, hold, taken);
        taken_reads += taken;
        held_read_data(enable_addr, irq_bits(), hold, taken);
        taken_reads += taken;
    end
endtask

// ONE WRITE AND ONE READ AT A TIME
// The slave takes no write while the response of an earlier one is held,
// and no read while earlier data is held.
task automatic test_reg_map_one_at_a_time();
    int taken_writes;
    int taken_reads;
    held_responses(taken_writes, taken_reads);
    check(taken_writes == 0,
          $sformatf("%0d writes taken while an earlier write response was held", taken_writes));
    check(taken_reads == 0,
          $sformatf("%0d reads taken while earlier read data was held", taken_reads));
    code_two_frames(0);
endtask

task automatic test_reg_map_handshake();
    int taken_writes;
    int taken_reads;
    int old_seen = 0;
    int new_seen = 0;
    int before_seen = 0;
    int after_seen = 0;
    int split[8][2] = '{'{0, 1}, '{0, 5}, '{0, 60}, '{0, 400}, '{1, 0}, '{7, 0}, '{60, 0}, '{400, 0}};
    bit [15:0] skip_addr = 16'(host.sreg(5 % BuildStreams, "GV_S_CFG_SKIP"));
    bit [15:0] enable_addr = 16'(reg_const("GV_REG_IRQ_ENABLE"));
    int stream = 7 % BuildStreams;

    for (int s = 1; s < 16; s++) begin
        host.clip_path[s] = host.clip_path[0];
        host.clip_width[s] = host.clip_width[0];
        host.clip_height[s] = host.clip_height[0];
        host.clip_frames[s] = host.clip_frames[0];
    end

    idle_latency("after power-on");
    prot_ignored();

    // address and data apart
    for (int i = 0; i < 8; i++) begin
        int aw_delay = split[i][0];
        int w_delay = split[i][1];
        split_write(aw_delay, w_delay, 32'h0000_1000 + i);
    end

    // responses held by the host
    held_responses(taken_writes, taken_reads);
    $display("reg_map_handshake: %0d writes and %0d reads taken while an earlier response was held",
             taken_writes, taken_reads);

    // a read and a write of one register together
    for (int offset = -10; offset <= 14; offset++) begin
        read_meets_write(skip_addr, 32'hffff, offset, old_seen, new_seen);
        read_meets_write(enable_addr, irq_bits(), offset, old_seen, new_seen);
    end
    $display("reg_map_handshake: a read against a write of the same register saw the old value %0d times, the new one %0d times",
             old_seen, new_seen);

    // CPL_HEAD against a pop, over three rounds of four rejected jobs
    host.enable(stream);
    for (int round = 0; round < 3; round++) begin
        for (int j = 0; j < 4; j++) begin
            stage_rejected_job(stream);
            host.swrite(stream, "GV_S_JOB_PUSH", 1);
            expect_rejected_job(stream);
        end
        wait_records(stream, 4);
        for (int j = 0; j < 4; j++) head_meets_pop(stream, j + round * 4 - 5, before_seen, after_seen);
    end
    host.enable(stream, 0);
    $display("reg_map_handshake: CPL_HEAD against a pop saw the head before it %0d times, after it %0d times",
             before_seen, after_seen);

    // the first cycles after a reset
    open_case(1, 5, 5, 5, 0, 32'h0000_0001);
    open_case(3, 5, 5, 5, 30, 32'h0001_0000);
    open_case(1, 1, 9, 4, 0, 32'h0000_0002);
    open_case(3, 5, 40, 6, 0, 32'h0002_0000);
    open_case(2, 3, 1, 1, 200, 32'h0000_0004);
    idle_latency("after the last reset");
    code_two_frames(0);
endtask
