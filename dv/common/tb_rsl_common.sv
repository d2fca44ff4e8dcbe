// Shared building block testbench

module tb_rsl_common;

  localparam int STREAM_CASES = 7;
  localparam int SPRAM_CASES = 11;
  localparam int PHASE_CYCLES = 4000;

  logic       clk;
  logic       rst;
  logic [1:0] phase;
  logic       finish;
  int         stream_errors   [STREAM_CASES];
  int         stream_transfers[STREAM_CASES];
  int         spram_errors    [ SPRAM_CASES];
  int         spram_reads     [ SPRAM_CASES];
  int         clkgate_errors;
  int         clkgate_edges;
  int         passed;
  int         failed;

  // FIFOs and skid buffers
  tb_stream_case #(
      .KIND (0),
      .WIDTH(8),
      .DEPTH(2),
      .SEED (11)
  ) u_fifo_2 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .finish(finish),
      .errors(stream_errors[0]),
      .transfers(stream_transfers[0])
  );
  tb_stream_case #(
      .KIND (0),
      .WIDTH(12),
      .DEPTH(3),
      .SEED (12)
  ) u_fifo_3 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .finish(finish),
      .errors(stream_errors[1]),
      .transfers(stream_transfers[1])
  );
  tb_stream_case #(
      .KIND (0),
      .WIDTH(16),
      .DEPTH(4),
      .SEED (13)
  ) u_fifo_4 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .finish(finish),
      .errors(stream_errors[2]),
      .transfers(stream_transfers[2])
  );
  tb_stream_case #(
      .KIND (0),
      .WIDTH(33),
      .DEPTH(5),
      .SEED (14)
  ) u_fifo_5 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .finish(finish),
      .errors(stream_errors[3]),
      .transfers(stream_transfers[3])
  );
  tb_stream_case #(
      .KIND (0),
      .WIDTH(64),
      .DEPTH(64),
      .SEED (15)
  ) u_fifo_64 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .finish(finish),
      .errors(stream_errors[4]),
      .transfers(stream_transfers[4])
  );
  tb_stream_case #(
      .KIND (1),
      .WIDTH(8),
      .SEED (16)
  ) u_skid_8 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .finish(finish),
      .errors(stream_errors[5]),
      .transfers(stream_transfers[5])
  );
  tb_stream_case #(
      .KIND (1),
      .WIDTH(256),
      .SEED (17)
  ) u_skid_256 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .finish(finish),
      .errors(stream_errors[6]),
      .transfers(stream_transfers[6])
  );

  // RAMs in flops and in every macro shape
  tb_spram_case #(
      .WIDTH(16),
      .DEPTH(64),
      .SEED (21)
  ) u_spram_flop_16x64 (
      .clk(clk),
      .rst(rst),
      .errors(spram_errors[0]),
      .reads(spram_reads[0])
  );
  tb_spram_case #(
      .WIDTH(32),
      .DEPTH(128),
      .SEED (22)
  ) u_spram_flop_32x128 (
      .clk(clk),
      .rst(rst),
      .errors(spram_errors[1]),
      .reads(spram_reads[1])
  );
  tb_spram_case #(
      .WIDTH(256),
      .DEPTH(256),
      .SEED (23)
  ) u_spram_256x256 (
      .clk(clk),
      .rst(rst),
      .errors(spram_errors[2]),
      .reads(spram_reads[2])
  );
  tb_spram_case #(
      .WIDTH(32),
      .DEPTH(256),
      .SEED (24)
  ) u_spram_256x32 (
      .clk(clk),
      .rst(rst),
      .errors(spram_errors[3]),
      .reads(spram_reads[3])
  );
  tb_spram_case #(
      .WIDTH(128),
      .DEPTH(256),
      .SEED (25)
  ) u_spram_256x128 (
      .clk(clk),
      .rst(rst),
      .errors(spram_errors[4]),
      .reads(spram_reads[4])
  );
  tb_spram_case #(
      .WIDTH(64),
      .DEPTH(256),
      .SEED (26)
  ) u_spram_256x64 (
      .clk(clk),
      .rst(rst),
      .errors(spram_errors[5]),
      .reads(spram_reads[5])
  );
  tb_spram_case #(
      .WIDTH(256),
      .DEPTH(64),
      .SEED (27)
  ) u_spram_64x256 (
      .clk(clk),
      .rst(rst),
      .errors(spram_errors[6]),
      .reads(spram_reads[6])
  );
  tb_spram_case #(
      .WIDTH(32),
      .DEPTH(3072),
      .SEED (28)
  ) u_spram_3072x32 (
      .clk(clk),
      .rst(rst),
      .errors(spram_errors[7]),
      .reads(spram_reads[7])
  );
  tb_spram_case #(
      .WIDTH(40),
      .DEPTH(600),
      .SEED (29)
  ) u_spram_600x40 (
      .clk(clk),
      .rst(rst),
      .errors(spram_errors[8]),
      .reads(spram_reads[8])
  );
  tb_spram_case #(
      .WIDTH(8),
      .DEPTH(2048),
      .SEED (30)
  ) u_spram_2048x8 (
      .clk(clk),
      .rst(rst),
      .errors(spram_errors[9]),
      .reads(spram_reads[9])
  );
  tb_spram_case #(
      .WIDTH(512),
      .DEPTH(256),
      .SEED (31)
  ) u_spram_256x512 (
      .clk(clk),
      .rst(rst),
      .errors(spram_errors[10]),
      .reads(spram_reads[10])
  );

  tb_clkgate_case #(
      .SEED(41)
  ) u_clkgate (
      .clk(clk),
      .rst(rst),
      .errors(clkgate_errors),
      .gated_edges(clkgate_edges)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic run_phase(input logic [1:0] value, input int cycles);
    phase = value;
    $display("phase %0d for %0d cycles", value, cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic pulse_reset(input int cycles);
    $display("reset for %0d cycles", cycles);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
  endtask

  task automatic report(input string name, input int errors, input int count);
    if (errors == 0 && count > 0) begin
      passed++;
      $display("PASS %s (%0d checked)", name, count);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors, %0d checked)", name, errors, count);
    end
  endtask

  initial begin
    rst = 1'b1;
    phase = 2'd0;
    finish = 1'b0;
    passed = 0;
    failed = 0;

    // Run every phase, with resets under traffic
    @(negedge clk);
    pulse_reset(4);
    run_phase(2'd0, PHASE_CYCLES);
    run_phase(2'd2, PHASE_CYCLES / 4);
    pulse_reset(1);
    run_phase(2'd3, PHASE_CYCLES / 4);
    run_phase(2'd0, PHASE_CYCLES);
    pulse_reset(3);
    run_phase(2'd1, PHASE_CYCLES);
    run_phase(2'd3, PHASE_CYCLES);
    finish = 1'b1;
    @(negedge clk);
    @(negedge clk);

    // Summarize
    report("fifo 2x8", stream_errors[0], stream_transfers[0]);
    report("fifo 3x12", stream_errors[1], stream_transfers[1]);
    report("fifo 4x16", stream_errors[2], stream_transfers[2]);
    report("fifo 5x33", stream_errors[3], stream_transfers[3]);
    report("fifo 64x64", stream_errors[4], stream_transfers[4]);
    report("skid 8", stream_errors[5], stream_transfers[5]);
    report("skid 256", stream_errors[6], stream_transfers[6]);
    report("spram flops 64x16", spram_errors[0], spram_reads[0]);
    report("spram flops 128x32", spram_errors[1], spram_reads[1]);
    report("spram 256x256", spram_errors[2], spram_reads[2]);
    report("spram 256x32", spram_errors[3], spram_reads[3]);
    report("spram 256x128", spram_errors[4], spram_reads[4]);
    report("spram 256x64", spram_errors[5], spram_reads[5]);
    report("spram 64x256", spram_errors[6], spram_reads[6]);
    report("spram 3072x32", spram_errors[7], spram_reads[7]);
    report("spram 600x40", spram_errors[8], spram_reads[8]);
    report("spram 2048x8", spram_errors[9], spram_reads[9]);
    report("spram 256x512", spram_errors[10], spram_reads[10]);
    report("clkgate", clkgate_errors, clkgate_edges);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "FAIL");
    end
    $finish;
  end

endmodule
