// Clock-enable control formal wrapper

module rsl_pwr_formal #(
    parameter int NUM_REGIONS = 25
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   flush,
    input logic [NUM_REGIONS-1:0] active,
    input logic [            4:0] count_sel
);

  localparam int IDLE_LIMIT = 64;
  localparam int IDLE_W = $clog2(IDLE_LIMIT + 1);

  logic [NUM_REGIONS-1:0] gate_en;
  logic [           31:0] count_value;
  logic                   started_reg = 1'b0;

  rsl_pwr #(
      .NUM_REGIONS(NUM_REGIONS)
  ) u_dut (
      .clk        (clk),
      .rst        (rst),
      .flush      (flush),
      .active     (active),
      .gate_en    (gate_en),
      .count_sel  (count_sel),
      .count_value(count_value)
  );

  // Start in reset
  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) begin
      assume (rst);
    end
  end

  // Read zero past the last region
  a_sel_past_last :
  assert property (@(posedge clk) !started_reg || $past(rst) ||
      int'($past(count_sel)) < NUM_REGIONS || count_value == 32'd0);

  genvar region;
  generate
    for (region = 0; region < NUM_REGIONS; region = region + 1) begin : g_region
      logic              idle;
      logic [IDLE_W-1:0] idle_count_reg;

      // Count idle cycles before this one
      assign idle = !rst && !flush && !active[region];

      always_ff @(posedge clk) begin
        if (!idle) begin
          idle_count_reg <= '0;
        end else if (idle_count_reg != IDLE_W'(IDLE_LIMIT)) begin
          idle_count_reg <= idle_count_reg + 1'b1;
        end
      end

      // Open while reset, flush or activity, closed after 64 idle cycles
      a_rst_flush_enabled :
      assert property (@(posedge clk) !(rst || flush) || gate_en[region]);
      a_active_enabled :
      assert property (@(posedge clk) !active[region] || gate_en[region]);
      a_idle_gated :
      assert property (@(posedge clk) !started_reg || !idle ||
          idle_count_reg < IDLE_W'(IDLE_LIMIT - 1) || !gate_en[region]);

      // Reach a gate that closes
      c_gated :
      cover property (@(posedge clk) started_reg && !rst && !gate_en[region] && idle_count_reg > '0);
    end
  endgenerate

endmodule
