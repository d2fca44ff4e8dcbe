// Top-level tests of the lane count and the plane alignment

  // Run a lane test by name; found stays clear for any other name
  task run_lanes(string name, output bit found);
    found = 1'b1;
    case (name)
      "config_reg": test_config_reg();
      "align_stride": test_align_stride();
      "align_addr": test_align_addr();
      "align_proxy_stride": begin
        proxy_results = 1'b1;
        test_align_proxy_stride();
      end
      default: found = 1'b0;
    endcase
  endtask

  // CONFIG of the build under test, as the interface document gives it
  function bit [31:0] config_expected();
    return {8'd0, 8'(plane_align), 8'(read_data_w / 8), 4'd0, 4'(num_lanes)};
  endfunction

  task test_config_reg();
    bit [31:0] expected = config_expected();
    bit [31:0] data;
    bit first_cycle;
    access_status_e status;
    $display("  build of %0d lanes with %0d-bit reads, CONFIG 0x%08h expected", num_lanes,
             read_data_w, expected);

    // Read after reset and after a write
    reg_expect(REG_CONFIG, 32'hFFFFFFFF, expected, "CONFIG after reset");
    reg_write(REG_CONFIG, ~expected);
    reg_expect(REG_CONFIG, 32'hFFFFFFFF, expected, "CONFIG after a write");

    // Read in the first cycle after a reset
    reset_then_read(4, REG_CONFIG, data, first_cycle, status);
    check(status == ACCESS_OK && data == expected, $sformatf(
          "CONFIG read presented in the first cycle after reset: 0x%08h", data));
    check(first_cycle, "CONFIG read accepted in the first cycle after reset");

    // Read while a frame runs
    begin
      int id = new_job("testsrc2", 128, 64, 1'b0, widest(8), RATE_MIDDLE);
      longint unsigned start;
      tb_result_t result;
      if (id < 0) return;
      start_job(id, 16'hB000, start);
      cycles(300);
      reg_expect(REG_CONFIG, 32'hFFFFFFFF, expected, "CONFIG while a frame runs");
      wait_result(frame_limit(id), result);
      finish_job(id, 16'hB000, EXPECT_MODEL, 1'b0, start, result, 1'b0);
    end
  endtask

  // A job whose planes break the three-lane build's alignment is coded as on the two-lane
  // builds, and rejected before any memory traffic on the three-lane build
  task run_aligned(int id, int tag, string what);
    int failed_before = failed;
    if (id < 0) return;
    $display("  %s: Y_STRIDE %0d, C_STRIDE %0d, Y, Cb and Cr at %0d, %0d and %0d mod 64", what,
             tb_job_stride(id, 0), tb_job_stride(id, 1), tb_job_addr(id, 0) % 64,
             tb_job_addr(id, 1) % 64, tb_job_addr(id, 2) % 64);
    if (plane_align > 32) begin
      run_rejected(id, tag, what);
      return;
    end
    run_checked(id, tag, RESULT_OK);
    check(failed == failed_before, $sformatf("%s: coded at a plane alignment of %0d", what,
                                             plane_align));
  endtask

  // A valid frame shows that a rejected descriptor left nothing behind
  task align_recovery(int tag);
    int id = new_job("mandelbrot", 128, 64, 1'b1, widest(8), RATE_MIDDLE);
    mem_defaults();
    run_checked(id, tag);
  endtask

  task test_align_stride();
    int tag = 16'hB100;
    int id;

    // Move Y_STRIDE and C_STRIDE to 32 on a 16 x 16 4:2:2 frame
    id = new_job("ramp", 16, 16, 1'b0, 1, RATE_MIDDLE, 2048);
    if (id >= 0) begin
      for (int c = 0; c < 3; c++) tb_job_place(id, c, 32, 0);
    end
    run_aligned(id, tag++, "Y_STRIDE and C_STRIDE of 32");

    // Move C_STRIDE of a 128 x 64 4:2:2 frame to 160
    id = new_job("testsrc2", 128, 64, 1'b0, widest(8), RATE_MIDDLE);
    if (id >= 0) begin
      tb_job_place(id, 1, 160, 0);
      tb_job_place(id, 2, 160, 0);
    end
    run_aligned(id, tag++, "C_STRIDE of 160");

    // Move ALPHA_STRIDE of a 128 x 64 frame with alpha to 288
    id = new_job("testsrc2", 128, 64, 1'b0, widest(8), RATE_MIDDLE, 0, 0, 1, "luma");
    if (id >= 0) tb_job_place(id, 3, 288, 0);
    run_aligned(id, tag++, "ALPHA_STRIDE of 288");

    align_recovery(tag++);
  endtask

  task test_align_addr();
    int tag = 16'hB200;
    int id;

    // Move Y_ADDR by 32 bytes
    id = new_job("testsrc2", 128, 64, 1'b0, widest(8), RATE_MIDDLE);
    if (id >= 0) tb_job_place(id, 0, 0, 32);
    run_aligned(id, tag++, "Y_ADDR moved by 32 bytes");

    // Move CR_ADDR of a 4:4:4 frame by 32 bytes
    id = new_job("mandelbrot", 128, 64, 1'b1, widest(8), RATE_MIDDLE);
    if (id >= 0) tb_job_place(id, 2, 0, 32);
    run_aligned(id, tag++, "CR_ADDR moved by 32 bytes");

    // Move ALPHA_ADDR by 32 bytes
    id = new_job("testsrc2", 128, 64, 1'b0, widest(8), RATE_MIDDLE, 0, 0, 1, "luma");
    if (id >= 0) tb_job_place(id, 3, 0, 32);
    run_aligned(id, tag++, "ALPHA_ADDR moved by 32 bytes");

    align_recovery(tag++);
  endtask

  // Proxy strides of 32 bytes more than a 64-byte multiple, and a proxy plane moved by 32
  task test_align_proxy_stride();
    string names[3] = '{
        "PROXY_Y_STRIDE of 160",
        "PROXY_C_STRIDE of 96",
        "PROXY_CR_ADDR moved by 32 bytes"
    };
    int tag = 16'hB300;
    if (max_width < PROXY_MIN_SIZE) begin
      fail($sformatf("build of MAX_WIDTH %0d takes no proxy descriptor", max_width));
      return;
    end
    foreach (names[k]) begin
      int id = proxy_job("testsrc2", 128, 64, 1'b0, widest(8), RATE_MIDDLE);
      int failed_before = failed;
      int unsigned ar_before = ctl.ar_count;
      int unsigned aw_before = ctl.aw_count;
      if (id < 0) continue;
      case (k)
        0: tb_job_proxy_move(id, 0, 160, 0);
        1: tb_job_proxy_move(id, 1, 96, 0);
        default: tb_job_proxy_move(id, 2, 0, 32);
      endcase
      $display("  %s", names[k]);
      if (plane_align > 32) begin
        run_proxy_job(id, tag++, RESULT_INVALID);
        check(failed == failed_before && ctl.ar_count == ar_before && ctl.aw_count == aw_before,
              $sformatf("%s: invalid, no memory traffic", names[k]));
      end else begin
        run_proxy_job(id, tag++);
        check(failed == failed_before, $sformatf("%s: coded at a plane alignment of %0d",
                                                 names[k], plane_align));
      end
    end
    proxy_recovery(tag++);
  endtask
