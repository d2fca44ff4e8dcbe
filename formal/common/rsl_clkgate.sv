// Open clock gate for proofs

// Proofs run on one global clock, so the gate is modelled as always open and
// every wrapper that uses it holds the enable high.
module rsl_clkgate (
    input  logic clk,
    input  logic en,
    output logic gclk
);

  logic unused_en;

  assign unused_en = en;
  assign gclk = clk;

endmodule
