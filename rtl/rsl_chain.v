// Adaptation chains, 16 tokens per clock
module rsl_chain (
    input wire clk,
    input wire rst,
    input wire flush,
    input wire ce,

    // Tokens from rsl_tokenize
    input wire             s_valid,
    input wire [16*29-1:0] s_token,
    input wire             s_first,
    input wire             s_last,

    // Tokens again, with the DC, run and level states in force before lane l at [9*l +: 9]
    output wire             m_valid,
    output wire [16*29-1:0] m_token,
    output wire [ 16*9-1:0] m_state,
    output wire             m_first,
    output wire             m_last
);

  // Latency 3 cycles of ce
  assign m_valid = 1'b0;
  assign m_token = {16 * 29{1'b0}};
  assign m_state = {16 * 9{1'b0}};
  assign m_first = 1'b0;
  assign m_last  = 1'b0;

endmodule
