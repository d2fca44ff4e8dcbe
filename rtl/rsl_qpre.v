// Quantizer weighting, one beat of 16 or 24 coefficients
module rsl_qpre #(
    parameter NUM_LANES = 2
) (
    input wire         clk,
    input wire         rst,
    input wire         flush,
    input wire         ce,
    input wire [511:0] cfg_matrix_y,
    input wire [511:0] cfg_matrix_c,

    // Coefficient pairs, lane l at bits [16*l +: 16], raster index 8v+u of pair i at [6*i +: 6]
    input wire                      s_valid,
    input wire [4*NUM_LANES*32-1:0] s_data,
    input wire [ 4*NUM_LANES*6-1:0] s_raster,
    input wire                      s_chroma,

    // Weighted magnitude p of lane l at bits [19*l +: 19], sign in m_neg[l]
    output wire                      m_valid,
    output wire [8*NUM_LANES*19-1:0] m_mag,
    output wire [   8*NUM_LANES-1:0] m_neg
);

  // Latency 3 cycles of ce

  `include "rsl_defs.vh"
  `include "rsl_lanes.vh"

  localparam LANE_N = CORE_LANES;
  localparam PAIR_N = CORE_PAIRS;
  localparam ABS_W = 15;
  localparam WEIGHT_W = 8;
  localparam RASTER_W = 6;
  localparam MAG_W = 19;
  localparam RECIP_W = 17;
  localparam PRODUCT_W = ABS_W + RECIP_W;
  localparam WEIGHT_SHIFT = 12;

  reg  [                2:0] valid_reg;
  reg  [PAIR_N*WEIGHT_W-1:0] weight_reg;
  reg  [   LANE_N*ABS_W-1:0] abs1_reg;
  reg  [         LANE_N-1:0] neg1_reg;
  reg  [ PAIR_N*RECIP_W-1:0] recip_reg;
  reg  [   LANE_N*ABS_W-1:0] abs2_reg;
  reg  [         LANE_N-1:0] neg2_reg;
  reg  [   LANE_N*MAG_W-1:0] mag_reg;
  reg  [         LANE_N-1:0] neg3_reg;
  wire [ PAIR_N*RECIP_W-1:0] recip;

  // Track beats through the three stages
  always @(posedge clk) begin
    if (rst || flush) begin
      valid_reg <= 3'b000;
    end else if (ce) begin
      valid_reg <= {valid_reg[1:0], s_valid};
    end
  end

  // Select matrix entries and take magnitudes
  reg [PAIR_N*WEIGHT_W-1:0] weight_next;
  reg [LANE_N*ABS_W-1:0] abs_next;
  reg [LANE_N-1:0] neg_next;
  reg [RASTER_W-1:0] raster;
  reg [COEF_W-1:0] coef;
  // The magnitude of a coefficient in range needs 15 bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [COEF_W-1:0] coef_abs;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin : select_weights
    integer pair;
    integer lane;
    for (pair = 0; pair < PAIR_N; pair = pair + 1) begin
      raster = s_raster[RASTER_W*pair+:RASTER_W];
      if (s_chroma) begin
        weight_next[WEIGHT_W*pair+:WEIGHT_W] = cfg_matrix_c[WEIGHT_W*raster+:WEIGHT_W];
      end else begin
        weight_next[WEIGHT_W*pair+:WEIGHT_W] = cfg_matrix_y[WEIGHT_W*raster+:WEIGHT_W];
      end
    end
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      coef = s_data[COEF_W*lane+:COEF_W];
      coef_abs = coef[COEF_W-1] ? -coef : coef;
      neg_next[lane] = coef[COEF_W-1];
      abs_next[ABS_W*lane+:ABS_W] = coef_abs[ABS_W-1:0];
    end
  end

  // Load the first two stages on every advance because valid_reg marks the beats
  always @(posedge clk) begin
    if (ce) begin
      weight_reg <= weight_next;
      abs1_reg   <= abs_next;
      neg1_reg   <= neg_next;
    end
  end

  // Look up the entry reciprocals
  genvar gpair;
  generate
    for (gpair = 0; gpair < PAIR_N; gpair = gpair + 1) begin : g_rom
      rsl_rw_rom u_rw_rom (
          .weight(weight_reg[WEIGHT_W*gpair+:WEIGHT_W]),
          .recip (recip[RECIP_W*gpair+:RECIP_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (ce) begin
      recip_reg <= recip;
      abs2_reg  <= abs1_reg;
      neg2_reg  <= neg1_reg;
    end
  end

  // Multiply by the entry reciprocal
  reg [LANE_N*MAG_W-1:0] mag_next;
  // The fraction bits and the always-zero top bit are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin : weigh
    integer lane;
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      product = abs2_reg[ABS_W*lane+:ABS_W] * recip_reg[RECIP_W*(lane/2)+:RECIP_W];
      mag_next[MAG_W*lane+:MAG_W] = product[WEIGHT_SHIFT+:MAG_W];
    end
  end

  // Hold the output between beats, because every multiplier behind it sees it
  always @(posedge clk) begin
    if (ce && valid_reg[1]) begin
      mag_reg  <= mag_next;
      neg3_reg <= neg2_reg;
    end
  end

  assign m_valid = valid_reg[2];
  assign m_mag   = mag_reg;
  assign m_neg   = neg3_reg;

endmodule
