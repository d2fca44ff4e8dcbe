// Clock-enable duty and idle gating tests

  // Flops per clock region, from the generated table
  string           region_names  [$];
  longint unsigned region_flops  [$];
  longint unsigned ungated_flops;
  // The table has no row for the proxy region, the last one
  bit              proxy_row_missing;

  // One read of every ACTIVITY register, with the cycle of each read and the cycle at which
  // each count stood (the cycle after its read address was accepted)
  typedef struct {
    bit [31:0]       value[$];
    longint unsigned cycle[$];
    longint unsigned stood[$];
  } activity_t;

  function int num_counters();
    return plus_int("num_counters", 8);
  endfunction

  // The three-lane build appends the third DCT lane's region after the proxy
  function int num_regions();
    return 10 + 2 * num_counters() + (num_lanes == 3 ? 1 : 0);
  endfunction


  function bit is_third_lane_region(int region);
    return num_lanes == 3 && region == num_regions() - 1;
  endfunction

  function bit is_proxy_region(int region);
    return region == proxy_region();
  endfunction

  // First of the two alpha regions, the alpha coder, followed by the alpha group buffers
  function int alpha_region();
    return 7 + 2 * num_counters();
  endfunction

  function bit is_alpha_region(int region);
    return region == alpha_region() || region == alpha_region() + 1;
  endfunction

  // Region names in the order of the clock regions table of the interface
  function string region_name(int region);
    int counters = num_counters();
    if (region == 0) return "fetch";
    if (region <= 2) return $sformatf("dct%0d", region - 1);
    if (region == 3) return "sbuf";
    if (region < 4 + counters) return $sformatf("coarse%0d", region - 4);
    if (region < 4 + 2 * counters) return $sformatf("fine%0d", region - 4 - counters);
    if (region == 4 + 2 * counters) return "quant";
    if (region == 5 + 2 * counters) return "coder";
    if (region == 6 + 2 * counters) return "pack";
    if (region == 7 + 2 * counters) return "alpha";
    if (region == 8 + 2 * counters) return "alphabuf";
    if (region == 9 + 2 * counters) return "proxy";
    return "dct2";
  endfunction

  // Pad to a column width, on the left for a positive width and on the right for a negative one
  function string pad(string text, int width);
    string spaces = "";
    int size = width < 0 ? -width : width;
    for (int i = text.len(); i < size; i++) spaces = {spaces, " "};
    return width < 0 ? {text, spaces} : {spaces, text};
  endfunction

  function bit is_counter_region(int region);
    return region >= 4 && region < 4 + 2 * num_counters();
  endfunction

  // Read the region table; every line must parse and the regions must match the interface
  task load_region_flops(output bit ok);
    // The three-lane build weighs its regions by a table of its own
    string path = plus_string("region_flops", num_lanes == 3 ? "dv/tb/region_flops_lanes3.txt" :
                                                               "dv/tb/region_flops.txt");
    int file;
    string line;
    longint unsigned total = 0;
    longint unsigned stated_total = 0;
    bit have_total = 0;
    ok = 0;
    proxy_row_missing = 0;
    region_names.delete();
    region_flops.delete();
    ungated_flops = 0;
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("region table %s cannot be opened", path));
      return;
    end
    while ($fgets(
        line, file
    ) != 0) begin
      string kind, name;
      longint unsigned first, second;
      int fields;
      if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
      fields = $sscanf(line, "%s", kind);
      if (kind == "region") begin
        fields = $sscanf(line, "%s %d %d %s", kind, first, second, name);
        if (fields != 4 || int'(first) != region_flops.size()) begin
          fail($sformatf("region table: line out of order or unparsed: %s", line));
          $fclose(file);
          return;
        end
        region_names.push_back(name);
        region_flops.push_back(second);
        total += second;
      end else if (kind == "ungated") begin
        fields = $sscanf(line, "%s %d %s", kind, first, name);
        if (fields != 3) begin
          fail($sformatf("region table: unparsed line: %s", line));
          $fclose(file);
          return;
        end
        ungated_flops += first;
        total += first;
      end else if (kind == "total") begin
        fields = $sscanf(line, "%s %d", kind, stated_total);
        have_total = fields == 2;
      end else begin
        fail($sformatf("region table: unparsed line: %s", line));
        $fclose(file);
        return;
      end
    end
    $fclose(file);

    // Check the table against the interface and its own total. A table made before the proxy
    // region was added lacks only its last row, which is reported and left out of the duty.
    if (num_lanes != 3 && region_flops.size() == num_regions() - 1) begin
      proxy_row_missing = 1;
      $display("  region table %s has no row for region %0d (proxy), so its flops are missing",
               path, proxy_region());
      $display("  from the duty below; make region-flops writes the row");
    end else begin
      check(region_flops.size() == num_regions(), $sformatf(
            "region table lists %0d regions, the build has %0d", region_flops.size(),
            num_regions()));
    end
    foreach (region_names[r]) begin
      if (region_names[r] != region_name(r)) begin
        fail($sformatf(
             "region table: region %0d is %s, expected %s", r, region_names[r], region_name(r)));
        return;
      end
    end
    check(have_total && stated_total == total, $sformatf(
          "region table weights sum to %0d flops, stated total %0d", total, stated_total));
    ok = (region_flops.size() == num_regions() || proxy_row_missing) && have_total &&
        stated_total == total;
  endtask

  task read_activity(output activity_t snapshot);
    snapshot.value.delete();
    snapshot.cycle.delete();
    snapshot.stood.delete();
    for (int r = 0; r < num_regions(); r++) begin
      bit [31:0] data;
      reg_read(REG_ACTIVITY + 12'(4 * r), data);
      snapshot.value.push_back(data);
      snapshot.cycle.push_back(ctl.cycle);
      snapshot.stood.push_back(tb_power_pkg::read_stood);
    end
  endtask

  // Start the power monitor's enable record, then read the counters at a window's start
  task open_idle_window(output activity_t first);
    tb_power_pkg::start_record(ctl.cycle);
    read_activity(first);
  endtask

  // Counters wrap at 2^32, so differences are taken in 32 bits
  function longint unsigned activity_delta(activity_t later, activity_t earlier, int region);
    bit [31:0] delta = later.value[region] - earlier.value[region];
    return longint'(delta);
  endfunction

  // No region may be enabled after the 64th idle cycle, counted from the block's last activity at
  // the ports. A window that starts after that cycle must leave every count unchanged. Any other
  // window, and every stall window, is judged from the monitor's enable record instead, because a
  // count cannot tell when a region was enabled. A stall checks the counter regions only, because
  // the regions that hold data stay enabled through it.
  function void check_idle_window(activity_t first, activity_t last, string what, bit stall = 0);
    longint unsigned activity = tb_power_pkg::last_activity;
    longint unsigned deadline = activity + tb_power_pkg::IDLE_LIMIT;
    longint unsigned start = first.stood[0];
    longint unsigned finish = last.stood[num_regions()-1];
    string regions = stall ? "counter region" : "region";
    int failed = 0;

    // Refuse a window that the monitor did not record
    if (tb_power_pkg::regions != num_regions() || tb_power_pkg::record_start > start) begin
      fail($sformatf(
           "%s: power monitor holds %0d regions and a record from cycle %0d, need %0d from %0d",
           what, tb_power_pkg::regions, tb_power_pkg::record_start, num_regions(), start));
      return;
    end

    // Counts over a window that starts past the 64th idle cycle
    if (!stall && start > deadline) begin
      $display("  %s: cycles %0d to %0d, last activity at cycle %0d, so no count may move", what,
               start, finish, activity);
      for (int r = 0; r < num_regions(); r++) begin
        longint unsigned delta = activity_delta(last, first, r);
        if (delta != 0) begin
          fail($sformatf(
               "%s: region %0d (%s) enabled %0d of %0d idle cycles, first at cycle %0d and last at %0d",
               what, r, region_name(r), delta, last.stood[r] - first.stood[r],
               tb_power_pkg::first_enable[r], tb_power_pkg::last_enable[r]));
          failed++;
        end
      end
      if (failed == 0) pass($sformatf("%s: no region enabled", what));
      return;
    end

    // Enables by cycle over any other window
    $display("  %s: cycles %0d to %0d, last activity at cycle %0d, so no %s may be enabled",
             what, start, finish, activity, regions);
    $display("  after cycle %0d", deadline);
    begin
      string text = "";
      for (int r = 0; r < num_regions(); r++) begin
        if (stall && !is_counter_region(r)) continue;
        text = {text, $sformatf(" %s=%0d", region_name(r), tb_power_pkg::last_enable[r])};
      end
      $display("  last enable by region:%s", text);
    end

    // Fail a late enable in the window, or a last enable past the deadline before it opened
    for (int r = 0; r < num_regions(); r++) begin
      if (stall && !is_counter_region(r)) continue;
      if (tb_power_pkg::late_cycles[r] != 0) begin
        fail($sformatf(
             "%s: region %0d (%s) enabled %0d cycles past the 64th idle cycle, first at %0d, %0d cycles after the activity at %0d, last at %0d",
             what, r, region_name(r), tb_power_pkg::late_cycles[r], tb_power_pkg::first_late[r],
             tb_power_pkg::first_late[r] - tb_power_pkg::late_activity[r],
             tb_power_pkg::late_activity[r], tb_power_pkg::last_enable[r]));
        failed++;
      end else if (tb_power_pkg::last_enable[r] > deadline) begin
        fail($sformatf("%s: region %0d (%s) last enabled at %0d, %0d cycles after the activity at %0d",
                       what, r, region_name(r), tb_power_pkg::last_enable[r],
                       tb_power_pkg::last_enable[r] - activity, activity));
        failed++;
      end
    end
    if (failed == 0) pass($sformatf("%s: no %s enabled after the 64th idle cycle", what, regions));
  endfunction

  // Check that neither alpha region was enabled between two reads
  function void check_alpha_closed(activity_t first, activity_t last, string what);
    for (int r = alpha_region(); r < alpha_region() + 2; r++) begin
      check(activity_delta(last, first, r) == 0, $sformatf(
            "%s, alpha off: region %0d (%s) enabled %0d cycles", what, r, region_name(r),
            activity_delta(last, first, r)));
    end
  endfunction

  function void print_deltas(activity_t first, activity_t last, string what);
    string text = "";
    for (int r = 0; r < num_regions(); r++) begin
      text = {text, $sformatf(" %s=%0d", region_name(r), activity_delta(last, first, r))};
    end
    $display("  %s, enabled cycles over %0d cycles:%s", what,
             last.cycle[num_regions()-1] - first.cycle[0], text);
    $fflush();
  endfunction

  // Duty

  // Frames at a fixed period with the activity read over AXI4-Lite at the period's
  // start and end. The idle rest of a long period may be simulated in part and
  // extrapolated at the rate of each region over a measured idle window.
  task test_duty();
    string source = plus_string("clip", "testsrc2");
    bit chroma444 = plus_string("fmt", "422") == "444";
    int rate = rate_of(plus_string("rate", "middle"));
    int width = plus_int("w", 256);
    int height = plus_int("h", 48);
    int slice_mbs = plus_int("sw", 8);
    int frames = plus_int("frames", 1);
    longint unsigned period = longint'(plus_int("period", 0));
    longint unsigned idle_sample = longint'(plus_int("idle_sample", 0));
    // A 3840 x 2160 4:2:2 frame of testsrc2 kept the block busy for 18.1% of its 6,000,000-cycle
    // period in test-duty-4k
    int busy_permille = plus_int("busy_permille", 181);
    int duty_target = plus_int("duty_target", 0);
    string alpha = plus_string("alpha", "");
    bit proxy = $test$plusargs("proxy");
    bit ok;
    activity_t idle_start, idle_again;

    load_region_flops(ok);
    if (!ok) return;

    // The duty with the proxy needs the proxy region's flops
    if (proxy) proxy_results = 1'b1;
    if (proxy && proxy_row_missing) begin
      fail($sformatf("region table has no flops for region %0d (proxy), so the duty with the proxy is incomplete",
                     proxy_region()));
    end

    // Let every gate close after reset, then read the counters twice while idle
    cycles(256);
    open_idle_window(idle_start);
    read_activity(idle_again);
    check_idle_window(idle_start, idle_again, "idle after reset");
    begin
      int same = 0;
      for (int r = 0; r < num_regions(); r++) same += idle_again.value[r] == idle_start.value[r];
      check(same == num_regions(), $sformatf(
            "ACTIVITY reads the same twice while idle (%0d of %0d regions)", same, num_regions()));
    end

    for (int f = 0; f < frames; f++) begin
      int id = new_job(source, width, height, chroma444, slice_mbs, rate, 0, 0, 1, alpha);
      longint unsigned period_start, submitted, busy, frame_period, remaining;
      activity_t start, idle_first, idle_last;
      tb_result_t result;
      real enabled_sum = 0.0;
      real flops_sum = 0.0;
      bit extrapolated = 0;
      longint unsigned extrapolated_cycles = 0;
      int beyond_window = 0;
      int never_enabled = 0;
      int alpha_opened = 0;
      int out_of_range = 0;
      int proxy_opened = 0;
      int lane_opened = 0;
      string remark = "";
      if (id < 0) return;
      if (proxy && tb_job_proxy(id, 1, -1) != 0) begin
        fail($sformatf("proxy of %0dx%0d cannot be made", width, height));
        tb_job_free(id);
        return;
      end

      // Read the counters at the start of the period, then program and submit
      read_activity(start);
      period_start = start.cycle[num_regions()-1];
      start_job(id, 16'h6000 + f, submitted);
      wait_result(frame_limit(id), result);
      busy = ctl.cycle - period_start;
      if (proxy) finish_proxy(id, 16'h6000 + f, EXPECT_MODEL, 0, rate == RATE_MIDDLE, submitted, result);
      else finish_job(id, 16'h6000 + f, EXPECT_MODEL, rate == RATE_MIDDLE, submitted, result);
      if (!result.seen) return;

      // Without a stated period, scale it from the busy time to the 4K60 busy fraction
      frame_period = period;
      if (frame_period == 0) frame_period = busy * 1000 / longint'(busy_permille);
      $display("[%0d] frame %0d busy for %0d of its %0d-cycle period (%.1f%%)", ctl.cycle, f, busy,
               frame_period, 100.0 * real'(busy) / real'(frame_period));
      $fflush();
      check(busy + 2000 < frame_period, $sformatf(
            "frame %0d done within its period with room to read the counters", f));
      if (busy + 2000 >= frame_period) return;

      // Let the enables fall, then measure an idle window up to the period's end or the sample
      cycles(1000);
      open_idle_window(idle_first);
      remaining = period_start + frame_period - ctl.cycle;
      if (idle_sample != 0 && idle_sample + 400 < remaining) cycles(idle_sample);
      else if (remaining > 400) cycles(remaining - 400);
      read_activity(idle_last);
      print_deltas(idle_first, idle_last, "idle window after the frame");
      check_idle_window(idle_first, idle_last, "idle window after the frame");

      // Enabled cycles per region over the period, the idle rest at the window's rate
      $display("   r region      enabled     period  fraction     flops");
      for (int r = 0; r < num_regions(); r++) begin
        longint unsigned enabled = activity_delta(idle_last, start, r);
        longint unsigned elapsed = idle_last.cycle[r] - start.cycle[r];
        longint unsigned idle_enabled = activity_delta(idle_last, idle_first, r);
        longint unsigned idle_cycles = idle_last.stood[r] - idle_first.stood[r];
        longint unsigned rest = 0;
        real rest_enabled = 0.0;
        real period_enabled;
        real fraction;
        if (period_start + frame_period > idle_last.cycle[r]) begin
          rest = period_start + frame_period - idle_last.cycle[r];
        end
        if (rest > 1000) begin
          extrapolated = 1;
          extrapolated_cycles = rest;
        end

        // Scale only a count that moved, so a passing window adds exactly nothing
        if (idle_enabled != 0 && idle_cycles != 0) begin
          rest_enabled = real'(idle_enabled) * real'(rest) / real'(idle_cycles);
        end
        period_enabled = real'(enabled) + rest_enabled;
        fraction = period_enabled / real'(frame_period);
        if (enabled > elapsed) beyond_window++;
        if (is_alpha_region(r) && alpha == "") begin
          if (enabled != 0) alpha_opened++;
        end else if (is_proxy_region(r) && !proxy) begin
          if (enabled != 0) proxy_opened++;
        end else if (is_third_lane_region(r) && !chroma444) begin
          if (enabled != 0) lane_opened++;
        end else if (enabled == 0) begin
          never_enabled++;
        end
        if (fraction < 0.0 || fraction > 1.0) out_of_range++;
        if (r >= region_flops.size()) begin
          $display("  %s %s %s %s %s %s", pad($sformatf("%0d", r), 2), pad(region_name(r), -8), pad(
                   $sformatf("%0.0f", period_enabled), 12), pad($sformatf("%0d", frame_period), 10),
                   pad($sformatf("%.4f", fraction), 9), pad("missing", 9));
          continue;
        end
        $display("  %s %s %s %s %s %s", pad($sformatf("%0d", r), 2), pad(region_name(r), -8), pad(
                 $sformatf("%0.0f", period_enabled), 12), pad($sformatf("%0d", frame_period), 10),
                 pad($sformatf("%.4f", fraction), 9), pad($sformatf("%0d", region_flops[r]), 9));
        enabled_sum += real'(region_flops[r]) * period_enabled;
        flops_sum += real'(region_flops[r]);
      end
      check(
          beyond_window == 0, $sformatf(
          "frame %0d: no region counts more enabled cycles than elapsed (%0d do)", f, beyond_window
          ));
      check(never_enabled == 0, $sformatf(
            "frame %0d: every region that the frame uses enabled during it (%0d never)", f,
            never_enabled));

      // Frames without alpha leave both alpha regions closed for the whole period
      if (alpha == "") begin
        check(alpha_opened == 0, $sformatf(
              "frame %0d without alpha: alpha regions %0d and %0d never enabled (%0d were)", f,
              alpha_region(), alpha_region() + 1, alpha_opened));
      end
      // Frames without the proxy leave the proxy region closed for the whole period
      if (!proxy) begin
        check(proxy_opened == 0, $sformatf(
              "frame %0d without the proxy: proxy region %0d never enabled", f,
              proxy_region()));
      end

      // The third DCT lane is gated for the whole period of a 4:2:2 frame
      if (num_lanes == 3 && !chroma444) begin
        check(lane_opened == 0, $sformatf(
              "frame %0d in 4:2:2: third DCT lane's region %0d never enabled", f,
              num_regions() - 1));
      end
      check(out_of_range == 0, $sformatf(
            "frame %0d: every enabled fraction within 0 to 1 (%0d outside)", f, out_of_range));

      // Flops outside every region count as enabled in every cycle
      enabled_sum += real'(ungated_flops) * real'(frame_period);
      flops_sum += real'(ungated_flops);
      $display("     %s %s %s %s %s", pad("ungated", -8), pad($sformatf("%0d", frame_period), 12),
               pad($sformatf("%0d", frame_period), 10), pad("1.0000", 9), pad(
               $sformatf("%0d", ungated_flops), 9));
      if (extrapolated) begin
        remark = ", extrapolated";
        $display("  extrapolated: %0d of the %0d cycles were simulated, and the last %0d idle",
                 frame_period - extrapolated_cycles, frame_period, extrapolated_cycles);
        $display("  cycles are counted at each region's rate over the idle window of cycles %0d",
                 idle_first.stood[0]);
        $display("  to %0d, which the idle check requires to be zero",
                 idle_last.stood[num_regions()-1]);
      end
      if (proxy_row_missing) remark = {remark, ", proxy region's flops missing from the table"};
      if (proxy) remark = {remark, ", proxy on"};
      $display("clock-enable duty, frame %0d: %.2f%% of %0.0f flops over %0d cycles%s (target %s)",
               f,
               100.0 * enabled_sum / (flops_sum * real'(frame_period)), flops_sum, frame_period,
               remark, "at most 35%");
      $fflush();
      if (duty_target != 0) begin
        check(enabled_sum <= real'(duty_target) / 100.0 * flops_sum * real'(frame_period),
              $sformatf("clock-enable duty of frame %0d at most %0d%%", f, duty_target));
      end

      // Wait out the rest of a simulated period before the next frame
      if (!extrapolated && period_start + frame_period > ctl.cycle) begin
        cycles(int'(period_start + frame_period - ctl.cycle));
      end
    end
  endtask

  // Idle gating

  // Stall the pipeline from the write side, then from the read side, and read the
  // counter regions' activity over a window inside each stall
  task test_idle_counters();
    int settle = plus_int("settle", 3000);
    int window_cycles = plus_int("window", 4000);
    int tag = 16'h6100;
    for (int kind = 0; kind < 2; kind++) begin
      int id = new_job("random", 512, 64, 1'b0, 8, RATE_HIGH);
      string what = "WREADY held low";
      longint unsigned start;
      tb_result_t result;
      activity_t at_submit, first, last, at_result;
      int unsigned waited = 0;
      int unsigned reads, writes;
      bit reached;
      if (id < 0) return;
      if (kind == 1) what = "ARREADY held low";
      read_activity(at_submit);
      start_job(id, tag, start);

      // Stall once the pipeline is full: at the first write beat, or after a third of the reads
      if (kind == 0) begin
        int unsigned beats = ctl.w_beats;
        while (ctl.w_beats == beats && waited < frame_limit(
            id
        )) begin
          @(negedge ctl.clk);
          waited++;
        end
        reached = ctl.w_beats != beats;
        ctl.w_hold = 1'b1;
      end else begin
        wait_until_reads(tb_job_read_beats(id) / 3, frame_limit(id), reached);
        ctl.ar_hold = 1'b1;
      end
      check(reached, $sformatf("%s with the frame under way", what));
      $display("[%0d] %s after %0d R and %0d W beats", ctl.cycle, what, ctl.r_beats, ctl.w_beats);
      $fflush();

      // Measure inside the stall
      cycles(settle);
      open_idle_window(first);
      reads  = ctl.r_beats;
      writes = ctl.w_beats;
      cycles(window_cycles);
      read_activity(last);
      $display("  %0d R and %0d W beats in the window", ctl.r_beats - reads, ctl.w_beats - writes);
      print_deltas(first, last, what);
      check_idle_window(first, last, what, 1'b1);

      // Release the stall; the frame must still complete bit-exact
      ctl.w_hold  = 1'b0;
      ctl.ar_hold = 1'b0;
      wait_result(frame_limit(id), result);
      finish_job(id, tag++, EXPECT_MODEL, 1'b0, start, result, 1'b0);
      mem_defaults();

      // Check that the frame without alpha left both alpha regions closed
      read_activity(at_result);
      check_alpha_closed(at_submit, at_result, $sformatf("frame with %s", what));
    end
  endtask
