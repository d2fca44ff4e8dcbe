// Top-level tests of requests that meet in one cycle

  // An address that no register decodes, for writes without effect
  localparam bit [11:0] REG_UNMAPPED = 12'h0F0;

  // Held handshakes of the memories: the read error beat, and the watched write response
  localparam int HELD_READ = 0;
  localparam int HELD_WRITE = 1;

  // Cycles from presenting a write on the idle slave to its effect
  int unsigned lite_latency;

  // Cycles of each AXI4-Lite write by its number: the AW and W handshakes, and its effect,
  // the cycle before its BVALID rose
  longint unsigned lite_aw[int unsigned];
  longint unsigned lite_w[int unsigned];
  longint unsigned lite_effect[int unsigned];

  // Run a test of meeting requests by name; found stays clear for any other name
  task run_meet(string name, output bit found);
    found = 1'b1;
    case (name)
      "meet_done_abort": test_meet_done(1'b0);
      "meet_done_proxy": begin
        proxy_results = 1'b1;
        test_meet_done(1'b1);
      end
      "meet_read_abort": test_meet_error_abort(HELD_READ);
      "meet_write_abort": test_meet_error_abort(HELD_WRITE);
      "meet_read_write": test_meet_read_write();
      "meet_submit_load": test_meet_submit_load();
      "meet_reset_write": test_meet_reset_write();
      default: found = 1'b0;
    endcase
  endtask

  // Helpers

  // Step to the next negedge and note the AXI4-Lite handshakes of the cycle just ended
  task lite_step();
    int unsigned aw = axil.aw_done;
    int unsigned w = axil.w_done;
    @(negedge ctl.clk);
    if (axil.aw_done != aw) lite_aw[axil.aw_done] = ctl.cycle - 1;
    if (axil.w_done != w) lite_w[axil.w_done] = ctl.cycle - 1;
    if (axil.bvalid && !lite_effect.exists(axil.b_done + 1)) begin
      lite_effect[axil.b_done+1] = ctl.cycle - 1;
    end
  endtask

  task step_to(longint unsigned cycle);
    while (ctl.cycle < cycle) lite_step();
  endtask

  // Present a write in a given cycle and return its number
  task post_in(longint unsigned cycle, bit [11:0] addr, bit [31:0] data,
               output int unsigned number);
    if (ctl.cycle > cycle) begin
      fail($sformatf("write to 0x%03h due in cycle %0d, which has passed", addr, cycle));
    end
    step_to(cycle);
    if (axil.aw_done != axil.write_posted || axil.w_done != axil.write_posted) begin
      fail($sformatf("write to 0x%03h due in cycle %0d while the previous write still waits",
                     addr, cycle));
    end
    driver.post_write(addr, data);
    number = axil.write_posted;
  endtask

  task follow_write(int unsigned number, output bit done);
    int unsigned waited = 0;
    while (axil.b_done < number && waited < driver.timeout_cycles) begin
      lite_step();
      waited++;
    end
    done = axil.b_done >= number;
  endtask

  function longint unsigned effect_of(int unsigned number);
    return lite_effect.exists(number) ? lite_effect[number] : 0;
  endfunction

  // Measure the latency of a write to an unmapped address on the idle slave
  task calibrate_lite();
    int unsigned number;
    longint unsigned posted = ctl.cycle;
    bit done;
    post_in(posted, REG_UNMAPPED, 32'h0, number);
    follow_write(number, done);
    lite_latency = int'(effect_of(number) - posted);
    check(done && effect_of(number) != 0 && lite_latency >= 1 && lite_latency <= 8, $sformatf(
          "a write presented in cycle %0d takes effect in cycle %0d (latency %0d)", posted,
          effect_of(number), lite_latency));
  endtask

  // Make a write take effect in a given cycle; seen is the cycle it took effect
  task place_write(longint unsigned effect, bit [11:0] addr, bit [31:0] data,
                   output longint unsigned seen);
    int unsigned number;
    bit done;
    post_in(effect - lite_latency, addr, data, number);
    follow_write(number, done);
    seen = effect_of(number);
    if (!done) fail($sformatf("write to 0x%03h got no response", addr));
  endtask

  // Take the next result by interrupt, with IRQ_STATUS and ERROR as they stood
  task take_result(int unsigned limit, output tb_result_t result, output bit [31:0] irq_status,
                   output bit [31:0] error);
    int unsigned waited = 0;
    result.seen = 1'b0;
    result.irq = 1'b0;
    irq_status = '0;
    error = '0;
    while (!ctl.irq && waited < limit) begin
      @(negedge ctl.clk);
      waited++;
    end
    if (!ctl.irq) return;
    result.irq   = 1'b1;
    result.cycle = ctl.cycle;
    reg_read(REG_IRQ_STATUS, irq_status);
    reg_read(REG_ERROR, error);
    reg_read(REG_RESULT, result.word);
    reg_read(REG_RESULT_BYTES, result.bytes);
    reg_read(REG_RESULT_PROXY_BYTES, result.proxy_bytes);
    reg_write(REG_RESULT_POP, 32'h1);
    reg_write(REG_IRQ_STATUS, 32'h7);
    result.seen = 1'b1;
  endtask

  // Check the interrupt bits of a result with a code, and that no ERROR bit was set
  function void check_result_irq(string what, int code, bit [31:0] irq_status, bit [31:0] error);
    check(irq_status[1:0] == {code != 0, 1'b1} && error[1:0] == 2'b00, $sformatf(
          "%s: IRQ_STATUS 0x%0h and ERROR 0x%0h, expected IRQ_STATUS 0x%0h and ERROR 0", what,
          irq_status[2:0], error[1:0], {code != 0, 1'b1}));
  endfunction

  // Fixed memory timing, so that every handshake can be placed
  function void meet_memory(int unsigned read_latency);
    mem_defaults();
    ctl.rd_latency       = read_latency;
    ctl.rd_gap_percent   = 0;
    ctl.b_latency        = 2;
    ctl.aw_ready_percent = 100;
    ctl.w_ready_percent  = 100;
  endfunction

  function bit held(int which);
    return which == HELD_READ ? ctl.rd_error_waiting : ctl.b_watch_waiting;
  endfunction

  task wait_held(int which, int unsigned limit, output bit reached);
    int unsigned waited = 0;
    while (!held(which) && waited < limit) begin
      @(negedge ctl.clk);
      waited++;
    end
    reached = held(which);
  endtask

  function string cycle_name(int offset);
    if (offset == 0) return "T";
    return $sformatf("T%s%0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
  endfunction

  // Abort or stop at the completion of a frame

  // Sweep an abort, then a stop, over the cycles around the last write response of a frame
  // (the header's), or of the main pass of a proxy descriptor
  task test_meet_done(bit proxy);
    longint offsets[4] = '{-1, 0, 1, 2};
    int tag = proxy ? 16'hC100 : 16'hC000;
    calibrate_lite();
    for (int stop = 0; stop < 2; stop++) begin
      foreach (offsets[k]) meet_done_once(proxy, stop, offsets[k], tag++);
    end
    mem_defaults();
    if (proxy) proxy_recovery(tag);
    else recovery_frame(tag);
  endtask

  task meet_done_once(bit proxy, bit stop, longint offset, int tag);
    int id;
    longint unsigned start, release_cycle, complete, effect;
    int unsigned pending, quiet, waited, aw_seen, w_seen, proxy_reads, aw_released;
    tb_result_t result;
    bit [31:0] irq_status, error, status;
    bit aligned;
    int code;
    string request = "abort";
    string what;
    if (stop) request = "stop";
    what = $sformatf("%s at %s of the frame", request, cycle_name(offset));
    if (proxy) what = $sformatf("%s at %s of the main pass", request, cycle_name(offset));

    if (proxy) id = proxy_job("blocks", 48, 32, 1'b0, 1, RATE_MIDDLE);
    else id = new_job("blocks", 48, 32, 1'b0, 1, RATE_MIDDLE);
    if (id < 0) return;
    $display("[%0d] %s", ctl.cycle, what);
    meet_memory(12);
    ctl.b_watch_addr = longint'(tb_job_addr(id, 3));
    ctl.b_release = '1;
    proxy_reads = ctl.proxy_ar_count;
    if (proxy) start_proxy(id, tag, start);
    else start_job(id, tag, start);

    // Hold the header's write response until the write channel has been quiet for 64 cycles
    waited = 0;
    quiet = 0;
    aw_seen = ctl.aw_count;
    w_seen = ctl.w_beats;
    while (waited < frame_limit(id) && !(ctl.b_watch_waiting && quiet >= 64)) begin
      @(negedge ctl.clk);
      waited++;
      quiet = ctl.aw_count != aw_seen || ctl.w_beats != w_seen || !ctl.b_watch_waiting ? 0 :
          quiet + 1;
      aw_seen = ctl.aw_count;
      w_seen = ctl.w_beats;
    end
    if (!ctl.b_watch_waiting) begin
      fail($sformatf("%s: the write response of the header at 0x%010h was never held", what,
                     ctl.b_watch_addr));
      reset_block();
      mem_defaults();
      tb_job_free(id);
      return;
    end

    // Release the held responses one a cycle; the last one completes the frame in cycle T
    pending = ctl.b_pending;
    release_cycle = ctl.cycle + 8;
    complete = release_cycle + pending - 1;
    aw_released = ctl.aw_count;
    ctl.b_release = release_cycle;
    place_write(complete + offset, REG_CONTROL, stop ? 32'h1 << CONTROL_STOP :
                32'h1 << CONTROL_ABORT, effect);
    step_to(complete + 2);
    aligned = effect == complete + offset && ctl.b_watch_cycle == release_cycle &&
        ctl.b_last_cycle == complete && ctl.b_pending == 0 && ctl.aw_count == aw_released;
    check(aligned, $sformatf(
          "%s: request in cycle %0d, header response in %0d, last response in %0d, %0d responses left; intended %0d, %0d and %0d",
          what, effect, ctl.b_watch_cycle, ctl.b_last_cycle, ctl.b_pending, complete + offset,
          release_cycle, complete));

    // Expect the frame, or the main frame, complete from cycle T on
    take_result(frame_limit(id), result, irq_status, error);
    $display("  result 0x%08h: code %0d, bits 6:4 = %0d%0d%0d, RESULT_BYTES %0d", result.word,
             result.word[3:0], result.word[6], result.word[5], result.word[4], result.bytes);
    if (proxy) begin
      code = RESULT_ABORTED;
      finish_proxy(id, tag, RESULT_ABORTED, offset < 0 ? 0 : 3, 1'b0, start, result, 1'b0);
      check(ctl.proxy_ar_count == proxy_reads, $sformatf(
            "%s: %0d reads of the proxy pass, expected none", what,
            ctl.proxy_ar_count - proxy_reads));
    end else begin
      code = offset < 0 ? RESULT_ABORTED : RESULT_OK;
      finish_job(id, tag, code, 1'b0, start, result, 1'b0);
    end
    if (result.seen) check_result_irq(what, code, irq_status, error);

    // Under stop the block goes idle with the result, and starts again once stop is cleared
    if (stop) begin
      reg_read(REG_STATUS, status);
      check(status[STATUS_IDLE] && !status[STATUS_BUSY], $sformatf(
            "%s: idle and not busy under stop (STATUS 0x%08h)", what, status));
      reg_write(REG_CONTROL, 32'h0);
    end
    mem_defaults();
  endtask

  // Errors and abort in one cycle

  // Sweep an abort, then a stop, from T-1 to T+2 against a read or a write error at T
  task test_meet_error_abort(int which);
    longint offsets[4] = '{-1, 0, 1, 2};
    int tag = which == HELD_READ ? 16'hC200 : 16'hC300;
    int error_code = which == HELD_READ ? RESULT_READ_ERROR : RESULT_WRITE_ERROR;
    string error_name = "read error";
    if (which == HELD_WRITE) error_name = "write error";
    calibrate_lite();
    for (int stop = 0; stop < 2; stop++) begin
      foreach (offsets[k]) begin
        int id = new_job("blocks", 64, 32, 1'b0, widest(8), RATE_MIDDLE);
        longint unsigned start, release_cycle, effect, handshake;
        tb_result_t result;
        bit [31:0] irq_status, error;
        bit reached;
        int code = offsets[k] < 0 ? RESULT_ABORTED : error_code;
        string request = "abort";
        string what;
        if (id < 0) continue;
        if (stop) request = "stop";
        what = $sformatf("%s at %s of a %s", request, cycle_name(offsets[k]), error_name);
        $display("[%0d] %s", ctl.cycle, what);

        // Hold the error beat or response
        meet_memory(30);
        if (which == HELD_READ) begin
          ctl.rd_error_burst = int'(ctl.ar_count) + 2;
          ctl.rd_error_beat = 0;
          ctl.rd_error_resp = 2'b10;
          ctl.rd_error_release = '1;
        end else begin
          ctl.wr_error_burst = int'(ctl.aw_count);
          ctl.wr_error_resp = 2'b10;
          ctl.b_release = '1;
        end
        start_job(id, tag, start);
        wait_held(which, frame_limit(id), reached);
        if (!reached) begin
          fail($sformatf("%s: the %s was never held", what, error_name));
          reset_block();
          mem_defaults();
          tb_job_free(id);
          continue;
        end

        // Release it in cycle T and place the request around it
        release_cycle = ctl.cycle + 8;
        if (which == HELD_READ) ctl.rd_error_release = release_cycle;
        else ctl.b_release = release_cycle;
        place_write(release_cycle + offsets[k], REG_CONTROL, stop ? 32'h1 << CONTROL_STOP :
                    32'h1 << CONTROL_ABORT, effect);
        step_to(release_cycle + 2);
        handshake = which == HELD_READ ? ctl.rd_error_cycle : ctl.b_watch_cycle;
        check(effect == release_cycle + offsets[k] && handshake == release_cycle, $sformatf(
              "%s: %s in cycle %0d, %s handshake in %0d; intended %0d and %0d", what, request,
              effect, error_name, handshake, release_cycle + offsets[k], release_cycle));

        // Expect the code of the first event, the error when both meet
        take_result(frame_limit(id), result, irq_status, error);
        finish_job(id, tag++, code, 1'b0, start, result, 1'b0);
        if (result.seen) check_result_irq(what, code, irq_status, error);
        if (stop) reg_write(REG_CONTROL, 32'h0);
      end
    end
    mem_defaults();
    recovery_frame(tag);
  endtask

  // Read error against a write error at T, the read error from T-1 to T+1. The read error is
  // held about halfway through the picture's lines, so that the slices above it, single
  // macroblocks, are still being written, and the write error goes to a write after that.
  task test_meet_read_write();
    longint offsets[3] = '{-1, 0, 1};
    int tag = 16'hC400;
    foreach (offsets[k]) begin
      int id = new_job("blocks", 128, 64, 1'b0, 1, RATE_MIDDLE);
      longint unsigned start, release_cycle;
      tb_result_t result;
      bit [31:0] irq_status, error;
      bit reached;
      int code = offsets[k] <= 0 ? RESULT_READ_ERROR : RESULT_WRITE_ERROR;
      string what = $sformatf("read error at %s of a write error", cycle_name(offsets[k]));
      if (id < 0) continue;
      $display("[%0d] %s", ctl.cycle, what);
      meet_memory(30);
      ctl.rd_error_burst = int'(ctl.ar_count) + 3 * tb_job_param(id, 1) / 2;
      ctl.rd_error_beat = 0;
      ctl.rd_error_resp = 2'b10;
      ctl.rd_error_release = '1;
      ctl.wr_error_resp = 2'b10;
      ctl.b_release = '1;
      start_job(id, tag, start);

      // Hold the read error, then the response of the next write but one
      wait_held(HELD_READ, frame_limit(id), reached);
      if (reached) begin
        ctl.wr_error_burst = int'(ctl.aw_count) + 1;
        wait_held(HELD_WRITE, frame_limit(id), reached);
      end
      if (!reached || !ctl.rd_error_waiting) begin
        fail($sformatf(
             "%s: the error beat and the error response were not held together (read error held %0b, write error held %0b, %0d write bursts)",
             what, ctl.rd_error_waiting, ctl.b_watch_waiting, ctl.aw_count));
        reset_block();
        mem_defaults();
        tb_job_free(id);
        continue;
      end
      release_cycle = ctl.cycle + 8;
      ctl.b_release = release_cycle;
      ctl.rd_error_release = release_cycle + offsets[k];
      step_to(release_cycle + 3);
      check(ctl.b_watch_cycle == release_cycle && ctl.rd_error_cycle ==
            release_cycle + offsets[k], $sformatf(
            "%s: error beat in cycle %0d, error response in %0d; intended %0d and %0d", what,
            ctl.rd_error_cycle, ctl.b_watch_cycle, release_cycle + offsets[k], release_cycle));
      take_result(frame_limit(id), result, irq_status, error);
      finish_job(id, tag++, code, 1'b0, start, result, 1'b0);
      if (result.seen) check_result_irq(what, code, irq_status, error);
    end
    mem_defaults();
    recovery_frame(tag);
  endtask

  // Submit during the head's load

  // Poll STATUS until a result is there, or until the block is idle with nothing queued
  task wait_result_or_idle(int unsigned limit, output bit reached);
    bit [31:0] status;
    int unsigned waited = 0;
    reached = 1'b0;
    while (waited < limit) begin
      reg_read(REG_STATUS, status);
      if (status[STATUS_RESULT_VALID]) begin
        reached = 1'b1;
        return;
      end
      if (status[STATUS_IDLE] && status_queued(status) == 0) return;
      cycles(16);
      waited += 16;
    end
  endtask

  // With eight queued under stop, clear stop in cycle T and submit a ninth so that it would take
  // effect from T+3 to T+13, while the head is loaded and checked
  task test_meet_submit_load();
    int tag = 16'hC500;
    for (longint offset = 3; offset <= 13; offset++) begin
      meet_submit_once(offset, tag);
      tag += 16;
    end
    mem_defaults();
    recovery_frame(tag);
  endtask

  task meet_submit_once(longint offset, int tag);
    int ids[QUEUE_DEPTH+1];
    longint unsigned control_posted, control_effect, submit_effect;
    longint unsigned calibration_posted, calibration_first, calibration_second;
    longint unsigned calibration_aw, calibration_w, submit_aw, submit_w;
    int unsigned first, second;
    bit [31:0] data;
    bit done, reached;
    string what = $sformatf("submit at %s of the head's load", cycle_name(offset));
    $display("[%0d] %s", ctl.cycle, what);
    mem_defaults();
    reg_write(REG_IRQ_ENABLE, 32'h0);
    reg_write(REG_CONTROL, 32'h1 << CONTROL_STOP);
    for (int i = 0; i <= QUEUE_DEPTH; i++) begin
      ids[i] = new_job("random", 48, 32, 1'b0, widest(8), RATE_MIDDLE, 0, 0, tag + i);
      if (ids[i] < 0) begin
        for (int k = 0; k < i; k++) tb_job_free(ids[k]);
        return;
      end
    end

    // Queue eight under stop and stage the ninth
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      write_desc(job_desc(ids[i], tag + i), i == 0);
      reg_write(REG_SUBMIT, 32'h1);
      tb_job_submitted(ids[i]);
    end
    write_desc(job_desc(ids[QUEUE_DEPTH], tag + QUEUE_DEPTH), 1'b0);
    reg_expect(REG_STATUS, 32'h0000FF0F, 32'h00000805, $sformatf(
               "%s: eight queued under stop, block idle", what));

    // Time the pair on the idle slave: a CONTROL write that keeps stop, then an unmapped write
    calibration_posted = ctl.cycle + 2;
    post_in(calibration_posted, REG_CONTROL, 32'h1 << CONTROL_STOP, first);
    post_in(calibration_posted + offset, REG_UNMAPPED, 32'h0, second);
    follow_write(second, done);
    calibration_first = effect_of(first);
    calibration_second = effect_of(second);
    calibration_aw = lite_aw.exists(second) ? lite_aw[second] : 0;
    calibration_w = lite_w.exists(second) ? lite_w[second] : 0;
    check(done && calibration_second == calibration_first + offset, $sformatf(
          "%s: on the idle slave the second write takes effect %0d cycles after the first",
          what, calibration_second - calibration_first));

    // Clear stop in cycle T, and present the submit as the second write of the pair
    control_posted = ctl.cycle + 2;
    post_in(control_posted, REG_CONTROL, 32'h0, first);
    post_in(control_posted + offset, REG_SUBMIT, 32'h1, second);
    follow_write(second, done);
    tb_job_submitted(ids[QUEUE_DEPTH]);
    control_effect = effect_of(first);
    submit_effect = effect_of(second);
    submit_aw = lite_aw.exists(second) ? lite_aw[second] : 0;
    submit_w = lite_w.exists(second) ? lite_w[second] : 0;
    check(done && control_effect - control_posted == calibration_first - calibration_posted,
          $sformatf("%s: stop cleared in cycle T = %0d, submit presented to be due in %s = %0d",
                    what, control_effect, cycle_name(offset), control_effect + offset));
    $display("  submit AW and W taken %0d and %0d cycles after T (%0d and %0d on the idle slave), effect in %s",
             longint'(submit_aw) - longint'(control_effect),
             longint'(submit_w) - longint'(control_effect),
             longint'(calibration_aw) - longint'(calibration_first),
             longint'(calibration_w) - longint'(calibration_first),
             cycle_name(longint'(submit_effect) - longint'(control_effect)));

    // Expect the submit accepted into a queue of seven
    reg_read(REG_ERROR, data);
    check(data[1:0] == 2'b00, $sformatf("%s: ERROR 0x%0h, expected 0", what, data[1:0]));
    reg_read(REG_IRQ_STATUS, data);
    check(!data[1], $sformatf("%s: IRQ_STATUS 0x%0h, expected bit 1 clear", what, data[2:0]));
    reg_expect(REG_STATUS, 32'h0000FF04, 32'h00000804, $sformatf(
               "%s: eight queued after the submit", what));

    // Expect all nine coded in order
    for (int i = 0; i <= QUEUE_DEPTH; i++) begin
      tb_result_t result;
      wait_result_or_idle(frame_limit(ids[i]) * 2, reached);
      if (!reached) begin
        fail($sformatf("%s: no result for descriptor %0d of %0d (tag 0x%04h)", what, i + 1,
                       QUEUE_DEPTH + 1, tag + i));
        reset_block();
        for (int k = i; k <= QUEUE_DEPTH; k++) tb_job_free(ids[k]);
        return;
      end
      result.seen  = 1'b1;
      result.irq   = 1'b1;
      result.cycle = ctl.cycle;
      pop_result(result.word, result.bytes);
      finish_job(ids[i], tag + i, RESULT_OK, 1'b0, control_effect, result, 1'b0);
    end
    reg_expect(REG_ERROR, 32'h3, 32'h0, $sformatf("%s: no ERROR bit after nine results", what));
    reg_write(REG_IRQ_STATUS, 32'h7);
  endtask

  // Reset with a write transfer waiting

  // Raise rst for one and for two cycles while AWVALID, then WVALID, waits for its READY
  task test_meet_reset_write();
    int tag = 16'hC600;
    string names[8] = '{"ARVALID", "AWVALID", "WVALID", "s_axil AWREADY", "s_axil WREADY",
                        "s_axil ARREADY", "s_axil BVALID", "s_axil RVALID"};
    for (int kind = 0; kind < 2; kind++) begin
      for (int length = 1; length <= 2; length++) begin
        int id = new_job("blocks", 64, 32, 1'b0, widest(8), RATE_MIDDLE);
        longint unsigned start, raised;
        int unsigned waited = 0;
        int unsigned edges, loud;
        bit first_cycle;
        string channel = "AW";
        string what;
        string outputs = "";
        if (id < 0) continue;
        if (kind == 1) channel = "W";
        what = $sformatf("rst for %0d cycles with %sVALID waiting", length, channel);
        $display("[%0d] %s", ctl.cycle, what);
        mem_defaults();
        ctl.aw_ready_percent = kind == 0 ? 3 : 100;
        ctl.w_ready_percent  = 3;
        start_job(id, tag++, start);

        // Find a cycle in which the channel's VALID is high and its READY low
        while (waited < frame_limit(id) && !(kind == 0 ? ctl.awvalid && !ctl.awready :
                                             ctl.wvalid && !ctl.wready && !ctl.awvalid)) begin
          @(negedge ctl.clk);
          waited++;
        end
        if (!(kind == 0 ? ctl.awvalid && !ctl.awready : ctl.wvalid && !ctl.wready)) begin
          fail($sformatf("%s: %sVALID never waited", what, channel));
          reset_block();
          mem_defaults();
          tb_job_free(id);
          continue;
        end

        // Raise rst in that cycle, so that its edge is the first with rst high
        edges = ctl.reset_edges;
        loud = ctl.reset_loud_edges;
        raised = ctl.cycle;
        ctl.rst = 1'b1;
        repeat (length) @(negedge ctl.clk);
        ctl.rst = 1'b0;
        driver.post_write(REG_IRQ_ENABLE, 32'h3);
        @(negedge ctl.clk);
        first_cycle = axil.aw_done == axil.write_posted && axil.w_done == axil.write_posted;
        check(ctl.reset_edges - edges == length, $sformatf(
              "%s: %0d clock edges with rst high", what, ctl.reset_edges - edges));
        if (ctl.reset_loud_edges == loud) begin
          pass($sformatf("%s: every VALID and AXI4-Lite READY output low at each edge with rst high",
                         what));
        end else begin
          for (int b = 0; b < 8; b++) begin
            if (ctl.reset_loud_outputs[7-b]) outputs = {outputs, " ", names[b]};
          end
          fail($sformatf(
               "%s: %0d of %0d edges with rst high had an output high that reset holds low, the last at edge %0d of the reset (0 is the first) with%s",
               what, ctl.reset_loud_edges - loud, length, ctl.reset_loud_cycle - raised, outputs));
        end
        check(first_cycle, $sformatf("%s: write accepted in the first cycle after reset", what));
        reg_expect(REG_STATUS, 32'h0000FF0F, 32'h00000001, $sformatf(
                   "%s: idle with no result after reset", what));
        tb_job_free(id);
      end
    end
    mem_defaults();
    recovery_frame(tag);
  endtask
