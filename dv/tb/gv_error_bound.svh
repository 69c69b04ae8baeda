// ADDRESSES OF A FRAME AFTER ITS ERROR RESPONSE
// From the handshake of the R beat or B response that carries SLVERR or
// DECERR, the encoder may present a new read or write address for the same
// frame for 8 cycles only (interface note, section Bus error). An address
// already waiting for its ready may complete. The frame is told by the stream
// that owns the buffer, because a stream has one frame in flight and starts
// the next only after the host has seen the stop. The window of a stream
// closes when the frame's BUS_ERROR or ABORTED record has been taken, when
// the stream holds no job, or at a block reset.
class gv_error_bound;
    localparam int AddressCycles = 8;

    virtual gv_axi_if vif;
    gv_axi_mem        mem;
    gv_scoreboard     board;

    int errors;
    int windows;                  // error windows opened
    int latest = -1;              // latest new address in a window, cycles after its error
    int max_messages = 20;

    bit     open_window[int];
    longint opened[int];          // cycle of the stream's first error response
    int     stops_before[int];    // BUS_ERROR and ABORTED records of the stream at the error
    longint last_address[int];    // cycle of the stream's latest new address, any time

    // every error response the encoder took, in the memory model's cycles
    int        taken_stream[$];
    longint    taken_cycle[$];
    bit [39:0] taken_addr[$];
    bit [3:0]  taken_id[$];
    bit        taken_write[$];

    bit ar_waiting;
    bit aw_waiting;

    function new(virtual gv_axi_if vif, gv_axi_mem mem, gv_scoreboard board);
        this.vif = vif;
        this.mem = mem;
        this.board = board;
    endfunction

    function void fault(string text);
        errors++;
        if (errors <= max_messages) $error("error bound @%0d: %s", mem.cycle + 1, text);
    endfunction

    function int stops_of(int stream);
        gv_stream_state s = board.state(stream);
        return (s.status_count.exists(2) ? s.status_count[2] : 0) +
               (s.status_count.exists(3) ? s.status_count[3] : 0);
    endfunction

    // First error response taken inside a range since a cycle, or -1
    function longint taken_in(bit [39:0] base, longint unsigned size, longint since = 0);
        foreach (taken_addr[i])
            if (taken_cycle[i] >= since && taken_addr[i] >= base && taken_addr[i] < base + 40'(size))
                return taken_cycle[i];
        return -1;
    endfunction

    function longint taken_of(int stream, longint since = 0);
        foreach (taken_stream[i])
            if (taken_cycle[i] >= since && taken_stream[i] == stream) return taken_cycle[i];
        return -1;
    endfunction

    function void address(string channel, bit [3:0] id, bit [39:0] addr, longint now);
        int stream = mem.stream_of(addr);
        gv_region region;
        if (stream < 0) return;
        last_address[stream] = now;
        if (!open_window.exists(stream) || !open_window[stream]) return;
        if (now - opened[stream] > latest) latest = int'(now - opened[stream]);
        if (now - opened[stream] <= AddressCycles) return;
        region = mem.find_region(addr, addr);
        fault($sformatf("stream %0d: new %s id %0d at %h (%s) %0d cycles after the error response of cycle %0d",
                        stream, channel, id, addr, region.name, now - opened[stream],
                        opened[stream]));
    endfunction

    function void error_taken(int stream, bit [39:0] addr, bit [3:0] id, bit is_write, longint now);
        taken_stream.push_back(stream);
        taken_cycle.push_back(now);
        taken_addr.push_back(addr);
        taken_id.push_back(id);
        taken_write.push_back(is_write);
        if (stream < 0 || (open_window.exists(stream) && open_window[stream])) return;
        open_window[stream] = 1;
        opened[stream] = now;
        stops_before[stream] = stops_of(stream);
        windows++;
    endfunction

    // Signals are read at the falling edge, and describe the handshake of the
    // next rising edge, numbered as the memory model numbers it.
    task run();
        forever begin
            longint now;
            @(negedge vif.clk);
            now = mem.cycle + 1;
            if (vif.rst_n !== 1'b1) begin
                open_window.delete();
                ar_waiting = 0;
                aw_waiting = 0;
                continue;
            end
            foreach (open_window[s])
                if (open_window[s] && (board.state(s).pending.size() == 0 ||
                                       stops_of(s) > stops_before[s]))
                    open_window[s] = 0;

            if (vif.arvalid === 1'b1 && !ar_waiting) address("AR", vif.arid, vif.araddr, now);
            ar_waiting = vif.arvalid === 1'b1 && vif.arready !== 1'b1;
            if (vif.awvalid === 1'b1 && !aw_waiting) address("AW", vif.awid, vif.awaddr, now);
            aw_waiting = vif.awvalid === 1'b1 && vif.awready !== 1'b1;

            if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && vif.rresp[1] === 1'b1 &&
                mem.current_read != null)
                error_taken(mem.current_read.stream, mem.current_read.addr, vif.rid, 0, now);
            if (vif.bvalid === 1'b1 && vif.bready === 1'b1 && vif.bresp[1] === 1'b1 &&
                mem.offered_response != null)
                error_taken(mem.offered_response.stream, mem.offered_response.addr, vif.bid, 1, now);
        end
    endtask

    function void report();
        if (windows == 0) return;
        $display("error bound: %0d error windows, new addresses of a killed frame seen up to %0d cycles after its error response (bound %0d), %0d faults",
                 windows, latest, AddressCycles, errors);
    endfunction
endclass
