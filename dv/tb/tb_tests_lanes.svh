// Top-level tests of the lane count and the plane alignment

  // Run a lane test by name; found stays clear for any other name
  task run_lanes(string name, output bit found);
    found = 1'b1;
    case (name)
      "config_reg": test_config_reg();
      default: found = 1'b0;
    endcase
  endtask

  // CONFIG of the build under test, as the interface document gives it
  function bit [31:0] config_expected();
    return {8'd0, 8'd32, 8'(data_w / 8), 4'd0, 4'd2};
  endfunction

  task test_config_reg();
    bit [31:0] expected = config_expected();
    bit [31:0] data;
    bit first_cycle;
    access_status_e status;
    $display("  build with %0d-bit reads, CONFIG 0x%08h expected", data_w, expected);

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
