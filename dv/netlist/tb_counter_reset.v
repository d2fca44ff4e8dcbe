// Counter netlist reset test from unknown state
`timescale 1ns / 10ps

module tb_counter_reset #(
    parameter NUM_LANES = 2
);

  localparam COEFS = 8 * NUM_LANES;
  localparam RESET_CYCLES = 8;
  localparam RUN_CYCLES = 32;

  reg            clk;
  reg            rst;
  integer        cycle;
  integer        failures;

  wire           m_valid;
  wire    [15:0] m_luma_bytes;
  wire    [15:0] m_chroma_bytes;

  rsl_rcount_counter u_dut (
      .clk           (clk),
      .rst           (rst),
      .flush         (1'b0),
      .s_valid       (1'b0),
      .s_operand_en  (4'd0),
      .s_mag         ({COEFS * 19{1'b0}}),
      .s_neg         ({COEFS{1'b0}}),
      .s_recip       (17'd0),
      .s_dc          ({COEFS{1'b0}}),
      .s_chroma      (1'b0),
      .s_first       (1'b0),
      .s_last        (1'b0),
      .s_slice_last  (1'b0),
      .s_pad         (2'b00),
      .m_valid       (m_valid),
      .m_luma_bytes  (m_luma_bytes),
      .m_chroma_bytes(m_chroma_bytes)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    failures = 0;
    cycle    = 0;
    rst      = 1'b1;

    // Hold the reset from the first edge
    $display("counter reset: %0d lanes, %0d cycles of reset from unknown state", COEFS,
             RESET_CYCLES);
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
    end
    if (m_valid !== 1'b0) begin
      $display("FAIL cycle %0d: m_valid is %b in reset", cycle, m_valid);
      failures = failures + 1;
    end

    // Release the reset and check every cycle after it
    rst = 1'b0;
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      if (m_valid !== 1'b0 && m_valid !== 1'b1) begin
        $display("FAIL cycle %0d: m_valid is %b", cycle, m_valid);
        failures = failures + 1;
      end
    end

    $display("counter reset: %0d cycles after reset checked", RUN_CYCLES);
    if (failures == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL, %0d unknown or wrong values", failures);
    end
    $finish;
  end

endmodule
