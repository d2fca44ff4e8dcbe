// Top-level tests of every shipped build

function string build_name();
  return
      $sformatf("MAX_SLICE_MB=%0d AXI_DATA_W=%0d MAX_WIDTH=%0d", max_slice_mb, data_w, max_width);
endfunction

// Run a descriptor that must be rejected before any memory traffic
task run_rejected(int id, int tag, string what);
  int unsigned ar_before = ctl.ar_count;
  int unsigned aw_before = ctl.aw_count;
  int failed_before = failed;
  run_checked(id, tag, RESULT_INVALID);
  check(failed == failed_before && ctl.ar_count == ar_before && ctl.aw_count == aw_before,
        $sformatf("%s: invalid, no memory traffic", what));
endtask

// A clean frame at the build's widest slice shows that the block recovered
task build_recovery(int tag, bit chroma444);
  int id;
  mem_defaults();
  id =
      new_job(chroma444 ? "mandelbrot" : "testsrc2", 128, 64, chroma444, max_slice_mb, RATE_MIDDLE);
  run_checked(id, tag);
endtask

// Both formats at every slice width up to the build's maximum
task test_build_frames();
  int tag = 16'h6000;
  for (int sw = 1; sw <= max_slice_mb; sw *= 2) begin
    for (int f = 0; f < 2; f++) begin
      int id = new_job(f == 0 ? "testsrc2" : "mandelbrot", 128, 64, f == 1, sw, RATE_MIDDLE);
      run_checked(id, tag++, EXPECT_MODEL, 1'b1);
    end
  end

  // Pictures exactly as wide as the build allows
  for (int f = 0; f < 2; f++) begin
    int id = new_job("ramp", max_width, 16, f == 1, max_slice_mb, RATE_HIGH, 0, 0, tag);
    run_checked(id, tag++);
  end
endtask

// Requests beyond the build's limits are invalid descriptors
task test_build_invalid();
  int id;
  if (max_slice_mb < 8) begin
    id = new_job("ramp", 64, 32, 1'b0, 2 * max_slice_mb, RATE_HIGH);
    run_rejected(id, 16'h6100, $sformatf("slice width %0d above MAX_SLICE_MB", 2 * max_slice_mb));
  end else begin
    $display("  note: slice width 8 is the widest the format has, so no wider request exists");
  end
  id = new_job("ramp", max_width + 16, 16, 1'b0, 1, RATE_HIGH);
  run_rejected(id, 16'h6101, $sformatf("width %0d above MAX_WIDTH", max_width + 16));
  id = new_job("ramp", max_width + 16, 16, 1'b1, 1, RATE_HIGH);
  run_rejected(id, 16'h6102, $sformatf("4:4:4 width %0d above MAX_WIDTH", max_width + 16));

  // A valid frame afterwards
  build_recovery(16'h6103, 1'b0);
endtask

// Abort after a third of the picture is read, mid-slice
task test_build_abort();
  int tag = 16'h6200;
  for (int kind = 0; kind < 2; kind++) begin
    int id = new_job(
        kind == 0 ? "testsrc2" : "mandelbrot",
        128,
        64,
        kind == 1,
        kind == 0 ? max_slice_mb : 1,
        RATE_MIDDLE
    );
    longint unsigned start;
    tb_result_t result;
    bit reached;
    if (id < 0) continue;
    start_job(id, tag, start);
    wait_until_reads(tb_job_read_beats(id) / 3, frame_limit(id), reached);
    if (!reached) begin
      fail("frame read too little to abort mid-slice");
      reset_block();
      tb_job_free(id);
      continue;
    end
    reg_write(REG_CONTROL, 32'h1);
    wait_result(frame_limit(id), result);
    finish_job(id, tag++, RESULT_ABORTED, 1'b0, start, result);
    build_recovery(tag++, kind == 1);
  end
endtask

// SLVERR on the first beat and DECERR mid-burst, half way through the picture
task test_build_read_error();
  int tag = 16'h6300;
  for (int kind = 0; kind < 2; kind++) begin
    int id = new_job(
        kind == 0 ? "testsrc2" : "mandelbrot", 128, 64, kind == 1, max_slice_mb, RATE_MIDDLE
    );
    int bursts;
    if (id < 0) continue;
    bursts = tb_job_read_beats(id) * read_unit / (read_data_w / 8) / 16;
    ctl.rd_error_burst = ctl.ar_count + bursts / 2;
    ctl.rd_error_resp = kind == 0 ? 2'b10 : 2'b11;
    ctl.rd_error_beat = kind == 0 ? 0 : 7;
    run_checked(id, tag++, RESULT_READ_ERROR);
    build_recovery(tag++, kind == 1);
  end
endtask

// One larger frame at the widest slice, timed from submit to result
task test_build_speed();
  int width = max_width < 512 ? max_width : 512;
  int id = new_job(width == 512 ? "testsrc2" : "ramp", width, 128, 1'b0, max_slice_mb, RATE_MIDDLE);
  int frames_before = frame_count;
  real cycles_before = block_cycles_sum;
  longint unsigned blocks_before = blocks_sum;
  run_checked(id, 16'h6400);
  if (frame_count == frames_before) begin
    fail("no timed frame, so no cycles-per-block figure");
    return;
  end
  $display("cycles per 8x8 block, %0dx128 4:2:2 at slice width %0d, build %s: %.2f", width,
           max_slice_mb, build_name(),
           (block_cycles_sum - cycles_before) / real'(blocks_sum - blocks_before));
endtask
