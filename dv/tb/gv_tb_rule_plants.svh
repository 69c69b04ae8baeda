// MEMORY MODEL WITH PLANTED RESPONSE FAULTS
// plant_r and plant_b drop (1) or change (2) the next read beat or write
// response that waits for its ready, then clear themselves.
class gv_tb_rule_mem extends gv_axi_mem;
    int plant_r;
    int plant_b;

    function new(virtual gv_axi_if vif, gv_mem_profile profile);
        super.new(vif, profile);
    endfunction

    virtual function void drive_channels();
        bit r_waiting = vif.rvalid && !vif.rready;
        bit b_waiting = vif.bvalid && !vif.bready;
        super.drive_channels();
        if (plant_r != 0 && r_waiting) begin
            if (plant_r == 1) vif.rvalid <= 0;
            else vif.rdata <= ~vif.rdata;
            plant_r = 0;
        end
        if (plant_b != 0 && b_waiting) begin
            if (plant_b == 1) vif.bvalid <= 0;
            else vif.bresp <= ~vif.bresp;
            plant_b = 0;
        end
    endfunction
endclass

// REGISTER MASTER WITH PLANTED REQUEST FAULTS
class gv_tb_rule_master extends gv_axil_master;
    function new(virtual gv_axil_if vif);
        super.new(vif);
    endfunction

    // Presents an address or write data while the slave stalls, then drops
    // it or changes it two edges later. After a change the valid is dropped,
    // which breaks the same rule a second time.
    task plant_payload(string channel, bit drop);
        bus.get();
        case (channel)
            "AW": begin
                vif.awaddr <= 16'h0104;
                vif.awvalid <= 1;
            end
            "W": begin
                vif.wdata <= 32'h0bad_cafe;
                vif.wstrb <= 4'hf;
                vif.wvalid <= 1;
            end
            default: begin
                vif.araddr <= 16'h0104;
                vif.arvalid <= 1;
            end
        endcase
        repeat (2) @(posedge vif.clk);
        if (drop) begin
            vif.awvalid <= 0;
            vif.wvalid <= 0;
            vif.arvalid <= 0;
        end else begin
            case (channel)
                "AW": vif.awaddr <= 16'h0108;
                "W": vif.wdata <= ~vif.wdata;
                default: vif.araddr <= 16'h0108;
            endcase
        end
        repeat (2) @(posedge vif.clk);
        vif.awvalid <= 0;
        vif.wvalid <= 0;
        vif.arvalid <= 0;
        @(posedge vif.clk);
        bus.put();
    endtask
endclass
