// Bit counts, output handshake and kill rules of gv_bsw
`include "gv_defs.vh"

module gv_bsw_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire [`GV_NUM_SLOTS-1:0]  slot_kill,
    input wire                      mb_check,
    input wire [12:0]               mb_check_bits,
    input wire [12:0]               mb_check_est,
    input wire                      end_check,
    input wire [7:0]                end_check_bits,
    input wire [7:0]                end_check_est,
    input wire                      in_release,
    input wire [`GV_SLOT_W-1:0]     slot,
    input wire                      bs_valid,
    input wire                      bs_ready,
    input wire [127:0]              bs_data,
    input wire [4:0]                bs_nbytes,
    input wire                      bs_last,
    input wire [`GV_SLOT_W-1:0]     bs_slot,
    input wire                      done_valid,
    input wire [`GV_SLOT_W-1:0]     done_slot,
    input wire                      resid_load_state,
    input wire [15:0]               resid_load_mask,
    input wire [4:0]                resid_total,
    input wire                      resid_escape,
    input wire [17:0]               resid_escape_suffix,
    input wire                      nal_byte,
    input wire                      nal_raw,
    input wire                      nal_header,
    input wire [7:0]                nal_value,
    input wire [`GV_SLOT_W-1:0]     nal_slot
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

    int failures = 0;     // read by the unit testbench

    // EXACT BITS
    a_mb_bits:  assert property (mb_check |-> mb_check_bits == mb_check_est)
        else begin failures++; $error("%m"); end
    a_end_bits: assert property (end_check |-> end_check_bits == end_check_est)
        else begin failures++; $error("%m"); end

    // RECORD CONSISTENCY
    // The block stays in its load state while a block without coefficients waits, and the level data is
    // only defined in the first cycle, so only that cycle is checked.
    a_total_coeff:  assert property ($rose(resid_load_state) |-> $countones(resid_load_mask) == resid_total)
        else begin failures++; $error("%m"); end
    a_level_prefix: assert property (resid_escape |-> resid_escape_suffix < 18'd4096)
        else begin failures++; $error("%m"); end

    // START CODES
    // Raw bytes come in fives: 00 00 00 01 and the NAL header byte. A kill
    // drops the rest of its frame's bytes, so the count starts again.
    reg  [2:0]            raw_run_reg;
    reg  [`GV_SLOT_W-1:0] run_slot_reg;
    wire [2:0]            raw_run = slot_kill[run_slot_reg] ? 3'd0 : raw_run_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            raw_run_reg  <= 3'd0;
            run_slot_reg <= {`GV_SLOT_W{1'b0}};
        end else if (nal_byte) begin
            raw_run_reg  <= nal_raw ? ((raw_run == 3'd5) ? 3'd1 : raw_run + 3'd1) : 3'd0;
            run_slot_reg <= nal_slot;
        end else begin
            raw_run_reg  <= raw_run;
        end
    end

    a_start_code: assert property (nal_byte && nal_raw |->
                                   ((raw_run == 3'd0 || raw_run == 3'd5) && nal_value == 8'h00 && !nal_header) ||
                                   ((raw_run == 3'd1 || raw_run == 3'd2) && nal_value == 8'h00 && !nal_header) ||
                                   (raw_run == 3'd3 && nal_value == 8'h01 && !nal_header) ||
                                   (raw_run == 3'd4 && nal_header &&
                                    (nal_value == 8'h67 || nal_value == 8'h68 || nal_value == 8'h65 || nal_value == 8'h61)))
        else begin failures++; $error("%m"); end
    a_payload:    assert property (nal_byte && !nal_raw |-> raw_run == 3'd0 || raw_run == 3'd5)
        else begin failures++; $error("%m"); end

    // OUTPUT BEATS
    a_bs_stable: assert property (bs_valid && !bs_ready |=> bs_valid && $stable(bs_data) &&
                                  $stable(bs_nbytes) && $stable(bs_last) && $stable(bs_slot))
        else begin failures++; $error("%m"); end
    a_bs_size:   assert property (bs_valid |-> bs_nbytes <= 5'd16)
        else begin failures++; $error("%m"); end
    a_bs_full:   assert property (bs_valid && !bs_last |-> bs_nbytes == 5'd16)
        else begin failures++; $error("%m"); end

    // KILLED SLOTS
    a_release_live: assert property (in_release |-> !slot_kill[slot])
        else begin failures++; $error("%m"); end
    a_done_live:    assert property (done_valid |-> !slot_kill[done_slot])
        else begin failures++; $error("%m"); end

endmodule

bind gv_bsw gv_bsw_chk u_gv_bsw_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .slot_kill           (slot_kill),
    .mb_check            (mb_check_reg),
    .mb_check_bits       (mb_check_bits_reg),
    .mb_check_est        (mb_check_est_reg),
    .end_check           (end_check_reg),
    .end_check_bits      (end_check_bits_reg),
    .end_check_est       (end_check_est_reg),
    .in_release          (in_release),
    .slot                (slot_reg),
    .bs_valid            (bs_valid),
    .bs_ready            (bs_ready),
    .bs_data             (bs_data),
    .bs_nbytes           (bs_nbytes),
    .bs_last             (bs_last),
    .bs_slot             (bs_slot),
    .done_valid          (done_valid),
    .done_slot           (done_slot),
    .resid_load_state    (u_resid.state_reg == 2'd1),
    .resid_load_mask     (u_resid.load_mask),
    .resid_total         (u_resid.total_reg),
    .resid_escape        ((u_resid.state_reg == 2'd2) && !u_resid.take_one && (u_resid.level_len == 5'd28)),
    .resid_escape_suffix (u_resid.escape_suffix),
    .nal_byte            (u_nal.do_byte && !u_nal.insert),
    .nal_raw             (u_nal.entry_raw),
    .nal_header          (u_nal.entry_header),
    .nal_value           (u_nal.entry_byte),
    .nal_slot            (u_nal.entry_slot)
);
