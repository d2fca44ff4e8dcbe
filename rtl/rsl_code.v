// Code length and code bits of one lane
module rsl_code (
    input wire clk,
    input wire rst,
    input wire flush,
    input wire ce,

    // Token and chain states from rsl_chain
    input wire        s_valid,
    input wire [28:0] s_token,
    input wire [ 8:0] s_state,

    // Code of m_length bits (0 to 32), right-aligned in m_bits, first bit sent is the highest
    output wire        m_valid,
    output wire [ 5:0] m_length,
    output wire [31:0] m_bits
);

  // Latency 2 cycles of ce
  assign m_valid  = 1'b0;
  assign m_length = 6'd0;
  assign m_bits   = 32'd0;

endmodule
