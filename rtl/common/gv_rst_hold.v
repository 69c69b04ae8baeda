// Reset of the units and port gate of the top, both counted from the pin
module gv_rst_hold #(
    parameter HOLD_CYCLES = 1,    // cycles after the pin rises with rst_out_n still low
    parameter OPEN_CYCLE  = 5,    // first cycle after the pin rises with the ports open
    parameter COUNT_W     = 3
) (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n,
    output wire ports_open
);

    // CYCLES SINCE THE PIN ROSE
    // The count saturates at OPEN_CYCLE - 1, the last value that is compared.
    localparam [COUNT_W-1:0] COUNT_LAST = OPEN_CYCLE - 1;
    localparam [COUNT_W-1:0] HOLD_COUNT = HOLD_CYCLES;

    reg  [COUNT_W-1:0] count_reg;
    reg  [COUNT_W-1:0] count_next;
    reg                hold_reg;
    reg                open_reg;

    always @(*) begin
        if (!rst_in_n) begin
            count_next = {COUNT_W{1'b0}};
        end else if (count_reg == COUNT_LAST) begin
            count_next = COUNT_LAST;
        end else begin
            count_next = count_reg + 1'b1;
        end
    end

    // HOLD AND GATE
    // Both flops take their next value from the cleared count while the pin is
    // low, so a pulse of one cycle resets them from any start state.
    always @(posedge clk) begin
        count_reg <= count_next;
        hold_reg  <= (count_next >= HOLD_COUNT);
        open_reg  <= (count_next >= COUNT_LAST);
    end

    assign rst_out_n  = hold_reg;
    assign ports_open = rst_in_n && open_reg;

endmodule
