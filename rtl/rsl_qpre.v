// Quantizer weighting, one beat of 16 coefficients
module rsl_qpre (
    input wire         clk,
    input wire         rst,
    input wire         flush,
    input wire         ce,
    input wire [511:0] cfg_matrix_y,
    input wire [511:0] cfg_matrix_c,

    // Coefficient pairs, lane l at bits [16*l +: 16], zigzag position of pair i at [6*i +: 6]
    input wire            s_valid,
    input wire [8*32-1:0] s_data,
    input wire [ 8*6-1:0] s_pos,
    input wire            s_chroma,

    // Weighted magnitude p of lane l at bits [19*l +: 19], sign in m_neg[l]
    output wire             m_valid,
    output wire [16*19-1:0] m_mag,
    output wire [     15:0] m_neg
);

  // Latency 3 cycles of ce
  assign m_valid = 1'b0;
  assign m_mag   = {16 * 19{1'b0}};
  assign m_neg   = 16'd0;

endmodule
