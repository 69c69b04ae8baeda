module tb_gvm_dpi;
  import gvm_dpi_pkg::*;

  int errors = 0;
  int block[16] = '{-2, -2, 1, 10, 0, 3, -1, 8, -4, 1, 5, -1, 4, 1, 0, 0};
  int dc[16], back[16], spatial[16];
  int total_coeff, trailing_ones, bits;
  int ime_x, fme_x;
  chandle handle;

  task automatic expect_eq(input string what, input int got, input int want);
    if (got != want) begin
      $error("%s: got %0d, expected %0d", what, got, want);
      errors++;
    end
  endtask

  initial begin
    // WORKED EXAMPLE THROUGH DPI
    bits = gvm_cavlc_bits(block, 16, gvm_nc(1, 8, 1, 6), total_coeff, trailing_ones);
    expect_eq("example bits", bits, 73);
    expect_eq("example TC", total_coeff, 13);
    expect_eq("example T1", trailing_ones, 1);
    expect_eq("coeff_token T1=2 TC=10 nC=1", gvm_coeff_token_len(10, 2, 1), 14);

    // ARRAY ARGUMENTS: a lone DC of 64 inverts to ones
    for (int i = 0; i < 16; i++) dc[i] = (i == 0) ? 64 : 0;
    expect_eq("inverse in range", gvm_inv4x4(dc, spatial), 0);
    foreach (spatial[i]) expect_eq("inverse DC", spatial[i], 1);
    gvm_fwd4x4(spatial, back);
    expect_eq("forward of ones", back[0], 16);

    // ENCODER: two frames of a 32x32 ramp
    handle = gvm_dpi_new();
    gvm_dpi_set(handle, "width", 32);
    gvm_dpi_set(handle, "height", 32);
    gvm_dpi_set(handle, "qp", 28);
    for (int frame = 0; frame < 2; frame++) begin
      for (int y = 0; y < 32; y++)
        for (int x = 0; x < 32; x++) gvm_dpi_put_sample(handle, 0, x, y, (x * 6 + y * 2 + frame * 3) % 256);
      for (int plane = 1; plane < 3; plane++)
        for (int y = 0; y < 16; y++)
          for (int x = 0; x < 16; x++) gvm_dpi_put_sample(handle, plane, x, y, 100 + 20 * plane + x);
      expect_eq("encode", gvm_dpi_encode(handle, GVM_FRAME_AUTO), 0);
      expect_eq("P frame flag", gvm_dpi_frame_field(handle, "p"), frame);
      expect_eq("bit invariant", gvm_dpi_frame_field(handle, "bit_mismatch"), 0);
      expect_eq("start code byte 3", gvm_dpi_byte(handle, 3), 1);
      if (gvm_dpi_num_bytes(handle) < 8) begin
        $error("frame %0d has %0d bytes", frame, gvm_dpi_num_bytes(handle));
        errors++;
      end
      if (frame == 1) begin
        ime_x = gvm_dpi_mb_field(handle, 3, "ime_mv_x", 0);
        fme_x = gvm_dpi_mb_field(handle, 3, "fme_mv_x", 0);
        expect_eq("IME vector on the integer grid", ime_x % 4, 0);
        expect_eq("FME within three quarters of IME", int'(fme_x - ime_x <= 3 && ime_x - fme_x <= 3), 1);
      end
      if (gvm_dpi_recon_sample(handle, 0, 31, 31) < 0) begin
        $error("reconstruction sample out of range");
        errors++;
      end
    end
    gvm_dpi_free(handle);

    if (errors == 0) $display("PASS tb_gvm_dpi");
    else $display("FAIL tb_gvm_dpi: %0d errors", errors);
    $finish;
  end
endmodule
