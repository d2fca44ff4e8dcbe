// Alpha code merge tree
module rsl_alpha_pack #(
    parameter SIDE_W = 20
) (
    input wire clk,
    input wire rst,
    input wire flush,

    // Lane codes, value right-aligned in 32 bits, length 0 to 32
    input wire              s_valid,
    input wire [  8*32-1:0] s_value,
    input wire [   8*6-1:0] s_length,
    input wire [SIDE_W-1:0] s_side,

    // Half-line chunk, first bit at bit 255, zero past its length
    output wire              m_valid,
    output wire [     255:0] m_chunk,
    output wire [       8:0] m_length,
    output wire [SIDE_W-1:0] m_side
);

  // Latency 2 cycles

  localparam CODES = 8;
  localparam CODE_W = 32;
  localparam LEN_W = 6;
  localparam L1_NODES = 4;
  localparam L1_W = 64;
  localparam L1_LEN_W = 7;
  localparam L2_NODES = 2;
  localparam L2_W = 128;
  localparam L2_LEN_W = 8;
  localparam CHUNK_W = 256;
  localparam CHUNK_LEN_W = 9;
  localparam [LEN_W-1:0] CODE_BITS = 6'd32;

  genvar node;

  wire [     CODES*CODE_W-1:0] leaf;

  // Stage 1: aligned pairs and every subtree length
  wire [    L1_NODES*L1_W-1:0] l1_data_next;
  wire [L1_NODES*L1_LEN_W-1:0] l1_len_next;
  wire [L2_NODES*L2_LEN_W-1:0] l2_len_next;
  wire [      CHUNK_LEN_W-1:0] total_next;
  reg                          valid1_reg;
  reg  [    L1_NODES*L1_W-1:0] l1_data_reg;
  reg  [L2_NODES*L1_LEN_W-1:0] l1_left_reg;
  reg  [         L2_LEN_W-1:0] l2_left_reg;
  reg  [      CHUNK_LEN_W-1:0] total1_reg;
  reg  [           SIDE_W-1:0] side1_reg;

  // Stage 2: quarters merged up to the whole chunk
  wire [    L2_NODES*L2_W-1:0] l2_data;
  wire [          CHUNK_W-1:0] chunk_next;
  reg                          valid2_reg;
  reg  [          CHUNK_W-1:0] chunk_reg;
  reg  [      CHUNK_LEN_W-1:0] total2_reg;
  reg  [           SIDE_W-1:0] side2_reg;

  // Align every code to its top bit
  generate
    for (node = 0; node < CODES; node = node + 1) begin : g_leaf
      assign leaf[CODE_W*node+:CODE_W] = s_value[CODE_W*node+:CODE_W]
          << (CODE_BITS - s_length[LEN_W*node+:LEN_W]);
    end
  endgenerate

  // Merge neighbours and sum the subtree lengths ahead of the merges that need them
  generate
    for (node = 0; node < L1_NODES; node = node + 1) begin : g_level1
      assign l1_data_next[L1_W*node+:L1_W] = {leaf[CODE_W*(2*node)+:CODE_W], {CODE_W{1'b0}}}
          | ({leaf[CODE_W*(2*node+1)+:CODE_W], {CODE_W{1'b0}}} >> s_length[LEN_W*(2*node)+:LEN_W]);
      assign l1_len_next[L1_LEN_W*node+:L1_LEN_W] = {1'b0, s_length[LEN_W*(2*node)+:LEN_W]}
          + {1'b0, s_length[LEN_W*(2*node+1)+:LEN_W]};
    end

    for (node = 0; node < L2_NODES; node = node + 1) begin : g_length2
      assign l2_len_next[L2_LEN_W*node+:L2_LEN_W] = {1'b0, l1_len_next[L1_LEN_W*(2*node)+:L1_LEN_W]}
          + {1'b0, l1_len_next[L1_LEN_W*(2*node+1)+:L1_LEN_W]};
    end
  endgenerate

  assign total_next = {1'b0, l2_len_next[0+:L2_LEN_W]} + {1'b0, l2_len_next[L2_LEN_W+:L2_LEN_W]};

  // Merge pairs of pairs, then the two halves
  generate
    for (node = 0; node < L2_NODES; node = node + 1) begin : g_level2
      assign l2_data[L2_W*node+:L2_W] = {l1_data_reg[L1_W*(2*node)+:L1_W], {L1_W{1'b0}}}
          | ({l1_data_reg[L1_W*(2*node+1)+:L1_W], {L1_W{1'b0}}}
             >> l1_left_reg[L1_LEN_W*node+:L1_LEN_W]);
    end
  endgenerate

  assign chunk_next = {l2_data[0+:L2_W], {L2_W{1'b0}}}
      | ({l2_data[L2_W+:L2_W], {L2_W{1'b0}}} >> l2_left_reg);

  always @(posedge clk) begin
    if (rst || flush) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
    end else begin
      valid1_reg <= s_valid;
      valid2_reg <= valid1_reg;
    end
  end

  // Hold each stage while it carries no beat
  always @(posedge clk) begin
    if (s_valid) begin
      l1_data_reg <= l1_data_next;
      l1_left_reg <= {l1_len_next[L1_LEN_W*2+:L1_LEN_W], l1_len_next[0+:L1_LEN_W]};
      l2_left_reg <= l2_len_next[0+:L2_LEN_W];
      total1_reg  <= total_next;
      side1_reg   <= s_side;
    end
  end

  always @(posedge clk) begin
    if (valid1_reg) begin
      chunk_reg  <= chunk_next;
      total2_reg <= total1_reg;
      side2_reg  <= side1_reg;
    end
  end

  assign m_valid  = valid2_reg;
  assign m_chunk  = chunk_reg;
  assign m_length = total2_reg;
  assign m_side   = side2_reg;

endmodule
