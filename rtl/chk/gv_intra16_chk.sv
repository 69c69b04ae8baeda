// Handshake and result checks bound into every gv_intra16
module gv_intra16_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       i16_idle,
    input wire       i16_start,
    input wire       i16_src_valid,
    input wire       i16_src_ready,
    input wire [4:0] row_count,
    input wire       i16_done,
    input wire [3:0] i16_mode_avail,
    input wire [2:0] i16_num_avail,
    input wire [3:0] c_mode_avail,
    input wire [2:0] c_num_avail
);

    default clocking cb @(posedge clk); endclocking

    // RESET AS THE UNIT TOOK IT
    // disable iff reads rst_n after the edge, when a one-cycle reset has
    // already ended. The copy taken at the edge turns that edge off as well.
    reg rst_sampled_reg;

    always @(posedge clk) begin
        rst_sampled_reg <= rst_n;
    end

    default disable iff (!rst_n || !rst_sampled_reg);

    a_start_idle:  assert property (i16_start |-> i16_idle);
    a_ready_busy:  assert property (i16_src_ready |-> !i16_idle);
    a_row_range:   assert property (i16_src_ready |-> row_count <= 5'd23);
    a_done_idle:   assert property (i16_done |-> i16_idle);
    a_done_pulse:  assert property (i16_done |=> !i16_done);
    a_luma_dc:     assert property (i16_done |-> i16_mode_avail[2] && i16_num_avail == $countones(i16_mode_avail));
    a_chroma_dc:   assert property (i16_done |-> c_mode_avail[0] && c_num_avail == $countones(c_mode_avail));

endmodule

bind gv_intra16 gv_intra16_chk u_gv_intra16_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .i16_idle       (i16_idle),
    .i16_start      (i16_start),
    .i16_src_valid  (i16_src_valid),
    .i16_src_ready  (i16_src_ready),
    .row_count      (row_reg),
    .i16_done       (i16_done),
    .i16_mode_avail (i16_mode_avail),
    .i16_num_avail  (i16_num_avail),
    .c_mode_avail   (c_mode_avail),
    .c_num_avail    (c_num_avail)
);
