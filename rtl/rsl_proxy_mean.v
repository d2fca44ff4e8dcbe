// Proxy 2 x 2 means

module rsl_proxy_mean (
    input  wire             clk,
    input  wire             rst,
    input  wire             clear,
    input  wire             s_take,
    input  wire             s_unscale,
    input  wire [16*12-1:0] s_data,
    input  wire [     39:0] s_place,
    output wire             m_valid,
    output wire [ 8*12-1:0] m_samples,
    output wire [     39:0] m_place
);

  `include "rsl_defs.vh"

  localparam PAIRS_IN = 8;
  localparam PAIR_SUM_W = SAMPLE_W + 1;
  localparam TOTAL_W = SAMPLE_W + 2;

  reg                            valid_reg;
  reg  [PAIRS_IN*PAIR_SUM_W-1:0] even_reg;
  reg  [  PAIRS_IN*SAMPLE_W-1:0] mean_reg;
  reg  [            PLACE_W-1:0] place_reg;

  wire                           odd_line;
  wire [PAIRS_IN*PAIR_SUM_W-1:0] pair_sum;
  wire [  PAIRS_IN*SAMPLE_W-1:0] mean;

  assign odd_line = s_place[PLACE_LINE_LSB];

  // Add neighbours, then the line pair with rounding
  genvar pair;
  generate
    for (pair = 0; pair < PAIRS_IN; pair = pair + 1) begin : g_pair
      wire [SAMPLE_W-1:0] left;
      wire [SAMPLE_W-1:0] right;
      /* verilator lint_off UNUSEDSIGNAL */
      // The rounding bits fall below the mean
      wire [ TOTAL_W-1:0] total;
      /* verilator lint_on UNUSEDSIGNAL */

      // Bring 10-bit rows back from the 12-bit scale of the DCT input
      assign left = s_unscale ? {2'b00, s_data[(2*pair)*SAMPLE_W+2+:10]} :
          s_data[(2*pair)*SAMPLE_W+:SAMPLE_W];
      assign right = s_unscale ? {2'b00, s_data[(2*pair+1)*SAMPLE_W+2+:10]} :
          s_data[(2*pair+1)*SAMPLE_W+:SAMPLE_W];

      assign pair_sum[pair*PAIR_SUM_W+:PAIR_SUM_W] = {1'b0, left} + {1'b0, right};
      assign total = {1'b0, even_reg[pair*PAIR_SUM_W+:PAIR_SUM_W]} +
          {1'b0, pair_sum[pair*PAIR_SUM_W+:PAIR_SUM_W]} + 14'd2;
      assign mean[pair*SAMPLE_W+:SAMPLE_W] = total[TOTAL_W-1:2];
    end
  endgenerate

  // Hold the even line, emit on the odd one
  always @(posedge clk) begin
    if (rst || clear) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= s_take && odd_line;
    end
  end

  always @(posedge clk) begin
    if (s_take && !odd_line) begin
      even_reg <= pair_sum;
    end
    if (s_take && odd_line) begin
      mean_reg  <= mean;
      place_reg <= s_place;
    end
  end

  assign m_valid   = valid_reg;
  assign m_samples = mean_reg;
  assign m_place   = place_reg;

endmodule
