// WRITE ORDER OF THE MEMORY
// Small frames on one or more streams, an IDR and then P frames, under a
// memory profile that sets the order in which it takes a write address and
// its data. The watchdog bound is cut to 300,000 cycles, far above the
// record gap of these frames, so that a master that waits for AWREADY
// before it raises WVALID ends the run soon.
task automatic write_order_streams(int streams, int frames, int width, int height);
    stall_cycles = 300000;
    start_services();
    for (int s = 0; s < streams; s++) start_stream(s, clip_cfg(s, 26 + 2 * s, width, height));
    for (int s = 0; s < streams; s++)
        fork
            automatic int stream = s;
            for (int f = 0; f < frames; f++) push_frame(stream, f, f == 0);
        join_none
    for (int s = 0; s < streams; s++) while (board.state(s).done_frames < frames) @(posedge clk);
    finish_streams();
    $display("%s: %0d write bursts, %0d with the address first, %0d with the first beat, %0d with the data first",
             test_name, mem.write_bursts, mem.address_first_bursts, mem.with_data_bursts,
             mem.data_first_bursts);
    check(mem.write_bursts > 0, "no write burst");
endtask

// AWREADY only together with the first beat, on one stream and on four
task automatic test_e2e_axi_aw_with_w(int streams);
    write_order_streams(streams, 4, 64, 48);
    check(mem.with_data_bursts == mem.write_bursts,
          $sformatf("%0d of %0d write addresses taken apart from their first beat",
                    mem.write_bursts - mem.with_data_bursts, mem.write_bursts));
endtask

// Every beat of a burst taken before its address, on two streams
task automatic test_e2e_axi_w_before_aw();
    write_order_streams(2, 4, 64, 48);
    check(mem.data_first_bursts == mem.write_bursts,
          $sformatf("%0d of %0d write addresses taken before their data",
                    mem.write_bursts - mem.data_first_bursts, mem.write_bursts));
endtask

// The order drawn for each address, on four streams
task automatic test_e2e_axi_write_order_mix();
    write_order_streams(4, 3, 48, 32);
    check(mem.address_first_bursts > 0 && mem.with_data_bursts > 0 && mem.data_first_bursts > 0,
          "the drawn orders did not all occur");
endtask
