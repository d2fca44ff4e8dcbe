// Top-level tests of the scale choice, the formats and errors that meet an abort

  // Load a picture file of the tests' own making
  function int case_job(string name, int width, int height, bit chroma444, int depth, int slice_mbs,
                        longint unsigned target);
    string format = $sformatf("%sp%0d", chroma444 ? "444" : "422", depth);
    string path = $sformatf("%s/%s_%0dx%0d_%s.yuv", clip_dir, name, width, height, format);
    int id = tb_job_create(width, height, int'(chroma444), depth, slice_mbs);
    if (tb_job_picture(id, "clip", path, 1) != 0) begin
      fail($sformatf("picture %s cannot be loaded", path));
      tb_job_free(id);
      return -1;
    end
    tb_job_buffers(id, int'(target), int'(max_frame_bytes(id, width, height, chroma444)));
    return id;
  endfunction

  // A slice coded above its smallest fitting scale, as the two-pass search defines
  task test_rising();
    int target = plus_int("target", 0);
    int id;
    if (target == 0) begin
      fail("rising: no +target");
      return;
    end
    id = case_job("rising", 16, 16, 1'b0, 10, 1, target);
    if (id < 0) return;
    run_checked(id, 16'h6000);
    check(tb_last_smaller_fit() == 1, $sformatf(
          "model: slice 0 also fits below its chosen scale (%0d slices)", tb_last_smaller_fit()));
  endtask

  // A DC difference at scale 1 that needs the 32-bit DC escape
  task test_escape_dc();
    int id = case_job("escape", 16, 16, 1'b0, 10, 1, 1024);
    if (id < 0) return;
    run_checked(id, 16'h6010);
  endtask

  // Every chroma format and bit depth at every slice width, with edges in both directions
  task test_formats();
    string kinds[4] = '{"ramp", "blocks", "flatnoise", "random"};
    int tag = 16'h6100;
    for (int chroma = 0; chroma < 2; chroma++) begin
      for (int depth = 10; depth <= 12; depth += 2) begin
        for (int slice_mbs = 1; slice_mbs <= max_slice_mb; slice_mbs *= 2) begin
          int id = tb_job_create(72, 24, chroma, depth, slice_mbs);
          longint unsigned target = rate_target(72, 24, chroma == 1, RATE_MIDDLE);
          void'(tb_job_picture(id, kinds[tag%4], "", tag));
          tb_job_buffers(id, int'(target), int'(max_frame_bytes(id, 72, 24, chroma == 1)));
          run_checked(id, tag++);
        end
      end
    end
  endtask

  // Wait for a number of completed read bursts or write responses
  task wait_count(bit responses, int unsigned count, int unsigned limit, output bit reached);
    int unsigned waited = 0;
    while ((responses ? ctl.b_count : ctl.r_bursts) < count && waited < limit) begin
      @(negedge ctl.clk);
      waited++;
    end
    reached = (responses ? ctl.b_count : ctl.r_bursts) >= count;
  endtask

  // Abort while a read or write error flushes the frame, and an error while an abort does
  task test_error_abort();
    int tag = 16'h6200;
    for (int kind = 0; kind < 4; kind++) begin
      int id = new_job("testsrc2", 128, 64, 1'b0, 8, kind < 2 ? RATE_MIDDLE : RATE_HIGH);
      longint unsigned start;
      tb_result_t result;
      bit reached;
      int expect_code;
      if (id < 0) continue;
      case (kind)
        0: begin
          $display("  abort after a read error response");
          ctl.rd_error_burst = ctl.ar_count + tb_job_read_beats(id) / 32;
          start_job(id, tag, start);
          wait_count(1'b0, ctl.rd_error_burst + 1, frame_limit(id), reached);
          expect_code = RESULT_READ_ERROR;
        end
        1: begin
          $display("  read error response during an abort");
          start_job(id, tag, start);
          wait_until_reads(tb_job_read_beats(id) / 4, frame_limit(id), reached);
          ctl.rd_error_burst = ctl.ar_count - 1;
          expect_code = RESULT_ABORTED;
        end
        2: begin
          $display("  abort after a write error response");
          ctl.wr_error_burst = ctl.aw_count;
          start_job(id, tag, start);
          wait_count(1'b1, ctl.wr_error_burst + 1, frame_limit(id), reached);
          expect_code = RESULT_WRITE_ERROR;
        end
        default: begin
          $display("  write error response during an abort");
          ctl.aw_hold = 1'b1;
          start_job(id, tag, start);
          while (!ctl.awvalid && ctl.cycle < start + frame_limit(id)) @(negedge ctl.clk);
          reached = ctl.awvalid;
          ctl.wr_error_burst = ctl.aw_count;
          expect_code = RESULT_ABORTED;
        end
      endcase
      if (!reached) begin
        fail("frame did not reach the point of the abort");
        reset_block();
        tb_job_free(id);
        mem_defaults();
        continue;
      end

      // Two aborts, the second while the first flush runs
      reg_write(REG_CONTROL, 32'h1);
      reg_write(REG_CONTROL, 32'h1);
      ctl.aw_hold = 1'b0;
      wait_result(frame_limit(id), result);
      finish_job(id, tag++, expect_code, 1'b0, start, result);
      mem_defaults();
      recovery_frame(tag++);
    end
  endtask

  // Abort near an output buffer overflow; the first event decides the code
  task test_overflow_abort();
    int tag = 16'h6300;
    int id = new_job("mandelbrot", 128, 64, 1'b0, 4, RATE_HIGH);
    longint unsigned size;
    longint unsigned start;
    longint unsigned length;
    int delays[$];
    int expect_code;
    tb_result_t result;
    if (id < 0) return;
    size = tb_job_data_offset(id) + (tb_job_model_bytes(id) - tb_job_data_offset(id)) / 8;
    tb_job_free(id);

    // Measure the overflow frame alone
    id = new_job("mandelbrot", 128, 64, 1'b0, 4, RATE_HIGH, 0, size);
    start_job(id, tag, start);
    wait_result(frame_limit(id), result);
    length = result.cycle - start;
    finish_job(id, tag++, RESULT_OVERFLOW, 1'b0, start, result, 1'b0);

    // Abort at points before the end of that frame
    delays = '{400, 250, 150, 90, 50, 25, 10};
    foreach (delays[k]) begin
      if (length <= delays[k]) continue;
      id = new_job("mandelbrot", 128, 64, 1'b0, 4, RATE_HIGH, 0, size);
      start_job(id, tag, start);
      while (ctl.cycle < start + length - delays[k]) @(negedge ctl.clk);
      reg_write(REG_CONTROL, 32'h1);
      wait_result(frame_limit(id), result);
      $display("  abort %0d cycles before the overflow frame's end gives code %0d", delays[k],
               result.word[3:0]);
      expect_code = result.seen && result.word[3:0] == RESULT_ABORTED ? RESULT_ABORTED :
          RESULT_OVERFLOW;
      finish_job(id, tag++, expect_code, 1'b0, start, result, 1'b0);
    end
    recovery_frame(tag);
  endtask

  // Abort while an invalid head is loaded, and a submit into a full queue during an abort
  task test_queue_abort();
    int id = small_job();
    tb_desc d = job_desc(id, 16'h6400);
    int frame;
    longint unsigned start;
    bit reached;
    bit [31:0] word, bytes;

    // Invalid descriptor with aborts written as it is loaded
    d.format = invalid_format();
    reg_write(REG_IRQ_ENABLE, 32'h0);
    write_desc(d);
    reg_write(REG_SUBMIT, 1);
    for (int i = 0; i < 4; i++) reg_write(REG_CONTROL, 32'h1);
    wait_results(1, 4000, reached);
    pop_result(word, bytes);
    check(reached && word[3:0] == RESULT_INVALID && word[31:16] == 16'h6400, $sformatf(
          "invalid descriptor under aborts gives code 5: 0x%08h", word));

    // Fill the queue behind a running frame, abort it, and submit once more
    frame = new_job("testsrc2", 128, 64, 1'b0, 8, RATE_MIDDLE);
    if (frame < 0) begin
      tb_job_free(id);
      return;
    end
    start_job(frame, 16'h6410, start);
    reg_write(REG_IRQ_ENABLE, 32'h0);
    reg_write(REG_FORMAT, invalid_format());
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      reg_write(REG_TAG, 32'h6420 + i);
      reg_write(REG_SUBMIT, 1);
    end
    reg_expect(REG_STATUS, 32'h00000F06, 32'h00000806, "queue full behind the running frame");
    reg_write(REG_CONTROL, 32'h1);
    reg_write(REG_TAG, 32'h64FF);
    reg_write(REG_SUBMIT, 1);
    reg_expect(REG_ERROR, 32'h3, 32'h1, "submit into the full queue during the abort is refused");
    reg_write(REG_ERROR, 32'h1);

    // Aborted frame, then the eight invalid descriptors in order
    wait_results(1, frame_limit(frame), reached);
    if (!reached) begin
      fail("no result for the aborted frame (hang)");
      reset_block();
      tb_job_free(frame);
      tb_job_free(id);
      return;
    end
    pop_result(word, bytes);
    check(word[3:0] == RESULT_ABORTED && word[31:16] == 16'h6410, $sformatf(
          "aborted frame result 0x%08h", word));
    tb_job_free(frame);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      wait_results(1, 4000, reached);
      pop_result(word, bytes);
      check(reached && word[3:0] == RESULT_INVALID && word[31:16] == 16'h6420 + i, $sformatf(
            "queued result %0d: 0x%08h", i, word));
    end
    reg_expect(REG_RESULT, 32'hFFFFFFFF, 32'h0, "no result for the refused submit");
    reg_write(REG_IRQ_STATUS, 32'h7);
    tb_job_free(id);
    recovery_frame(16'h6430);
  endtask
