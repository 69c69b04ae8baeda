localparam bit [1:0] RESP_OKAY   = 2'b00;
localparam bit [1:0] RESP_SLVERR = 2'b10;
localparam bit [1:0] RESP_DECERR = 2'b11;

class gv_axil_master;
    virtual gv_axil_if vif;
    std::semaphore     bus;
    std::semaphore     read_bus;

    int address_skew_max = 2;
    int response_delay_min = 0;
    int response_delay_max = 4;
    int timeout = 4000;
    int errors;
    int writes;
    int reads;
    int abandoned;
    bit cut_by_reset;    // the last access was abandoned at a reset
    bit split_channels;  // read() takes read_bus, so reads overlap writes

    covergroup cg_access with function sample(bit is_write, bit [1:0] resp, bit [15:0] addr);
        cp_dir: coverpoint is_write;
        cp_resp: coverpoint resp {
            bins okay   = {RESP_OKAY};
            bins slverr = {RESP_SLVERR};
        }
        cp_page: coverpoint addr[15:12] {
            bins global_page = {0};
            bins stream_page = {1};
            bins other  = default;
        }
        x_dir_resp: cross cp_dir, cp_resp;
    endgroup

    function new(virtual gv_axil_if vif);
        this.vif = vif;
        bus = new(1);
        read_bus = new(1);
        cg_access = new();
    endfunction

    // With quiet set, faults are only counted and kept, as in the memory model.
    bit    quiet;
    string quiet_faults[$];

    function void fault(string text);
        errors++;
        if (quiet) begin
            quiet_faults.push_back(text);
            $display("axil: expected fault: %s", text);
        end
        else $error("axil: %s", text);
    endfunction

    task idle();
        vif.awvalid <= 0;
        vif.wvalid <= 0;
        vif.bready <= 0;
        vif.arvalid <= 0;
        vif.rready <= 0;
        vif.awprot <= 3'd0;
        vif.arprot <= 3'd0;
    endtask

    // A reset ends the access where it stands. Nothing sampled at or after the
    // edge that sees reset low counts, so a response owed by the slave is
    // never taken, and the caller sees cut_by_reset with a DECERR.
    function void abandon();
        vif.awvalid <= 0;
        vif.wvalid <= 0;
        vif.bready <= 0;
        vif.arvalid <= 0;
        vif.rready <= 0;
        cut_by_reset = 1;
        abandoned++;
    endfunction

    // The first valid is driven in the current cycle, so a caller that starts
    // right at a clock edge presents the access in the cycle that follows it.
    task write(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp, input bit [3:0] strb = 4'hf,
               input int skew = -1);
        bus.get();
        write_held(addr, data, resp, strb, skew);
        bus.put();
    endtask

    // With split_channels set, a caller that holds bus does not hold the read
    // channel, so only a test without resets and without read_held sets it.
    task read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp, input int skew = -1);
        std::semaphore lock = split_channels ? read_bus : bus;
        lock.get();
        read_held(addr, data, resp, skew);
        lock.put();
    endtask

    // The _held forms are for a caller that already holds the bus.
    task write_held(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp,
                    input bit [3:0] strb = 4'hf, input int skew = -1);
        int aw_delay = (skew >= 0) ? skew : gv_rng::range(0, address_skew_max);
        int w_delay = (skew >= 0) ? 0 : gv_rng::range(0, address_skew_max);
        int b_delay = (skew >= 0) ? 0 : gv_rng::range(response_delay_min, response_delay_max);
        bit aw_done = 0;
        bit w_done = 0;
        bit b_done = 0;
        int waited = 0;
        int b_seen = 0;

        vif.awaddr <= addr;
        vif.wdata <= data;
        vif.wstrb <= strb;
        cut_by_reset = 0;
        vif.awvalid <= (aw_delay == 0);
        vif.wvalid <= (w_delay == 0);
        vif.bready <= (b_delay == 0);
        while (!b_done) begin
            @(posedge vif.clk);
            waited++;
            if (!vif.rst_n) begin
                abandon();
                resp = RESP_DECERR;
                return;
            end
            if (vif.awvalid && vif.awready) aw_done = 1;
            if (vif.wvalid && vif.wready) w_done = 1;
            if (vif.bvalid && vif.bready) begin
                if (!aw_done || !w_done) fault($sformatf("write %h answered before it was accepted",
                                                         addr));
                resp = vif.bresp;
                b_done = 1;
            end
            if (vif.bvalid) b_seen++;
            vif.awvalid <= !aw_done && waited >= aw_delay;
            vif.wvalid <= !w_done && waited >= w_delay;
            vif.bready <= !b_done && (b_delay == 0 || b_seen >= b_delay);
            if (waited > timeout) begin
                fault($sformatf("write %h got no response in %0d cycles", addr, timeout));
                resp = RESP_DECERR;
                break;
            end
        end
        writes++;
        cg_access.sample(1, resp, addr);
    endtask

    task read_held(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp,
                   input int skew = -1);
        int ar_delay = (skew >= 0) ? skew : gv_rng::range(0, address_skew_max);
        int r_delay = (skew >= 0) ? 0 : gv_rng::range(response_delay_min, response_delay_max);
        bit ar_done = 0;
        bit r_done = 0;
        int waited = 0;
        int r_seen = 0;

        cut_by_reset = 0;
        vif.araddr <= addr;
        vif.arvalid <= (ar_delay == 0);
        vif.rready <= (r_delay == 0);
        while (!r_done) begin
            @(posedge vif.clk);
            waited++;
            if (!vif.rst_n) begin
                abandon();
                data = 0;
                resp = RESP_DECERR;
                return;
            end
            if (vif.arvalid && vif.arready) ar_done = 1;
            if (vif.rvalid && vif.rready) begin
                if (!ar_done) fault($sformatf("read %h answered before it was accepted", addr));
                data = vif.rdata;
                resp = vif.rresp;
                r_done = 1;
            end
            if (vif.rvalid) r_seen++;
            vif.arvalid <= !ar_done && waited >= ar_delay;
            vif.rready <= !r_done && (r_delay == 0 || r_seen >= r_delay);
            if (waited > timeout) begin
                fault($sformatf("read %h got no response in %0d cycles", addr, timeout));
                resp = RESP_DECERR;
                data = 0;
                break;
            end
        end
        reads++;
        cg_access.sample(0, resp, addr);
    endtask

    // RESPONSE CHANNEL RULES
    task monitor();
        bit       b_held = 0;
        bit [1:0] b_resp;
        bit       r_held = 0;
        bit [33:0] r_payload;
        int       aw_count = 0;
        int       w_count = 0;
        int       b_count = 0;
        int       ar_count = 0;
        int       r_count = 0;
        bit       in_reset = 0;
        forever begin
            @(posedge vif.clk);
            if (!vif.rst_n) begin
                if (in_reset && (vif.awready || vif.wready || vif.arready))
                    fault("AXI-Lite ready asserted during reset");
                if (in_reset && (vif.bvalid || vif.rvalid)) fault("AXI-Lite response during reset");
                in_reset = 1;
                b_held = 0;
                r_held = 0;
                aw_count = 0;
                w_count = 0;
                b_count = 0;
                ar_count = 0;
                r_count = 0;
                continue;
            end
            in_reset = 0;
            if (vif.bvalid && (aw_count <= b_count || w_count <= b_count))
                fault("BVALID with no write accepted");
            if (vif.rvalid && ar_count <= r_count) fault("RVALID with no read accepted");
            aw_count += int'(vif.awvalid && vif.awready);
            w_count += int'(vif.wvalid && vif.wready);
            b_count += int'(vif.bvalid && vif.bready);
            ar_count += int'(vif.arvalid && vif.arready);
            r_count += int'(vif.rvalid && vif.rready);
            if (b_held && (!vif.bvalid || vif.bresp != b_resp)) fault("B changed before BREADY");
            if (r_held && (!vif.rvalid || {vif.rresp, vif.rdata} != r_payload))
                fault("R changed before RREADY");
            b_held = vif.bvalid && !vif.bready;
            b_resp = vif.bresp;
            r_held = vif.rvalid && !vif.rready;
            r_payload = {vif.rresp, vif.rdata};
        end
    endtask
endclass
