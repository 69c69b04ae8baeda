module gv_tb_axil_regs (
    gv_axil_if bus
);
    import gv_tb_pkg::*;

    logic [31:0] regs [16];
    logic        aw_full;
    logic        w_full;
    logic [15:0] aw_addr;
    logic [31:0] w_data;
    logic [3:0]  w_strb;
    logic        b_pending;
    int          b_wait;
    logic        r_pending;
    int          r_wait;
    logic [15:0] r_addr;
    logic        awready_reg;
    logic        wready_reg;
    logic        arready_reg;
    logic        bvalid_reg;
    logic        rvalid_reg;

    // PORT GATE
    // Outputs are gated by reset and stay closed until cycle open_cycles after
    // rst_n rises, counted as the port rules count it, as the encoder's are.
    int unsigned open_cycles = 5;
    int unsigned since_reset;
    bit          stall;               // holds every ready low
    wire         open = bus.rst_n && since_reset + 1 >= open_cycles;

    always @(posedge bus.clk)
        if (!bus.rst_n) since_reset <= 0;
        else if (since_reset != '1) since_reset <= since_reset + 1;

    // PLANTED VIOLATIONS
    // Set by the self-test only. force_arready and force_irq bypass the gate,
    // and plant_b and plant_r drop (1) or change (2) the next response that
    // waits for its ready, then clear themselves.
    bit          force_arready;
    bit          force_irq;
    int          plant_b;
    int          plant_r;

    assign bus.awready = awready_reg && open && !stall;
    assign bus.wready  = wready_reg && open && !stall;
    assign bus.arready = (arready_reg && open && !stall) || force_arready;
    assign bus.bvalid  = bvalid_reg && open;
    assign bus.rvalid  = rvalid_reg && open;
    assign bus.irq     = (regs[15][0] && open) || force_irq;

    function automatic logic mapped(logic [15:0] addr);
        return addr[15:6] == 10'h004;
    endfunction

    always @(posedge bus.clk) begin
        if (!bus.rst_n) begin
            aw_full <= 0;
            w_full <= 0;
            b_pending <= 0;
            r_pending <= 0;
            awready_reg <= 0;
            wready_reg <= 0;
            arready_reg <= 0;
            bvalid_reg <= 0;
            rvalid_reg <= 0;
            for (int i = 0; i < 16; i++) regs[i] <= 32'h1000_0000 + i;
        end else begin
            // write address and data, in either order
            if (bus.awvalid && bus.awready) begin
                aw_full <= 1;
                aw_addr <= bus.awaddr;
            end
            if (bus.wvalid && bus.wready) begin
                w_full <= 1;
                w_data <= bus.wdata;
                w_strb <= bus.wstrb;
            end
            awready_reg <= !aw_full && !(bus.awvalid && bus.awready) && gv_rng::percent(60);
            wready_reg <= !w_full && !(bus.wvalid && bus.wready) && gv_rng::percent(60);

            if (aw_full && w_full && !b_pending) begin
                b_pending <= 1;
                b_wait <= gv_rng::range(0, 5);
                if (mapped(aw_addr)) begin
                    for (int i = 0; i < 4; i++)
                        if (w_strb[i]) regs[aw_addr[5:2]][i*8+:8] <= w_data[i*8+:8];
                    bus.bresp <= RESP_OKAY;
                end else begin
                    bus.bresp <= RESP_SLVERR;
                end
            end
            if (b_pending && !bvalid_reg) begin
                if (b_wait == 0) bvalid_reg <= 1;
                else b_wait <= b_wait - 1;
            end
            if (plant_b != 0 && bus.bvalid && !bus.bready) begin
                if (plant_b == 1) bvalid_reg <= 0;
                else bus.bresp <= ~bus.bresp;
                plant_b = 0;
            end
            if (bus.bvalid && bus.bready) begin
                bvalid_reg <= 0;
                b_pending <= 0;
                aw_full <= 0;
                w_full <= 0;
            end

            // reads
            arready_reg <= !r_pending && !(bus.arvalid && bus.arready) && gv_rng::percent(60);
            if (bus.arvalid && bus.arready) begin
                r_pending <= 1;
                r_addr <= bus.araddr;
                r_wait <= gv_rng::range(0, 5);
            end
            if (r_pending && !rvalid_reg) begin
                if (r_wait == 0) begin
                    rvalid_reg <= 1;
                    bus.rdata <= mapped(r_addr) ? regs[r_addr[5:2]] : 32'd0;
                    bus.rresp <= mapped(r_addr) ? RESP_OKAY : RESP_SLVERR;
                end else begin
                    r_wait <= r_wait - 1;
                end
            end
            if (plant_r != 0 && bus.rvalid && !bus.rready) begin
                if (plant_r == 1) rvalid_reg <= 0;
                else bus.rdata <= ~bus.rdata;
                plant_r = 0;
            end
            if (bus.rvalid && bus.rready) begin
                rvalid_reg <= 0;
                r_pending <= 0;
            end
        end
    end
endmodule
