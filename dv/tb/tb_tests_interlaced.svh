// Top-level tests of interlaced frames

  // Run an interlaced test by name; found stays clear for any other name
  task run_interlaced(string name, output bit found);
    found = 1'b1;
    case (name)
      "il_regs": test_il_regs();
      "il_clips": test_il_clips();
      "il_clip": test_il_clip();
      "il_odd_height": test_il_odd();
      "il_8k_short": test_il_wide();
      "il_narrow": test_il_narrow();
      "il_patterns": test_il_patterns();
      "il_noise_low": test_il_noise_low();
      "il_alpha": test_il_alpha();
      "il_read_error": test_il_read_error();
      "il_abort": test_il_abort();
      "il_queue": test_il_queue();
      "il_queue_gated": test_il_gated();
      "il_reset": test_il_reset();
      "il_bottom_alone": test_il_order_alone();
      "build_interlaced": test_build_interlaced();
      default: found = 1'b0;
    endcase
  endtask

  // Helpers

  function int field_job(string source, int width, int height, bit chroma444, int slice_mbs,
                         int rate, int field_mode, longint unsigned target = 0,
                         longint unsigned out_size = 0, int seed = 1, string alpha = "");
    return new_job(source, width, height, chroma444, slice_mbs, rate, target, out_size, seed, alpha,
                   -1, field_mode);
  endfunction

  function string field_order(int field_mode);
    return field_mode == FIELDS_BOTTOM_FIRST ? "bottom field first" : "top field first";
  endfunction

  function int other_order(int field_mode);
    return field_mode == FIELDS_TOP_FIRST ? FIELDS_BOTTOM_FIRST : FIELDS_TOP_FIRST;
  endfunction

  // Find a name in a comma-separated plusarg list
  function bit listed(string list, string name);
    for (int k = 0; k + name.len() <= list.len(); k++) begin
      if (list.substr(k, k + name.len() - 1) == name) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Lines of the second coded field of a job
  function int second_field_lines(int id);
    int height = tb_job_param(id, 1);
    return tb_job_param(id, 9) != 0 ? (height + 1) / 2 : height / 2;
  endfunction

  // AXI beats and bursts of one line of every plane of a job; a burst may be split further
  // at a 4 KB boundary
  function void line_traffic(int id, output int beats, output int bursts);
    int bytes = read_data_w / 8;
    int width = tb_job_param(id, 0);
    int chroma = tb_job_param(id, 2) == 1 ? width : (width + 1) / 2;
    int luma_beats = (2 * width + bytes - 1) / bytes;
    int chroma_beats = (2 * chroma + bytes - 1) / bytes;
    int planes = tb_job_param(id, 7) != 0 ? 2 : 1;
    beats  = planes * luma_beats + 2 * chroma_beats;
    bursts = planes * ((luma_beats + 15) / 16) + 2 * ((chroma_beats + 15) / 16);
  endfunction

  function int second_field_bursts(int id);
    int beats, bursts;
    line_traffic(id, beats, bursts);
    return second_field_lines(id) * bursts;
  endfunction

  function int second_field_beats(int id);
    int beats, bursts;
    line_traffic(id, beats, bursts);
    return second_field_lines(id) * beats;
  endfunction

  // A clean interlaced frame after an error shows that the block recovered
  task field_recovery(int tag, bit chroma444, int field_mode);
    int id;
    mem_defaults();
    id = field_job(chroma444 ? "mandelbrot" : "testsrc2", 128, 64, chroma444, max_slice_mb,
                   RATE_MIDDLE, field_mode);
    run_checked(id, tag);
  endtask

  // Registers and formulas

  task test_il_regs();
    bit [31:0] base = 32'h00080A00;
    bit first_cycle;
    bit [31:0] data;
    access_status_e status;

    // Check the reset value
    reg_expect(REG_FORMAT, 32'h06000000, 32'h0, "FORMAT bits 25 and 26 after reset");

    // Read back every combination of the two bits, with and without alpha
    for (int pass = 0; pass < 3; pass++) begin
      driver.order = write_order_e'(ORDER_TOGETHER + pass);
      for (int bits = 0; bits < 8; bits++) begin
        data = base | {5'd0, 3'(bits), 24'd0};
        reg_write(REG_FORMAT, data);
        reg_expect(REG_FORMAT, 32'h070F0F03, data, $sformatf(
                   "FORMAT with bits 26:24 = %0d%0d%0d, write order %0d", bits[2], bits[1],
                   bits[0], driver.order));
      end
    end
    driver.order = ORDER_TOGETHER;

    // Writing the bits leaves the neighbouring fields alone
    reg_write(REG_SIZE, 32'h00210040);
    reg_write(REG_TARGET, 32'h00012345);
    reg_write(REG_FORMAT, 32'h06010000);
    reg_expect(REG_SIZE, 32'hFFFFFFFF, 32'h00210040, "SIZE after a FORMAT write");
    reg_expect(REG_TARGET, 32'hFFFFFFFF, 32'h00012345, "TARGET after a FORMAT write");
    reg_expect(REG_FORMAT, 32'hF8000000, 32'h0, "FORMAT bits 31:27 read zero");

    // Reset clears both bits, also when read in the first cycle after reset
    reg_write(REG_FORMAT, 32'h06010A00);
    reset_then_read(2, REG_FORMAT, data, first_cycle, status);
    check(status == ACCESS_OK && first_cycle && data == 0, $sformatf(
          "FORMAT read in the first cycle after reset: 0x%08h", data));

    // Check the slice count and data_offset formulas of the register header and the model
    check_field_formulas();
  endtask

  // Slice count and data_offset of interlaced frames by the model, by the register header's
  // formulas and, where the format gives them, by its figures
  function void check_field_formulas();
    int sizes[6][3] = '{
        '{8192, 16, 1},
        '{8192, 4320, 1},
        '{1920, 1080, 8},
        '{1920, 1072, 4},
        '{64, 33, 2},
        '{81, 34, 8}
    };
    check(tb_field_geometry(8192, 16, 1, FIELDS_TOP_FIRST, 0) == 1024 &&
              tb_field_geometry(8192, 16, 1, FIELDS_TOP_FIRST, 1) == 2208 &&
              tb_field_geometry(8192, 16, 1, FIELDS_NONE, 0) == 512 &&
              tb_field_geometry(8192, 16, 1, FIELDS_NONE, 1) == 1184,
          "8192x16 at slice width 1: 1,024 slices, data_offset 2,208 (progressive 512 and 1,184)");
    check(tb_field_geometry(8192, 4320, 1, FIELDS_BOTTOM_FIRST, 0) == 138240 &&
              tb_field_geometry(8192, 4320, 1, FIELDS_BOTTOM_FIRST, 2) == 69120,
          "8192x4320 at slice width 1: 138,240 slices, 69,120 in the first field");
    check(tb_field_geometry(64, 33, 1, FIELDS_TOP_FIRST, 2) == 8 &&
              tb_field_geometry(64, 33, 1, FIELDS_BOTTOM_FIRST, 2) == 4 &&
              tb_field_geometry(64, 33, 1, FIELDS_BOTTOM_FIRST, 0) == 12,
          "H = 33: 2 and 1 macroblock rows, so n0 is 8 top first and 4 bottom first of 12 slices");
    foreach (sizes[i]) begin
      int width = sizes[i][0], height = sizes[i][1], slice_mbs = sizes[i][2];
      int model = tb_field_geometry(width, height, slice_mbs, FIELDS_TOP_FIRST, 1);
      int header = tb_header_data_offset(width, height, slice_mbs, 1);
      int progressive = tb_header_data_offset(width, height, slice_mbs, 0);
      check(model == header && model == tb_field_geometry(
                width, height, slice_mbs, FIELDS_BOTTOM_FIRST, 1) &&
                progressive == tb_data_offset(width, height, slice_mbs), $sformatf(
            "%0dx%0d slice width %0d: data_offset %0d in the model and %0d by the register header (progressive %0d)",
            width, height, slice_mbs, model, header, progressive));
    end
  endfunction

  // Clips

  // Woven clips of each source and size in both field orders at one slice width and format.
  // H = 48 gives two fields of 2 macroblock rows, one row more than the progressive frame.
  task test_il_clips();
    string sources[3] = '{"testsrc2", "mandelbrot", "noise"};
    int widths[3] = '{128, 256, 66};
    int heights[3] = '{64, 48, 32};
    int slice_mbs = plus_int("sw", 8);
    bit chroma444 = plus_string("fmt", "422") == "444";
    string rates = plus_string("rates", "middle");
    int tag = 16'h8000;
    for (int r = RATE_LOW; r <= RATE_HIGH; r++) begin
      string rate_name = r == RATE_LOW ? "low" : r == RATE_MIDDLE ? "middle" : "high";
      if (!listed(rates, rate_name)) continue;
      foreach (sources[s]) begin
        for (int z = 0; z < 3; z++) begin
          for (int mode = FIELDS_TOP_FIRST; mode <= FIELDS_BOTTOM_FIRST; mode++) begin
            int id = field_job(sources[s], widths[z], heights[z], chroma444, slice_mbs, r, mode);
            $display("  %s woven, %s", sources[s], field_order(mode));
            run_checked(id, tag++, EXPECT_MODEL, r == RATE_MIDDLE);
          end
        end
      end
    end
  endtask

  // One woven clip, with +timed checking the cycles per 8x8 block against the main throughput target
  task test_il_clip();
    string source = plus_string("clip", "testsrc2");
    bit chroma444 = plus_string("fmt", "422") == "444";
    int width = plus_int("w", 128);
    int height = plus_int("h", 64);
    int slice_mbs = plus_int("sw", 8);
    int mode = plus_string("fields", "top") == "bottom" ? FIELDS_BOTTOM_FIRST : FIELDS_TOP_FIRST;
    real target = 4.4;
    int frames_before = frame_count;
    real cycles_before = block_cycles_sum;
    longint unsigned blocks_before = blocks_sum;
    real per_block;
    int rate = rate_of(plus_string("rate", "middle"));
    int id = field_job(source, width, height, chroma444, slice_mbs, rate, mode);
    run_checked(id, 16'h8100, EXPECT_MODEL, rate == RATE_MIDDLE);
    if (!$test$plusargs("timed")) return;
    if (frame_count == frames_before) begin
      fail("no timed interlaced frame, so no cycles-per-block figure");
      return;
    end
    per_block = (block_cycles_sum - cycles_before) / real'(blocks_sum - blocks_before);
    $display("cycles per 8x8 block, interlaced %0dx%0d %s at slice width %0d, %s: %.2f, target at most %.2f",
             width, height, chroma444 ? "4:4:4 12-bit" : "4:2:2 10-bit", slice_mbs,
             field_order(mode), per_block, target);
    check(per_block <= target, $sformatf(
          "%.2f cycles per 8x8 block within %.2f", per_block, target));
  endtask

  // Directed pictures

  // H = 33 gives fields of 17 and 16 lines, 2 and 1 macroblock rows, so the first coded field
  // has fewer rows when the bottom field comes first
  task test_il_odd();
    int tag = 16'h8200;
    for (int f = 0; f < 2; f++) begin
      for (int mode = FIELDS_TOP_FIRST; mode <= FIELDS_BOTTOM_FIRST; mode++) begin
        int slice_mbs = f == 0 ? 1 : max_slice_mb;
        int id = field_job(f == 0 ? "ramp" : "blocks", 64, 33, f == 1, slice_mbs, RATE_HIGH, mode,
                           0, 0, tag);
        if (id < 0) continue;
        $display("  %s: %0d of %0d slices in the first coded field", field_order(mode),
                 tb_job_param(id, 10), tb_job_num_slices(id));
        mark_case(id, CASE_FIELD_ODD);
        run_checked(id, tag++);
      end
    end
  endtask

  // 8192 x 16 at slice width 1, one row per field: the index table is twice the progressive
  // one, with a canary word after its last entry, and the byte target at its smallest
  task test_il_wide();
    int width = max_width < 8192 ? max_width : 8192;
    int offset = tb_field_geometry(width, 16, 1, FIELDS_TOP_FIRST, 1);
    int progressive = tb_data_offset(width, 16, 1);
    int tag = 16'h8300;
    string names[$];
    names = '{
        "TARGET one byte below the interlaced data_offset",
        "TARGET at the progressive data_offset",
        "OUT_SIZE one byte below the interlaced data_offset"
    };
    $display("  %0dx16 interlaced: %0d slices, data_offset %0d (progressive %0d)", width,
             tb_field_geometry(width, 16, 1, FIELDS_TOP_FIRST, 0), offset, progressive);

    // Descriptors that only the interlaced sizes make invalid
    for (int i = 0; i < names.size(); i++) begin
      string what = names[i];
      int id = field_job("ramp", width, 16, 1'b0, 1, RATE_MIDDLE, FIELDS_TOP_FIRST,
                         i == 0 ? offset - 1 : i == 1 ? progressive : offset,
                         i == 2 ? offset - 1 : 0, tag);
      run_rejected(id, tag++, what);
    end

    // The smallest valid target, in both field orders
    for (int mode = FIELDS_TOP_FIRST; mode <= FIELDS_BOTTOM_FIRST; mode++) begin
      int id = field_job(mode == FIELDS_TOP_FIRST ? "ramp" : "blocks", width, 16, 1'b0, 1,
                         RATE_MIDDLE, mode, offset, 0, tag);
      int failed_before = failed;
      if (id < 0) continue;
      tb_job_canary(id);
      mark_case(id, CASE_FIELD_WIDE);
      run_checked(id, tag++);
      if (failed != failed_before) continue;
      check(tb_last_scale64() == tb_field_geometry(width, 16, 1, mode, 0), $sformatf(
            "target equal to data_offset: %0d of %0d slices at scale 64", tb_last_scale64(),
            tb_field_geometry(width, 16, 1, mode, 0)));
    end
  endtask

  // Narrow last slice columns on odd widths, with odd heights as well
  task test_il_narrow();
    int sizes[3][2] = '{'{81, 37}, '{50, 20}, '{17, 17}};
    int tag = 16'h8400;
    int mode = FIELDS_TOP_FIRST;
    for (int sw = 1; sw <= max_slice_mb; sw *= 2) begin
      for (int z = 0; z < 3; z++) begin
        bit chroma444 = (z + sw) % 2 == 1;
        int id = field_job("ramp", sizes[z][0], sizes[z][1], chroma444, sw, RATE_HIGH, mode, 0, 0,
                           tag);
        if ((sizes[z][0] + 15) / 16 % sw != 0) mark_case(id, CASE_FIELD_NARROW);
        run_checked(id, tag++);
        mode = other_order(mode);
      end
    end
  endtask

  // Full-range patterns at scale 1: checkerboards within each field (+patterns=checker), and
  // stripes that alternate from one field line to the next and vertical stripes (stripes)
  task test_il_patterns();
    string wanted = plus_string("patterns", "checker,stripes");
    string patterns[5] = '{"fieldchecker", "fieldchecker", "fieldstripes", "fieldstripes", "columns"};
    bit formats[5] = '{1'b1, 1'b0, 1'b1, 1'b0, 1'b1};
    int tag = 16'h8500;
    int slice_mbs = max_slice_mb;
    int width = 16 * slice_mbs < 64 ? 64 : 16 * slice_mbs;
    foreach (patterns[k]) begin
      bit chroma444 = formats[k];
      int mode = k % 2 == 0 ? FIELDS_TOP_FIRST : FIELDS_BOTTOM_FIRST;
      longint unsigned huge = longint'(tb_field_geometry(width, 32, slice_mbs, mode, 1));
      int bound = 4 + slice_mbs * (chroma444 ? 3072 : 2048);
      string name = patterns[k];
      int id;
      if (!listed(wanted, k < 2 ? "checker" : "stripes")) continue;
      huge += longint'(width / 16) * 2 * (chroma444 ? 3072 : 2048) * 2;
      id = field_job(name, width, 32, chroma444, slice_mbs, RATE_HIGH, mode, huge, huge);
      if (id < 0) continue;
      mark_case(id, CASE_FIELD_PATTERN);
      run_checked(id, tag++);
      if (!model_figures_valid(id)) continue;
      $display("  model: %s %s, %s, largest interlaced slice %0d bytes, format bound %0d",
               name, chroma444 ? "4:4:4 12-bit" : "4:2:2 10-bit", field_order(mode),
               tb_last_slice_max(), bound);
      check(tb_last_slice_max() <= bound, $sformatf(
            "largest slice of %0d bytes within the bound of %0d at slice width %0d",
            tb_last_slice_max(), bound, slice_mbs));
    end
  endtask

  // White noise at the lowest rate, both formats, both field orders
  task test_il_noise_low();
    int tag = 16'h8600;
    for (int f = 0; f < 2; f++) begin
      for (int sw = 1; sw <= max_slice_mb; sw *= 8) begin
        int mode = (f + sw) % 2 == 1 ? FIELDS_TOP_FIRST : FIELDS_BOTTOM_FIRST;
        int id = field_job("noise", 128, 64, f == 1, sw, RATE_LOW, mode);
        int slices = tb_field_geometry(128, 64, sw, mode, 0);
        mark_case(id, CASE_FIELD_NOISE);
        run_checked(id, tag++);
        if (!model_figures_valid(id)) continue;
        $display("  model: %0d of %0d slices over budget, %0d at scale 64", tb_last_overruns(),
                 slices, tb_last_scale64());
      end
    end
  endtask

  // Interlaced frames with alpha, whose decoded alpha must equal the source
  task test_il_alpha();
    int tag = 16'h8700;
    for (int k = 0; k < 3; k++) begin
      int id;
      case (k)
        0:
        id = field_job("testsrc2", 128, 64, 1'b0, widest(8), RATE_MIDDLE, FIELDS_TOP_FIRST, 0, 0,
                       1, "luma");
        1:
        id = field_job("mandelbrot", 128, 64, 1'b1, 1, RATE_MIDDLE, FIELDS_BOTTOM_FIRST, 0, 0, 1,
                       "matte");
        default:
        id = field_job("ramp", 81, 37, 1'b0, widest(2), RATE_HIGH, FIELDS_BOTTOM_FIRST, 0, 0, tag,
                       "runs");
      endcase
      mark_case(id, CASE_FIELD_ALPHA);
      run_checked(id, tag++);
    end
  endtask

  // Errors, aborts and resets

  // SLVERR and DECERR on a burst in the middle of the second coded field
  task test_il_read_error();
    int tag = 16'h8800;
    for (int kind = 0; kind < 2; kind++) begin
      int mode = kind == 0 ? FIELDS_TOP_FIRST : FIELDS_BOTTOM_FIRST;
      int id = field_job(kind == 0 ? "testsrc2" : "mandelbrot", 128, 64, kind == 1,
                         kind == 0 ? max_slice_mb : 1, RATE_MIDDLE, mode);
      int unsigned errors_before = ctl.second_errors;
      if (id < 0) continue;
      ctl.rd_error_second_burst = ctl.second_ar_count + second_field_bursts(id) / 2;
      ctl.rd_error_resp = kind == 1 ? 2'b11 : 2'b10;
      ctl.rd_error_beat = kind == 1 ? 3 : 0;
      mark_case(id, CASE_FIELD_READ_ERROR);
      run_checked(id, tag++, RESULT_READ_ERROR);
      check(ctl.second_errors != errors_before, $sformatf(
            "error response given on burst %0d of the second field (%s)",
            ctl.rd_error_second_burst, field_order(mode)));
      mem_defaults();
      field_recovery(tag++, kind == 0, other_order(mode));
    end
  endtask

  // Abort once half of the second coded field has been read
  task test_il_abort();
    int tag = 16'h8900;
    for (int kind = 0; kind < 2; kind++) begin
      int mode = kind == 0 ? FIELDS_BOTTOM_FIRST : FIELDS_TOP_FIRST;
      int id = field_job(kind == 0 ? "testsrc2" : "mandelbrot", 128, 64, kind == 1,
                         kind == 0 ? 1 : max_slice_mb, RATE_MIDDLE, mode);
      longint unsigned start;
      tb_result_t result;
      int unsigned half, first;
      int unsigned waited = 0;
      if (id < 0) continue;
      half  = second_field_beats(id) / 2;
      first = ctl.second_r_beats;
      start_job(id, tag, start);
      while (ctl.second_r_beats - first < half && waited < frame_limit(id)) begin
        @(negedge ctl.clk);
        waited++;
      end
      if (ctl.second_r_beats - first < half) begin
        fail($sformatf("frame read %0d beats of its second field, too few to abort in it",
                       ctl.second_r_beats - first));
        reset_block();
        tb_job_free(id);
        continue;
      end
      reg_write(REG_CONTROL, 32'h1);
      $display("  abort after %0d read beats of the second field (%s)", ctl.second_r_beats - first,
               field_order(mode));
      mark_case(id, CASE_FIELD_ABORT);
      wait_result(frame_limit(id), result);
      finish_job(id, tag++, RESULT_ABORTED, 1'b0, start, result);
      field_recovery(tag++, kind == 1, mode);
    end
  endtask

  // Queued descriptors that switch between progressive and interlaced, back to back
  task test_il_queue();
    int ids[$];
    int tags[$];
    string sources[5] = '{"testsrc2", "testsrc2", "mandelbrot", "mandelbrot", "noise"};
    int modes[5] = '{
        FIELDS_NONE, FIELDS_TOP_FIRST, FIELDS_NONE, FIELDS_BOTTOM_FIRST, FIELDS_TOP_FIRST
    };
    mem_defaults();
    reg_write(REG_IRQ_ENABLE, 32'h0);
    for (int i = 0; i < 5; i++) begin
      int id = field_job(sources[i], 128, 64, i >= 2 && i <= 3, i < 3 ? 1 : widest(1 << i),
                         RATE_MIDDLE, modes[i]);
      tb_desc d;
      longint unsigned start;
      if (id < 0) continue;
      d = job_desc(id, 16'h8A00 + i);
      $display("[%0d] frame: %s", ctl.cycle, d.describe());
      write_desc(d);
      submit(start);
      tb_job_submitted(id);
      mark_case(id, CASE_FIELD_QUEUE);
      ids.push_back(id);
      tags.push_back(16'h8A00 + i);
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
      finish_job(ids[i], tags[i], EXPECT_MODEL, 1'b0, 0, result, 1'b0);
    end
  endtask

  // Progressive, interlaced and progressive at slice width 1, each submitted after an idle window
  // of 256 cycles in which no clock region may be enabled
  task test_il_gated();
    string sources[3] = '{"testsrc2", "testsrc2", "mandelbrot"};
    int modes[3] = '{FIELDS_NONE, FIELDS_TOP_FIRST, FIELDS_NONE};
    int tag = 16'h8B00;
    mem_defaults();
    for (int i = 0; i < 3; i++) begin
      activity_t idle_first, idle_last;
      string kind = "progressive";
      int id;
      if (modes[i] != FIELDS_NONE) kind = field_order(modes[i]);
      cycles(100);
      open_idle_window(idle_first);
      cycles(256);
      read_activity(idle_last);
      check_idle_window(idle_first, idle_last, $sformatf("idle before frame %0d (%s)", i, kind));
      id = field_job(sources[i], 128, 64, i == 2, 1, RATE_MIDDLE, modes[i]);
      mark_case(id, CASE_FIELD_GATED);
      run_checked(id, tag++);
    end
  endtask

  // Reset with reads in the second field in flight, and with writes in flight, then an access
  // in the first cycle after reset and a clean interlaced frame
  task test_il_reset();
    int tag = 16'h8C00;
    for (int kind = 0; kind < 2; kind++) begin
      int mode = kind == 0 ? FIELDS_TOP_FIRST : FIELDS_BOTTOM_FIRST;
      int id = field_job("testsrc2", 128, 64, kind == 1, max_slice_mb, RATE_HIGH, mode);
      longint unsigned start;
      bit first_cycle;
      access_status_e access;
      int unsigned waited = 0;
      if (id < 0) continue;
      start_job(id, tag++, start);
      if (kind == 0) begin
        int unsigned first = ctl.second_ar_count;
        while ((ctl.second_ar_count - first < 4 || ctl.rd_outstanding < 4) &&
               waited < frame_limit(id)) begin
          @(negedge ctl.clk);
          waited++;
        end
        check(ctl.second_ar_count - first >= 4 && ctl.rd_outstanding >= 4, $sformatf(
              "reset with %0d bursts of the second field issued and %0d reads outstanding",
              ctl.second_ar_count - first, ctl.rd_outstanding));
      end else begin
        int unsigned first = ctl.w_beats;
        while (ctl.w_beats == first && waited < frame_limit(id)) begin
          @(negedge ctl.clk);
          waited++;
        end
        check(ctl.w_beats != first, "write beats in flight at reset");
      end
      reset_then_write(kind == 1 ? 1 : 3, REG_IRQ_ENABLE, 32'h3, first_cycle, access);
      tb_job_free(id);
      check(access == ACCESS_OK && first_cycle, "access in the first cycle after reset");
      reg_expect(REG_STATUS, 32'h0000FF0F, 32'h00000001, "no result for the frame cut by reset");
      id = field_job("mandelbrot", 128, 64, kind == 0, max_slice_mb, RATE_MIDDLE,
                     other_order(mode));
      mark_case(id, CASE_FIELD_RESET);
      run_checked(id, tag++);
    end
  endtask

  // The bottom-first bit without the interlace bit codes the frame as progressive
  task test_il_order_alone();
    int tag = 16'h8D00;
    for (int f = 0; f < 2; f++) begin
      int id = new_job(f == 0 ? "testsrc2" : "mandelbrot", 128, 64, f == 1, f == 0 ? 8 : 1,
                       RATE_MIDDLE);
      tb_desc d;
      if (id < 0) continue;
      d = job_desc(id, tag);
      d.format[FORMAT_BOTTOM_FIRST] = 1'b1;
      mark_case(id, CASE_FIELD_ORDER_ALONE);
      run_desc(id, tag++, d);
    end
  endtask

  // Interlaced frames on a shipped build

  task test_build_interlaced();
    int tag = 16'h8E00;
    for (int sw = 1; sw <= max_slice_mb; sw *= 2) begin
      for (int f = 0; f < 2; f++) begin
        int id = field_job(f == 0 ? "testsrc2" : "mandelbrot", 128, 64, f == 1, sw, RATE_MIDDLE,
                           f == 0 ? FIELDS_TOP_FIRST : FIELDS_BOTTOM_FIRST);
        run_checked(id, tag++);
      end
    end

    // A picture exactly as wide as the build allows, with fields of 17 and 16 lines
    begin
      int id = field_job("ramp", max_width, 33, 1'b0, max_slice_mb, RATE_HIGH,
                         FIELDS_BOTTOM_FIRST, 0, 0, tag);
      run_checked(id, tag++);
    end
  endtask
