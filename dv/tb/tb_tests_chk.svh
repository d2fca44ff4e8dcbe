// Top-level tests of legal register traffic

  // Run a test of this file by name; found stays clear for any other name
  task run_checker_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "csr_held_write": test_csr_held_write();
      "proxy_high_reset": begin
        proxy_results = 1'b1;
        test_proxy_high_reset();
      end
      "proxy_strobes": begin
        proxy_results = 1'b1;
        test_proxy_strobes();
      end
      default: found = 1'b0;
    endcase
  endtask

  // Helpers

  task strobe_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe);
    access_status_e status;
    driver.write(addr, data, status, strobe);
    if (status != ACCESS_OK) begin
      fail($sformatf("write 0x%08h to 0x%03h under WSTRB %04b ended with status %s", data, addr,
                     strobe, status.name()));
    end
  endtask

  // Write a proxy descriptor's staging registers, all but one
  task write_desc_leaving(tb_desc d, bit [11:0] left);
    bit [11:0] addr[$];
    bit [31:0] data[$];
    int        order[$];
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
    data = '{
        d.proxy_y_addr[31:0],
        {24'd0, d.proxy_y_addr[39:32]},
        d.proxy_cb_addr[31:0],
        {24'd0, d.proxy_cb_addr[39:32]},
        d.proxy_cr_addr[31:0],
        {24'd0, d.proxy_cr_addr[39:32]},
        d.proxy_alpha_addr[31:0],
        {24'd0, d.proxy_alpha_addr[39:32]},
        d.proxy_y_stride,
        d.proxy_c_stride,
        d.proxy_out_addr[31:0],
        {24'd0, d.proxy_out_addr[39:32]},
        d.proxy_out_size,
        d.proxy_index_addr[31:0],
        {24'd0, d.proxy_index_addr[39:32]},
        d.proxy_target
    };

    // Write the main registers and matrices, then the proxy registers in a shuffled order
    d.write_proxy = 1'b0;
    write_desc(d);
    d.write_proxy = 1'b1;
    foreach (addr[i]) order.push_back(i);
    order.shuffle();
    foreach (order[i]) begin
      if (addr[order[i]] != left) reg_write(addr[order[i]], data[order[i]]);
    end
  endtask

  // Registers

  // A second write presented in the cycle after the first one's handshakes, with BREADY low
  // for 8 cycles after the first BVALID. The second write's AW and W come together, address
  // first or data first.
  task test_csr_held_write();
    bit [11:0] first_addr[3] = '{REG_Y_ADDR_LO, REG_CB_ADDR_LO, REG_CR_ADDR_LO};
    write_order_e orders[3] = '{ORDER_TOGETHER, ORDER_AW_FIRST, ORDER_W_FIRST};
    string order_names[3] = '{"together", "AW first", "W first"};
    for (int k = 0; k < 3; k++) begin
      bit [11:0] second_addr = first_addr[k] + 12'h4;
      bit [31:0] first_data = {4{8'(8'h11 * (2 * k + 1))}};
      bit [31:0] second_data = 32'(8'h11 * (2 * k + 2));
      int unsigned responses = axil.b_done;
      longint unsigned posted;
      longint unsigned risen;
      int unsigned waited = 0;
      access_status_e status;
      bit [31:0] data;
      bit taken;
      $display("[%0d] write 0x%08h to 0x%03h, then 0x%08h to 0x%03h with AW and W %s",
               ctl.cycle, first_data, first_addr[k], second_data, second_addr, order_names[k]);

      // Present the second write once the first one's halves are taken
      driver.hold_responses(1'b1);
      @(negedge ctl.clk);
      driver.post_write(first_addr[k], first_data);
      posted = ctl.cycle;
      driver.order = orders[k];
      driver.post_write_behind(second_addr, second_data, status);
      driver.order = ORDER_TOGETHER;
      check(status == ACCESS_OK && ctl.cycle == posted + 1, $sformatf(
            "first write taken in the cycle it was presented (%0d cycles)", ctl.cycle - posted));
      if (status != ACCESS_OK) begin
        driver.hold_responses(1'b0);
        reset_block();
        return;
      end

      // Hold BREADY low from the first BVALID on
      while (!axil.bvalid && waited < 16) begin
        @(negedge ctl.clk);
        waited++;
      end
      risen = ctl.cycle;
      check(axil.bvalid, $sformatf("BVALID of the first write after %0d cycles", waited));

      // Read the second register while its write waits behind the first response
      driver.read(second_addr, data, status);
      check(status == ACCESS_OK && data == 32'h0 && axil.b_done == responses, $sformatf(
            "0x%03h reads 0x%08h while the first response waits", second_addr, data));
      while (ctl.cycle < risen + 8) @(negedge ctl.clk);
      taken = axil.aw_done == axil.write_posted && axil.w_done == axil.write_posted;
      check(taken && axil.bvalid && axil.b_done == responses,
            "second write's AW and W taken while the first response waits");

      // Release BREADY and take both responses
      driver.hold_responses(1'b0);
      driver.wait_write(status);
      check(status == ACCESS_OK && axil.b_done == responses + 2, $sformatf(
            "%0d responses after BREADY rises, the last %0d", axil.b_done - responses,
            axil.last_bresp));
      if (status == ACCESS_TIMEOUT) begin
        reset_block();
        return;
      end
      reg_expect(first_addr[k], 32'hFFFFFFFF, first_data, "first write");
      reg_expect(second_addr, 32'hFFFFFFFF, second_data, "held write");
    end
  endtask

  // Proxy memory

  // A 32 x 32 4:2:2 proxy descriptor that leaves one high address word at its reset value,
  // for each of the five words. The word holds another value before the reset, and every
  // buffer and plane lies below 4 GB.
  task test_proxy_high_reset();
    bit [11:0] high[5] = '{
        REG_PROXY_Y_ADDR_HI,
        REG_PROXY_CB_ADDR_HI,
        REG_PROXY_CR_ADDR_HI,
        REG_PROXY_OUT_ADDR_HI,
        REG_PROXY_INDEX_ADDR_HI
    };
    string names[5] = '{
        "PROXY_Y_ADDR_HI",
        "PROXY_CB_ADDR_HI",
        "PROXY_CR_ADDR_HI",
        "PROXY_OUT_ADDR_HI",
        "PROXY_INDEX_ADDR_HI"
    };
    int tag = 16'hC000;
    foreach (high[k]) begin
      int id;
      tb_desc d;
      longint unsigned start;
      tb_result_t result;
      bit low;

      // Write the word, then reset
      reg_write(high[k], 32'h000000A5);
      reset_block(8);
      proxy_stray_seen = 0;
      reg_expect(high[k], 32'hFFFFFFFF, 32'h0, $sformatf("%s after reset", names[k]));

      // Place the job below 4 GB
      tb_mem_next(64'h0040000000 + 64'(k) * 64'h0000100000);
      id = proxy_job("ramp", 32, 32, 1'b0, max_slice_mb, RATE_HIGH, FIELDS_NONE, "", 0, 0, tag);
      if (id < 0) continue;
      d = job_desc(id, tag);
      low = (d.proxy_y_addr | d.proxy_cb_addr | d.proxy_cr_addr | d.proxy_out_addr |
             d.proxy_index_addr) >> 32 == 0;
      check(low, "proxy planes and buffers below 4 GB");

      $display("[%0d] frame: %s, %s left at zero", ctl.cycle, d.describe(), names[k]);
      last_hang = 1'b0;
      reg_write(REG_IRQ_ENABLE, 32'h3);
      write_desc_leaving(d, high[k]);
      submit(start);
      tb_job_submitted(id);
      wait_result(frame_limit(id), result);
      finish_proxy(id, tag, EXPECT_MODEL, 0, 1'b0, start, result);
      if (last_hang) hangs++;
      tag++;
    end
  endtask

  // A 32 x 32 4:2:2 proxy descriptor whose address and stride registers are then rewritten
  // under partial strobes, with a wrong value in every byte lane that is not strobed
  task test_proxy_strobes();
    int tag = 16'hC100;
    int id;
    tb_desc d;
    longint unsigned start;
    tb_result_t result;
    bit [31:0] value;

    id = proxy_job("blocks", 32, 32, 1'b0, max_slice_mb, RATE_HIGH, FIELDS_NONE, "", 0, 0, tag);
    if (id < 0) return;
    d = job_desc(id, tag);
    $display("[%0d] frame: %s", ctl.cycle, d.describe());
    reg_write(REG_IRQ_ENABLE, 32'h3);
    write_desc(d);

    // Write PROXY_Y_ADDR_LO a byte at a time over its complement
    value = d.proxy_y_addr[31:0];
    strobe_write(REG_PROXY_Y_ADDR_LO, ~value, 4'hF);
    for (int b = 0; b < 4; b++) begin
      strobe_write(REG_PROXY_Y_ADDR_LO, value ^ ~(32'hFF << (8 * b)), 4'(1 << b));
    end

    // Write PROXY_OUT_ADDR_HI through byte 0, then strobe only the bytes it ignores
    strobe_write(REG_PROXY_OUT_ADDR_HI, {24'hFFFFFF, d.proxy_out_addr[39:32]}, 4'h1);
    strobe_write(REG_PROXY_OUT_ADDR_HI, ~{24'd0, d.proxy_out_addr[39:32]}, 4'hE);

    // Strobe only the unused top byte of a stride
    strobe_write(REG_PROXY_C_STRIDE, ~d.proxy_c_stride, 4'h8);

    // Write without strobes
    strobe_write(REG_PROXY_INDEX_ADDR_LO, ~d.proxy_index_addr[31:0], 4'h0);
    strobe_write(REG_PROXY_CB_ADDR_HI, ~{24'd0, d.proxy_cb_addr[39:32]}, 4'h0);

    // Check what the registers hold
    reg_expect(REG_PROXY_Y_ADDR_LO, 32'hFFFFFFFF, d.proxy_y_addr[31:0], "PROXY_Y_ADDR_LO by bytes");
    reg_expect(REG_PROXY_OUT_ADDR_HI, 32'hFFFFFFFF, {24'd0, d.proxy_out_addr[39:32]},
               "PROXY_OUT_ADDR_HI under WSTRB 0001 and 1110");
    reg_expect(REG_PROXY_C_STRIDE, 32'hFFFFFFFF, d.proxy_c_stride, "PROXY_C_STRIDE under WSTRB 1000");
    reg_expect(REG_PROXY_INDEX_ADDR_LO, 32'hFFFFFFFF, d.proxy_index_addr[31:0],
               "PROXY_INDEX_ADDR_LO under WSTRB 0000");
    reg_expect(REG_PROXY_CB_ADDR_HI, 32'hFFFFFFFF, {24'd0, d.proxy_cb_addr[39:32]},
               "PROXY_CB_ADDR_HI under WSTRB 0000");

    // SUBMIT without strobes queues nothing
    strobe_write(REG_SUBMIT, 32'h1, 4'h0);
    reg_expect(REG_STATUS, 32'h0000FF0F, 32'h00000001, "STATUS after SUBMIT under WSTRB 0000");

    last_hang = 1'b0;
    submit(start);
    tb_job_submitted(id);
    wait_result(frame_limit(id), result);
    finish_proxy(id, tag, EXPECT_MODEL, 0, 1'b0, start, result);
    if (last_hang) hangs++;
  endtask
