// Request and update spacing checks bound into gv_rc
module gv_rc_chk (
    input wire clk,
    input wire rst_n,
    input wire req_valid,
    input wire req_pend_reg,
    input wire upd_valid,
    input wire upd_pend_reg,
    input wire rsp_valid
);

    default clocking cb @(posedge clk); endclocking
    default disable iff (!rst_n);

    reg open_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            open_reg <= 1'b0;
        end else if (req_valid) begin
            open_reg <= 1'b1;
        end else if (rsp_valid) begin
            open_reg <= 1'b0;
        end
    end

    // One request and one update may wait, a second one would overwrite it
    a_req_room: assert property (req_valid |-> !req_pend_reg && !open_reg);
    a_upd_room: assert property (upd_valid |-> !upd_pend_reg);
    a_rsp_once: assert property (rsp_valid |-> open_reg);

endmodule

bind gv_rc gv_rc_chk u_gv_rc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (req_valid),
    .req_pend_reg (req_pend_reg),
    .upd_valid    (upd_valid),
    .upd_pend_reg (upd_pend_reg),
    .rsp_valid    (rsp_valid)
);
