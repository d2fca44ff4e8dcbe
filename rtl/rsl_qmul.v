// Quantizer scale multiply, one beat of 16 or 24 lanes
module rsl_qmul #(
    parameter NUM_LANES = 2
) (
    input wire clk,
    input wire rst,
    input wire flush,
    input wire ce,

    // Weighted magnitudes from rsl_qpre and RS(s) of the beat's scale
    input wire                      s_valid,
    input wire [8*NUM_LANES*19-1:0] s_mag,
    input wire [   8*NUM_LANES-1:0] s_neg,
    input wire [              16:0] s_recip,

    // Signed levels, lane l at bits [15*l +: 15]
    output wire                      m_valid,
    output wire [8*NUM_LANES*15-1:0] m_level
);

  // Latency 2 cycles of ce

  `include "rsl_defs.vh"
  `include "rsl_lanes.vh"
  `include "rsl_token.vh"

  localparam LANE_N = CORE_LANES;
  localparam RECIP_LO_W = 9;
  localparam RECIP_HI_W = RECIP_W - RECIP_LO_W;
  localparam PART_LO_W = MAG_W + RECIP_LO_W;
  localparam PART_HI_W = MAG_W + RECIP_HI_W;
  localparam SUM_W = MAG_W + RECIP_W + 1;
  localparam SCALE_SHIFT = 20;
  localparam [SUM_W-1:0] ROUNDING = {{(SUM_W - SCALE_SHIFT) {1'b0}}, 20'd393216};
  localparam [LEVEL_W-1:0] LEVEL_CLAMP = 15'd16383;

  reg [                 1:0] valid_reg;
  reg [LANE_N*PART_LO_W-1:0] part_lo_reg;
  reg [LANE_N*PART_HI_W-1:0] part_hi_reg;
  reg [          LANE_N-1:0] neg_reg;
  reg [  LANE_N*LEVEL_W-1:0] level_reg;

  always @(posedge clk) begin
    if (rst || flush) begin
      valid_reg <= 2'b00;
    end else if (ce) begin
      valid_reg <= {valid_reg[0], s_valid};
    end
  end

  // Split the 19x17 multiply into two partial products
  reg [LANE_N*PART_LO_W-1:0] part_lo_next;
  reg [LANE_N*PART_HI_W-1:0] part_hi_next;
  always @(*) begin : partial_products
    integer lane;
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      part_lo_next[PART_LO_W*lane+:PART_LO_W] = s_mag[MAG_W*lane+:MAG_W] * s_recip[RECIP_LO_W-1:0];
      part_hi_next[PART_HI_W*lane+:PART_HI_W] = s_mag[MAG_W*lane+:MAG_W] * s_recip[RECIP_W-1:RECIP_LO_W];
    end
  end

  // Load the data stages on every advance because valid_reg marks the beats. This
  // keeps the valid off the wide enables, and the products change only with the operands.
  always @(posedge clk) begin
    if (ce) begin
      part_lo_reg <= part_lo_next;
      part_hi_reg <= part_hi_next;
      neg_reg     <= s_neg;
    end
  end

  // Add the parts, round, clamp and apply the sign
  reg [LANE_N*LEVEL_W-1:0] level_next;
  // The fraction below the rounding point is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SUM_W-1:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LEVEL_W-1:0] magnitude;
  always @(*) begin : round_clamp
    integer lane;
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      sum = {part_hi_reg[PART_HI_W*lane+:PART_HI_W], {RECIP_LO_W{1'b0}}} +
          {{(SUM_W - PART_LO_W) {1'b0}}, part_lo_reg[PART_LO_W*lane+:PART_LO_W]} + ROUNDING;
      if (|sum[SUM_W-1:SCALE_SHIFT+LEVEL_W-1]) begin
        magnitude = LEVEL_CLAMP;
      end else begin
        magnitude = sum[SCALE_SHIFT+:LEVEL_W];
      end
      level_next[LEVEL_W*lane+:LEVEL_W] = neg_reg[lane] ? -magnitude : magnitude;
    end
  end

  always @(posedge clk) begin
    if (ce) begin
      level_reg <= level_next;
    end
  end

  assign m_valid = valid_reg[1];
  assign m_level = level_reg;

endmodule
