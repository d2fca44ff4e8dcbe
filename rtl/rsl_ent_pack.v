// Rossland-VENC code merge tree
module rsl_ent_pack #(
    parameter SIDE_W = 21,
    parameter NUM_LANES = 2,
    // Lane codes of a beat, CORE_LANES of rsl_lanes.vh
    parameter CODES = 8 * NUM_LANES,
    // Beat chunk, 32 bits a lane
    parameter CHUNK_W = 32 * CODES
) (
    input wire clk,
    input wire rst,
    input wire flush,
    input wire ce,

    // Lane codes, value right-aligned in 32 bits, length 0 to 32
    input wire                s_valid,
    input wire [CODES*32-1:0] s_value,
    input wire [ CODES*6-1:0] s_length,
    input wire [  SIDE_W-1:0] s_side,

    // Beat chunk, first bit at bit CHUNK_W-1, zero past its length
    output wire               m_valid,
    output wire [CHUNK_W-1:0] m_chunk,
    output wire [        9:0] m_length,
    output wire [ SIDE_W-1:0] m_side
);

  `include "rsl_defs.vh"
  `include "rsl_lanes.vh"

  localparam CODE_W = 32;
  localparam LEN_W = 6;
  localparam L1_NODES = CODES / 2;
  localparam L1_W = 64;
  localparam L1_LEN_W = 7;
  localparam L2_NODES = CODES / 4;
  localparam L2_W = 128;
  localparam L2_LEN_W = 8;
  localparam L3_NODES = CODES / 8;
  localparam L3_W = 256;
  localparam L3_LEN_W = 9;
  localparam CHUNK_LEN_W = 10;
  localparam NODE_PLACE_W = (L3_NODES == 3) ? L3_LEN_W + CHUNK_LEN_W : L3_LEN_W;

  genvar node;

  // Check the header widths
  generate
    if (CODES != CORE_LANES || CHUNK_W != CODE_W * CORE_LANES) begin : g_bad_width
      $error("rsl_ent_pack: CODES and CHUNK_W must follow NUM_LANES");
    end
  endgenerate

  wire [     CODES*CODE_W-1:0] leaf;

  // Stage 1: aligned pairs and every subtree length
  wire [    L1_NODES*L1_W-1:0] l1_data_next;
  wire [L1_NODES*L1_LEN_W-1:0] l1_len_next;
  wire [L2_NODES*L2_LEN_W-1:0] l2_len_s1_next;
  wire [L3_NODES*L3_LEN_W-1:0] l3_len_s1_next;
  wire [     NODE_PLACE_W-1:0] place_s1_next;
  wire [      CHUNK_LEN_W-1:0] total_s1_next;
  wire [L2_NODES*L1_LEN_W-1:0] l1_left_next;
  wire [L3_NODES*L2_LEN_W-1:0] l2_left_next;
  reg  [    L1_NODES*L1_W-1:0] l1_data_reg;
  reg  [L2_NODES*L1_LEN_W-1:0] l1_left_reg;
  reg  [L3_NODES*L2_LEN_W-1:0] l2_left_reg;
  reg  [     NODE_PLACE_W-1:0] l3_len_s1_reg;
  reg  [      CHUNK_LEN_W-1:0] total_s1_reg;
  reg  [           SIDE_W-1:0] side_s1_reg;
  reg                          valid_s1_reg;

  // Stage 2: quarter chunks merged up to 256-bit nodes
  wire [    L2_NODES*L2_W-1:0] l2_data;
  wire [    L3_NODES*L3_W-1:0] l3_data_next;
  reg  [    L3_NODES*L3_W-1:0] l3_data_reg;
  reg  [     NODE_PLACE_W-1:0] l3_len_s2_reg;
  reg  [      CHUNK_LEN_W-1:0] total_s2_reg;
  reg  [           SIDE_W-1:0] side_s2_reg;
  reg                          valid_s2_reg;

  // Stage 3: whole chunk
  wire [          CHUNK_W-1:0] chunk_next;
  reg  [          CHUNK_W-1:0] chunk_reg;
  reg  [      CHUNK_LEN_W-1:0] total_s3_reg;
  reg  [           SIDE_W-1:0] side_s3_reg;
  reg                          valid_s3_reg;

  // Align every code to its top bit
  generate
    for (node = 0; node < CODES; node = node + 1) begin : g_leaf
      assign leaf[CODE_W*node+:CODE_W] = s_value[CODE_W*node+:CODE_W]
          << (CODE_W - s_length[LEN_W*node+:LEN_W]);
    end
  endgenerate

  // Merge neighbours and sum subtree lengths ahead of the merges that need them
  generate
    for (node = 0; node < L1_NODES; node = node + 1) begin : g_level1
      assign l1_data_next[L1_W*node+:L1_W] = {leaf[CODE_W*(2*node)+:CODE_W], {CODE_W{1'b0}}}
          | ({leaf[CODE_W*(2*node+1)+:CODE_W], {CODE_W{1'b0}}} >> s_length[LEN_W*(2*node)+:LEN_W]);
      assign l1_len_next[L1_LEN_W*node+:L1_LEN_W] = {1'b0, s_length[LEN_W*(2*node)+:LEN_W]}
          + {1'b0, s_length[LEN_W*(2*node+1)+:LEN_W]};
    end

    for (node = 0; node < L2_NODES; node = node + 1) begin : g_length2
      assign l2_len_s1_next[L2_LEN_W*node+:L2_LEN_W] =
          {1'b0, l1_len_next[L1_LEN_W*(2*node)+:L1_LEN_W]}
          + {1'b0, l1_len_next[L1_LEN_W*(2*node+1)+:L1_LEN_W]};
    end

    for (node = 0; node < L3_NODES; node = node + 1) begin : g_length3
      assign l3_len_s1_next[L3_LEN_W*node+:L3_LEN_W] =
          {1'b0, l2_len_s1_next[L2_LEN_W*(2*node)+:L2_LEN_W]}
          + {1'b0, l2_len_s1_next[L2_LEN_W*(2*node+1)+:L2_LEN_W]};
    end
  endgenerate

  // Keep the left child lengths, which set the merge shifts
  generate
    for (node = 0; node < L2_NODES; node = node + 1) begin : g_left1
      assign l1_left_next[L1_LEN_W*node+:L1_LEN_W] = l1_len_next[L1_LEN_W*(2*node)+:L1_LEN_W];
    end

    for (node = 0; node < L3_NODES; node = node + 1) begin : g_left2
      assign l2_left_next[L2_LEN_W*node+:L2_LEN_W] = l2_len_s1_next[L2_LEN_W*(2*node)+:L2_LEN_W];
    end
  endgenerate

  // Place the second and third 256-bit nodes after the nodes before them
  generate
    if (L3_NODES == 3) begin : g_place3
      wire [CHUNK_LEN_W-1:0] third_place = {1'b0, l3_len_s1_next[0+:L3_LEN_W]}
          + {1'b0, l3_len_s1_next[L3_LEN_W+:L3_LEN_W]};
      assign place_s1_next = {third_place, l3_len_s1_next[0+:L3_LEN_W]};
      assign total_s1_next = third_place + {1'b0, l3_len_s1_next[2*L3_LEN_W+:L3_LEN_W]};
    end else begin : g_place2
      assign place_s1_next = l3_len_s1_next[0+:L3_LEN_W];
      assign total_s1_next = {1'b0, l3_len_s1_next[0+:L3_LEN_W]}
          + {1'b0, l3_len_s1_next[L3_LEN_W+:L3_LEN_W]};
    end
  endgenerate

  // Merge pairs of pairs, then pairs of quarters
  generate
    for (node = 0; node < L2_NODES; node = node + 1) begin : g_level2
      assign l2_data[L2_W*node+:L2_W] = {l1_data_reg[L1_W*(2*node)+:L1_W], {L1_W{1'b0}}}
          | ({l1_data_reg[L1_W*(2*node+1)+:L1_W], {L1_W{1'b0}}}
             >> l1_left_reg[L1_LEN_W*node+:L1_LEN_W]);
    end

    for (node = 0; node < L3_NODES; node = node + 1) begin : g_level3
      assign l3_data_next[L3_W*node+:L3_W] = {l2_data[L2_W*(2*node)+:L2_W], {L2_W{1'b0}}}
          | ({l2_data[L2_W*(2*node+1)+:L2_W], {L2_W{1'b0}}}
             >> l2_left_reg[L2_LEN_W*node+:L2_LEN_W]);
    end
  endgenerate

  // Merge the 256-bit nodes, two on two lanes and three on three
  generate
    if (L3_NODES == 3) begin : g_merge3
      assign chunk_next = {l3_data_reg[0+:L3_W], {(CHUNK_W - L3_W) {1'b0}}}
          | ({l3_data_reg[L3_W+:L3_W], {(CHUNK_W - L3_W) {1'b0}}} >> l3_len_s2_reg[0+:L3_LEN_W])
          | ({l3_data_reg[2*L3_W+:L3_W], {(CHUNK_W - L3_W) {1'b0}}}
             >> l3_len_s2_reg[L3_LEN_W+:CHUNK_LEN_W]);
    end else begin : g_merge2
      assign chunk_next = {l3_data_reg[0+:L3_W], {L3_W{1'b0}}}
          | ({l3_data_reg[L3_W+:L3_W], {L3_W{1'b0}}} >> l3_len_s2_reg);
    end
  endgenerate

  // Advance valid bits
  always @(posedge clk) begin
    if (rst || flush) begin
      valid_s1_reg <= 1'b0;
      valid_s2_reg <= 1'b0;
      valid_s3_reg <= 1'b0;
    end else if (ce) begin
      valid_s1_reg <= s_valid;
      valid_s2_reg <= valid_s1_reg;
      valid_s3_reg <= valid_s2_reg;
    end
  end

  // Hold each stage while it carries no beat
  always @(posedge clk) begin
    if (ce && s_valid) begin
      l1_data_reg   <= l1_data_next;
      l1_left_reg   <= l1_left_next;
      l2_left_reg   <= l2_left_next;
      l3_len_s1_reg <= place_s1_next;
      total_s1_reg  <= total_s1_next;
      side_s1_reg   <= s_side;
    end
  end

  always @(posedge clk) begin
    if (ce && valid_s1_reg) begin
      l3_data_reg   <= l3_data_next;
      l3_len_s2_reg <= l3_len_s1_reg;
      total_s2_reg  <= total_s1_reg;
      side_s2_reg   <= side_s1_reg;
    end
  end

  always @(posedge clk) begin
    if (ce && valid_s2_reg) begin
      chunk_reg    <= chunk_next;
      total_s3_reg <= total_s2_reg;
      side_s3_reg  <= side_s2_reg;
    end
  end

  assign m_valid  = valid_s3_reg;
  assign m_chunk  = chunk_reg;
  assign m_length = total_s3_reg;
  assign m_side   = side_s3_reg;

endmodule
