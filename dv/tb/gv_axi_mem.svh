typedef enum int {
    REGION_SOURCE,
    REGION_RECON,
    REGION_RING,
    REGION_OTHER
} gv_region_kind_e;

class gv_region;
    string           name;
    gv_region_kind_e kind;
    bit [39:0]       base;
    longint unsigned size;
    int              stream;
    bit              active = 1;
    bit              readable;
    bit              writable;

    // plane geometry, checked byte by byte on reads
    bit              plane_check;
    int              row_bytes;
    int              rows;
    int              stride;
    int              max_column_read = -1;
    int              max_row_read = -1;
    int              outside_reads;

    // ring: bytes from ring_rd up to ring_wr hold frames the host has not read
    bit              ring_guard;
    int              ring_rd;
    int              ring_wr;
    int              guard_hits;

    longint unsigned bytes_read;
    longint unsigned bytes_written;

    // source planes: one bit per visible byte, set by every read that covers it
    bit              visible_read[];
    longint unsigned visible_bytes_read;

    function new(string name, gv_region_kind_e kind, bit [39:0] base, longint unsigned size,
                 int stream);
        this.name = name;
        this.kind = kind;
        this.base = base;
        this.size = size;
        this.stream = stream;
        readable = (kind != REGION_RING);
        writable = (kind != REGION_SOURCE);
    endfunction

    function bit contains(bit [39:0] first, bit [39:0] last);
        return first >= base && last < base + size;
    endfunction

    // Bytes from the row width up to the next multiple of 16 may be read as
    // part of the last beat.
    function int column_bound();
        return (row_bytes + 15) / 16 * 16;
    endfunction

    function void mark_read(int row, int column);
        longint index;
        if (visible_read.size() == 0 || row >= rows || column >= row_bytes) return;
        index = longint'(row) * row_bytes + column;
        if (!visible_read[index]) begin
            visible_read[index] = 1;
            visible_bytes_read++;
        end
    endfunction

    // first visible byte that no read covered, as row * row_bytes + column, or -1
    function longint first_unread();
        if (visible_bytes_read == longint'(row_bytes) * rows) return -1;
        foreach (visible_read[i])
            if (!visible_read[i]) return i;
        return -1;
    endfunction
endclass

// An EXOKAY range still reads and writes the memory.
class gv_error_range;
    bit [39:0] base;
    longint unsigned size;
    bit [1:0]  resp;
    bit        on_read;
    bit        on_write;
    int        remaining;    // -1 = no limit
    int        id = -1;      // -1 = any ID
endclass

// Order in which the memory takes a write address and its data. FREE sets
// AWREADY and WREADY apart from each other, WITH_DATA takes an address only
// together with its first beat, DATA_FIRST takes every beat of a burst
// before its address, and MIX draws one of the three for each address.
typedef enum int {
    WRITE_ORDER_FREE,
    WRITE_ORDER_WITH_DATA,
    WRITE_ORDER_DATA_FIRST,
    WRITE_ORDER_MIX
} gv_write_order_e;

class gv_mem_profile;
    string name;
    int read_latency_min;
    int read_latency_max;
    int write_latency_min;
    int write_latency_max;
    int ar_stall_percent;
    int aw_stall_percent;
    int w_stall_percent;
    int r_gap_percent;
    int b_gap_percent;
    bit interleave;
    gv_write_order_e write_order = WRITE_ORDER_FREE;

    static function gv_mem_profile make(string name);
        gv_mem_profile p = new();
        p.name = name;
        case (name)
            "aw_with_w", "w_before_aw", "write_order_mix": begin
                p = make("throughput");
                p.name = name;
                case (name)
                    "aw_with_w":   p.write_order = WRITE_ORDER_WITH_DATA;
                    "w_before_aw": p.write_order = WRITE_ORDER_DATA_FIRST;
                    default:       p.write_order = WRITE_ORDER_MIX;
                endcase
            end
            "harsh": begin
                p.read_latency_min = 60;
                p.read_latency_max = 400;
                p.write_latency_min = 10;
                p.write_latency_max = 200;
                p.ar_stall_percent = 40;
                p.aw_stall_percent = 40;
                p.w_stall_percent = 40;
                p.r_gap_percent = 30;
                p.b_gap_percent = 30;
                p.interleave = 1;
            end
            default: begin
                // the throughput profile of the specification
                p.name = "throughput";
                p.read_latency_min = 20;
                p.read_latency_max = 120;
                p.write_latency_min = 5;
                p.write_latency_max = 60;
                p.ar_stall_percent = 10;
                p.aw_stall_percent = 10;
                p.w_stall_percent = 10;
                p.interleave = 1;
            end
        endcase
        return p;
    endfunction
endclass

class gv_read_burst;
    bit [3:0]  id;
    bit [39:0] addr;
    int        len;
    int        beat;
    longint    due;
    bit [1:0]  resp;
    int        stream = -1;    // stream of the buffer it reads
endclass

class gv_write_burst;
    bit [3:0]  id;
    bit [39:0] addr;
    int        len;
    int        beat;
    bit [1:0]  resp;
    bit        bad_last;
    bit        guard_hit;
    int        stream = -1;
endclass

class gv_write_beat;
    bit [127:0] data;
    bit [15:0]  strb;
    bit         last;
endclass

class gv_write_response;
    bit [3:0]  id;
    bit [39:0] addr;
    bit [1:0]  resp;
    longint    due;
    int        stream = -1;
    bit        held;           // kept back until a test clears it
endclass

class gv_axi_mem;
    localparam int MAX_READS = 16;

    virtual gv_axi_if vif;
    gv_mem_profile    profile;

    bit [7:0]         bytes[bit [39:0]];
    gv_region         regions[$];
    gv_error_range    error_ranges[$];

    gv_read_burst     reads[$];
    gv_write_burst    writes[$];
    gv_write_beat     beats[$];
    gv_write_response responses[$];
    gv_read_burst     current_read;
    gv_write_response offered_response;

    longint cycle;
    int     errors;
    int     outstanding_reads;
    int     max_outstanding_reads;
    int     read_bursts;
    int     write_bursts;
    int     error_responses;
    int     interleave_switches;
    int     accesses_since_reset;
    int     reset_reads;         // reads outstanding when the last reset came
    int     reset_writes;        // writes and write responses outstanding then
    int     reset_write_data;    // writes among them still owed data beats
    bit     uninit_is_error = 1;
    bit     check_read_shape = 1;  // 64-byte start, length set by the plane's right edge
    bit     check_roles = 1;       // each ID reaches only its own kind of buffer

    // The encoder ends a reconstruction row that is not a multiple of 64 bytes
    // with a beat that has no strobe set. Such a beat passes unless this is
    // set, so that the rest of the suite still checks partial strobes.
    bit     strict_recon_strobes;
    int     max_error_messages = 20;

    // stability of an address or beat held without ready
    bit         ar_held;
    bit [62:0]  ar_payload;
    bit         aw_held;
    bit [62:0]  aw_payload;
    bit         w_held;
    bit [144:0] w_payload;

    // WRITE ORDER
    // next_order binds the next address the memory takes. Every burst taken
    // is counted by the order in which its address and data arrived.
    gv_write_order_e next_order = WRITE_ORDER_FREE;
    bit         next_order_drawn;
    bit         pair_offered;             // AWREADY raised only with the first beat
    int         address_first_bursts;
    int         with_data_bursts;
    int         data_first_bursts;
    int         aw_wait_cycles;           // AWVALID without AWREADY, cycles in a row
    int         w_idle_cycles;            // WVALID low, cycles in a row

    // READY HOLDS
    // A test sets a hold to keep that ready low from the next edge until it
    // clears the hold. WREADY is held only while the burst at the head has
    // taken hold_wready_beat beats or more and owes more, so the master is
    // left in the middle of a burst.
    bit         hold_arready;
    bit         hold_awready;
    int         hold_wready_beat;    // 0: no hold

    // RESPONSE HOLDS BY STREAM
    // A test can keep back the error responses of one stream's buffers, or
    // every response of them, so that it places the error response against a
    // register write of its own. Write responses created while the stream is
    // in hold_writes are marked held and wait until the test clears the mark.
    // A held response also holds back the later ones of its ID, as AXI
    // ordering requires.
    bit         hold_errors[int];
    bit         hold_all[int];
    bit         hold_writes[int];

    covergroup cg_read with function sample(int len, int id, int outstanding);
        cp_len: coverpoint len {
            bins single = {0};
            bins four   = {3};
            bins others = default;
        }
        cp_id: coverpoint id {
            bins source    = {0};
            bins reference = {1};
        }
        cp_outstanding: coverpoint outstanding {
            bins low  = {[1:4]};
            bins mid  = {[5:12]};
            bins high = {[13:15]};
            bins full = {16};
        }
        x_id_outstanding: cross cp_id, cp_outstanding;
    endgroup

    covergroup cg_write with function sample(int len, int id, bit partial);
        cp_len: coverpoint len {
            bins single = {0};
            bins four   = {3};
            bins others = default;
        }
        cp_id: coverpoint id {
            bins recon  = {2};
            bins bitstream = {3};
        }
        cp_partial: coverpoint partial;
        x_id_partial: cross cp_id, cp_partial;
    endgroup

    covergroup cg_event with function sample(int kind);
        cp_kind: coverpoint kind {
            bins interleave   = {0};
            bins read_error   = {1};
            bins write_error  = {2};
            bins near_4k      = {3};
            bins reset_busy   = {4};
        }
    endgroup

    function new(virtual gv_axi_if vif, gv_mem_profile profile);
        this.vif = vif;
        this.profile = profile;
        cg_read = new();
        cg_write = new();
        cg_event = new();
    endfunction

    // FAULT REPORTING
    // With quiet set, faults are only counted. The self-test uses it to show
    // that each check fires.
    bit    quiet;
    string quiet_faults[$];

    function void fault(string text);
        errors++;
        if (quiet) begin
            quiet_faults.push_back(text);
            $display("axi_mem @%0d: expected fault: %s", cycle, text);
        end
        else if (errors <= max_error_messages) $error("axi_mem @%0d: %s", cycle, text);
    endfunction

    // REGIONS
    function gv_region add_region(string name, gv_region_kind_e kind, bit [39:0] base,
                                  longint unsigned size, int stream);
        gv_region region = new(name, kind, base, size, stream);
        regions.push_back(region);
        return region;
    endfunction

    function void add_plane(gv_region region, int row_bytes, int rows, int stride);
        region.plane_check = 1;
        region.row_bytes = row_bytes;
        region.rows = rows;
        region.stride = stride;
        if (region.kind == REGION_SOURCE) region.visible_read = new[row_bytes * rows];
    endfunction

    function gv_region find_region(bit [39:0] first, bit [39:0] last);
        foreach (regions[i])
            if (regions[i].contains(first, last)) return regions[i];
        return null;
    endfunction

    function void add_error(bit [39:0] base, longint unsigned size, bit [1:0] resp, bit on_read,
                            bit on_write, int count, int id = -1);
        void'(plant_error(base, size, resp, on_read, on_write, count, id));
    endfunction

    function gv_error_range plant_error(bit [39:0] base, longint unsigned size, bit [1:0] resp,
                                        bit on_read, bit on_write, int count, int id = -1);
        gv_error_range range = new();
        range.base = base;
        range.size = size;
        range.resp = resp;
        range.on_read = on_read;
        range.on_write = on_write;
        range.remaining = count;
        range.id = id;
        error_ranges.push_back(range);
        return range;
    endfunction

    function int stream_of(bit [39:0] addr);
        gv_region region = find_region(addr, addr);
        return (region == null) ? -1 : region.stream;
    endfunction

    function bit held_back(int stream, bit [1:0] resp);
        if (stream < 0) return 0;
        if (hold_all.exists(stream) && hold_all[stream]) return 1;
        return resp[1] && hold_errors.exists(stream) && hold_errors[stream];
    endfunction

    // Reads and writes of a stream's buffers still outstanding in the model
    function int outstanding_of(int stream);
        int count = 0;
        foreach (reads[i]) if (reads[i].stream == stream) count++;
        foreach (writes[i]) if (writes[i].stream == stream) count++;
        foreach (responses[i]) if (responses[i].stream == stream) count++;
        return count;
    endfunction

    function bit [1:0] injected(bit [39:0] first, bit [39:0] last, bit is_write, bit [3:0] id);
        foreach (error_ranges[i]) begin
            gv_error_range range = error_ranges[i];
            if (range.remaining == 0) continue;
            if (is_write ? !range.on_write : !range.on_read) continue;
            if (range.id >= 0 && range.id != id) continue;
            if (last < range.base || first >= range.base + range.size) continue;
            if (range.remaining > 0) range.remaining--;
            if (range.resp[1]) begin
                error_responses++;
                cg_event.sample(is_write ? 2 : 1);
            end
            return range.resp;
        end
        return 2'b00;
    endfunction

    // BACKDOOR
    function void poke(bit [39:0] addr, bit [7:0] value);
        bytes[addr] = value;
    endfunction

    function bit [7:0] peek(bit [39:0] addr);
        if (bytes.exists(addr)) return bytes[addr];
        return 8'h00;
    endfunction

    function bit written(bit [39:0] addr);
        return bytes.exists(addr);
    endfunction

    // RULE CHECKS
    function void check_burst(string channel, bit [3:0] id, bit [39:0] addr, bit [7:0] len,
                              bit [2:0] size, bit [1:0] burst);
        bit [39:0] last = {addr[39:4], 4'h0} + 40'((int'(len) + 1) * 16) - 1;
        if (burst != 2'b01)
            fault($sformatf("%s id %0d addr %h: burst type %0d, expected INCR", channel, id, addr,
                            burst));
        if (size != 3'd4)
            fault($sformatf("%s id %0d addr %h: size %0d, expected 4", channel, id, addr, size));
        if (addr[39:12] != last[39:12])
            fault($sformatf("%s id %0d addr %h len %0d crosses a 4 KB boundary", channel, id, addr,
                            len));
        if (last[11:0] >= 12'hfc0 || addr[11:0] < 12'h040) cg_event.sample(3);
    endfunction

    // ID ROLES
    // ARID 0 reads source planes and ARID 1 references. AWID 2 writes
    // reconstructions with full strobes and AWID 3 writes the ring.
    function bit id_fits(bit is_write, bit [3:0] id, gv_region_kind_e kind);
        if (is_write) return (id == 2 && kind == REGION_RECON) || (id == 3 && kind == REGION_RING);
        return (id == 0 && kind == REGION_SOURCE) || (id == 1 && kind == REGION_RECON);
    endfunction

    function void check_write_range(bit [3:0] id, bit [39:0] addr, bit [7:0] len);
        bit [39:0] last = {addr[39:4], 4'h0} + 40'((int'(len) + 1) * 16) - 1;
        gv_region region = find_region(addr, last);
        if (region == null)
            fault($sformatf("AW id %0d %h..%h does not lie inside one buffer", id, addr, last));
        else if (check_roles && !id_fits(1, id, region.kind))
            fault($sformatf("AW id %0d addr %h reaches %s, a buffer of another ID", id, addr,
                            region.name));
    endfunction

    function void check_read_range(gv_read_burst burst);
        bit outside;
        bit [39:0] first = burst.addr;
        bit [39:0] last = {burst.addr[39:4], 4'h0} + 40'((burst.len + 1) * 16) - 1;
        gv_region region = find_region(first, last);
        if (region == null) begin
            fault($sformatf("read id %0d %h..%h outside every buffer", burst.id, first, last));
            return;
        end
        if (!region.active)
            fault($sformatf("read id %0d %h..%h of released buffer %s", burst.id, first, last,
                            region.name));
        if (!region.readable)
            fault($sformatf("read id %0d %h..%h of write-only buffer %s", burst.id, first, last,
                            region.name));
        else if (check_roles && !id_fits(0, burst.id, region.kind))
            fault($sformatf("AR id %0d addr %h reaches %s, a buffer of another ID", burst.id, first,
                            region.name));
        region.bytes_read += longint'(last - first + 1);

        // burst shape
        // A read starts on a 64-byte boundary and has four beats, fewer only
        // where the plane's row ends inside the block. There the burst ends with
        // the last beat that starts left of the row width.
        if (check_read_shape) begin
            int beats = 4;
            if (region.plane_check) begin
                int column = int'(longint'(first - region.base) % region.stride);
                int left = region.row_bytes - column;
                if (left > 0 && left < 64) beats = (left + 15) / 16;
            end
            if (first[5:0] != 6'd0 || burst.len + 1 != beats)
                fault($sformatf("AR id %0d addr %h len %0d in %s: expected %0d beats on a 64-byte address",
                                burst.id, first, burst.len, region.name, beats));
        end

        // plane bounds, byte by byte
        outside = 0;
        for (bit [39:0] a = first; a <= last; a++) begin
            if (region.plane_check) begin
                longint offset = longint'(a - region.base);
                int row = int'(offset / region.stride);
                int column = int'(offset % region.stride);
                if (row > region.max_row_read) region.max_row_read = row;
                if (column > region.max_column_read) region.max_column_read = column;
                region.mark_read(row, column);
                if (row >= region.rows || column >= region.column_bound()) begin
                    if (!outside)
                        fault($sformatf("read id %0d of %s row %0d byte %0d outside the %0d x %0d plane (columns below %0d)",
                                        burst.id, region.name, row, column, region.row_bytes,
                                        region.rows, region.column_bound()));
                    outside = 1;
                    region.outside_reads++;
                end
            end
            if (uninit_is_error && !bytes.exists(a)) begin
                fault($sformatf("read id %0d of %s at %h, never written", burst.id, region.name, a));
                break;
            end
        end
    endfunction

    function void write_byte(gv_write_burst burst, bit [39:0] a, bit [7:0] value);
        gv_region region = find_region(a, a);
        if (region == null) begin
            fault($sformatf("write id %0d at %h outside every buffer", burst.id, a));
            return;
        end
        if (!region.active) fault($sformatf("write id %0d at %h into released buffer %s", burst.id,
                                            a, region.name));
        if (!region.writable) begin
            fault($sformatf("write id %0d at %h into read-only buffer %s", burst.id, a, region.name));
            return;
        end
        if (region.ring_guard) begin
            int offset = int'(a - region.base);
            bit unread = (region.ring_rd <= region.ring_wr) ?
                         (offset >= region.ring_rd && offset < region.ring_wr) :
                         (offset >= region.ring_rd || offset < region.ring_wr);
            if (unread) begin
                if (!burst.guard_hit)
                    fault($sformatf("write id %0d into unread ring data of %s at offset %0d (rd %0d, wr %0d)",
                                    burst.id, region.name, offset, region.ring_rd, region.ring_wr));
                region.guard_hits++;
                burst.guard_hit = 1;
            end
        end
        region.bytes_written++;
        bytes[a] = value;
    endfunction

    // WRITE DATA
    function void take_beat(gv_write_burst burst, gv_write_beat beat);
        bit [39:0] beat_base = {burst.addr[39:4], 4'h0} + 40'(burst.beat * 16);
        bit        is_last = (burst.beat == burst.len);
        if (beat.last != is_last) begin
            fault($sformatf("write id %0d addr %h beat %0d of %0d: WLAST %0d", burst.id, burst.addr,
                            burst.beat, burst.len + 1, beat.last));
            burst.bad_last = 1;
        end
        if (check_roles && burst.id == 2 && beat.strb != 16'hffff &&
            (beat.strb != 16'h0000 || strict_recon_strobes))
            fault($sformatf("write id 2 addr %h beat %0d: WSTRB %h on a reconstruction", burst.addr,
                            burst.beat, beat.strb));
        for (int i = 0; i < 16; i++) begin
            bit [39:0] a = beat_base + 40'(i);
            if (!beat.strb[i]) continue;
            if (burst.beat == 0 && a < burst.addr) begin
                fault($sformatf("write id %0d addr %h: strobe below the start address", burst.id,
                                burst.addr));
                continue;
            end
            if (!burst.resp[1]) write_byte(burst, a, beat.data[i*8+:8]);
        end
        burst.beat++;
    endfunction

    function void drain_writes();
        while (writes.size() > 0 && beats.size() > 0) begin
            gv_write_burst burst = writes[0];
            gv_write_beat  beat = beats.pop_front();
            take_beat(burst, beat);
            if (burst.beat > burst.len) begin
                gv_write_response response = new();
                response.id = burst.id;
                response.addr = burst.addr;
                response.resp = burst.resp;
                response.stream = burst.stream;
                response.held = burst.stream >= 0 && hold_writes.exists(burst.stream) &&
                                hold_writes[burst.stream];
                response.due = cycle + gv_rng::range(profile.write_latency_min,
                                                     profile.write_latency_max);
                responses.push_back(response);
                void'(writes.pop_front());
            end
        end
    endfunction

    // READ DATA
    function bit [127:0] beat_data(gv_read_burst burst);
        bit [39:0]  beat_base = {burst.addr[39:4], 4'h0} + 40'(burst.beat * 16);
        bit [127:0] data;
        for (int i = 0; i < 16; i++) data[i*8+:8] = peek(beat_base + 40'(i));
        return data;
    endfunction

    function bit oldest_of_id(int index, bit [3:0] id);
        for (int i = 0; i < index; i++)
            if (reads[i].id == id) return 0;
        return 1;
    endfunction

    function int pick_read();
        int candidates[$];
        foreach (reads[i])
            if (reads[i].due <= cycle && oldest_of_id(i, reads[i].id) &&
                !held_back(reads[i].stream, reads[i].resp))
                candidates.push_back(i);
        if (candidates.size() == 0) return -1;
        if (current_read != null)
            foreach (candidates[i])
                if (reads[candidates[i]] == current_read && !(profile.interleave &&
                                                             gv_rng::percent(30)))
                    return candidates[i];
        return candidates[gv_rng::range(0, candidates.size() - 1)];
    endfunction

    function int pick_response();
        foreach (responses[i]) begin
            bit blocked = 0;
            if (responses[i].due > cycle) continue;
            if (responses[i].held || held_back(responses[i].stream, responses[i].resp)) continue;
            for (int j = 0; j < i; j++)
                if (responses[j].id == responses[i].id) blocked = 1;
            if (!blocked) return i;
        end
        return -1;
    endfunction

    // Write beats still queued when a run ends belong to no burst.
    function void final_check();
        drain_writes();
        if (writes.size() == 0 && beats.size() > 0)
            fault($sformatf("%0d write beats beyond the last burst", beats.size()));
    endfunction

    function void clear();
        reads.delete();
        writes.delete();
        beats.delete();
        responses.delete();
        current_read = null;
        offered_response = null;
        outstanding_reads = 0;
        ar_held = 0;
        aw_held = 0;
        w_held = 0;
        next_order_drawn = 0;
        pair_offered = 0;
        aw_wait_cycles = 0;
        w_idle_cycles = 0;
    endfunction

    // CLOCKED BEHAVIOUR
    task run();
        bit in_reset = 0;
        vif.arready <= 0;
        vif.awready <= 0;
        vif.wready <= 0;
        vif.rvalid <= 0;
        vif.bvalid <= 0;

        // Response payloads start at zero rather than unknown, as a real slave
        // drives them. The encoder steers BREADY by BID even while BVALID is low,
        // so an unknown BID shows as an unknown BREADY in the netlist.
        vif.bid <= 0;
        vif.bresp <= 0;
        vif.rid <= 0;
        vif.rresp <= 0;
        vif.rlast <= 0;
        vif.rdata <= 0;
        forever begin
            @(posedge vif.clk);
            cycle++;
            if (!vif.rst_n) begin
                if (reads.size() > 0 || writes.size() > 0 || responses.size() > 0) cg_event.sample(4);
                if (!in_reset) begin
                    reset_reads = reads.size();
                    reset_writes = writes.size() + responses.size();
                    reset_write_data = writes.size();
                end
                if (in_reset && (vif.arvalid || vif.awvalid || vif.wvalid))
                    fault("AXI valid asserted during reset");
                in_reset = 1;
                clear();
                vif.arready <= 0;
                vif.awready <= 0;
                vif.wready <= 0;
                vif.rvalid <= 0;
                vif.bvalid <= 0;
                vif.rlast <= 0;
                continue;
            end
            in_reset = 0;
            sample_channels();
            drain_writes();
            drive_channels();
            apply_holds();
        end
    endtask

    // Runs after drive_channels, so the random draws of a run stay the same.
    function bit mid_burst(int beat);
        return writes.size() > 0 && writes[0].beat >= beat && beat > 0;
    endfunction

    function void apply_holds();
        if (hold_arready) vif.arready <= 0;
        if (hold_awready) vif.awready <= 0;
        if (hold_awready && pair_offered) vif.wready <= 0;
        if (mid_burst(hold_wready_beat)) vif.wready <= 0;
    endfunction

    function void release_holds();
        hold_arready = 0;
        hold_awready = 0;
        hold_wready_beat = 0;
    endfunction

    function void sample_channels();
        // read address
        if (ar_held && (!vif.arvalid || ar_payload != {vif.arid, vif.araddr, vif.arlen, vif.arsize,
                                                       vif.arburst, 6'd0}))
            fault("AR changed while waiting for ARREADY");
        ar_held = vif.arvalid && !vif.arready;
        ar_payload = {vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, 6'd0};
        if (vif.arvalid && vif.arready) begin
            gv_read_burst burst = new();
            burst.id = vif.arid;
            burst.addr = vif.araddr;
            burst.len = vif.arlen;
            burst.due = cycle + gv_rng::range(profile.read_latency_min, profile.read_latency_max);
            burst.stream = stream_of(vif.araddr);
            check_burst("AR", vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst);
            check_read_range(burst);
            burst.resp = injected(burst.addr, {burst.addr[39:4], 4'h0} +
                                  40'((burst.len + 1) * 16) - 1, 0, burst.id);
            reads.push_back(burst);
            outstanding_reads++;
            read_bursts++;
            accesses_since_reset++;
            if (outstanding_reads > max_outstanding_reads) max_outstanding_reads = outstanding_reads;
            if (outstanding_reads > MAX_READS)
                fault($sformatf("%0d reads outstanding", outstanding_reads));
            cg_read.sample(burst.len, burst.id, outstanding_reads);
        end

        // write address
        if (aw_held && (!vif.awvalid || aw_payload != {vif.awid, vif.awaddr, vif.awlen,
                                                       vif.awsize, vif.awburst, 6'd0}))
            fault($sformatf("AW changed while waiting for AWREADY (%h, now %h valid %0d)", aw_payload,
                            {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, 6'd0}, vif.awvalid));
        aw_held = vif.awvalid && !vif.awready;
        aw_payload = {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, 6'd0};
        aw_wait_cycles = aw_held ? aw_wait_cycles + 1 : 0;
        w_idle_cycles = vif.wvalid ? 0 : w_idle_cycles + 1;
        if (vif.awvalid && vif.awready) begin
            gv_write_burst burst = new();

            // Beats queued while no earlier burst owes any belong to this one.
            if (writes.size() == 0 && beats.size() > 0) data_first_bursts++;
            else if (writes.size() == 0 && vif.wvalid && vif.wready) with_data_bursts++;
            else address_first_bursts++;
            next_order_drawn = 0;

            burst.id = vif.awid;
            burst.addr = vif.awaddr;
            burst.len = vif.awlen;
            burst.stream = stream_of(vif.awaddr);
            check_burst("AW", vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
            check_write_range(vif.awid, vif.awaddr, vif.awlen);
            burst.resp = injected(burst.addr, {burst.addr[39:4], 4'h0} +
                                  40'((burst.len + 1) * 16) - 1, 1, burst.id);
            writes.push_back(burst);
            write_bursts++;
            accesses_since_reset++;
        end

        // write data
        if (w_held && (!vif.wvalid || w_payload != {vif.wdata, vif.wstrb, vif.wlast}))
            fault("W changed while waiting for WREADY");
        w_held = vif.wvalid && !vif.wready;
        w_payload = {vif.wdata, vif.wstrb, vif.wlast};
        if (vif.wvalid && vif.wready) begin
            gv_write_beat beat = new();
            beat.data = vif.wdata;
            beat.strb = vif.wstrb;
            beat.last = vif.wlast;
            if (writes.size() > 0 && writes[0].beat == 0)
                cg_write.sample(writes[0].len, writes[0].id, vif.wstrb != 16'hffff);
            beats.push_back(beat);
        end

        // read data taken
        if (vif.rvalid && vif.rready) begin
            current_read.beat++;
            if (current_read.beat > current_read.len) begin
                foreach (reads[i])
                    if (reads[i] == current_read) begin
                        reads.delete(i);
                        break;
                    end
                outstanding_reads--;
                current_read = null;
            end
        end

        // write response taken
        if (vif.bvalid && vif.bready) begin
            foreach (responses[i])
                if (responses[i] == offered_response) begin
                    responses.delete(i);
                    break;
                end
            offered_response = null;
        end
    endfunction

    // AWREADY AND WREADY BY WRITE ORDER
    // Beats queued while no burst owes any belong to the next address. Under
    // WITH_DATA both readies rise together, and only after an edge that saw
    // AWVALID and WVALID both waiting, so that AWREADY is never high in a
    // cycle with WVALID low. Under FREE and DATA_FIRST the memory takes the
    // beats of one burst ahead of its address at most. That burst ends at a
    // beat with WLAST or at the length of a waiting address, whichever comes
    // first, so that a master that gets WLAST wrong meets the WLAST check
    // instead of a hang.
    function void drive_write_order();
        bit aw_stall = gv_rng::percent(profile.aw_stall_percent);
        bit w_stall = gv_rng::percent(profile.w_stall_percent);
        bit owed = writes.size() > 0;
        bit data_complete = 0;

        if (!owed) begin
            foreach (beats[i]) if (beats[i].last) data_complete = 1;
            if (aw_held && beats.size() > int'(vif.awlen)) data_complete = 1;
        end
        if (profile.write_order != WRITE_ORDER_MIX) next_order = profile.write_order;
        else if (!next_order_drawn) begin
            next_order = gv_write_order_e'(gv_rng::range(0, 2));
            next_order_drawn = 1;
        end

        pair_offered = 0;
        case (next_order)
            WRITE_ORDER_WITH_DATA: begin
                pair_offered = !owed && beats.size() == 0 && aw_held && w_held && !aw_stall;
                vif.awready <= pair_offered;
                vif.wready <= owed ? !w_stall : pair_offered;
            end
            WRITE_ORDER_DATA_FIRST: begin
                vif.awready <= !owed && data_complete && !aw_stall;
                vif.wready <= !w_stall && !data_complete;
            end
            default: begin
                vif.awready <= !aw_stall;
                vif.wready <= !w_stall && !data_complete;
            end
        endcase
    endfunction

    // State of the write channels, printed when a run stops making progress
    function string write_state();
        return $sformatf("axi_mem @%0d: write order %s, AWVALID %0d (AWID %0d addr %h) waiting %0d cycles for AWREADY, WVALID low %0d cycles, %0d bursts owe data, %0d beats ahead of an address",
                         cycle, next_order.name(), vif.awvalid, vif.awid, vif.awaddr,
                         aw_wait_cycles, w_idle_cycles, writes.size(),
                         (writes.size() == 0) ? beats.size() : 0);
    endfunction

    // The self-test overrides this to plant rule violations on R and B.
    virtual function void drive_channels();
        vif.arready <= !gv_rng::percent(profile.ar_stall_percent);
        if (profile.write_order == WRITE_ORDER_FREE) begin
            vif.awready <= !gv_rng::percent(profile.aw_stall_percent);
            vif.wready <= !gv_rng::percent(profile.w_stall_percent);
        end
        else drive_write_order();

        // read data: hold an offered beat until it is taken
        if (!(vif.rvalid && !vif.rready)) begin
            int index = -1;
            if (!gv_rng::percent(profile.r_gap_percent)) index = pick_read();
            if (index < 0) begin
                vif.rvalid <= 0;
                vif.rlast <= 0;
            end else begin
                gv_read_burst burst = reads[index];
                if (current_read != null && current_read != burst) begin
                    interleave_switches++;
                    cg_event.sample(0);
                end
                current_read = burst;
                vif.rvalid <= 1;
                vif.rid <= burst.id;
                vif.rdata <= burst.resp[1] ? 128'd0 : beat_data(burst);
                vif.rresp <= burst.resp;
                vif.rlast <= (burst.beat == burst.len);
            end
        end

        // write response
        if (!(vif.bvalid && !vif.bready)) begin
            int index = -1;
            if (!gv_rng::percent(profile.b_gap_percent)) index = pick_response();
            if (index < 0) begin
                vif.bvalid <= 0;
            end else begin
                vif.bvalid <= 1;
                vif.bid <= responses[index].id;
                vif.bresp <= responses[index].resp;
                offered_response = responses[index];
            end
        end
    endfunction
endclass
