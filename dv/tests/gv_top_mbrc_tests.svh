// MACROBLOCK RATE CONTROL

// CBR with MB_RC on a target well below the stream's natural size, so that
// the macroblock QP moves within every frame. The monitor counts records
// whose mb_qp_delta is not zero and the largest step between neighbours.
task automatic test_e2e_mbrc();
    gv_stream_cfg cfg = clip_cfg(0);
    int moved = 0;
    int records = 0;
    int largest = 0;

    cfg.cbr = 1;
    cfg.mb_rc = 1;
    cfg.dqp_max = 2;
    cfg.qp_min = 10;
    cfg.qp_max = 51;
    cfg.target_bits = 4000;
    cfg.bucket_bits = 40000;
    cfg.fullness_bits = 20000;

`ifdef GV_NETLIST
    // A flattened netlist has no mode decision unit to probe.
    $fatal(1, "e2e_mbrc watches the mode decision unit and runs on the RTL only");
`else
    fork
        forever begin
            @(posedge clk);
            if (u_dut.u_md.bsw_valid && u_dut.u_md.bsw_ready) begin
                int dqp = $signed(u_dut.u_md.bsw_hdr[`GV_R_DQP_LSB +: 7]);
                records++;
                if (dqp != 0) moved++;
                if (dqp > largest) largest = dqp;
                if (-dqp > largest) largest = -dqp;
            end
        end
    join_none
`endif

    start_services();
    start_stream(0, cfg);
    for (int f = 0; f < 6; f++) push_frame(0, f, f == 0);
    finish_streams();
    check(board.state(0).done_frames == 6, "six frames expected DONE");
    $display("e2e_mbrc: %0d of %0d macroblock records carry an mb_qp_delta, largest |delta| %0d", moved,
             records, largest);
    check(moved > 0, "the macroblock QP never moved");
    check(largest <= cfg.dqp_max, $sformatf("mb_qp_delta of %0d past DQP_MAX", largest));
endtask
