// rsl_pwr checker

module rsl_pwr_chk #(
    parameter int NUM_REGIONS = 26,
    parameter int HOLD_CYCLES = 16
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   flush,
    input logic [NUM_REGIONS-1:0] active,
    input logic [NUM_REGIONS-1:0] gate_en,
    input logic [            4:0] count_sel,
    input logic [           31:0] count_value
);

  // Offsets past the last region read as zero
  a_sel_past_last :
  assert property (@(posedge clk) disable iff (rst)
      int'(count_sel) >= NUM_REGIONS |=> count_value == 32'd0);

  genvar region;
  generate
    for (region = 0; region < NUM_REGIONS; region++) begin : g_region
      // An active region is always clocked
      a_active_enabled :
      assert property (@(posedge clk) active[region] |-> gate_en[region]);

      // Reset and flush open every gate
      a_rst_flush_enabled :
      assert property (@(posedge clk) (rst || flush) |-> gate_en[region]);

      // The enable falls within 64 cycles of the region going idle
      a_idle_gated :
      assert property (@(posedge clk) disable iff (rst)
          (!active[region] && !flush) [*64] |-> !gate_en[region]);
    end
  endgenerate

endmodule

bind rsl_pwr rsl_pwr_chk #(
    .NUM_REGIONS(NUM_REGIONS),
    .HOLD_CYCLES(HOLD_CYCLES)
) u_rsl_pwr_chk (.*);
