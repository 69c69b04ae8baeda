class gv_tb_axi_driver;
    virtual gv_axi_if vif;
    int errors;

    // expected contents, keyed by address
    bit [7:0] shadow[bit [39:0]];

    typedef struct {
        bit [3:0]  id;
        bit [39:0] addr;
        int        len;
        bit [1:0]  expect_resp;
        int        beat;
    } read_t;

    read_t issued[$];
    int    max_outstanding;
    int    rready_percent = 80;
    bit    hold_bready;          // keeps BREADY low after the last beat until cleared

    function new(virtual gv_axi_if vif);
        this.vif = vif;
    endfunction

    function void fault(string text);
        errors++;
        $error("axi driver: %s", text);
    endfunction

    task idle();
        vif.arvalid <= 0;
        vif.awvalid <= 0;
        vif.wvalid <= 0;
        vif.rready <= 0;
        vif.bready <= 0;
        vif.arsize <= 3'd4;
        vif.awsize <= 3'd4;
        vif.arburst <= 2'b01;
        vif.awburst <= 2'b01;
    endtask

    task write_burst(bit [3:0] id, bit [39:0] addr, int len, bit [15:0] first_strb, output bit [1:0] resp,
                     input bit [2:0] size = 3'd4, input bit bad_last = 0,
                     input bit [15:0] other_strb = 16'hffff);
        vif.awid <= id;
        vif.awaddr <= addr;
        vif.awlen <= 8'(len);
        vif.awsize <= size;
        vif.awvalid <= 1;
        do @(posedge vif.clk); while (!vif.awready);
        vif.awvalid <= 0;
        vif.awsize <= 3'd4;
        for (int beat = 0; beat <= len; beat++) begin
            bit [127:0] data;
            bit [15:0]  strb = (beat == 0) ? first_strb : other_strb;
            for (int i = 0; i < 16; i++) begin
                data[i*8+:8] = 8'(gv_rng::range(0, 255));
                if (strb[i]) shadow[{addr[39:4], 4'h0} + 40'(beat * 16 + i)] = data[i*8+:8];
            end
            vif.wdata <= data;
            vif.wstrb <= strb;
            vif.wlast <= bad_last ? 1'b0 : (beat == len);
            vif.wvalid <= 1;
            do @(posedge vif.clk); while (!vif.wready);
        end
        vif.wvalid <= 0;
        while (hold_bready) @(posedge vif.clk);
        vif.bready <= 1;
        do @(posedge vif.clk); while (!vif.bvalid);
        resp = vif.bresp;
        if (vif.bid != id) fault($sformatf("BID %0d for AWID %0d", vif.bid, id));
        vif.bready <= 0;
    endtask

    // A burst whose address goes out after aw_delay edges and whose first
    // beat goes out after w_delay edges, neither side waiting for the other's
    // ready. With missing_last no beat carries WLAST.
    task write_burst_apart(bit [3:0] id, bit [39:0] addr, int len, int aw_delay, int w_delay,
                           output bit [1:0] resp, input bit missing_last = 0);
        fork
            begin
                repeat (aw_delay) @(posedge vif.clk);
                vif.awid <= id;
                vif.awaddr <= addr;
                vif.awlen <= 8'(len);
                vif.awvalid <= 1;
                do @(posedge vif.clk); while (!vif.awready);
                vif.awvalid <= 0;
            end
            begin
                repeat (w_delay) @(posedge vif.clk);
                for (int beat = 0; beat <= len; beat++) begin
                    bit [127:0] data;
                    for (int i = 0; i < 16; i++) begin
                        data[i*8+:8] = 8'(gv_rng::range(0, 255));
                        shadow[{addr[39:4], 4'h0} + 40'(beat * 16 + i)] = data[i*8+:8];
                    end
                    vif.wdata <= data;
                    vif.wstrb <= 16'hffff;
                    vif.wlast <= !missing_last && beat == len;
                    vif.wvalid <= 1;
                    do @(posedge vif.clk); while (!vif.wready);
                end
                vif.wvalid <= 0;
            end
        join
        vif.bready <= 1;
        do @(posedge vif.clk); while (!vif.bvalid);
        resp = vif.bresp;
        if (vif.bid != id) fault($sformatf("BID %0d for AWID %0d", vif.bid, id));
        vif.bready <= 0;
    endtask

    // Issues every read back to back, up to the outstanding limit given, and
    // collects data in parallel with random RREADY.
    task read_bursts(read_t list[$], int limit);
        int done = 0;
        int outstanding = 0;
        int index = 0;
        issued.delete();
        fork
            begin
                while (index < list.size()) begin
                    if (outstanding < limit) begin
                        vif.arid <= list[index].id;
                        vif.araddr <= list[index].addr;
                        vif.arlen <= 8'(list[index].len);
                        vif.arvalid <= 1;
                        do @(posedge vif.clk); while (!vif.arready);
                        issued.push_back(list[index]);
                        outstanding++;
                        if (outstanding > max_outstanding) max_outstanding = outstanding;
                        index++;
                        vif.arvalid <= 0;
                    end else begin
                        @(posedge vif.clk);
                    end
                end
            end
            begin
                while (done < list.size()) begin
                    vif.rready <= gv_rng::percent(rready_percent);
                    @(posedge vif.clk);
                    if (vif.rvalid && vif.rready) begin
                        int slot = -1;
                        foreach (issued[i])
                            if (issued[i].id == vif.rid) begin
                                slot = i;
                                break;
                            end
                        if (slot < 0) begin
                            fault($sformatf("read data for RID %0d with no read outstanding", vif.rid));
                        end else begin
                            read_t r = issued[slot];
                            int beat = r.beat;
                            bit [39:0] base = {r.addr[39:4], 4'h0} + 40'(beat * 16);
                            if (vif.rresp != r.expect_resp)
                                fault($sformatf("RID %0d addr %h: RRESP %0d, expected %0d", r.id,
                                                r.addr, vif.rresp, r.expect_resp));
                            if (!r.expect_resp[1])
                                for (int i = 0; i < 16; i++)
                                    if (shadow.exists(base + 40'(i)) &&
                                        shadow[base + 40'(i)] != vif.rdata[i*8+:8]) begin
                                        fault($sformatf("RID %0d at %h: read %h, wrote %h", r.id,
                                                        base + 40'(i), vif.rdata[i*8+:8],
                                                        shadow[base + 40'(i)]));
                                        break;
                                    end
                            if (vif.rlast != (beat == r.len))
                                fault($sformatf("RID %0d beat %0d: RLAST %0d", r.id, beat, vif.rlast));
                            if (beat == r.len) begin
                                issued.delete(slot);
                                outstanding--;
                                done++;
                            end else begin
                                issued[slot].beat = beat + 1;
                            end
                        end
                    end
                end
                vif.rready <= 0;
            end
        join
    endtask
    // PLANTED VIOLATIONS
    // Presents an address or a data beat while the slave holds its ready low,
    // then drops it or changes its payload two edges later. After a change the
    // valid is dropped, which breaks the same rule a second time.
    task plant_payload(string channel, bit drop, bit [39:0] addr);
        case (channel)
            "AR": begin
                vif.arid <= 0;
                vif.araddr <= addr;
                vif.arlen <= 8'd3;
                vif.arvalid <= 1;
            end
            "AW": begin
                vif.awid <= 3;
                vif.awaddr <= addr;
                vif.awlen <= 8'd3;
                vif.awvalid <= 1;
            end
            default: begin
                vif.wdata <= {4{32'h1234_5678}};
                vif.wstrb <= 16'hffff;
                vif.wlast <= 0;
                vif.wvalid <= 1;
            end
        endcase
        repeat (2) @(posedge vif.clk);
        if (drop) begin
            vif.arvalid <= 0;
            vif.awvalid <= 0;
            vif.wvalid <= 0;
        end else begin
            case (channel)
                "AR": vif.araddr <= addr + 40'd64;
                "AW": vif.awlen <= 8'd1;
                default: vif.wdata <= ~vif.wdata;
            endcase
        end
        repeat (2) @(posedge vif.clk);
        vif.arvalid <= 0;
        vif.awvalid <= 0;
        vif.wvalid <= 0;
        @(posedge vif.clk);
    endtask

    // A single-beat burst, then one more beat with WLAST that no burst owns
    task plant_extra_beat(bit [3:0] id, bit [39:0] addr, output bit [1:0] resp);
        write_burst(id, addr, 0, 16'hffff, resp);
        vif.wdata <= '0;
        vif.wstrb <= 16'hffff;
        vif.wlast <= 1;
        vif.wvalid <= 1;
        do @(posedge vif.clk); while (!vif.wready);
        vif.wvalid <= 0;
    endtask

    // Raises BREADY or RREADY for a number of edges, with nothing to take.
    task plant_ready(bit b_channel, int edges);
        if (b_channel) vif.bready <= 1;
        else vif.rready <= 1;
        repeat (edges) @(posedge vif.clk);
        vif.bready <= 0;
        vif.rready <= 0;
    endtask
endclass
