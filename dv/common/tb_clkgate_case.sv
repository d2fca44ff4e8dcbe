// Clock gate stimulus

module tb_clkgate_case #(
    parameter int SEED = 1
) (
    input  logic clk,
    input  logic rst,
    output int   errors,
    output int   gated_edges
);

  logic               en_reg;
  logic               gclk;
  logic        [15:0] source_reg;
  logic        [15:0] sink_reg;
  logic        [15:0] sink_previous;
  logic               en_previous;
  logic               primed;
  int unsigned        rng;
  int                 enabled_cycles;

  rsl_clkgate u_dut (
      .clk (clk),
      .en  (en_reg),
      .gclk(gclk)
  );

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  initial begin
    rng = SEED;
    errors = 0;
    gated_edges = 0;
    enabled_cycles = 0;
    en_reg = 1'b0;
    source_reg = '0;
    primed = 1'b0;
  end

  // Gated flop samples the pre-edge source
  always @(posedge gclk) begin
    sink_reg <= source_reg;
    gated_edges++;
  end

  always @(posedge clk) begin
    primed <= !rst;
    en_previous <= en_reg;
    sink_previous <= sink_reg;
    if (primed) begin
      if (en_previous && sink_reg !== source_reg - 16'd1) begin
        $display("%m: gated flop holds %h, source was %h", sink_reg, source_reg - 16'd1);
        errors++;
      end
      if (!en_previous && sink_reg !== sink_previous) begin
        $display("%m: gated flop changed while disabled");
        errors++;
      end
    end
    if (en_reg) begin
      enabled_cycles++;
    end
    source_reg <= source_reg + 16'd1;
    en_reg <= (next_random() % 100) < 50;
  end

  // Compare edge count with enabled cycles
  always @(negedge clk) begin
    if (gated_edges != enabled_cycles) begin
      $display("%m: %0d gated edges, %0d enabled cycles", gated_edges, enabled_cycles);
      errors++;
      enabled_cycles = gated_edges;
    end
  end

endmodule
