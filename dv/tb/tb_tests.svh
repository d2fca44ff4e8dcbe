// Top-level tests

class tb_tests extends tb_env;

  int unsigned hangs;

  function new(virtual tb_axil_if axil, virtual tb_ctl_if ctl, int max_width, int max_slice_mb,
               int data_w, int num_lanes = 2);
    super.new(axil, ctl, max_width, max_slice_mb, data_w, num_lanes);
    hangs = 0;
  endfunction

  task run(string name);
    test_name = name;
    $display("[%0d] test %s, seed %0d", ctl.cycle, name, seed);
    reset_block(8);
    case (name)
      "csr_regs": test_csr_regs();
      "csr_reset": test_csr_reset();
      "csr_irq": test_csr_irq();
      "csr_invalid": test_csr_invalid();
      "csr_queue_full": test_csr_queue_full();
      "csr_result_full": test_csr_result_full();
      "clip": test_clip();
      "clip_set": test_clip_set();
      "edges": test_edges();
      "target_min": test_target_min();
      "flat_noise": test_flat_noise();
      "overrun_all": test_overrun_all();
      "noise_low": test_noise_low();
      "flat_gray": test_flat_gray();
      "checker_s1": test_checker_s1();
      "read_error": test_read_error();
      "read_error_held": test_read_error_held();
      "write_error": test_write_error();
      "abort": test_abort();
      "abort_late": test_abort_late();
      "abort_held": test_abort_held();
      "stop_reset": test_stop_reset();
      "reset_mid": test_reset_mid();
      "overflow": test_overflow();
      "queue_frames": test_queue_frames();
      "random": test_random();
      "build_frames": test_build_frames();
      "build_invalid": test_build_invalid();
      "build_abort": test_build_abort();
      "build_read_error": test_build_read_error();
      "build_speed": test_build_speed();
      "rising": test_rising();
      "escape_dc": test_escape_dc();
      "formats": test_formats();
      "error_abort": test_error_abort();
      "overflow_abort": test_overflow_abort();
      "queue_abort": test_queue_abort();
      "duty": test_duty();
      "idle_counters": test_idle_counters();
      default: begin
        bit found;
        run_alpha(name, found);
        if (!found) run_interlaced(name, found);
        if (!found) run_proxy(name, found);
        if (!found) run_lanes(name, found);
        if (!found) run_scale(name, found);
        if (!found) run_checker_tests(name, found);
        if (!found) run_meet(name, found);
        if (!found) fail($sformatf("unknown test %s", name));
      end
    endcase
  endtask

  // Helpers

  function bit [3:0] status_queued(bit [31:0] status);
    return status[STATUS_QUEUE_LSB+:4];
  endfunction

  function bit [3:0] status_results(bit [31:0] status);
    return status[STATUS_RESULTS_LSB+:4];
  endfunction

  // Poll STATUS until the result count reaches a value
  task wait_results(int count, int unsigned limit, output bit reached);
    bit [31:0] status;
    int unsigned waited = 0;
    reached = 1'b0;
    while (waited < limit) begin
      reg_read(REG_STATUS, status);
      if (int'(status_results(status)) >= count) begin
        reached = 1'b1;
        return;
      end
      cycles(16);
      waited += 16;
    end
  endtask

  task pop_result(output bit [31:0] word, output bit [31:0] bytes);
    reg_read(REG_RESULT, word);
    reg_read(REG_RESULT_BYTES, bytes);
    reg_write(REG_RESULT_POP, 32'h1);
  endtask

  // A small descriptor that every rule accepts, for the CSR tests
  function int small_job();
    return new_job("gray", 48, 32, 1'b0, 8, RATE_MIDDLE);
  endfunction

  function bit [31:0] invalid_format();
    return {12'd0, 4'd3, 4'd0, 4'd10, 8'd0};
  endfunction

  // A job is abandoned when the frame is known not to finish normally
  task skip_after_hangs(output bit skip);
    skip = hangs >= 2;
    if (skip) fail("skipped after two hangs in this run");
  endtask

  task run_checked(int id, int tag, int expect_code = EXPECT_MODEL, bit middle_rate = 0);
    bit skip;
    skip_after_hangs(skip);
    if (skip) begin
      if (id >= 0) tb_job_free(id);
      return;
    end
    last_hang = 1'b0;
    run_job(id, tag, expect_code, middle_rate);
    if (last_hang) hangs++;
  endtask

  // Registers

  task test_csr_regs();
    bit [11:0] addr [$];
    bit [31:0] mask [$];
    bit [31:0] data;
    addr = '{
        REG_Y_ADDR_LO,
        REG_Y_ADDR_HI,
        REG_CB_ADDR_LO,
        REG_CB_ADDR_HI,
        REG_CR_ADDR_LO,
        REG_CR_ADDR_HI,
        REG_Y_STRIDE,
        REG_C_STRIDE,
        REG_OUT_ADDR_LO,
        REG_OUT_ADDR_HI,
        REG_OUT_SIZE,
        REG_INDEX_ADDR_LO,
        REG_INDEX_ADDR_HI,
        REG_SIZE,
        REG_FORMAT,
        REG_TARGET,
        REG_TAG
    };
    // Stride width is not specified, so only the low 16 bits are compared
    mask = '{
        32'hFFFFFFFF,
        32'h000000FF,
        32'hFFFFFFFF,
        32'h000000FF,
        32'hFFFFFFFF,
        32'h000000FF,
        32'h0000FFFF,
        32'h0000FFFF,
        32'hFFFFFFFF,
        32'h000000FF,
        32'hFFFFFFFF,
        32'hFFFFFFFF,
        32'h000000FF,
        32'hFFFFFFFF,
        32'h000F0F03,
        32'hFFFFFFFF,
        32'h0000FFFF
    };

    // Check reset values
    reg_expect(REG_ID, 32'hFFFFFFFF, REG_ID_VALUE, "ID");
    reg_expect(REG_STATUS, 32'h0000FF0F, 32'h00000001, "STATUS after reset");
    reg_expect(REG_CONTROL, 32'h00000003, 32'h0, "CONTROL after reset");
    reg_expect(REG_IRQ_STATUS, 32'h00000007, 32'h0, "IRQ_STATUS after reset");
    reg_expect(REG_IRQ_ENABLE, 32'h00000007, 32'h0, "IRQ_ENABLE after reset");
    reg_expect(REG_ERROR, 32'h00000003, 32'h0, "ERROR after reset");
    reg_expect(REG_RESULT, 32'hFFFFFFFF, 32'h0, "RESULT with no result");
    check(!ctl.irq, "irq low after reset");

    // Read back staging registers in each write order
    for (int pass = 0; pass < 3; pass++) begin
      driver.order = write_order_e'(ORDER_TOGETHER + pass);
      for (int i = 0; i < addr.size(); i++) begin
        bit [31:0] pattern = (pass == 1) ? 32'hA5A5A5A5 : (pass == 2) ? $urandom : 32'h5A5A5A5A;
        reg_write(addr[i], pattern);
        reg_expect(addr[i], mask[i], pattern, $sformatf(
                   "staging register, write order %0d", driver.order));
      end
    end
    driver.order = ORDER_TOGETHER;

    // Read back matrices under response backpressure
    axil.ready_percent = 40;
    for (int i = 0; i < 32; i++) begin
      reg_write(REG_MATRIX_Y + 12'(4 * i), 32'h01020304 * (i + 1));
    end
    for (int i = 0; i < 32; i++) begin
      reg_expect(REG_MATRIX_Y + 12'(4 * i), 32'hFFFFFFFF, 32'h01020304 * (i + 1), "matrix word");
    end
    axil.ready_percent = 100;

    // Set and clear control and enables
    reg_write(REG_CONTROL, 32'h2);
    reg_expect(REG_CONTROL, 32'h3, 32'h2, "CONTROL stop set");
    reg_write(REG_CONTROL, 32'h3);
    reg_expect(REG_CONTROL, 32'h3, 32'h2, "CONTROL abort reads 0");
    reg_write(REG_CONTROL, 32'h0);
    reg_expect(REG_CONTROL, 32'h3, 32'h0, "CONTROL stop clear");
    reg_write(REG_IRQ_ENABLE, 32'h7);
    reg_expect(REG_IRQ_ENABLE, 32'h7, 32'h7, "IRQ_ENABLE");
    check(!ctl.irq, "irq low with every enable and no status");
    reg_write(REG_IRQ_ENABLE, 32'h0);

    // Write read-only and unmapped addresses
    reg_write(REG_ID, 32'h0);
    reg_expect(REG_ID, 32'hFFFFFFFF, REG_ID_VALUE, "ID after a write");
    reg_write(REG_STATUS, 32'hFFFFFFFF);
    reg_expect(REG_STATUS, 32'h0000FF0F, 32'h00000001, "STATUS after a write");
    reg_write(12'h01C, 32'hFFFFFFFF);
    reg_expect(12'h01C, 32'hFFFFFFFF, 32'h0, "unmapped 0x01C");
    reg_expect(12'h02C, 32'hFFFFFFFF, 32'h0, "unmapped 0x02C");
    reg_expect(12'h150, 32'hFFFFFFFF, 32'h0, "unmapped 0x150");
    reg_expect(12'h280, 32'hFFFFFFFF, 32'h0, "unmapped 0x280");
    reg_expect(12'h3FC, 32'hFFFFFFFF, 32'h0, "unmapped 0x3FC");
    reg_expect(12'hFFC, 32'hFFFFFFFF, 32'h0, "unmapped 0xFFC");
    reg_read(REG_ACTIVITY, data);
    pass($sformatf("ACTIVITY 0 reads %0d", data));
  endtask

  task test_csr_reset();
    bit first_cycle;
    bit [31:0] data;
    access_status_e status;

    // Read in the first cycle after a reset alone
    reset_then_read(4, REG_ID, data, first_cycle, status);
    check(status == ACCESS_OK && data == REG_ID_VALUE, $sformatf(
          "ID read presented in the first cycle after reset: 0x%08h", data));
    check(first_cycle, "read accepted in the first cycle after reset");

    // Write in the first cycle after a one-cycle reset
    reset_then_write(1, REG_TAG, 32'h00001234, first_cycle, status);
    check(status == ACCESS_OK, "TAG write presented in the first cycle after reset");
    check(first_cycle, "write accepted in the first cycle after reset");
    reg_expect(REG_TAG, 32'hFFFF, 32'h1234, "TAG written in the first cycle after reset");

    // Reset clears control, enables and both queues
    reg_write(REG_IRQ_ENABLE, 32'h7);
    reg_write(REG_CONTROL, 32'h0);
    begin
      int id = small_job();
      tb_desc d = job_desc(id, 16'h0301);
      bit reached;
      d.format = invalid_format();
      write_desc(d);
      reg_write(REG_SUBMIT, 1);
      reg_write(REG_SUBMIT, 1);
      wait_results(2, 4000, reached);
      check(reached, "two invalid descriptors give two results");
      reg_write(REG_CONTROL, 32'h2);
      reg_write(REG_SUBMIT, 1);
      reg_write(REG_SUBMIT, 1);
      reg_write(REG_SUBMIT, 1);
      reg_expect(REG_STATUS, 32'h0000FF00, 32'h00002300, "queue and result counts before reset");
      check(ctl.irq, "irq high before reset");
      tb_job_free(id);
    end
    reset_then_read(1 + $urandom_range(0, 6), REG_STATUS, data, first_cycle, status);
    check(status == ACCESS_OK && (data & 32'hFF0F) == 32'h0001, $sformatf(
          "STATUS in the first cycle after reset: 0x%08h", data));
    check(first_cycle, "STATUS read accepted in the first cycle after reset");
    check(!ctl.irq, "irq low after reset");
    reg_expect(REG_CONTROL, 32'h3, 32'h0, "CONTROL cleared by reset");
    reg_expect(REG_IRQ_ENABLE, 32'h7, 32'h0, "IRQ_ENABLE cleared by reset");
    reg_expect(REG_IRQ_STATUS, 32'h7, 32'h0, "IRQ_STATUS cleared by reset");
    reg_expect(REG_RESULT, 32'hFFFFFFFF, 32'h0, "RESULT empty after reset");
  endtask

  task test_csr_irq();
    int id = small_job();
    tb_desc d = job_desc(id, 16'h0011);
    bit reached;
    bit [31:0] word, bytes;

    d.format = invalid_format();
    reg_write(REG_IRQ_ENABLE, 32'h0);
    write_desc(d);
    reg_write(REG_SUBMIT, 1);
    wait_results(1, 4000, reached);
    check(reached, "invalid descriptor gives a result");
    reg_expect(REG_IRQ_STATUS, 32'h7, 32'h3, "done and error set by an invalid result");
    check(!ctl.irq, "irq low with no enable");

    // Follow status and enable with the level
    reg_write(REG_IRQ_ENABLE, 32'h1);
    check(ctl.irq, "irq high with done enabled");
    reg_write(REG_IRQ_ENABLE, 32'h4);
    check(!ctl.irq, "irq low with only queue space enabled");
    reg_write(REG_IRQ_ENABLE, 32'h2);
    check(ctl.irq, "irq high with error enabled");
    reg_write(REG_IRQ_STATUS, 32'h1);
    reg_expect(REG_IRQ_STATUS, 32'h7, 32'h2, "W1C of done leaves error");
    check(ctl.irq, "irq still high from error");
    reg_write(REG_IRQ_STATUS, 32'h2);
    reg_expect(REG_IRQ_STATUS, 32'h7, 32'h0, "W1C of error");
    check(!ctl.irq, "irq low after W1C");

    // Check the result word of an invalid descriptor
    reg_expect(REG_STATUS, 32'h0000F008, 32'h00001008, "one result waiting");
    pop_result(word, bytes);
    check(word[3:0] == RESULT_INVALID && !word[RESULT_INDEX_VALID] && word[31:16] == 16'h0011,
          $sformatf("invalid result word 0x%08h", word));
    check(bytes == 0, "RESULT_BYTES zero for an invalid descriptor");
    reg_expect(REG_STATUS, 32'h0000F008, 32'h0, "no result waiting after pop");
    reg_expect(REG_RESULT, 32'hFFFFFFFF, 32'h0, "RESULT zero when empty");

    // Pop an empty FIFO
    reg_write(REG_RESULT_POP, 1);
    reg_expect(REG_ERROR, 32'h3, 32'h2, "pop while empty sets ERROR bit 1");
    reg_expect(REG_IRQ_STATUS, 32'h7, 32'h2, "ERROR bit sets the error interrupt");
    check(ctl.irq, "irq high from the pop error");
    reg_write(REG_ERROR, 32'h2);
    reg_expect(REG_ERROR, 32'h3, 32'h0, "ERROR W1C");
    reg_write(REG_IRQ_STATUS, 32'h7);
    check(!ctl.irq, "irq low again");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    tb_job_free(id);
  endtask

  // Every rule of a valid descriptor broken alone
  task test_csr_invalid();
    int id = small_job();
    int offset = tb_job_data_offset(id);
    string names[$];
    int count;

    names = '{
        "W below 16",
        "W above MAX_WIDTH",
        "W above MAX_WIDTH, low bits in range",
        "H below 16",
        "H above 4320",
        "H above 4320, low bits in range",
        "W zero",
        "chroma format 2",
        "chroma format 3",
        "bit depth 8",
        "bit depth 11",
        "bit depth 0",
        "slice width 0",
        "slice width 3",
        "slice width 5",
        "slice width 15",
        "slice width above MAX_SLICE_MB",
        "luma matrix entry 0 zero",
        "luma matrix entry 63 zero",
        "chroma matrix entry 27 zero",
        "Y_ADDR not a multiple of 32",
        "CB_ADDR not a multiple of 32",
        "CR_ADDR not a multiple of 32",
        "OUT_ADDR not a multiple of 32",
        "INDEX_ADDR not a multiple of 32",
        "Y_STRIDE not a multiple of 32",
        "C_STRIDE not a multiple of 32",
        "Y_STRIDE below twice the width",
        "C_STRIDE below twice the 4:2:2 chroma width",
        "C_STRIDE below twice the 4:4:4 chroma width",
        "TARGET below data_offset",
        "OUT_SIZE below data_offset",
        "TARGET zero"
    };
    reg_write(REG_IRQ_ENABLE, 32'h0);
    for (int i = 0; i < names.size(); i++) begin
      tb_desc d = job_desc(id, 16'h0500 + i);
      int unsigned ar_before, aw_before;
      bit reached;
      bit [31:0] word, bytes;
      case (i)
        0: d.size[15:0] = 15;
        1: d.size[15:0] = 16'(max_width + 1);
        2: d.size[15:0] = 16'h4030;
        3: d.size[31:16] = 15;
        4: d.size[31:16] = 4321;
        5: d.size[31:16] = 16'h2020;
        6: d.size[15:0] = 0;
        7: d.format[1:0] = 2;
        8: d.format[1:0] = 3;
        9: d.format[11:8] = 8;
        10: d.format[11:8] = 11;
        11: d.format[11:8] = 0;
        12: d.format[19:16] = 0;
        13: d.format[19:16] = 3;
        14: d.format[19:16] = 5;
        15: d.format[19:16] = 15;
        16: d.format[19:16] = (max_slice_mb < 8) ? 4'(max_slice_mb * 2) : 4'd6;
        17: d.matrix_y[0][7:0] = 0;
        18: d.matrix_y[15][31:24] = 0;
        19: d.matrix_c[6][31:24] = 0;
        20: d.y_addr += 16;
        21: d.cb_addr += 1;
        22: d.cr_addr += 8;
        23: d.out_addr += 4;
        24: d.index_addr += 2;
        25: d.y_stride += 16;
        26: d.c_stride += 2;
        27: d.y_stride = 64;
        28: d.c_stride = 32;
        29: begin
          d.format[1:0] = 1;
          d.c_stride = 64;
          d.y_stride = 96;
        end
        30: d.target = offset - 1;
        31: d.out_size = offset - 1;
        default: d.target = 0;
      endcase
      write_desc(d);
      ar_before = ctl.ar_count;
      aw_before = ctl.aw_count;
      reg_write(REG_SUBMIT, 1);
      wait_results(1, 4000, reached);
      if (!reached) begin
        fail($sformatf("%s: no result (descriptor %s)", names[i], d.describe()));
        continue;
      end
      pop_result(word, bytes);
      check(
          word[3:0] == RESULT_INVALID && !word[RESULT_INDEX_VALID] &&
                word[31:16] == d.tag[15:0] && bytes == 0,
          $sformatf("%s: result 0x%08h, bytes %0d", names[i], word, bytes));
      check(ctl.ar_count == ar_before && ctl.aw_count == aw_before, $sformatf(
            "%s: no memory traffic", names[i]));
      reg_expect(REG_IRQ_STATUS, 32'h3, 32'h3, $sformatf("%s: done and error interrupt", names[i]));
      reg_write(REG_IRQ_STATUS, 32'h7);
    end

    // Descriptors on the valid side of each limit must not be rejected
    names = '{
        "W and H of 16",
        "W of MAX_WIDTH",
        "H of 4320",
        "slice width of MAX_SLICE_MB",
        "slice width 1",
        "12-bit samples",
        "TARGET equal to data_offset",
        "OUT_SIZE equal to data_offset",
        "strides equal to twice the widths",
        "4:4:4 chroma stride equal to twice the width"
    };
    tb_job_submitted(id);
    for (int i = 0; i < names.size(); i++) begin
      tb_desc d = job_desc(id, 16'h0600 + i);
      bit reached;
      bit [31:0] word, bytes;
      case (i)
        0: d.size = {16'd16, 16'd16};
        1: begin
          d.size = {16'd16, 16'(max_width)};
          d.y_stride = 2 * max_width;
          d.c_stride = max_width;
          d.target = 1 << 20;
          d.out_size = 1 << 20;
        end
        2: begin
          d.size = {16'd4320, 16'd16};
          d.target = 1 << 20;
          d.out_size = 1 << 20;
        end
        3: d.format[19:16] = 4'(max_slice_mb);
        4: d.format[19:16] = 1;
        5: d.format[11:8] = 12;
        6: d.target = offset;
        7: d.out_size = offset;
        8: begin
          d.y_stride = 96;
          d.c_stride = 64;
        end
        default: begin
          d.format[1:0] = 1;
          d.y_stride = 96;
          d.c_stride = 96;
        end
      endcase

      // Widen the picture to 64 where twice a width of 48 breaks the 64-byte plane alignment
      if (plane_align > 32 && i >= 8) begin
        d.size[15:0] = 64;
        d.y_stride = 128;
        d.c_stride = d.format[1:0] == 1 ? 128 : 64;
      end
      write_desc(d);
      reg_write(REG_SUBMIT, 1);
      wait_results(1, 500, reached);
      if (reached) begin
        pop_result(word, bytes);
        check(word[3:0] != RESULT_INVALID, $sformatf(
              "%s: not rejected, result 0x%08h", names[i], word));
      end else begin
        pass($sformatf("%s: accepted, frame started", names[i]));
      end
      reset_block();
    end
    tb_job_free(id);
  endtask

  task test_csr_queue_full();
    int id = small_job();
    tb_desc d = job_desc(id, 16'h0100);
    bit reached;
    bit [31:0] word, bytes;

    d.format = invalid_format();
    reg_write(REG_IRQ_ENABLE, 32'h0);
    reg_write(REG_CONTROL, 32'h2);
    write_desc(d);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      reg_write(REG_TAG, 32'h0100 + i);
      reg_write(REG_SUBMIT, 1);
      reg_expect(REG_STATUS, 32'h0000FF04, {20'd0, 4'(i + 1), 5'd0, i == QUEUE_DEPTH - 1, 2'd0},
                 $sformatf("queued count after %0d submits under stop", i + 1));
    end

    // Abort with no frame active leaves the queue alone
    reg_write(REG_CONTROL, 32'h3);
    reg_expect(REG_STATUS, 32'h0000FF04, 32'h00000804, "abort with nothing active");

    // Submit into a full queue
    reg_write(REG_TAG, 32'h01FF);
    reg_write(REG_SUBMIT, 1);
    reg_expect(REG_ERROR, 32'h3, 32'h1, "submit while full sets ERROR bit 0");
    reg_expect(REG_IRQ_STATUS, 32'h7, 32'h2, "submit while full sets the error interrupt");
    reg_expect(REG_STATUS, 32'h0000FF04, 32'h00000804, "queue unchanged by the refused submit");
    reg_write(REG_ERROR, 32'h1);
    reg_expect(REG_ERROR, 32'h3, 32'h0, "ERROR bit 0 W1C");
    reg_write(REG_IRQ_STATUS, 32'h7);

    // Clearing stop lets the queue drain
    reg_write(REG_IRQ_ENABLE, 32'h4);
    check(!ctl.irq, "irq low before the queue drains");
    reg_write(REG_CONTROL, 32'h0);
    wait_results(QUEUE_DEPTH, 8000, reached);
    check(reached, "eight results after stop is cleared");
    reg_expect(REG_IRQ_STATUS, 32'h7, 32'h7, "done, error and queue space set");
    check(ctl.irq, "irq high from queue space");
    reg_expect(REG_STATUS, 32'h0000FF04, 32'h00008000, "eight results, queue empty");
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      pop_result(word, bytes);
      check(word[31:16] == 16'h0100 + i && word[3:0] == RESULT_INVALID, $sformatf(
            "result %0d in order: 0x%08h", i, word));
    end
    reg_expect(REG_RESULT, 32'hFFFFFFFF, 32'h0, "no ninth result");
    reg_write(REG_IRQ_STATUS, 32'h7);
    check(!ctl.irq, "irq low after W1C");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    tb_job_free(id);
  endtask

  // More descriptors than the result FIFO holds, with no pops until all are in
  task test_csr_result_full();
    int id = small_job();
    tb_desc d = job_desc(id, 16'h0200);
    bit reached;
    bit [31:0] word, bytes;
    bit [15:0] expected[$];

    d.format = invalid_format();
    reg_write(REG_IRQ_ENABLE, 32'h0);
    write_desc(d);
    for (int i = 0; i < RESULT_DEPTH + QUEUE_DEPTH; i++) begin
      bit [15:0] tag = (i < RESULT_DEPTH) ? 16'h0200 + 16'(i) : 16'h0210 + 16'(i - RESULT_DEPTH);
      reg_write(REG_TAG, {16'd0, tag});
      reg_write(REG_SUBMIT, 1);
      expected.push_back(tag);
      if (i == RESULT_DEPTH - 1) begin
        wait_results(RESULT_DEPTH, 8000, reached);
        check(reached, "result FIFO fills");
      end
    end
    cycles(500);
    reg_expect(REG_STATUS, 32'h0000FF0C, 32'h0000880C, "queue and result FIFO both full");
    reg_write(REG_TAG, 32'h02FF);
    reg_write(REG_SUBMIT, 1);
    reg_expect(REG_ERROR, 32'h3, 32'h1, "seventeenth submit refused");
    reg_write(REG_ERROR, 32'h3);

    // Pop every result once, in order
    foreach (expected[i]) begin
      pop_result(word, bytes);
      check(word[31:16] == expected[i] && word[3:0] == RESULT_INVALID, $sformatf(
            "result %0d: 0x%08h, expected tag 0x%04h", i, word, expected[i]));
      if (i + 1 < expected.size()) begin
        wait_results(1, 2000, reached);
        if (!reached) begin
          fail($sformatf("no result after pop %0d", i));
          break;
        end
      end
    end
    reg_expect(REG_STATUS, 32'h0000FF0C, 32'h00000000, "both empty at the end");
    tb_job_free(id);
  endtask

  // Encoding

  function string plus_string(string name, string fallback);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return fallback;
  endfunction

  function int plus_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function int rate_of(string name);
    if (name == "low") return RATE_LOW;
    if (name == "high") return RATE_HIGH;
    return RATE_MIDDLE;
  endfunction

  // Clip frames, with +timed checking the cycles per 8x8 block against the main throughput target
  task test_clip();
    string source = plus_string("clip", "testsrc2");
    bit chroma444 = plus_string("fmt", "422") == "444";
    int rate = rate_of(plus_string("rate", "middle"));
    int frames = plus_int("frames", 1);
    string alpha = plus_string("alpha", "");
    int width = plus_int("w", 128);
    int height = plus_int("h", 64);
    int slice_mbs = plus_int("sw", 8);
    real target = main_target(chroma444);
    int frames_before = frame_count;
    real cycles_before = block_cycles_sum;
    longint unsigned blocks_before = blocks_sum;
    real per_block;
    for (int f = 0; f < frames; f++) begin
      int id = new_job(source, width, height, chroma444, slice_mbs, rate, 0, 0, 1, alpha);
      run_checked(id, 16'h1000 + f, EXPECT_MODEL, rate == RATE_MIDDLE);
    end
    if (!$test$plusargs("timed") && !$test$plusargs("report")) return;

    // Time the frames of this test only; +report prints the figure without judging it
    if (frame_count == frames_before) begin
      fail("no timed frame, so no cycles-per-block figure");
      return;
    end
    per_block = (block_cycles_sum - cycles_before) / real'(blocks_sum - blocks_before);
    if (!$test$plusargs("timed")) begin
      $display("cycles per 8x8 block, %0dx%0d %s at slice width %0d: %.2f, reported, not judged",
               width, height, chroma444 ? "4:4:4 12-bit" : "4:2:2 10-bit", slice_mbs, per_block);
      return;
    end
    $display("cycles per 8x8 block, %0dx%0d %s at slice width %0d: %.2f, target at most %.2f",
             width, height, chroma444 ? "4:4:4 12-bit" : "4:2:2 10-bit", slice_mbs, per_block,
             target);
    check(per_block <= target, $sformatf(
          "%.2f cycles per 8x8 block within %.2f", per_block, target));
  endtask

  // Cycles per 8x8 block that a timed frame without alpha may take: 4.4 for 4:2:2 and for
  // the default build, 3.6 for 4:4:4 on the three-lane build (interface document, section
  // Three-lane build)
  function real main_target(bit chroma444);
    return chroma444 && num_lanes == 3 ? 3.6 : 4.4;
  endfunction

  task test_clip_set();
    string sources[3] = '{"testsrc2", "mandelbrot", "noise"};
    int widths[3] = '{128, 256, 66};
    int heights[3] = '{64, 48, 32};
    int slice_mbs = plus_int("sw", 8);
    string rates = plus_string("rates", "low,middle,high");
    int tag = 16'h2000;
    for (int s = 0; s < 3; s++) begin
      for (int f = 0; f < 2; f++) begin
        for (int r = RATE_LOW; r <= RATE_HIGH; r++) begin
          string rate_name = r == RATE_LOW ? "low" : r == RATE_MIDDLE ? "middle" : "high";
          bit wanted = 0;
          for (int k = 0; k + rate_name.len() <= rates.len(); k++) begin
            if (rates.substr(k, k + rate_name.len() - 1) == rate_name) wanted = 1;
          end
          if (!wanted) continue;
          for (int z = 0; z < 3; z++) begin
            int id = new_job(sources[s], widths[z], heights[z], f == 1, slice_mbs, r);
            run_checked(id, tag++, EXPECT_MODEL, r == RATE_MIDDLE);
          end
        end
      end
    end
  endtask

  // Narrow last slices and edge replication at every slice width
  task test_edges();
    int sizes[4][2] = '{'{16, 16}, '{17, 17}, '{50, 20}, '{66, 32}};
    int tag = 16'h2400;
    for (int sw = 1; sw <= max_slice_mb; sw *= 2) begin
      for (int z = 0; z < 4; z++) begin
        for (int f = 0; f < 2; f++) begin
          int id = new_job("ramp", sizes[z][0], sizes[z][1], f == 1, sw, RATE_HIGH, 0, 0, tag);
          run_checked(id, tag++);
        end
      end
    end
  endtask

  // Byte target just above header and slice table, and exactly at it
  task test_target_min();
    int id = new_job("testsrc2", 128, 64, 1'b0, 8, RATE_MIDDLE, tb_data_offset(128, 64, 8) + 1);
    run_checked(id, 16'h3000);
    id = new_job("testsrc2", 128, 64, 1'b0, 1, RATE_MIDDLE, tb_data_offset(128, 64, 1));
    run_checked(id, 16'h3001);
  endtask

  // Surplus from a flat top half must not push the frame over its target
  task test_flat_noise();
    int tag = 16'h3100;
    for (int f = 0; f < 2; f++) begin
      for (int sw = 1; sw <= max_slice_mb; sw *= 8) begin
        int id = new_job("flatnoise", 128, 64, f == 1, sw, RATE_MIDDLE);
        longint unsigned target;
        int failed_before = failed;
        if (id < 0) continue;
        target = tb_job_param(id, 5);
        run_checked(id, tag++, EXPECT_MODEL, 1'b1);
        if (failed == failed_before) begin
          if (tb_last_overruns() == 0) begin
            check(tb_last_frame_bytes() <= target, $sformatf(
                  "frame of %0d bytes within its target of %0d", tb_last_frame_bytes(), target));
          end else begin
            $display("  note: %0d slices over budget in the model, frame %0d bytes, target %0d",
                     tb_last_overruns(), tb_last_frame_bytes(), target);
          end
        end
      end
    end
  endtask

  // Every slice coded at 64 and over its budget
  task test_overrun_all();
    int slices = tb_num_slices(128, 64, 8);
    int id = new_job(
        "noise", 128, 64, 1'b0, 8, RATE_MIDDLE, tb_data_offset(128, 64, 8) + 8 * slices
    );
    int failed_before = failed;
    run_checked(id, 16'h3200);
    if (id >= 0 && failed == failed_before) begin
      check(tb_last_overruns() == slices, $sformatf(
            "%0d of %0d slices over budget", tb_last_overruns(), slices));
    end
  endtask

  task test_noise_low();
    int tag = 16'h3300;
    for (int f = 0; f < 2; f++) begin
      for (int sw = 1; sw <= max_slice_mb; sw *= 8) begin
        int id = new_job("noise", 128, 64, f == 1, sw, RATE_LOW);
        run_checked(id, tag++);
      end
    end
  endtask

  task test_flat_gray();
    int tag = 16'h3400;
    for (int f = 0; f < 2; f++) begin
      int id = new_job("gray", 128, 64, f == 1, 8, RATE_MIDDLE);
      run_checked(id, tag++, EXPECT_MODEL, 1'b1);
    end
  endtask

  // Full-range checkerboard at scale 1, the longest codes
  task test_checker_s1();
    int tag = 16'h3500;
    for (int f = 0; f < 2; f++) begin
      longint unsigned huge = tb_data_offset(64, 32, 8);
      int id;
      huge += 4 * tb_num_slices(64, 32, 8) + 8 * (f == 1 ? 3072 : 2048);
      id = new_job("checker", 64, 32, f == 1, 8, RATE_HIGH, huge, huge);
      run_checked(id, tag++);
    end
  endtask

  // Errors, aborts and resets

  // Start a frame and return once it is submitted
  task start_job(int id, int tag, output longint unsigned start);
    tb_desc d = job_desc(id, tag);
    $display("[%0d] frame: %s", ctl.cycle, d.describe());
    reg_write(REG_IRQ_ENABLE, 32'h3);
    write_desc(d);
    submit(start);
    tb_job_submitted(id);
  endtask

  task wait_until_reads(int unsigned beats, int unsigned limit, output bit reached);
    int unsigned waited = 0;
    beats += ctl.r_beats;
    while (ctl.r_beats < beats && waited < limit) begin
      @(negedge ctl.clk);
      waited++;
    end
    reached = ctl.r_beats >= beats;
  endtask

  // A clean frame after an error shows that the block recovered
  task recovery_frame(int tag);
    int id = new_job("testsrc2", 128, 64, 1'b0, 8, RATE_MIDDLE);
    mem_defaults();
    run_checked(id, tag);
  endtask

  task test_read_error();
    int tag = 16'h4000;
    for (int kind = 0; kind < 3; kind++) begin
      int id = new_job("testsrc2", 128, 64, kind == 2, 8, RATE_MIDDLE);
      int bursts;
      if (id < 0) continue;
      bursts = tb_job_read_beats(id) / 16;
      ctl.rd_error_burst = ctl.ar_count + bursts / 2;
      ctl.rd_error_resp = kind == 1 ? 2'b11 : 2'b10;
      ctl.rd_error_beat = kind == 0 ? 0 : 7;
      run_checked(id, tag++, RESULT_READ_ERROR);
      mem_defaults();
      recovery_frame(tag++);
    end
  endtask

  // Read error returned while AR is held back, then abort the same way
  task test_read_error_held();
    int id = new_job("testsrc2", 128, 64, 1'b0, 8, RATE_MIDDLE);
    longint unsigned start;
    tb_result_t result;
    bit reached;
    int unsigned waited;
    if (id < 0) return;
    ctl.rd_error_burst = ctl.ar_count + 6;
    start_job(id, 16'h4100, start);
    waited = 0;
    while (ctl.ar_count <= ctl.rd_error_burst && waited < 20000) begin
      @(negedge ctl.clk);
      waited++;
    end
    ctl.ar_hold = 1'b1;
    cycles(ctl.rd_latency + 200);
    ctl.ar_hold = 1'b0;
    wait_result(frame_limit(id), result);
    finish_job(id, 16'h4100, RESULT_READ_ERROR, 1'b0, start, result);
    mem_defaults();
    recovery_frame(16'h4101);
  endtask

  task test_write_error();
    int tag = 16'h4200;
    for (int kind = 0; kind < 2; kind++) begin
      int id = new_job("mandelbrot", 128, 64, 1'b0, 8, RATE_HIGH);
      ctl.wr_error_burst = ctl.aw_count + kind;
      ctl.wr_error_resp  = kind == 0 ? 2'b10 : 2'b11;
      run_checked(id, tag++, RESULT_WRITE_ERROR);
      mem_defaults();
      recovery_frame(tag++);
    end
  endtask

  task test_abort();
    int tag = 16'h4300;
    for (int kind = 0; kind < 2; kind++) begin
      int id = new_job("testsrc2", 128, 64, kind == 1, 1, RATE_MIDDLE);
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
      recovery_frame(tag++);
    end
  endtask

  // Abort at points spread over the end of a frame; either outcome is legal
  task test_abort_late();
    int delays[6] = '{0, 10, 40, 120, 300, 600};
    int tag = 16'h4380;
    foreach (delays[k]) begin
      int id = new_job("mandelbrot", 128, 64, 1'b0, 2, RATE_HIGH);
      longint unsigned start;
      tb_result_t result;
      int unsigned first;
      int unsigned waited = 0;
      if (id < 0) continue;
      start_job(id, tag, start);
      first = ctl.w_beats;
      while (ctl.w_beats == first && waited < frame_limit(
          id
      )) begin
        @(negedge ctl.clk);
        waited++;
      end
      cycles(delays[k]);
      reg_write(REG_CONTROL, 32'h1);
      wait_result(frame_limit(id), result);
      $display("  abort %0d cycles after the first write beat gives code %0d", delays[k],
               result.word[3:0]);
      finish_job(id, tag++,
                 result.seen && result.word[3:0] == RESULT_OK ? EXPECT_MODEL : RESULT_ABORTED, 1'b0,
                 start, result, 1'b0);
    end
    recovery_frame(tag);
  endtask

  // Abort while AR, then AW, is held by backpressure
  task test_abort_held();
    int tag = 16'h4400;
    for (int kind = 0; kind < 2; kind++) begin
      int id = new_job("testsrc2", 128, 64, 1'b0, 8, RATE_HIGH);
      longint unsigned start;
      tb_result_t result;
      int unsigned waited = 0;
      if (id < 0) continue;
      start_job(id, tag, start);
      if (kind == 0) begin
        int unsigned first = ctl.ar_count;
        while (ctl.ar_count < first + 4 && waited < 20000) begin
          @(negedge ctl.clk);
          waited++;
        end
        ctl.ar_hold = 1'b1;
        while (!ctl.arvalid && waited < 20000) begin
          @(negedge ctl.clk);
          waited++;
        end
      end else begin
        ctl.aw_hold = 1'b1;
        while (!ctl.awvalid && waited < frame_limit(
            id
        )) begin
          @(negedge ctl.clk);
          waited++;
        end
      end
      check(ctl.arvalid || ctl.awvalid, $sformatf(
            "%s held by backpressure before the abort", kind == 0 ? "AR" : "AW"));
      cycles(5);
      reg_write(REG_CONTROL, 32'h1);
      cycles(100);
      ctl.ar_hold = 1'b0;
      ctl.aw_hold = 1'b0;
      wait_result(frame_limit(id), result);
      finish_job(id, tag++, RESULT_ABORTED, 1'b0, start, result);
      mem_defaults();
      recovery_frame(tag++);
    end
  endtask

  // Stop mid-frame, wait for idle, reset, then a descriptor from the first cycle
  task test_stop_reset();
    int id = new_job("testsrc2", 128, 64, 1'b0, 8, RATE_MIDDLE);
    int second;
    longint unsigned start;
    tb_result_t result;
    bit reached;
    bit first_cycle;
    bit [31:0] status;
    access_status_e access;
    int unsigned ar_before;
    if (id < 0) return;
    second = new_job("mandelbrot", 128, 64, 1'b0, 8, RATE_MIDDLE);
    start_job(id, 16'h4500, start);
    if (second >= 0) begin
      tb_desc d = job_desc(second, 16'h4501);
      write_desc(d);
      reg_write(REG_SUBMIT, 1);
      tb_job_submitted(second);
    end
    wait_until_reads(tb_job_read_beats(id) / 3, frame_limit(id), reached);
    reg_write(REG_CONTROL, 32'h2);
    wait_result(frame_limit(id), result);
    finish_job(id, 16'h4500, RESULT_ABORTED, 1'b0, start, result);

    // The second descriptor waits under stop
    begin
      int unsigned waited = 0;
      do begin
        reg_read(REG_STATUS, status);
        waited += 8;
      end while (!status[STATUS_IDLE] && waited < 4000);
    end
    check(status[STATUS_IDLE], "idle bit set under stop");
    ar_before = ctl.ar_count;
    cycles(2000);
    reg_expect(REG_STATUS, 32'h0000FF00, 32'h00000100, "second descriptor still queued under stop");
    check(ctl.ar_count == ar_before, "no reads under stop");
    if (second >= 0) tb_job_free(second);

    // Reset, then a descriptor starting in the first cycle after reset
    id = new_job("mandelbrot", 128, 64, 1'b1, 8, RATE_MIDDLE);
    if (id < 0) return;
    reset_then_write($urandom_range(1, 4), REG_TAG, 32'h4502, first_cycle, access);
    check(access == ACCESS_OK && first_cycle, "descriptor write in the first cycle after reset");
    reg_expect(REG_STATUS, 32'h0000FF0F, 32'h00000001, "reset emptied the queue");
    run_checked(id, 16'h4502);
  endtask

  // Reset with reads and writes in flight
  task test_reset_mid();
    int tag = 16'h4600;
    for (int kind = 0; kind < 2; kind++) begin
      int id = new_job("testsrc2", 128, 64, kind == 1, 8, RATE_HIGH);
      longint unsigned start;
      bit first_cycle;
      access_status_e access;
      int unsigned waited = 0;
      if (id < 0) continue;
      start_job(id, tag++, start);
      if (kind == 0) begin
        while (ctl.rd_outstanding < 8 && waited < 20000) begin
          @(negedge ctl.clk);
          waited++;
        end
        check(ctl.rd_outstanding >= 8, $sformatf(
              "%0d reads outstanding at reset", ctl.rd_outstanding));
      end else begin
        int unsigned first = ctl.w_beats;
        while (ctl.w_beats == first && waited < frame_limit(
            id
        )) begin
          @(negedge ctl.clk);
          waited++;
        end
        check(ctl.w_beats != first, $sformatf(
              "write beats in flight at reset (%0d reads done)", ctl.r_beats));
      end

      // Reset for one cycle with writes in flight, for three with reads in flight
      reset_then_write(kind == 1 ? 1 : 3, REG_IRQ_ENABLE, 32'h3, first_cycle, access);
      tb_job_free(id);
      id = new_job("mandelbrot", 128, 64, kind == 0, 8, RATE_MIDDLE);
      check(access == ACCESS_OK && first_cycle, "access in the first cycle after reset");
      reg_expect(REG_STATUS, 32'h0000FF0F, 32'h00000001, "no result for the frame cut by reset");
      run_checked(id, tag++);
    end
  endtask

  task test_overflow();
    int tag = 16'h4700;
    for (int kind = 0; kind < 3; kind++) begin
      int id = new_job("mandelbrot", 128, 64, kind == 2, 4, RATE_HIGH);
      int bytes, offset;
      longint unsigned size;
      if (id < 0) continue;
      bytes  = tb_job_model_bytes(id);
      offset = tb_job_data_offset(id);
      tb_job_free(id);
      size = kind == 0 ? offset + (bytes - offset) / 2 : kind == 1 ? bytes - 1 : bytes;
      id   = new_job("mandelbrot", 128, 64, kind == 2, 4, RATE_HIGH, 0, size);
      run_checked(id, tag++, kind == 2 ? RESULT_OK : RESULT_OVERFLOW);
      if (kind != 2) recovery_frame(tag++);
    end
  endtask

  // Several descriptors queued back to back, results in order
  task test_queue_frames();
    int ids[$];
    int tags[$];
    longint unsigned starts[$];
    string sources[4] = '{"testsrc2", "mandelbrot", "noise", "testsrc2"};
    mem_defaults();
    for (int i = 0; i < 4; i++) begin
      int id = new_job(
          sources[i],
          i == 2 ? 66 : i == 1 ? 256 : 128,
          i == 2 ? 32 : i == 1 ? 48 : 64,
          i % 2 == 1,
          1 << i,
          i == 3 ? RATE_LOW : RATE_MIDDLE
      );
      tb_desc d;
      longint unsigned start;
      if (id < 0) continue;
      d = job_desc(id, 16'h4800 + i);
      write_desc(d);
      submit(start);
      tb_job_submitted(id);
      ids.push_back(id);
      tags.push_back(16'h4800 + i);
      starts.push_back(start);
    end
    reg_write(REG_IRQ_ENABLE, 32'h0);
    foreach (ids[i]) begin
      bit reached;
      tb_result_t result;
      wait_results(1, frame_limit(ids[i]) * 2, reached);
      if (!reached) begin
        fail($sformatf("tag 0x%04h: no result (hang)", tags[i]));
        reset_block();
        for (int k = i; k < ids.size(); k++) tb_job_free(ids[k]);
        return;
      end
      result.seen  = 1'b1;
      result.irq   = 1'b1;
      result.cycle = ctl.cycle;
      pop_result(result.word, result.bytes);
      finish_job(ids[i], tags[i], EXPECT_MODEL, 1'b0, starts[i], result, 1'b0);
    end
  endtask

  // Random pictures, sizes, formats, rates and memory behaviour
  task test_random();
    int frames = plus_int("frames", 8);
    string kinds[5] = '{"random", "ramp", "blocks", "flatnoise", "gray"};
    for (int f = 0; f < frames; f++) begin
      int width = $urandom_range(16, 200);
      int height = $urandom_range(16, 72);
      bit chroma444 = $urandom_range(0, 1);
      int slice_mbs = 1 << $urandom_range(0, $clog2(max_slice_mb));
      int rate = $urandom_range(RATE_LOW, RATE_HIGH);
      int id;
      ctl.rd_latency = $urandom_range(20, 300);
      ctl.rd_gap_percent = $urandom_range(0, 30);
      ctl.ar_ready_percent = $urandom_range(50, 100);
      ctl.aw_ready_percent = $urandom_range(50, 100);
      ctl.w_ready_percent = $urandom_range(50, 100);
      ctl.b_latency = $urandom_range(1, 40);
      id = new_job(kinds[$urandom_range(0, 4)], width, height, chroma444, slice_mbs, rate, 0, 0,
                   $urandom);
      if (id >= 0 && tb_job_data_offset(id) > tb_job_param(id, 5)) begin
        tb_job_free(id);
        id = new_job("ramp", width, height, chroma444, slice_mbs, RATE_HIGH, 4096);
      end
      run_checked(id, 16'h5000 + f);
    end
    mem_defaults();
  endtask

`include "tb_tests_builds.svh"
`include "tb_tests_rate.svh"
`include "tb_tests_power.svh"
`include "tb_tests_alpha.svh"
`include "tb_tests_interlaced.svh"
`include "tb_tests_proxy.svh"
`include "tb_tests_lanes.svh"
`include "tb_tests_scale.svh"
`include "tb_tests_chk.svh"
`include "tb_tests_meet.svh"

endclass
