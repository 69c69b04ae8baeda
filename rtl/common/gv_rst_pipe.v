// One register stage of the synchronous reset, so that a reset tree starts at a flop
module gv_rst_pipe (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

    // The stage has no reset of its own. A reset of the specified width
    // clears it before the logic it drives is released. It is kept, so that
    // synthesis does not join the equal stages of several units into one.
    (* keep *) reg stage_reg;

    always @(posedge clk) begin
        stage_reg <= rst_in_n;
    end

    assign rst_out_n = stage_reg;

endmodule
