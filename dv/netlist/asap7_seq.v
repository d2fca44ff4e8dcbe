// ASAP7 sequential cells for Verilator

// On one clock edge, Verilator can order the sequential UDPs of the stock cell models
// before the RTL processes that read their outputs, so RTL logic sees the new value of a
// netlist flop in the cycle it is written. Only these two sequential cells are in the netlist.

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;

  always @(posedge CLK) begin
    Q <= D;
  end
endmodule

module ICGx1_ASAP7_75t_R (
    GCLK,
    ENA,
    SE,
    CLK
);
  output GCLK;
  input ENA, SE, CLK;
  reg enable_latch;

  // Hold the enable while the clock is high
  always @(*) begin
    if (!CLK) begin
      enable_latch = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_latch;
endmodule
