// Top-level tests of the quarter-resolution proxy

  // Stray proxy bytes already reported by an earlier check
  int unsigned proxy_stray_seen;

  // Register header values of the proxy names, filled in by the testbench top
  longint proxy_header_values[string];

  // Run a proxy test by name; found stays clear for any other name
  task run_proxy(string name, output bit found);
    found = 1'b1;
    proxy_results = 1'b1;
    case (name)
      "proxy_regs": test_proxy_regs();
      "proxy_zero": test_proxy_zero();
      "proxy_ignored": test_proxy_ignored();
      "proxy_invalid": test_proxy_invalid();
      "proxy_clips": test_proxy_clips();
      "proxy_clip": test_proxy_clip();
      "proxy_small": test_proxy_small();
      "proxy_odd": test_proxy_odd();
      "proxy_interlaced": test_proxy_interlaced();
      "proxy_alpha": test_proxy_alpha();
      "proxy_overflow": test_proxy_overflow();
      "proxy_read_error": test_proxy_read_error();
      "proxy_write_error": test_proxy_write_error();
      "proxy_abort": test_proxy_abort();
      "proxy_abort_between": test_proxy_between(1'b0);
      "proxy_stop_between": test_proxy_between(1'b1);
      "proxy_stop": test_proxy_stop();
      "proxy_queue": test_proxy_queue();
      "proxy_reset": test_proxy_reset();
      "proxy_checker_bp": test_proxy_checker_bp();
      "proxy_pages": test_proxy_pages();
      "build_proxy": test_build_proxy();
      default: begin
        found = 1'b0;
        proxy_results = 1'b0;
      end
    endcase
  endtask

  // Helpers

  // Make a proxy job. A source below 32 lines or columns stays a proxy job, so that the
  // invalid-descriptor test can submit it, when undersize is set. The proxy strides end in
  // pad_units of 32 bytes after the samples, a random 0 to 2 when pad_units is negative.
  function int proxy_job(string source, int width, int height, bit chroma444, int slice_mbs,
                         int rate, int field_mode = FIELDS_NONE, string alpha = "",
                         longint unsigned target = 0, longint unsigned out_size = 0, int seed = 1,
                         int proxy_target = 0, int proxy_out_size = 0, bit undersize = 1'b0,
                         int pad_units = -1);
    int id = new_job(source, width, height, chroma444, slice_mbs, rate, target, out_size, seed,
                     alpha, -1, field_mode);
    if (id < 0) return -1;
    if (tb_job_proxy(id, 1, pad_units) != 0 && !undersize) begin
      fail($sformatf("proxy of %0dx%0d cannot be made", width, height));
      tb_job_free(id);
      return -1;
    end
    if (proxy_target != 0 || proxy_out_size != 0) begin
      tb_job_proxy_buffers(id, proxy_target, proxy_out_size);
    end
    return id;
  endfunction

  function bit job_has_proxy(int id);
    return tb_job_param(id, 11) != 0;
  endfunction

  // Bytes of the proxy picture that the main pass must write, from the interface's geometry
  function longint unsigned proxy_picture_bytes(int id);
    int width = tb_job_param(id, 0);
    int lines = proxy_height(tb_job_param(id, 1), tb_job_param(id, 8) != 0);
    bit chroma444 = tb_job_param(id, 2) == 1;
    longint unsigned luma = 2 * longint'(proxy_width(width)) * longint'(lines);
    longint unsigned chroma = 2 * longint'(proxy_chroma_width(width, chroma444)) * longint'(lines);
    return (tb_job_param(id, 7) != 0 ? 2 : 1) * luma + 2 * chroma;
  endfunction

  // Proxy macroblocks, for the largest proxy frame the format allows
  function longint unsigned proxy_max_bytes(int width, int height, bit chroma444, int slice_mbs,
                                            int field_mode);
    int proxy_w = proxy_width(width);
    longint unsigned rows = 0;
    longint unsigned bytes;
    if (field_mode == FIELDS_NONE) begin
      rows = longint'((proxy_height(height, 1'b0) + 15) / 16);
    end else begin
      rows = longint'((tb_proxy_geometry(width, height, slice_mbs, field_mode, 5) + 15) / 16) +
          longint'((tb_proxy_geometry(width, height, slice_mbs, field_mode, 6) + 15) / 16);
    end
    bytes = longint'(tb_proxy_geometry(width, height, slice_mbs, field_mode, 3)) +
        4 * longint'(tb_proxy_geometry(width, height, slice_mbs, field_mode, 2));
    return bytes + longint'((proxy_w + 15) / 16) * rows * (chroma444 ? 3072 : 2048);
  endfunction

  // Run a proxy job from staging registers to the checks of both frames
  task run_proxy_job(int id, int tag, int expect_code = EXPECT_MODEL, int expect_pass = 0,
                     bit middle_rate = 0, tb_desc d = null);
    longint unsigned start;
    tb_result_t result;
    bit skip;
    skip_after_hangs(skip);
    if (skip || id < 0) begin
      if (id >= 0) tb_job_free(id);
      return;
    end
    last_hang = 1'b0;
    if (d == null) d = job_desc(id, tag);
    $display("[%0d] frame: %s", ctl.cycle, d.describe());
    reg_write(REG_IRQ_ENABLE, 32'h3);
    write_desc(d);
    submit(start);
    tb_job_submitted(id);
    wait_result(frame_limit(id), result);
    finish_proxy(id, tag, expect_code, expect_pass, middle_rate, start, result);
    if (last_hang) hangs++;
  endtask

  task start_proxy(int id, int tag, output longint unsigned start);
    tb_desc d = job_desc(id, tag);
    $display("[%0d] frame: %s", ctl.cycle, d.describe());
    reg_write(REG_IRQ_ENABLE, 32'h3);
    write_desc(d);
    submit(start);
    tb_job_submitted(id);
  endtask

  // Check a proxy descriptor's result, both frames, the proxy picture and its traffic
  task finish_proxy(int id, int tag, int expect_code, int expect_pass, bit middle_rate,
                    longint unsigned start, tb_result_t result, bit timed = 1'b1);
    int failures;
    int expect_bytes, expect_proxy_bytes;
    longint unsigned key = longint'(tb_job_addr(id, 6));
    int unsigned stray;
    if (!result.seen) begin
      last_hang = 1'b1;
      fail($sformatf(
           "tag 0x%04h: no result within %0d cycles (hang), %0d read bursts (%0d of the proxy pass), %0d write bursts (%0d of the proxy picture), %0d W beats, %0d B",
           tag, frame_limit(id), ctl.ar_count, ctl.proxy_ar_count, ctl.aw_count,
           ctl.proxy_aw_count, ctl.w_beats, ctl.b_count));
      reset_block();
      proxy_stray_seen = 0;
      job_case.delete(id);
      tb_job_free(id);
      return;
    end
    $display("  result 0x%08h: code %0d, index valid %0d, proxy index valid %0d, proxy pass %0d, RESULT_BYTES %0d, RESULT_PROXY_BYTES %0d",
             result.word, result.word[3:0], result.word[RESULT_INDEX_VALID],
             result.word[RESULT_PROXY_INDEX_VALID], result.word[RESULT_PROXY_PASS], result.bytes,
             result.proxy_bytes);
    failures = tb_job_proxy_check(id, tag, int'(result.word), int'(result.bytes),
                                  int'(result.proxy_bytes), expect_code, expect_pass,
                                  int'(middle_rate), expect_bytes, expect_proxy_bytes);
    failures += check_read_once(id, result.word);

    // Read the proxy picture back exactly once in a proxy pass that completed
    if (ctl.read_submits.exists(key)) begin
      if (result.word[RESULT_PROXY_INDEX_VALID] && ctl.read_submits[key] == 1 &&
          ctl.read_beats[key] != ctl.read_expected[key]) begin
        $display("  FAIL %0d proxy pass read beats for the %0d beats of the proxy planes",
                 ctl.read_beats[key], ctl.read_expected[key]);
        failures++;
      end
      ctl.read_beats.delete(key);
      ctl.read_expected.delete(key);
      ctl.read_submits.delete(key);
    end

    // Count the proxy picture's bytes at the write port
    if (result.word[RESULT_INDEX_VALID]) begin
      longint unsigned written = ctl.proxy_written.exists(key) ? ctl.proxy_written[key] : 0;
      if (written != proxy_picture_bytes(id)) begin
        $display("  FAIL %0d proxy picture bytes written, the proxy planes hold %0d", written,
                 proxy_picture_bytes(id));
        failures++;
      end else begin
        $display("  proxy picture: %0d bytes written to the proxy planes, none twice", written);
      end
    end
    ctl.proxy_written.delete(key);
    stray = ctl.proxy_stray_bytes >= proxy_stray_seen ? ctl.proxy_stray_bytes - proxy_stray_seen :
        ctl.proxy_stray_bytes;
    proxy_stray_seen = ctl.proxy_stray_bytes;
    if (stray != 0) begin
      $display("  FAIL %0d strobed bytes written to proxy stride padding or past the last line",
               stray);
      failures++;
    end
    publish_result(id, result.word, failures == 0);
    if (!result.irq) begin
      $display("  FAIL irq stayed low with the done interrupt enabled");
      failures++;
    end
    if (ctl.wr_outside != 0) begin
      $display("  FAIL %0d bytes written outside the buffers, planes and index tables",
               ctl.wr_outside);
      failures++;
    end

    // Report the decoded proxy against the proxy picture
    if (result.word[RESULT_PROXY_INDEX_VALID]) begin
      string text = "";
      int planes = tb_job_param(id, 7) != 0 ? 4 : 3;
      string names[4] = '{"Y", "Cb", "Cr", "alpha"};
      for (int p = 0; p < planes; p++) begin
        text = {text, $sformatf(" %s %.2f dB", names[p], tb_job_proxy_psnr(id, p))};
      end
      $display("  proxy PSNR of the decoded proxy frame:%s", text);
    end
    if (result.word[3:0] == RESULT_OK && failures == 0 && timed)
      report_speed(id, result.cycle - start);
    check(failures == 0, $sformatf(
          "tag 0x%04h: result 0x%08h, %0d and %0d proxy bytes", tag, result.word, result.bytes,
          result.proxy_bytes));
    tb_job_free(id);
  endtask

  // A descriptor without the proxy bit: the model's frame, and no proxy bit or byte count
  task finish_plain(int id, int tag, longint unsigned start, tb_result_t result,
                    bit timed = 1'b1);
    if (result.seen) begin
      check(result.word[6:5] == 2'b00 && result.proxy_bytes == 0, $sformatf(
            "tag 0x%04h without the proxy bit: bits 6:5 = %0d%0d, RESULT_PROXY_BYTES %0d", tag,
            result.word[6], result.word[5], result.proxy_bytes));
      check(ctl.proxy_stray_bytes == proxy_stray_seen, $sformatf(
            "tag 0x%04h without the proxy bit: no write to a proxy plane", tag));
      proxy_stray_seen = ctl.proxy_stray_bytes;
    end
    finish_job(id, tag, EXPECT_MODEL, 1'b0, start, result, timed);
  endtask

  task run_plain(int id, int tag, tb_desc d = null);
    longint unsigned start;
    tb_result_t result;
    if (id < 0) return;
    if (d == null) d = job_desc(id, tag);
    $display("[%0d] frame: %s", ctl.cycle, d.describe());
    reg_write(REG_IRQ_ENABLE, 32'h3);
    write_desc(d);
    submit(start);
    tb_job_submitted(id);
    wait_result(frame_limit(id), result);
    finish_plain(id, tag, start, result);
  endtask

  // A clean proxy frame after an error shows that the block recovered
  task proxy_recovery(int tag, bit chroma444 = 1'b0);
    int id;
    mem_defaults();
    id = proxy_job(chroma444 ? "mandelbrot" : "testsrc2", 128, 64, chroma444, max_slice_mb,
                   RATE_MIDDLE);
    run_proxy_job(id, tag);
  endtask

  // Wait for a number of read beats of the proxy pass
  task wait_proxy_reads(int unsigned beats, int unsigned limit, output bit reached);
    int unsigned waited = 0;
    beats += ctl.proxy_r_beats;
    while (ctl.proxy_r_beats < beats && waited < limit) begin
      @(negedge ctl.clk);
      waited++;
    end
    reached = ctl.proxy_r_beats >= beats;
  endtask

  task wait_idle(int unsigned limit, output bit [31:0] status);
    int unsigned waited = 0;
    do begin
      reg_read(REG_STATUS, status);
      waited += 8;
    end while (!status[STATUS_IDLE] && waited < limit);
  endtask

  // The proxy clock region, after the alpha regions
  function int proxy_region();
    return 9 + 2 * plus_int("num_counters", 8);
  endfunction

  // Registers and formulas

  task test_proxy_regs();
    bit [11:0] addr [$];
    bit [31:0] mask [$];
    string names[$];
    longint values[$];
    bit [31:0] data;
    bit first_cycle;
    access_status_e status;
    int mismatches = 0;
    addr = '{
        REG_PROXY_Y_ADDR_LO,
        REG_PROXY_Y_ADDR_HI,
        REG_PROXY_CB_ADDR_LO,
        REG_PROXY_CB_ADDR_HI,
        REG_PROXY_CR_ADDR_LO,
        REG_PROXY_CR_ADDR_HI,
        REG_PROXY_ALPHA_ADDR_LO,
        REG_PROXY_ALPHA_ADDR_HI,
        REG_PROXY_Y_STRIDE,
        REG_PROXY_C_STRIDE,
        REG_PROXY_OUT_ADDR_LO,
        REG_PROXY_OUT_ADDR_HI,
        REG_PROXY_OUT_SIZE,
        REG_PROXY_INDEX_ADDR_LO,
        REG_PROXY_INDEX_ADDR_HI,
        REG_PROXY_TARGET
    };
    mask = '{
        32'hFFFFFFFF,
        32'h000000FF,
        32'hFFFFFFFF,
        32'h000000FF,
        32'hFFFFFFFF,
        32'h000000FF,
        32'hFFFFFFFF,
        32'h000000FF,
        32'h00FFFFFF,
        32'h00FFFFFF,
        32'hFFFFFFFF,
        32'h000000FF,
        32'hFFFFFFFF,
        32'hFFFFFFFF,
        32'h000000FF,
        32'hFFFFFFFF
    };

    // Check reset values
    foreach (addr[i]) reg_expect(addr[i], 32'hFFFFFFFF, 32'h0, "proxy register after reset");
    reg_expect(REG_FORMAT, 32'h08000000, 32'h0, "FORMAT bit 27 after reset");
    reg_expect(REG_RESULT_PROXY_BYTES, 32'hFFFFFFFF, 32'h0, "RESULT_PROXY_BYTES with no result");

    // Read back every proxy register in each write order
    for (int pass = 0; pass < 3; pass++) begin
      driver.order = write_order_e'(ORDER_TOGETHER + pass);
      foreach (addr[i]) begin
        bit [31:0] pattern = pass == 0 ? 32'hA5A5A5A5 : pass == 1 ? 32'h5A5A5A5A : $urandom;
        reg_write(addr[i], pattern);
        reg_expect(addr[i], mask[i], pattern, $sformatf(
                   "proxy register, write order %0d", driver.order));
      end
    end
    driver.order = ORDER_TOGETHER;

    // The proxy bit reads back beside the other FORMAT bits
    reg_write(REG_FORMAT, 32'h0F080A00);
    reg_expect(REG_FORMAT, 32'h0F0F0F03, 32'h0F080A00, "FORMAT with bits 27:24 set");
    reg_write(REG_FORMAT, 32'h08000000);
    reg_expect(REG_FORMAT, 32'hFFFFFFFF, 32'h08000000, "FORMAT with the proxy bit alone");
    reg_expect(REG_FORMAT, 32'hF0000000, 32'h0, "FORMAT bits 31:28 read zero");

    // Reset clears the proxy registers, also when read in the first cycle after reset
    reg_write(REG_PROXY_TARGET, 32'h00012340);
    reset_then_read(2, REG_PROXY_TARGET, data, first_cycle, status);
    check(status == ACCESS_OK && first_cycle && data == 0, $sformatf(
          "PROXY_TARGET read in the first cycle after reset: 0x%08h", data));

    // Compare the proxy constants with the register header
    names = '{
        "RESULT_PROXY_BYTES",
        "PROXY_Y_ADDR_LO",
        "PROXY_Y_ADDR_HI",
        "PROXY_CB_ADDR_LO",
        "PROXY_CB_ADDR_HI",
        "PROXY_CR_ADDR_LO",
        "PROXY_CR_ADDR_HI",
        "PROXY_ALPHA_ADDR_LO",
        "PROXY_ALPHA_ADDR_HI",
        "PROXY_Y_STRIDE",
        "PROXY_C_STRIDE",
        "PROXY_OUT_ADDR_LO",
        "PROXY_OUT_ADDR_HI",
        "PROXY_OUT_SIZE",
        "PROXY_INDEX_ADDR_LO",
        "PROXY_INDEX_ADDR_HI",
        "PROXY_TARGET",
        "FORMAT_PROXY",
        "RESULT_PROXY_INDEX_VALID",
        "RESULT_PROXY_PASS",
        "PROXY_MIN_SIZE"
    };
    values = '{
        REG_RESULT_PROXY_BYTES,
        REG_PROXY_Y_ADDR_LO,
        REG_PROXY_Y_ADDR_HI,
        REG_PROXY_CB_ADDR_LO,
        REG_PROXY_CB_ADDR_HI,
        REG_PROXY_CR_ADDR_LO,
        REG_PROXY_CR_ADDR_HI,
        REG_PROXY_ALPHA_ADDR_LO,
        REG_PROXY_ALPHA_ADDR_HI,
        REG_PROXY_Y_STRIDE,
        REG_PROXY_C_STRIDE,
        REG_PROXY_OUT_ADDR_LO,
        REG_PROXY_OUT_ADDR_HI,
        REG_PROXY_OUT_SIZE,
        REG_PROXY_INDEX_ADDR_LO,
        REG_PROXY_INDEX_ADDR_HI,
        REG_PROXY_TARGET,
        FORMAT_PROXY,
        RESULT_PROXY_INDEX_VALID,
        RESULT_PROXY_PASS,
        PROXY_MIN_SIZE
    };
    foreach (names[i]) begin
      longint header = proxy_header_values.exists(names[i]) ? proxy_header_values[names[i]] : -1;
      if (header != values[i]) begin
        mismatches++;
        fail($sformatf("register header: %s is %0d (0x%0h) in the header, %0d (0x%0h) here",
                       names[i], header, header, values[i], values[i]));
      end
    end
    check(mismatches == 0, $sformatf("register header: %0d of %0d proxy names agree",
                                     names.size() - mismatches, names.size()));

    check_proxy_formulas();
  endtask

  // Proxy geometry by the model against the interface's formulas and worked examples
  function void check_proxy_formulas();
    int sizes[8][2] = '{
        '{32, 32},
        '{33, 33},
        '{35, 33},
        '{64, 34},
        '{66, 35},
        '{1920, 1082},
        '{1920, 1081},
        '{8192, 4320}
    };
    check(tb_proxy_geometry(8192, 4320, 1, FIELDS_NONE, 0) == 4096 &&
              tb_proxy_geometry(8192, 4320, 1, FIELDS_NONE, 1) == 2160 &&
              tb_proxy_geometry(8192, 4320, 1, FIELDS_NONE, 2) == 34560 &&
              tb_proxy_geometry(8192, 4320, 1, FIELDS_NONE, 3) == 69280 &&
              tb_proxy_geometry(8192, 4320, 8, FIELDS_NONE, 2) == 4320 &&
              tb_proxy_geometry(8192, 4320, 8, FIELDS_NONE, 3) == 8800,
          "8192x4320 proxy: 4,096 x 2,160, 34,560 slices and data_offset 69,280 at slice width 1, 4,320 and 8,800 at 8");
    check(tb_proxy_geometry(1920, 1082, 1, FIELDS_TOP_FIRST, 1) == 542 &&
              tb_proxy_geometry(1920, 1082, 1, FIELDS_TOP_FIRST, 5) == 271 &&
              tb_proxy_geometry(1920, 1082, 1, FIELDS_TOP_FIRST, 6) == 271 &&
              tb_proxy_geometry(1920, 1082, 1, FIELDS_TOP_FIRST, 2) == 2040 &&
              tb_proxy_geometry(1920, 1082, 1, FIELDS_TOP_FIRST, 3) == 4256 &&
              tb_proxy_geometry(1920, 1082, 8, FIELDS_TOP_FIRST, 2) == 272 &&
              tb_proxy_geometry(1920, 1082, 8, FIELDS_TOP_FIRST, 3) == 704,
          "1920x1082 interlaced proxy: fields of 271 and 271, H_p 542, 2,040 slices and data_offset 4,256 at slice width 1, 272 and 704 at 8");
    check(tb_proxy_geometry(64, 34, 8, FIELDS_BOTTOM_FIRST, 5) == 9 &&
              tb_proxy_geometry(64, 34, 8, FIELDS_BOTTOM_FIRST, 6) == 9 &&
              tb_proxy_geometry(64, 34, 8, FIELDS_BOTTOM_FIRST, 1) == 18,
          "H = 34 interlaced: proxy fields of 9 and 9 lines");
    foreach (sizes[i]) begin
      int width = sizes[i][0], height = sizes[i][1];
      for (int mode = FIELDS_NONE; mode <= FIELDS_BOTTOM_FIRST; mode++) begin
        int model_w = tb_proxy_geometry(width, height, 1, mode, 0);
        int model_h = tb_proxy_geometry(width, height, 1, mode, 1);
        int proxy_w = proxy_width(width);
        int proxy_h = proxy_height(height, mode != FIELDS_NONE);
        int offset = tb_proxy_geometry(width, height, 1, mode, 3);
        int plain = mode == FIELDS_NONE ? tb_data_offset(proxy_w, proxy_h, 1) :
            tb_field_geometry(proxy_w, proxy_h, 1, mode, 1);
        check(model_w == proxy_w && model_h == proxy_h && offset == plain, $sformatf(
              "%0dx%0d field mode %0d: proxy %0dx%0d and data_offset %0d in the model, %0dx%0d and %0d as a plain frame",
              width, height, mode, model_w, model_h, offset, proxy_w, proxy_h, plain));
      end
    end
  endfunction

  // The proxy bit clear with every proxy register at its reset value of zero, and the proxy
  // region closed throughout
  task test_proxy_zero();
    int tag = 16'hA000;
    bit [31:0] activity_first, activity_last;
    reg_read(REG_ACTIVITY + 12'(4 * proxy_region()), activity_first);
    for (int f = 0; f < 3; f++) begin
      int id;
      case (f)
        0: id = new_job("testsrc2", 128, 64, 1'b0, widest(8), RATE_MIDDLE);
        1: id = new_job("mandelbrot", 66, 32, 1'b1, 1, RATE_HIGH, 0, 0, 1, "luma");
        default:
        id = new_job("noise", 128, 64, 1'b0, widest(2), RATE_LOW, 0, 0, 1, "", -1,
                     FIELDS_BOTTOM_FIRST);
      endcase
      mark_case(id, CASE_PROXY_ZERO);
      run_plain(id, tag++);
    end
    reg_expect(REG_PROXY_Y_ADDR_LO, 32'hFFFFFFFF, 32'h0, "PROXY_Y_ADDR still zero");
    reg_read(REG_ACTIVITY + 12'(4 * proxy_region()), activity_last);
    check(activity_last == activity_first, $sformatf(
          "proxy region %0d enabled for %0d cycles over three frames without the proxy bit",
          proxy_region(), activity_last - activity_first));
  endtask

  // The proxy bit clear with every proxy register holding a value that breaks its rule
  task test_proxy_ignored();
    int tag = 16'hA100;
    for (int f = 0; f < 3; f++) begin
      int id;
      tb_desc d;
      case (f)
        0: id = new_job("testsrc2", 128, 64, 1'b0, widest(8), RATE_MIDDLE);
        1: id = new_job("mandelbrot", 128, 64, 1'b1, 1, RATE_MIDDLE, 0, 0, 1, "luma");
        default:
        id = new_job("ramp", 31, 20, 1'b0, widest(4), RATE_HIGH, 0, 0, tag, "", -1,
                     FIELDS_TOP_FIRST);
      endcase
      if (id < 0) continue;
      d = job_desc(id, tag);

      // Point the proxy at the job's own buffers, misaligned and too small
      d.proxy_y_addr = d.out_addr + 3;
      d.proxy_cb_addr = d.index_addr + 1;
      d.proxy_cr_addr = d.y_addr + 17;
      d.proxy_alpha_addr = d.out_addr + 5;
      d.proxy_y_stride = 7;
      d.proxy_c_stride = 0;
      d.proxy_out_addr = d.index_addr + 2;
      d.proxy_out_size = 1;
      d.proxy_index_addr = d.out_addr + 9;
      d.proxy_target = 0;
      d.write_proxy = 1'b1;
      mark_case(id, CASE_PROXY_IGNORED);
      run_plain(id, tag++, d);
    end
  endtask

  // Each proxy rule broken alone, with the proxy bit set: code 5 before any memory traffic
  task test_proxy_invalid();
    int tag = 16'hA200;
    string names[$];
    names = '{
        "W of 31",
        "H of 31",
        "PROXY_Y_ADDR not a multiple of 32",
        "PROXY_CB_ADDR not a multiple of 32",
        "PROXY_CR_ADDR not a multiple of 32",
        "PROXY_Y_STRIDE not a multiple of 32",
        "PROXY_C_STRIDE not a multiple of 32",
        "PROXY_OUT_ADDR not a multiple of 32",
        "PROXY_INDEX_ADDR not a multiple of 32",
        "PROXY_ALPHA_ADDR not a multiple of 32 with alpha",
        "PROXY_Y_STRIDE below 2 W_p",
        "PROXY_C_STRIDE below 2 C_p",
        "PROXY_TARGET one byte below data_offset_p",
        "PROXY_OUT_SIZE one byte below data_offset_p"
    };
    if (max_width < PROXY_MIN_SIZE) begin
      fail($sformatf("build of MAX_WIDTH %0d takes no proxy descriptor", max_width));
      return;
    end
    foreach (names[k]) begin
      int width = k == 0 ? 31 : 128;
      int height = k == 1 ? 31 : 64;
      int id = proxy_job("ramp", width, height, 1'b0, widest(8), RATE_MIDDLE, FIELDS_NONE,
                         k == 9 ? "luma" : "", 0, 0, 1, 0, 0, 1'b1);
      int offset_p;
      int unsigned ar_before, aw_before;
      tb_desc d;
      if (id < 0) continue;
      d = job_desc(id, tag);
      offset_p = tb_proxy_geometry(width, height, widest(8), FIELDS_NONE, 3);
      case (k)
        2: d.proxy_y_addr += 16;
        3: d.proxy_cb_addr += 8;
        4: d.proxy_cr_addr += 2;
        5: d.proxy_y_stride += 16;
        6: d.proxy_c_stride += 4;
        7: d.proxy_out_addr += 16;
        8: d.proxy_index_addr += 4;
        9: d.proxy_alpha_addr += 16;
        10: d.proxy_y_stride = 2 * proxy_width(width) - 32;
        11: d.proxy_c_stride = 2 * proxy_chroma_width(width, 1'b0) - 32;
        12: d.proxy_target = offset_p - 1;
        13: d.proxy_out_size = offset_p - 1;
        default: ;
      endcase
      $display("  %s", names[k]);
      ar_before = ctl.ar_count;
      aw_before = ctl.aw_count;
      mark_case(id, CASE_PROXY_INVALID);
      run_proxy_job(id, tag++, RESULT_INVALID, 0, 1'b0, d);
      check(ctl.ar_count == ar_before && ctl.aw_count == aw_before, $sformatf(
            "%s: no memory traffic (%0d reads, %0d writes)", names[k], ctl.ar_count - ar_before,
            ctl.aw_count - aw_before));
    end

    // Values just inside the rules are accepted
    begin
      int id = proxy_job("ramp", 128, 64, 1'b0, widest(8), RATE_MIDDLE, FIELDS_NONE, "", 0, 0, tag,
                         tb_proxy_geometry(128, 64, widest(8), FIELDS_NONE, 3));
      tb_desc d;
      if (id >= 0) begin
        d = job_desc(id, tag);
        d.proxy_alpha_addr = d.proxy_y_addr + 4;
        $display("  PROXY_TARGET at data_offset_p, PROXY_ALPHA_ADDR misaligned without alpha");
        run_proxy_job(id, tag++, EXPECT_MODEL, 0, 1'b0, d);
      end
    end
    proxy_recovery(tag++);
  endtask

  // Clips

  // Clips of each source at two sizes, with the proxy, at one slice width and format
  task test_proxy_clips();
    string sources[3] = '{"testsrc2", "mandelbrot", "noise"};
    int widths[2] = '{128, 66};
    int heights[2] = '{64, 32};
    int slice_mbs = plus_int("sw", 8);
    bit chroma444 = plus_string("fmt", "422") == "444";
    string rates = plus_string("rates", "middle");
    int tag = 16'hA300;
    for (int r = RATE_LOW; r <= RATE_HIGH; r++) begin
      string rate_name = r == RATE_LOW ? "low" : r == RATE_MIDDLE ? "middle" : "high";
      if (!listed(rates, rate_name)) continue;
      foreach (sources[s]) begin
        for (int z = 0; z < 2; z++) begin
          int id = proxy_job(sources[s], widths[z], heights[z], chroma444, slice_mbs, r);
          run_proxy_job(id, tag++, EXPECT_MODEL, 0, r == RATE_MIDDLE);
        end
      end
    end
  endtask

  // One clip with the proxy; +timed checks the cycles per 8x8 block over both frames
  task test_proxy_clip();
    string source = plus_string("clip", "testsrc2");
    bit chroma444 = plus_string("fmt", "422") == "444";
    int width = plus_int("w", 128);
    int height = plus_int("h", 64);
    int slice_mbs = plus_int("sw", 8);
    int rate = rate_of(plus_string("rate", "middle"));
    real target = main_target(chroma444);
    int frames_before = frame_count;
    real cycles_before = block_cycles_sum;
    longint unsigned blocks_before = blocks_sum;
    real per_block;
    int id = proxy_job(source, width, height, chroma444, slice_mbs, rate);
    run_proxy_job(id, 16'hA380, EXPECT_MODEL, 0, rate == RATE_MIDDLE);
    if (!$test$plusargs("timed")) return;
    if (frame_count == frames_before) begin
      fail("no timed proxy descriptor, so no cycles-per-block figure");
      return;
    end
    per_block = (block_cycles_sum - cycles_before) / real'(blocks_sum - blocks_before);
    $display("cycles per 8x8 block, %0dx%0d %s at slice width %0d with the proxy, over both frames: %.2f, target at most %.2f",
             width, height, chroma444 ? "4:4:4 12-bit" : "4:2:2 10-bit", slice_mbs, per_block,
             target);
    check(per_block <= target, $sformatf(
          "%.2f cycles per 8x8 block over both frames within %.2f", per_block, target));
  endtask

  // Directed pictures

  // W = H = 32, the smallest proxy source, in both formats at the narrowest and widest slices
  task test_proxy_small();
    int tag = 16'hA400;
    for (int f = 0; f < 2; f++) begin
      for (int sw = 1; sw <= max_slice_mb; sw *= max_slice_mb > 1 ? max_slice_mb : 2) begin
        int id = proxy_job(f == 0 ? "ramp" : "blocks", 32, 32, f == 1, sw, RATE_HIGH,
                           FIELDS_NONE, "", 0, 0, tag);
        mark_case(id, CASE_PROXY_SMALL);
        run_proxy_job(id, tag++);
      end
    end
  endtask

  // W = 33 and 35 with H = 33: three macroblock columns, so a narrow last slice column at
  // slice widths 2 and 4, and a proxy of 17 or 18 columns
  task test_proxy_odd();
    int tag = 16'hA500;
    int widths[2] = '{33, 35};
    foreach (widths[k]) begin
      for (int sw = 2; sw <= widest(4); sw *= 2) begin
        bit chroma444 = (k + sw / 2) % 2 == 1;
        int id = proxy_job("ramp", widths[k], 33, chroma444, sw, RATE_HIGH, FIELDS_NONE, "", 0, 0,
                           tag);
        mark_case(id, CASE_PROXY_NARROW);
        run_proxy_job(id, tag++);
      end
    end
  endtask

  // Interlaced with H = 34: fields of 17 and 17 lines, proxy fields of 9 and 9
  task test_proxy_interlaced();
    int tag = 16'hA600;
    for (int mode = FIELDS_TOP_FIRST; mode <= FIELDS_BOTTOM_FIRST; mode++) begin
      for (int f = 0; f < 2; f++) begin
        int id = proxy_job(f == 0 ? "ramp" : "blocks", 64, 34, f == 1, f == 0 ? 1 : widest(4),
                           RATE_HIGH, mode, "", 0, 0, tag);
        if (id < 0) continue;
        $display("  %s, proxy %0dx%0d", field_order(mode), tb_job_param(id, 14),
                 tb_job_param(id, 15));
        mark_case(id, CASE_PROXY_FIELDS);
        run_proxy_job(id, tag++);
      end
    end

    // A woven clip in either field order
    begin
      int id = proxy_job("testsrc2", 128, 64, 1'b0, widest(8), RATE_MIDDLE, FIELDS_BOTTOM_FIRST);
      mark_case(id, CASE_PROXY_FIELDS);
      run_proxy_job(id, tag++);
    end
  endtask

  // Proxy with alpha, progressive and interlaced
  task test_proxy_alpha();
    int tag = 16'hA700;
    for (int k = 0; k < 3; k++) begin
      int id;
      case (k)
        0: id = proxy_job("testsrc2", 128, 64, 1'b0, widest(8), RATE_MIDDLE, FIELDS_NONE, "luma");
        1: id = proxy_job("mandelbrot", 66, 32, 1'b1, 1, RATE_MIDDLE, FIELDS_NONE, "matte");
        default:
        id = proxy_job("testsrc2", 128, 64, 1'b0, widest(2), RATE_HIGH, FIELDS_TOP_FIRST, "runs");
      endcase
      mark_case(id, CASE_PROXY_ALPHA);
      run_proxy_job(id, tag++);
    end
  endtask

  // Errors, aborts and resets

  // A proxy output buffer too small, then a main output buffer too small
  task test_proxy_overflow();
    int tag = 16'hA800;
    for (int kind = 0; kind < 2; kind++) begin
      int id = proxy_job("mandelbrot", 128, 64, kind == 1, widest(8), RATE_HIGH);
      int offset, bytes, size;
      if (id < 0) continue;
      if (kind == 0) begin
        offset = tb_job_param(id, 17);
        bytes = tb_job_proxy_model_bytes(id);
        size = offset + (bytes - offset) / 2;
        tb_job_proxy_buffers(id, bytes * 2, size);
        $display("  proxy frame of %0d bytes into a %0d-byte proxy buffer", bytes, size);
        mark_case(id, CASE_PROXY_OVERFLOW);
        run_proxy_job(id, tag++, RESULT_OVERFLOW, 1);
      end else begin
        tb_desc d = job_desc(id, tag);
        offset = tb_job_data_offset(id);
        bytes = tb_job_model_bytes(id);
        d.out_size = offset + (bytes - offset) / 2;
        d.target = bytes * 2;
        $display("  main frame of %0d bytes into a %0d-byte buffer", bytes, d.out_size);
        run_proxy_job(id, tag++, RESULT_OVERFLOW, 0, 1'b0, d);
      end
    end
    proxy_recovery(tag++, 1'b1);
  endtask

  // SLVERR early in the proxy pass and DECERR on a later beat of a later burst
  task test_proxy_read_error();
    int tag = 16'hA900;
    for (int kind = 0; kind < 2; kind++) begin
      int id = proxy_job(kind == 0 ? "testsrc2" : "mandelbrot", 128, 64, kind == 1,
                         kind == 0 ? widest(8) : 1, RATE_MIDDLE);
      int unsigned errors_before = ctl.proxy_errors;
      if (id < 0) continue;
      ctl.rd_error_proxy_burst = ctl.proxy_ar_count + (kind == 0 ? 3 : tb_job_param(id, 15));
      ctl.rd_error_resp = kind == 1 ? 2'b11 : 2'b10;
      ctl.rd_error_beat = kind == 1 ? 1 : 0;
      mark_case(id, CASE_PROXY_READ_ERROR);
      run_proxy_job(id, tag++, RESULT_READ_ERROR, 1);
      check(ctl.proxy_errors != errors_before, $sformatf(
            "error response given on burst %0d of the proxy pass", ctl.rd_error_proxy_burst));
      mem_defaults();
      proxy_recovery(tag++, kind == 0);
    end

    // Wide lines that cross 4 KB pages, then SLVERR in the main pass: no proxy pass
    begin
      int id = proxy_job("ramp", 600, 48, 1'b0, widest(8), RATE_MIDDLE);
      if (id >= 0) run_proxy_job(id, tag++);
      id = proxy_job("ramp", 600, 48, 1'b0, widest(8), RATE_MIDDLE);
      if (id >= 0) begin
        ctl.rd_error_burst = ctl.ar_count + 24;
        ctl.rd_error_resp = 2'b10;
        ctl.rd_error_beat = 0;
        mark_case(id, CASE_PROXY_READ_ERROR);
        run_proxy_job(id, tag++, RESULT_READ_ERROR, 0);
        mem_defaults();
        proxy_recovery(tag++);
      end
    end
  endtask

  // SLVERR on the first proxy picture write and DECERR on a later one, both in the main pass
  task test_proxy_write_error();
    int tag = 16'hAA00;
    for (int kind = 0; kind < 2; kind++) begin
      int id = proxy_job("mandelbrot", 128, 64, kind == 1, widest(8), RATE_HIGH);
      int unsigned writes_first = ctl.proxy_aw_count;
      if (id < 0) continue;
      ctl.wr_error_proxy_burst = ctl.proxy_aw_count + (kind == 0 ? 0 : 20);
      ctl.wr_error_resp = kind == 0 ? 2'b10 : 2'b11;
      mark_case(id, CASE_PROXY_WRITE_ERROR);
      run_proxy_job(id, tag++, RESULT_WRITE_ERROR, 0);
      check(ctl.proxy_aw_count > writes_first + (kind == 0 ? 0 : 20), $sformatf(
            "error response given on proxy picture write %0d", ctl.wr_error_proxy_burst - writes_first));
      mem_defaults();
      proxy_recovery(tag++);
    end

    // SLVERR on a write of the proxy frame, once the proxy pass has started reading
    begin
      int id = proxy_job("testsrc2", 128, 64, 1'b0, widest(8), RATE_HIGH);
      longint unsigned start;
      tb_result_t result;
      bit reached;
      if (id < 0) return;
      start_proxy(id, tag, start);
      wait_proxy_reads(1, frame_limit(id), reached);
      ctl.wr_error_burst = ctl.aw_count + 1;
      ctl.wr_error_resp = 2'b10;
      $display("  error response on write burst %0d, in the proxy pass", ctl.wr_error_burst);
      mark_case(id, CASE_PROXY_WRITE_ERROR);
      wait_result(frame_limit(id), result);
      finish_proxy(id, tag++, RESULT_WRITE_ERROR, 1, 1'b0, start, result);
      mem_defaults();
      proxy_recovery(tag++);
    end
  endtask

  // Abort a third into the main pass's reads, then halfway through the proxy pass's reads
  task test_proxy_abort();
    int tag = 16'hAB00;
    for (int kind = 0; kind < 2; kind++) begin
      int id = proxy_job(kind == 0 ? "testsrc2" : "mandelbrot", 128, 64, kind == 1,
                         kind == 0 ? 1 : widest(8), RATE_MIDDLE);
      longint unsigned start;
      tb_result_t result;
      bit reached;
      if (id < 0) continue;
      start_proxy(id, tag, start);
      if (kind == 0) wait_until_reads(tb_job_read_beats(id) / 3, frame_limit(id), reached);
      else wait_proxy_reads(tb_job_proxy_read_beats(id) / 2, frame_limit(id), reached);
      if (!reached) begin
        fail($sformatf("descriptor read too little to abort in its pass %0d", kind));
        reset_block();
        tb_job_free(id);
        continue;
      end
      reg_write(REG_CONTROL, 32'h1 << CONTROL_ABORT);
      if (kind == 0) $display("  abort in the main pass");
      else $display("  abort in the proxy pass");
      mark_case(id, kind == 0 ? CASE_PROXY_ABORT_MAIN : CASE_PROXY_ABORT_PASS);
      wait_result(frame_limit(id), result);
      finish_proxy(id, tag++, RESULT_ABORTED, kind, 1'b0, start, result);
      proxy_recovery(tag++, kind == 0);
    end
  endtask

  // Abort or stop timed against the main pass's last write response. Once the main pass has read
  // its picture, every B response is held until the write channel has been quiet for 3,000
  // cycles. The held responses then go out one a cycle, so the cycle of the last one is known,
  // and each attempt lands the request one cycle later than the one before. An attempt ends in
  // the main pass (code 4, bits 6:4 clear), between the passes (code 4, bits 4 and 6, and no
  // read of the proxy pass), in the proxy pass (code 4, bits 4 and 6, with reads of the proxy
  // pass) or after both passes (code 0). The test needs at least one attempt between the passes.
  task test_proxy_between(bit stop);
    int tag = stop ? 16'hAD00 : 16'hAC00;
    string what = stop ? "stop" : "abort";
    int hits = 0;
    for (int delay = 0; delay < 80 && hits == 0; delay++) begin
      int id = proxy_job("testsrc2", 66, 32, 1'b0, widest(2), RATE_MIDDLE);
      longint unsigned start, key;
      tb_result_t result;
      int unsigned aw_seen, w_seen, proxy_reads, pending;
      int unsigned waited = 0;
      int unsigned quiet = 0;
      bit between;
      if (id < 0) return;
      mem_defaults();
      ctl.aw_ready_percent = 100;
      ctl.w_ready_percent = 100;
      key = longint'(tb_job_addr(id, 0));
      proxy_reads = ctl.proxy_ar_count;
      start_proxy(id, tag, start);

      // Wait for every read of the main pass
      while (waited < frame_limit(id) && (!ctl.read_beats.exists(key) ||
                                          ctl.read_beats[key] < ctl.read_expected[key])) begin
        @(negedge ctl.clk);
        waited++;
      end

      // Hold the write responses until the write channel is quiet, then release them and land
      // the request after the last one. A write issued after the release starts another round,
      // because the write master may wait for responses before it issues more.
      for (int round = 0; round < 64; round++) begin
        bit moved = 1'b0;
        ctl.b_hold = 1'b1;
        aw_seen = ctl.aw_count;
        w_seen = ctl.w_beats;
        quiet = 0;
        while (waited < frame_limit(id) && quiet < 3000) begin
          @(negedge ctl.clk);
          waited++;
          quiet++;
          if (ctl.aw_count != aw_seen || ctl.w_beats != w_seen) begin
            aw_seen = ctl.aw_count;
            w_seen = ctl.w_beats;
            quiet = 0;
          end
        end
        pending = ctl.b_pending;
        ctl.b_hold = 1'b0;
        for (int c = 0; c < int'(pending) + delay; c++) begin
          @(negedge ctl.clk);
          waited++;
          if (ctl.aw_count != aw_seen) moved = 1'b1;
        end
        if (!moved) break;
      end
      reg_write(REG_CONTROL, stop ? 32'h1 << CONTROL_STOP : 32'h1 << CONTROL_ABORT);
      wait_result(frame_limit(id), result);
      between = result.seen && result.word[3:0] == RESULT_ABORTED &&
          result.word[RESULT_PROXY_PASS] && ctl.proxy_ar_count == proxy_reads;
      $display("  %s %0d cycles after the release of %0d held B responses: code %0d, bits 6:4 = %0d%0d%0d, %0d reads of the proxy pass",
               what, pending + delay, pending, result.word[3:0], result.word[6], result.word[5],
               result.word[4], ctl.proxy_ar_count - proxy_reads);
      if (between) begin
        hits++;
        $display("  %s landed between the passes", what);
        mark_case(id, stop ? CASE_PROXY_STOP_BETWEEN : CASE_PROXY_ABORT_BETWEEN);
      end
      if (result.seen && result.word[3:0] == RESULT_OK) begin
        finish_proxy(id, tag++, EXPECT_MODEL, 0, 1'b0, start, result, 1'b0);
      end else begin
        finish_proxy(id, tag++, RESULT_ABORTED, 2, 1'b0, start, result, 1'b0);
      end
      if (stop) begin
        check_stopped(tag);
        tag += 2;
      end
      if (last_hang || (result.seen && result.word[3:0] == RESULT_OK)) break;
    end
    check(hits != 0, $sformatf("%s landed between the passes in %0d attempts", what, hits));
    mem_defaults();
    proxy_recovery(tag++);
  endtask

  // Under stop: the idle bit rises, a queued descriptor waits and starts once stop is cleared
  task check_stopped(int tag);
    bit [31:0] status;
    int unsigned ar_before;
    int id;
    longint unsigned start;
    tb_result_t result;
    tb_desc d;
    wait_idle(4000, status);
    check(status[STATUS_IDLE] && !status[STATUS_BUSY], $sformatf(
          "idle bit set and busy clear under stop (STATUS 0x%08h)", status));
    id = proxy_job("mandelbrot", 66, 32, 1'b1, 1, RATE_MIDDLE);
    if (id < 0) return;
    d = job_desc(id, tag);
    $display("[%0d] frame under stop: %s", ctl.cycle, d.describe());
    write_desc(d);
    submit(start);
    tb_job_submitted(id);
    ar_before = ctl.ar_count;
    cycles(1000);
    reg_expect(REG_STATUS, 32'h0000FF03, 32'h00000101,
               "descriptor queued under stop, block idle");
    check(ctl.ar_count == ar_before, "no reads under stop");
    reg_write(REG_CONTROL, 32'h0);
    wait_result(frame_limit(id), result);
    finish_proxy(id, tag, EXPECT_MODEL, 0, 1'b0, start, result, 1'b0);
  endtask

  // Stop halfway through the proxy pass's reads
  task test_proxy_stop();
    int tag = 16'hAE00;
    for (int kind = 0; kind < 2; kind++) begin
      int id = proxy_job(kind == 0 ? "testsrc2" : "noise", 128, 64, kind == 1,
                         kind == 0 ? widest(8) : 1, RATE_MIDDLE,
                         kind == 0 ? FIELDS_NONE : FIELDS_TOP_FIRST);
      longint unsigned start;
      tb_result_t result;
      bit reached;
      if (id < 0) continue;
      start_proxy(id, tag, start);
      wait_proxy_reads(tb_job_proxy_read_beats(id) / 2, frame_limit(id), reached);
      if (!reached) begin
        fail("proxy pass read too little to stop in it");
        reset_block();
        tb_job_free(id);
        continue;
      end
      reg_write(REG_CONTROL, 32'h1 << CONTROL_STOP);
      mark_case(id, CASE_PROXY_STOP_PASS);
      wait_result(frame_limit(id), result);
      finish_proxy(id, tag++, RESULT_ABORTED, 1, 1'b0, start, result);
      check_stopped(tag++);
    end
  endtask

  // Queued descriptors that switch the proxy on, off and on, with interlace and alpha changing
  task test_proxy_queue();
    int ids[$];
    int tags[$];
    bit proxies[5] = '{1'b1, 1'b0, 1'b1, 1'b1, 1'b0};
    int modes[5] = '{FIELDS_NONE, FIELDS_TOP_FIRST, FIELDS_NONE, FIELDS_BOTTOM_FIRST, FIELDS_NONE};
    string alphas[5] = '{"", "", "luma", "matte", "luma"};
    string sources[5] = '{"testsrc2", "testsrc2", "mandelbrot", "noise", "mandelbrot"};
    mem_defaults();
    reg_write(REG_IRQ_ENABLE, 32'h0);
    for (int i = 0; i < 5; i++) begin
      bit chroma444 = i == 1 || i == 3;
      int slice_mbs = widest(1 << (i % 4));
      int id = proxies[i] ?
          proxy_job(sources[i], 128, 64, chroma444, slice_mbs, RATE_MIDDLE, modes[i], alphas[i]) :
          new_job(sources[i], 128, 64, chroma444, slice_mbs, RATE_MIDDLE, 0, 0, 1, alphas[i], -1,
                  modes[i]);
      tb_desc d;
      longint unsigned start;
      if (id < 0) continue;
      d = job_desc(id, 16'hAF00 + i);

      // A descriptor without the proxy bit leaves the last proxy values staged
      $display("[%0d] frame: %s", ctl.cycle, d.describe());
      write_desc(d);
      submit(start);
      tb_job_submitted(id);
      mark_case(id, CASE_PROXY_QUEUE);
      ids.push_back(id);
      tags.push_back(16'hAF00 + i);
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
      reg_read(REG_RESULT, result.word);
      reg_read(REG_RESULT_BYTES, result.bytes);
      reg_read(REG_RESULT_PROXY_BYTES, result.proxy_bytes);
      reg_write(REG_RESULT_POP, 32'h1);
      if (job_has_proxy(ids[i])) finish_proxy(ids[i], tags[i], EXPECT_MODEL, 0, 1'b0, 0, result, 1'b0);
      else finish_plain(ids[i], tags[i], 0, result, 1'b0);
    end
  endtask

  // Reset in the proxy pass with reads outstanding, and in the main pass with proxy picture
  // writes in flight, each followed by an access in the first cycle after reset
  task test_proxy_reset();
    int tag = 16'hB000;
    for (int kind = 0; kind < 2; kind++) begin
      int id = proxy_job("testsrc2", 128, 64, kind == 1, widest(8), RATE_HIGH);
      longint unsigned start;
      bit first_cycle;
      bit [31:0] data;
      access_status_e access;
      int unsigned waited = 0;
      if (id < 0) continue;
      start_proxy(id, tag++, start);
      if (kind == 0) begin
        int unsigned first = ctl.proxy_ar_count;
        while ((ctl.proxy_ar_count - first < 4 || ctl.rd_outstanding < 2) &&
               waited < frame_limit(id)) begin
          @(negedge ctl.clk);
          waited++;
        end
        check(ctl.proxy_ar_count - first >= 4 && ctl.rd_outstanding >= 2, $sformatf(
              "reset with %0d bursts of the proxy pass issued and %0d reads outstanding",
              ctl.proxy_ar_count - first, ctl.rd_outstanding));
        reset_then_write(3, REG_IRQ_ENABLE, 32'h3, first_cycle, access);
        check(access == ACCESS_OK && first_cycle,
              "register write accepted in the first cycle after reset");
      end else begin
        int unsigned first = ctl.proxy_w_beats;
        while (ctl.proxy_w_beats == first && waited < frame_limit(id)) begin
          @(negedge ctl.clk);
          waited++;
        end
        check(ctl.proxy_w_beats != first, "proxy picture writes in flight at reset");
        reset_then_read(1, REG_PROXY_Y_ADDR_LO, data, first_cycle, access);
        check(access == ACCESS_OK && first_cycle && data == 0, $sformatf(
              "PROXY_Y_ADDR read in the first cycle after reset: 0x%08h", data));
      end
      mark_case(id, CASE_PROXY_RESET);
      job_case.delete(id);
      tb_job_free(id);
      proxy_stray_seen = 0;
      reg_expect(REG_STATUS, 32'h0000FF0F, 32'h00000001, "no result for the descriptor cut by reset");
      reg_expect(REG_RESULT_PROXY_BYTES, 32'hFFFFFFFF, 32'h0, "RESULT_PROXY_BYTES zero after reset");
      id = proxy_job("mandelbrot", 128, 64, kind == 0, widest(8), RATE_MIDDLE);
      mark_case(id, CASE_PROXY_RESET);
      run_proxy_job(id, tag++);
    end
  endtask

  // Full-range 12-bit checkerboards at scale 1 with the proxy, under 50% random AWREADY and
  // WREADY, so that the coder's output is slow while proxy bursts queue for the write channel
  task test_proxy_checker_bp();
    int tag = 16'hB100;
    for (int f = 0; f < 2; f++) begin
      int slice_mbs = f == 0 ? widest(8) : 1;
      int width = 128;
      int height = 64;
      longint unsigned huge = tb_data_offset(width, height, slice_mbs);
      longint unsigned huge_proxy = proxy_max_bytes(width, height, 1'b1, slice_mbs, FIELDS_NONE);
      int id;
      huge += 4 * tb_num_slices(width, height, slice_mbs) + (width / 16) * (height / 16) * 3072;
      id = proxy_job("checker", width, height, 1'b1, slice_mbs, RATE_HIGH, FIELDS_NONE, "", huge,
                     huge, 1, int'(huge_proxy), int'(huge_proxy));
      if (id < 0) continue;
      mem_defaults();
      ctl.aw_ready_percent = 50;
      ctl.w_ready_percent = 50;
      mark_case(id, CASE_PROXY_CHECKER);
      run_proxy_job(id, tag++);
      $display("  %0d AW and %0d W cycles of backpressure on proxy picture bursts",
               ctl.proxy_aw_stalls, ctl.proxy_w_stalls);
    end
    mem_defaults();
  endtask

  // Proxy tile lines across 4 KB pages

  // Count the tile lines of a proxy plane that cross a 4 KB page where the job placed it
  function automatic int page_crossings(int id, int plane);
    bit luma = plane == 0 || plane == 3;
    longint unsigned low = longint'(tb_job_addr(id, 6 + plane));
    longint unsigned stride = longint'(tb_job_stride(id, luma ? 3 : 4));
    int width = tb_job_param(id, 0);
    longint unsigned bytes = 2 * longint'(luma ? proxy_width(width) :
                                          proxy_chroma_width(width, tb_job_param(id, 2) == 1));
    int crossings = 0;
    for (int y = 0; y < tb_job_param(id, 15); y++) begin
      for (longint unsigned tile = 0; tile < bytes; tile += PROXY_TILE_LINE_BYTES) begin
        longint unsigned first = low + longint'(y) * stride + tile;
        longint unsigned last = first + PROXY_TILE_LINE_BYTES - 1;
        if (tile + PROXY_TILE_LINE_BYTES > bytes) last = first + (bytes - tile) - 1;
        if (first / PAGE_BYTES != last / PAGE_BYTES) crossings++;
      end
    end
    return crossings;
  endfunction

  // Place every proxy plane of a job at its own offset into a 4 KB page. Round each offset down
  // to the build's plane alignment, so that the three-lane build takes the descriptor.
  function automatic void place_on_pages(int id, int offsets[4]);
    int planes = tb_job_param(id, 7) != 0 ? 4 : 3;
    for (int c = 0; c < planes; c++) begin
      tb_job_proxy_place(id, c, offsets[c] - offsets[c] % plane_align);
    end
  endfunction

  // Run a proxy job, then check that every tile line that crosses a page was written as two
  // bursts split at the page, plane by plane
  task run_page_job(int id, int tag);
    string names[4] = '{"Y", "Cb", "Cr", "alpha"};
    longint unsigned low[4];
    int expected[4];
    int planes;
    if (id < 0) return;
    planes = tb_job_param(id, 7) != 0 ? 4 : 3;
    for (int c = 0; c < planes; c++) begin
      low[c] = longint'(tb_job_addr(id, 6 + c));
      expected[c] = page_crossings(id, c);
      $display("  proxy plane %s at 0x%010h, stride %0d: %0d tile lines cross a 4 KB page",
               names[c], low[c], tb_job_stride(id, c == 0 || c == 3 ? 3 : 4), expected[c]);
      check(expected[c] != 0, $sformatf(
            "tag 0x%04h: the placement of proxy plane %s crosses a page", tag, names[c]));
    end
    run_proxy_job(id, tag);
    for (int c = 0; c < planes; c++) begin
      int seen = ctl.proxy_plane_splits.exists(low[c]) ? int'(ctl.proxy_plane_splits[low[c]]) : 0;
      check(seen == expected[c], $sformatf(
            "tag 0x%04h proxy plane %s: %0d tile lines split at a 4 KB page, %0d cross one", tag,
            names[c], seen, expected[c]));
      ctl.proxy_plane_splits.delete(low[c]);
    end
  endtask

  // Tile lines of every plane, alpha included, across pages: 4:2:2 with partial last beats, and
  // an interlaced 4:4:4 picture at a wider stride
  task test_proxy_pages();
    int tag = 16'hB300;
    int id;
    mem_defaults();
    id = proxy_job("ramp", 600, 48, 1'b0, widest(8), RATE_HIGH, FIELDS_NONE, "luma", 0, 0,
                   1, 0, 0, 1'b0, 1);
    if (id >= 0) place_on_pages(id, '{4032, 3936, 3872, 4064});
    run_page_job(id, tag++);
    id = proxy_job("columns", 456, 66, 1'b1, widest(2), RATE_MIDDLE, FIELDS_BOTTOM_FIRST,
                   "matte", 0, 0, 1, 0, 0, 1'b0, 2);
    if (id >= 0) place_on_pages(id, '{4000, 4064, 3904, 3968});
    run_page_job(id, tag++);

    // Split bursts under write backpressure, at slice width 1
    ctl.aw_ready_percent = 60;
    ctl.w_ready_percent = 60;
    id = proxy_job("random", 512, 32, 1'b0, 1, RATE_HIGH, FIELDS_NONE, "runs", 0, 0, 1, 0, 0, 1'b0,
                   1);
    if (id >= 0) place_on_pages(id, '{4032, 3936, 3872, 4064});
    run_page_job(id, tag++);
    mem_defaults();
  endtask

  // Proxy descriptors on a shipped build

  task test_build_proxy();
    int tag = 16'hB200;
    if (max_width < PROXY_MIN_SIZE) begin
      fail($sformatf("build of MAX_WIDTH %0d takes no proxy descriptor", max_width));
      return;
    end
    for (int sw = 1; sw <= max_slice_mb; sw *= 2) begin
      int id = proxy_job(sw % 2 == 0 ? "testsrc2" : "mandelbrot", 128, 64, sw == 2, sw,
                         RATE_MIDDLE, sw == 4 ? FIELDS_TOP_FIRST : FIELDS_NONE);
      run_proxy_job(id, tag++);
    end

    // A picture as wide as the build allows, up to 1024 columns, with an odd height
    begin
      int width = max_width < 1024 ? max_width : 1024;
      int id = proxy_job("ramp", width, 33, 1'b0, max_slice_mb, RATE_HIGH, FIELDS_NONE, "", 0, 0,
                         tag);
      run_proxy_job(id, tag++);
    end

    // Tile lines of every plane across 4 KB pages, each split counted at this bus width
    begin
      int id = proxy_job("ramp", 456, 32, 1'b0, max_slice_mb, RATE_HIGH, FIELDS_NONE, "luma",
                         0, 0, 1, 0, 0, 1'b0, 1);
      if (id >= 0) place_on_pages(id, '{4032, 3936, 3872, 4064});
      run_page_job(id, tag++);
    end
  endtask
