// Quantizer scale multiply, one beat of 16 lanes
module rsl_qmul (
    input wire clk,
    input wire rst,
    input wire flush,
    input wire ce,

    // Weighted magnitudes from rsl_qpre and RS(s) of the beat's scale
    input wire             s_valid,
    input wire [16*19-1:0] s_mag,
    input wire [     15:0] s_neg,
    input wire [     16:0] s_recip,

    // Signed levels, lane l at bits [15*l +: 15]
    output wire             m_valid,
    output wire [16*15-1:0] m_level
);

  // Latency 2 cycles of ce
  assign m_valid = 1'b0;
  assign m_level = {16 * 15{1'b0}};

endmodule
