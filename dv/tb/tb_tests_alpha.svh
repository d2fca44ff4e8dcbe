// Top-level tests of the alpha plane

  // Run an alpha test by name; found stays clear for any other name
  task run_alpha(string name, output bit found);
    found = 1'b1;
    case (name)
      "alpha_regs": test_alpha_regs();
      "alpha_clips": test_alpha_clips();
      "alpha_clip": test_alpha_clip();
      "alpha_flat": test_alpha_flat();
      "alpha_matte": test_alpha_matte();
      "alpha_longest": test_alpha_longest();
      "alpha_noise_low": test_alpha_noise_low();
      "alpha_odd": test_alpha_odd();
      "alpha_read_error": test_alpha_read_error();
      "alpha_abort": test_alpha_abort();
      "alpha_reset": test_alpha_reset();
      "alpha_queue": test_alpha_queue();
      "alpha_stride_zero": test_alpha_stride_zero();
      "alpha_ignored": test_alpha_ignored();
      "alpha_invalid": test_alpha_invalid();
      "alpha_regions": test_alpha_regions();
      "build_alpha": test_build_alpha();
      default: found = 1'b0;
    endcase
  endtask

  // Helpers

  function int alpha_job(string source, int width, int height, bit chroma444, int slice_mbs,
                         int rate, string alpha, longint unsigned target = 0, int seed = 1,
                         int pad = -1);
    return new_job(source, width, height, chroma444, slice_mbs, rate, target, 0, seed, alpha, pad);
  endfunction

  function int widest(int slice_mbs);
    return slice_mbs < max_slice_mb ? slice_mbs : max_slice_mb;
  endfunction

  // Run a job with a descriptor of the test's own
  task run_desc(int id, int tag, tb_desc d, int expect_code = EXPECT_MODEL);
    bit skip;
    skip_after_hangs(skip);
    if (skip) begin
      if (id >= 0) tb_job_free(id);
      return;
    end
    last_hang = 1'b0;
    run_job(id, tag, expect_code, 1'b0, d);
    if (last_hang) hangs++;
  endtask

  // A clean alpha frame after an error shows that the block recovered
  task alpha_recovery(int tag, bit chroma444);
    int id;
    mem_defaults();
    id = alpha_job(chroma444 ? "mandelbrot" : "testsrc2", 128, 64, chroma444, max_slice_mb,
                   RATE_MIDDLE, "luma");
    run_checked(id, tag);
  endtask

  // The model's figures of the last job are set only when its result was checked
  function bit model_figures_valid(int id);
    return id >= 0 && !last_hang && hangs < 2;
  endfunction

  // AXI beats of the job's alpha samples
  function int alpha_axi_beats(int id);
    return tb_job_alpha_beats(id) * read_unit / (read_data_w / 8);
  endfunction

  // Registers

  task test_alpha_regs();
    bit [11:0] addr[3] = '{REG_ALPHA_ADDR_LO, REG_ALPHA_ADDR_HI, REG_ALPHA_STRIDE};
    bit [31:0] mask[3] = '{32'hFFFFFFFF, 32'h000000FF, 32'h00FFFFFF};
    bit first_cycle;
    bit [31:0] data;
    access_status_e status;

    // Check reset values
    foreach (addr[i]) reg_expect(addr[i], 32'hFFFFFFFF, 32'h0, "alpha register after reset");
    reg_expect(REG_FORMAT, 32'h01000000, 32'h0, "FORMAT alpha enable after reset");

    // Read back in each write order
    for (int pass = 0; pass < 3; pass++) begin
      driver.order = write_order_e'(ORDER_TOGETHER + pass);
      foreach (addr[i]) begin
        bit [31:0] pattern = (pass == 1) ? 32'hA5A5A5A5 : (pass == 2) ? $urandom : 32'h5A5A5A5A;
        reg_write(addr[i], pattern);
        reg_expect(addr[i], mask[i], pattern, $sformatf(
                   "alpha staging register, write order %0d", driver.order));
      end
      data = pass == 1 ? 32'h00080A00 : 32'h01080A00;
      reg_write(REG_FORMAT, data);
      reg_expect(REG_FORMAT, 32'h010F0F03, data, "FORMAT with the alpha enable bit");
    end
    driver.order = ORDER_TOGETHER;

    // Writing the alpha fields leaves the rest of the descriptor alone
    reg_write(REG_TAG, 32'h0000BEEF);
    reg_write(REG_C_STRIDE, 32'h00000440);
    reg_write(REG_ALPHA_ADDR_LO, 32'hFFFFFFFF);
    reg_write(REG_ALPHA_STRIDE, 32'hFFFFFFFF);
    reg_expect(REG_TAG, 32'h0000FFFF, 32'h0000BEEF, "TAG after alpha writes");
    reg_expect(REG_C_STRIDE, 32'h0000FFFF, 32'h00000440, "C_STRIDE after alpha writes");
    reg_expect(REG_ALPHA_STRIDE, 32'hFF000000, 32'h0, "ALPHA_STRIDE bits 31:24 read zero");

    // Reset clears the alpha fields
    reset_then_read(2, REG_ALPHA_STRIDE, data, first_cycle, status);
    check(status == ACCESS_OK && first_cycle && data == 0, $sformatf(
          "ALPHA_STRIDE read in the first cycle after reset: 0x%08h", data));
    reg_expect(REG_ALPHA_ADDR_LO, 32'hFFFFFFFF, 32'h0, "ALPHA_ADDR_LO cleared by reset");
    reg_expect(REG_FORMAT, 32'h01000000, 32'h0, "alpha enable cleared by reset");
  endtask

  // Clips

  // Alpha from the luma of each clip, at one slice width and chroma format
  task test_alpha_clips();
    string sources[3] = '{"testsrc2", "mandelbrot", "noise"};
    int widths[3] = '{128, 256, 66};
    int heights[3] = '{64, 48, 32};
    int slice_mbs = plus_int("sw", 8);
    bit chroma444 = plus_string("fmt", "422") == "444";
    string rates = plus_string("rates", "middle");
    int tag = 16'h7000;
    for (int r = RATE_LOW; r <= RATE_HIGH; r++) begin
      string rate_name = r == RATE_LOW ? "low" : r == RATE_MIDDLE ? "middle" : "high";
      bit wanted = 0;
      for (int k = 0; k + rate_name.len() <= rates.len(); k++) begin
        if (rates.substr(k, k + rate_name.len() - 1) == rate_name) wanted = 1;
      end
      if (!wanted) continue;
      foreach (sources[s]) begin
        for (int z = 0; z < 3; z++) begin
          int id = alpha_job(sources[s], widths[z], heights[z], chroma444, slice_mbs, r, "luma");
          run_checked(id, tag++);
        end
      end
    end
  endtask

  // One clip with alpha from its luma, with +timed checking the cycles per colour block
  // The alpha plane adds four blocks' worth of samples to every macroblock, so
  // the budget of 4.4 cycles per 8x8 block becomes 4.4 x 12 / 8 = 6.6 cycles
  // per colour block in 4:2:2 and 4.4 x 16 / 12 = 5.87 in 4:4:4. The three-lane
  // build scales its 4:4:4 budget of 3.6 the same way, to 4.8.
  task test_alpha_clip();
    string source = plus_string("clip", "testsrc2");
    bit chroma444 = plus_string("fmt", "422") == "444";
    int width = plus_int("w", 128);
    int height = plus_int("h", 64);
    int slice_mbs = plus_int("sw", 8);
    real target = !chroma444 ? 6.6 : num_lanes == 3 ? 4.8 : 5.87;
    int frames_before = frame_count;
    real cycles_before = block_cycles_sum;
    longint unsigned blocks_before = blocks_sum;
    real per_block;
    int id = alpha_job(
        source, width, height, chroma444, slice_mbs, rate_of(plus_string("rate", "middle")), "luma"
    );
    mark_case(id, CASE_ALPHA_LARGE);
    run_checked(id, 16'h7100);
    if (!$test$plusargs("timed")) return;

    // Time the frame of this test only
    if (frame_count == frames_before) begin
      fail("no timed alpha frame, so no cycles-per-block figure");
      return;
    end
    per_block = (block_cycles_sum - cycles_before) / real'(blocks_sum - blocks_before);
    $display("cycles per 8x8 colour block with alpha, %0dx%0d %s at slice width %0d: %.2f, target at most %.2f",
             width, height, chroma444 ? "4:4:4 12-bit" : "4:2:2 10-bit", slice_mbs, per_block,
             target);
    check(per_block <= target, $sformatf(
          "%.2f cycles per colour block within %.2f", per_block, target));
  endtask

  // Flat alpha

  task test_alpha_flat();
    string kinds[2] = '{"opaque", "transparent"};
    test_case_e cases[2] = '{CASE_ALPHA_OPAQUE, CASE_ALPHA_TRANSPARENT};
    int tag = 16'h7200;
    for (int f = 0; f < 2; f++) begin
      foreach (kinds[k]) begin
        for (int picture = 0; picture < 2; picture++) begin
          int id = alpha_job(picture == 0 ? "testsrc2" : "gray", 128, 64, f == 1,
                             widest(picture == 0 ? 8 : 1), RATE_MIDDLE, kinds[k]);
          mark_case(id, cases[k]);
          run_checked(id, tag++);
          if (model_figures_valid(id)) begin
            $display("  model: %s alpha, %0d bytes of alpha data in the largest slice", kinds[k],
                     tb_last_alpha_max());
          end
        end
      end
    end
  endtask

  // Hard-edged matte of opaque shapes on a transparent ground
  task test_alpha_matte();
    int tag = 16'h7300;
    for (int f = 0; f < 2; f++) begin
      for (int sw = 1; sw <= max_slice_mb; sw *= 8) begin
        int id = alpha_job("mandelbrot", 256, 48, f == 1, sw, RATE_MIDDLE, "matte");
        mark_case(id, CASE_ALPHA_MATTE);
        run_checked(id, tag++);
      end
    end
  endtask

  // Longest alpha codes beside the longest luma and chroma codes at scale 1, with the
  // format's longest-code pattern and with half-range steps after flat runs
  task test_alpha_longest();
    int tag = 16'h7400;
    int slice_mbs = max_slice_mb;
    int width = 16 * slice_mbs < 64 ? 64 : 16 * slice_mbs;
    for (int k = 0; k < 4; k++) begin
      bit chroma444 = k % 2 == 1;
      string pattern = k < 2 ? "longest" : "runs";
      longint unsigned huge = tb_data_offset(width, 32, slice_mbs);
      int id;
      huge += 6 * tb_num_slices(width, 32, slice_mbs) + (width / 16) * 2 * (chroma444 ? 4096 : 3072);
      id = new_job("checker", width, 32, chroma444, slice_mbs, RATE_HIGH, huge, huge, 1, pattern);
      if (id < 0) continue;
      mark_case(id, k < 2 ? CASE_ALPHA_LONGEST : CASE_ALPHA_STEPS);
      run_checked(id, tag++);
      if (!model_figures_valid(id)) continue;
      $display("  model: %s alpha pattern, largest alpha data of a slice: %0d bytes, format bound %0d (1,024 a macroblock at slice width %0d)",
               pattern, tb_last_alpha_max(), 1024 * slice_mbs, slice_mbs);
      $display("  model: largest %s slice with alpha: %0d bytes, slice table entry limit 65,535",
               chroma444 ? "4:4:4" : "4:2:2", tb_last_slice_max());
      check(tb_last_alpha_max() <= 1024 * slice_mbs, $sformatf(
            "alpha data of %0d bytes within %0d", tb_last_alpha_max(), 1024 * slice_mbs));
      check(tb_last_slice_max() <= 65535, $sformatf(
            "slice of %0d bytes fits the 16-bit slice table entry", tb_last_slice_max()));
    end
  endtask

  // Noise alpha alone over every budget at the lowest rate
  task test_alpha_noise_low();
    int tag = 16'h7500;
    for (int f = 0; f < 2; f++) begin
      for (int sw = 1; sw <= max_slice_mb; sw *= 8) begin
        int id = alpha_job("noise", 128, 64, f == 1, sw, RATE_LOW, "noise", 0, tag);
        int slices = tb_num_slices(128, 64, sw);
        mark_case(id, CASE_ALPHA_OVERRUN);
        run_checked(id, tag++);
        if (!model_figures_valid(id)) continue;
        $display("  model: %0d of %0d slices over budget on alpha alone, %0d at scale 64, %0d over budget",
                 tb_last_alpha_over(), slices, tb_last_scale64(), tb_last_overruns());
        check(tb_last_alpha_over() > 0 && tb_last_scale64() >= tb_last_alpha_over(), $sformatf(
              "slices over budget on alpha alone are coded at 64 (%0d of %0d)",
              tb_last_alpha_over(), slices));
        check(tb_last_overruns() == slices, $sformatf(
              "overrun carried: %0d of %0d slices over budget", tb_last_overruns(), slices));
      end
    end
  endtask

  // Odd sizes with a narrow last slice column and replicated edges
  task test_alpha_odd();
    int sizes[4][2] = '{'{81, 37}, '{50, 20}, '{17, 17}, '{33, 16}};
    string kinds[2] = '{"ramp", "matte"};
    int tag = 16'h7600;
    for (int sw = 1; sw <= max_slice_mb; sw *= 2) begin
      for (int z = 0; z < 4; z++) begin
        for (int f = 0; f < 2; f++) begin
          int id = alpha_job("ramp", sizes[z][0], sizes[z][1], f == 1, sw, RATE_HIGH,
                             kinds[(z+f)%2], 0, tag);
          if ((sizes[z][0] + 15) / 16 % sw != 0) mark_case(id, CASE_ALPHA_NARROW);
          run_checked(id, tag++);
        end
      end
    end
  endtask

  // Errors, aborts and resets

  // SLVERR and DECERR on bursts of the alpha plane
  task test_alpha_read_error();
    int tag = 16'h7700;
    for (int kind = 0; kind < 3; kind++) begin
      int id = alpha_job("testsrc2", 128, 64, kind == 2, widest(kind == 1 ? 1 : 8), RATE_MIDDLE,
                         "luma");
      int unsigned errors_before = ctl.alpha_errors;
      if (id < 0) continue;

      // Bursts are at most 16 beats, so beats / 32 is a burst in the plane's first half
      ctl.rd_error_alpha_burst = ctl.alpha_ar_count + (kind == 2 ? 0 : alpha_axi_beats(id) / 32);
      ctl.rd_error_resp = kind == 1 ? 2'b11 : 2'b10;
      ctl.rd_error_beat = kind == 1 ? 7 : 0;
      mark_case(id, CASE_ALPHA_READ_ERROR);
      run_checked(id, tag++, RESULT_READ_ERROR);
      check(ctl.alpha_errors != errors_before, $sformatf(
            "error response given on alpha burst %0d", ctl.rd_error_alpha_burst));
      mem_defaults();
      alpha_recovery(tag++, kind == 2);
    end
  endtask

  // Abort while the alpha plane of a slice in the middle of the frame is read
  task test_alpha_abort();
    int tag = 16'h7800;
    int eighths[3] = '{4, 3, 5};
    for (int kind = 0; kind < 3; kind++) begin
      int id = alpha_job(kind == 1 ? "mandelbrot" : "testsrc2", kind == 2 ? 256 : 128,
                         kind == 2 ? 48 : 64, kind == 1, widest(kind == 0 ? 8 : kind == 1 ? 1 : 2),
                         RATE_MIDDLE, "luma");
      longint unsigned start;
      tb_result_t result;
      int unsigned total, first;
      int unsigned waited = 0;
      if (id < 0) continue;
      total = alpha_axi_beats(id);
      first = ctl.alpha_r_beats;
      start_job(id, tag, start);
      while (ctl.alpha_r_beats - first < total * eighths[kind] / 8 && waited < frame_limit(id)) begin
        @(negedge ctl.clk);
        waited++;
      end
      if (ctl.alpha_r_beats - first < total * eighths[kind] / 8) begin
        fail($sformatf("frame read %0d of %0d alpha beats, too few to abort mid-slice",
                       ctl.alpha_r_beats - first, total));
        reset_block();
        tb_job_free(id);
        continue;
      end
      reg_write(REG_CONTROL, 32'h1);
      $display("  abort after %0d of %0d alpha beats", ctl.alpha_r_beats - first, total);
      mark_case(id, CASE_ALPHA_ABORT);
      wait_result(frame_limit(id), result);
      finish_job(id, tag++, RESULT_ABORTED, 1'b0, start, result);
      alpha_recovery(tag++, kind == 1);
    end
  endtask

  // Reset with alpha reads in flight, then an alpha frame from the first cycle after
  task test_alpha_reset();
    int tag = 16'h7900;
    for (int kind = 0; kind < 2; kind++) begin
      int id = alpha_job("testsrc2", 128, 64, kind == 1, max_slice_mb, RATE_MIDDLE, "luma");
      longint unsigned start;
      bit first_cycle;
      access_status_e access;
      int unsigned waited = 0;
      int unsigned point;
      if (id < 0) continue;
      start_job(id, tag++, start);
      point = ctl.alpha_r_beats + alpha_axi_beats(id) / 3;
      while (ctl.alpha_r_beats < point && waited < frame_limit(id)) begin
        @(negedge ctl.clk);
        waited++;
      end
      check(ctl.alpha_r_beats >= point && ctl.rd_outstanding != 0, $sformatf(
            "reset with a third of the alpha plane read and %0d reads outstanding",
            ctl.rd_outstanding));
      reset_then_write(kind == 1 ? 1 : 3, REG_IRQ_ENABLE, 32'h3, first_cycle, access);
      tb_job_free(id);
      check(access == ACCESS_OK && first_cycle, "access in the first cycle after reset");
      reg_expect(REG_STATUS, 32'h0000FF0F, 32'h00000001, "no result for the frame cut by reset");
      id = alpha_job("mandelbrot", 128, 64, kind == 0, max_slice_mb, RATE_MIDDLE, "matte");
      mark_case(id, CASE_ALPHA_RESET);
      run_checked(id, tag++);
    end
  endtask

  // Queued descriptors that switch alpha on and off
  task test_alpha_queue();
    int ids[$];
    int tags[$];
    longint unsigned starts[$];
    string sources[6] = '{"testsrc2", "mandelbrot", "noise", "testsrc2", "mandelbrot", "testsrc2"};
    string alphas[6] = '{"luma", "", "matte", "", "noise", "luma"};
    mem_defaults();
    reg_write(REG_IRQ_ENABLE, 32'h0);
    for (int i = 0; i < 6; i++) begin
      int id = alpha_job(sources[i], i == 2 ? 66 : 128, i == 2 ? 32 : 64, i % 3 == 1,
                         widest(1 << (i % 4)), RATE_MIDDLE, alphas[i]);
      tb_desc d;
      longint unsigned start;
      if (id < 0) continue;
      d = job_desc(id, 16'h7A00 + i);
      write_desc(d);
      submit(start);
      tb_job_submitted(id);
      mark_case(id, CASE_ALPHA_QUEUE);
      ids.push_back(id);
      tags.push_back(16'h7A00 + i);
      starts.push_back(start);
    end
    foreach (ids[i]) begin
      bit reached;
      tb_result_t result;
      wait_results(1, frame_limit(ids[i]) * 2, reached);
      if (!reached) begin
        fail($sformatf("tag 0x%04h: no result (hang)", tags[i]));
        reset_block();
        for (int k = i; k < ids.size(); k++) begin
          job_case.delete(ids[k]);
          tb_job_free(ids[k]);
        end
        return;
      end
      result.seen  = 1'b1;
      result.irq   = 1'b1;
      result.cycle = ctl.cycle;
      pop_result(result.word, result.bytes);
      finish_job(ids[i], tags[i], EXPECT_MODEL, 1'b0, starts[i], result, 1'b0);
    end
  endtask

  // Alpha off with the alpha fields zero, as a driver without alpha support leaves them
  task test_alpha_stride_zero();
    int tag = 16'h7B00;
    for (int f = 0; f < 2; f++) begin
      for (int written = 0; written < 2; written++) begin
        int id = new_job(f == 0 ? "testsrc2" : "mandelbrot", 128, 64, f == 1, 8, RATE_MIDDLE);
        tb_desc d;
        if (id < 0) continue;
        d = job_desc(id, tag);
        d.write_alpha = written == 1;
        d.alpha_addr = 0;
        d.alpha_stride = 0;
        if (written == 1) mark_case(id, CASE_ALPHA_STRIDE_ZERO);
        run_desc(id, tag++, d);
      end
    end
  endtask

  // Alpha off with garbage in the alpha fields, never read and never checked
  task test_alpha_ignored();
    string names[5] = '{
        "ALPHA_ADDR and ALPHA_STRIDE not multiples of 32",
        "ALPHA_STRIDE zero with ALPHA_ADDR bits 39:32 set",
        "ALPHA_STRIDE below twice the width",
        "a whole alpha plane in memory",
        "every bit set"
    };
    int tag = 16'h7C00;
    foreach (names[i]) begin
      int id = new_job(i % 2 == 0 ? "testsrc2" : "mandelbrot", 128, 64, i % 2 == 1, widest(1 << i),
                       RATE_MIDDLE);
      int plane = -1;
      tb_desc d;
      if (id < 0) continue;
      d = job_desc(id, tag);
      d.write_alpha = 1'b1;
      case (i)
        0: begin
          d.alpha_addr = d.y_addr + 1;
          d.alpha_stride = 2 * 128 + 3;
        end
        1: begin
          d.alpha_addr = 40'hC3_0000_0010;
          d.alpha_stride = 0;
        end
        2: begin
          d.alpha_addr = d.y_addr;
          d.alpha_stride = 32;
        end
        3: begin
          plane = alpha_job("testsrc2", 128, 64, 1'b0, 8, RATE_MIDDLE, "luma");
          d.alpha_addr = tb_job_addr(plane, 5);
          d.alpha_stride = tb_job_stride(plane, 2);
        end
        default: begin
          d.alpha_addr = 40'hFF_FFFF_FFFF;
          d.alpha_stride = 32'hFFFFFFFF;
        end
      endcase
      $display("  alpha off with %s", names[i]);
      mark_case(id, CASE_ALPHA_IGNORED);
      run_desc(id, tag++, d);
      if (plane >= 0) tb_job_free(plane);
    end
  endtask

  // Alpha address and stride rules with the alpha enable bit set
  task test_alpha_invalid();
    int id = alpha_job("testsrc2", 128, 64, 1'b0, 8, RATE_MIDDLE, "luma", 0, 1, 0);
    string names[$];
    if (id < 0) return;
    names = '{
        "ALPHA_ADDR not a multiple of 32",
        "ALPHA_ADDR one byte off",
        "ALPHA_ADDR above 4 GB and 8 bytes off",
        "ALPHA_STRIDE not a multiple of 32",
        "ALPHA_STRIDE below twice the width",
        "ALPHA_STRIDE zero",
        "ALPHA_STRIDE 1"
    };
    reg_write(REG_IRQ_ENABLE, 32'h0);
    foreach (names[i]) begin
      tb_desc d = job_desc(id, 16'h7D00 + i);
      int unsigned ar_before, aw_before;
      bit reached;
      bit [31:0] word, bytes;
      case (i)
        0: d.alpha_addr += 16;
        1: d.alpha_addr += 1;
        2: d.alpha_addr = {8'h01, d.alpha_addr[31:0]} + 8;
        3: d.alpha_stride += 16;
        4: d.alpha_stride = 2 * 128 - 32;
        5: d.alpha_stride = 0;
        default: d.alpha_stride = 1;
      endcase
      write_desc(d);
      ar_before = ctl.ar_count;
      aw_before = ctl.aw_count;
      reg_write(REG_SUBMIT, 1);
      wait_results(1, 4000, reached);
      if (!reached) begin
        fail($sformatf("%s: no result (descriptor %s)", names[i], d.describe()));
        reset_block();
        continue;
      end
      pop_result(word, bytes);
      mark_case(id, CASE_ALPHA_INVALID);
      publish_result(id, word, word[3:0] == RESULT_INVALID && bytes == 0);
      check(
          word[3:0] == RESULT_INVALID && !word[RESULT_INDEX_VALID] &&
                word[31:16] == d.tag[15:0] && bytes == 0,
          $sformatf("%s: result 0x%08h, bytes %0d", names[i], word, bytes));
      check(ctl.ar_count == ar_before && ctl.aw_count == aw_before, $sformatf(
            "%s: no memory traffic", names[i]));
      reg_write(REG_IRQ_STATUS, 32'h7);
    end
    tb_job_free(id);

    // The valid side of the stride rule, a frame with ALPHA_STRIDE exactly 2W
    id = alpha_job("testsrc2", 128, 64, 1'b0, 8, RATE_MIDDLE, "matte", 0, 1, 0);
    if (id >= 0) begin
      check(tb_job_stride(id, 2) == 256, $sformatf(
            "ALPHA_STRIDE of %0d for a width of 128", tb_job_stride(id, 2)));
      run_checked(id, 16'h7D10);
    end
  endtask

  // Clock regions

  // Enabled cycles of the alpha coder and alpha group buffer regions
  task read_alpha_regions(output bit [31:0] counts[2]);
    int coder = alpha_region();
    for (int k = 0; k < 2; k++) reg_read(REG_ACTIVITY + 12'(4 * (coder + k)), counts[k]);
  endtask

  task test_alpha_regions();
    string names[2] = '{"alpha coder", "alpha group buffers"};
    int coder = alpha_region();
    bit [31:0] at_start[2], after_off[2], after_on[2], idle[2], at_end[2];
    int id;

    // Let every gate close after reset
    cycles(256);
    read_alpha_regions(at_start);

    // A frame without alpha, then one with alpha
    id = new_job("testsrc2", 128, 64, 1'b0, 8, RATE_MIDDLE);
    run_checked(id, 16'h7F00);
    read_alpha_regions(after_off);
    id = alpha_job("testsrc2", 128, 64, 1'b0, 8, RATE_MIDDLE, "luma");
    mark_case(id, CASE_ALPHA_REGIONS);
    run_checked(id, 16'h7F01);
    read_alpha_regions(after_on);

    // Idle well past the 64-cycle limit, then twice more
    cycles(256);
    read_alpha_regions(idle);
    cycles(2000);
    read_alpha_regions(at_end);

    for (int k = 0; k < 2; k++) begin
      $display("  region %0d (%s): %0d enabled cycles in the frame without alpha, %0d in the frame with alpha",
               coder + k, names[k], after_off[k] - at_start[k], after_on[k] - after_off[k]);
      check(after_off[k] == at_start[k], $sformatf(
            "region %0d (%s) closed during the frame without alpha", coder + k, names[k]));
      check(after_on[k] != after_off[k], $sformatf(
            "region %0d (%s) enabled during the alpha frame", coder + k, names[k]));
      check(at_end[k] == idle[k], $sformatf(
            "region %0d (%s) not enabled after 64 idle cycles (%0d cycles counted)", coder + k,
            names[k], at_end[k] - idle[k]));
    end
    reg_expect(REG_ACTIVITY + 12'(4 * (coder + 2)), 32'hFFFFFFFF, 32'h0,
               "ACTIVITY past the last region");
  endtask

  // Alpha frames on a shipped build

  task test_build_alpha();
    int tag = 16'h7E00;
    int width = max_width < 256 ? max_width : 256;
    for (int sw = 1; sw <= max_slice_mb; sw *= 2) begin
      for (int f = 0; f < 2; f++) begin
        int id = alpha_job(f == 0 ? "testsrc2" : "mandelbrot", 128, 64, f == 1, sw, RATE_MIDDLE,
                           f == 0 ? "luma" : "matte");
        run_checked(id, tag++);
      end
    end

    // Pictures exactly as wide as the build allows
    for (int f = 0; f < 2; f++) begin
      int id = alpha_job("ramp", max_width, 16, f == 1, max_slice_mb, RATE_HIGH, "ramp", 0, tag);
      run_checked(id, tag++);
    end

    // Read error on the alpha plane, then a clean frame
    begin
      int id = alpha_job("testsrc2", width, 48, 1'b0, max_slice_mb, RATE_MIDDLE, "luma");
      if (id >= 0) begin
        ctl.rd_error_alpha_burst = ctl.alpha_ar_count + alpha_axi_beats(id) / 32;
        mark_case(id, CASE_ALPHA_READ_ERROR);
        run_checked(id, tag++, RESULT_READ_ERROR);
        alpha_recovery(tag++, 1'b1);
      end
    end
  endtask
