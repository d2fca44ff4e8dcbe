// Clock gate wrapper

module rsl_clkgate (
    input  wire clk,
    input  wire en,
    output wire gclk
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (1'b0),
      .GCLK(gclk)
  );
`else
  reg enable_latch;

  // Hold the enable while the clock is high to avoid glitches
  always @(*) begin
    if (!clk) begin
      enable_latch = en;
    end
  end

  assign gclk = clk & enable_latch;
`endif

endmodule
