// Run-level tokenizer, 16 levels per clock
module rsl_tokenize (
    input wire clk,
    input wire rst,
    input wire flush,
    input wire ce,

    // Levels in scan order; s_dc marks lanes at zigzag position 0
    input wire             s_valid,
    input wire [16*15-1:0] s_level,
    input wire [     15:0] s_dc,
    input wire             s_first,
    input wire             s_last,

    // Token of lane l at bits [29*l +: 29] (fields in rsl_token.vh)
    output wire             m_valid,
    output wire [16*29-1:0] m_token,
    output wire             m_first,
    output wire             m_last
);

  // Latency 2 cycles of ce
  assign m_valid = 1'b0;
  assign m_token = {16 * 29{1'b0}};
  assign m_first = 1'b0;
  assign m_last  = 1'b0;

endmodule
