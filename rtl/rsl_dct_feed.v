// DCT line feed of three lanes

module rsl_dct_feed #(
    parameter NUM_LANES  = 3,
    // Row beat width, ROW_W of rsl_lanes.vh
    parameter ROW_DATA_W = 3 * 16 * 12
) (
    input  wire                      clk,
    input  wire                      clear,
    input  wire [     NUM_LANES-1:0] gate_en,
    input  wire                      s_valid,
    output wire                      s_ready,
    input  wire [    ROW_DATA_W-1:0] s_data,
    input  wire [              31:0] s_tag,
    output wire                      m_valid,
    input  wire                      m_take,
    output wire [NUM_LANES*8*12-1:0] m_samples,
    output wire                      chroma_tag_push,
    output wire [              31:0] chroma_tag,
    output wire                      luma_tag_push,
    output wire                      held
);

  `include "rsl_defs.vh"
  `include "rsl_lanes.vh"

  localparam HALF_W = 8 * SAMPLE_W;
  localparam LEFT_SLOTS = 4;
  localparam RIGHT_SLOTS = 8;
  localparam [2:0] LAST = 3'd7;

  // Refuse any other shape
  generate
    if (NUM_LANES != 3 || ROW_LINES != 3 || ROW_DATA_W != ROW_W) begin : g_bad_shape
      $error("rsl_dct_feed: built for three lanes and a row beat of ROW_W bits only");
    end
  endgenerate

  reg [2:0] write_line_reg;
  reg [2:0] write_line_next;
  reg [LEFT_SLOTS-1:0] left_full_reg;
  reg [LEFT_SLOTS-1:0] left_full_next;
  reg [RIGHT_SLOTS-1:0] right_full_reg;
  reg [RIGHT_SLOTS-1:0] right_full_next;
  reg read_right_reg;
  reg read_right_next;
  reg [2:0] read_line_reg;
  reg [2:0] read_line_next;
  reg [31:0] chroma_tag_value;

  wire [1:0] write_left = write_line_reg[1:0];
  wire [1:0] read_left = read_line_reg[1:0];

  // Left halves wait in four slots and right halves in eight. A slot read in
  // this cycle takes the next line at once, so a beat every other cycle never
  // waits in steady state.
  wire left_free = m_take && !read_right_reg;
  wire right_free = m_take && read_right_reg;
  wire left_open = !left_full_reg[write_left] || (left_free && read_left == write_left);
  wire                   right_open = !right_full_reg[write_line_reg] ||
      (right_free && read_line_reg == write_line_reg);
  wire accept = s_valid && s_ready;

  assign s_ready = !clear && left_open && right_open;
  assign m_valid = read_right_reg ? right_full_reg[read_line_reg] : left_full_reg[read_left];
  assign held = (|left_full_reg) || (|right_full_reg);

  // Advance the slot flags and both positions
  always @(*) begin
    write_line_next = write_line_reg;
    left_full_next  = left_full_reg;
    right_full_next = right_full_reg;
    read_right_next = read_right_reg;
    read_line_next  = read_line_reg;

    if (left_free) begin
      left_full_next[read_left] = 1'b0;
    end
    if (right_free) begin
      right_full_next[read_line_reg] = 1'b0;
    end

    if (accept) begin
      write_line_next                 = write_line_reg + 3'd1;
      left_full_next[write_left]      = 1'b1;
      right_full_next[write_line_reg] = 1'b1;
    end

    if (m_take) begin
      read_line_next = read_line_reg + 3'd1;
      if (read_line_reg == LAST) begin
        read_right_next = !read_right_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      write_line_reg <= 3'd0;
      left_full_reg  <= {LEFT_SLOTS{1'b0}};
      right_full_reg <= {RIGHT_SLOTS{1'b0}};
      read_right_reg <= 1'b0;
      read_line_reg  <= 3'd0;
    end else begin
      write_line_reg <= write_line_next;
      left_full_reg  <= left_full_next;
      right_full_reg <= right_full_next;
      read_right_reg <= read_right_next;
      read_line_reg  <= read_line_next;
    end
  end

  // Name the chroma pairs. A line group's left blocks make chroma pair 2p and
  // its right blocks pair 2p+1, where p is the group's luma pair.
  always @(*) begin
    chroma_tag_value = s_tag;
    chroma_tag_value[TAG_COMP] = 1'b1;
    chroma_tag_value[TAG_PAIR_LSB+:TAG_PAIR_W] = {s_tag[TAG_PAIR_LSB], write_line_reg[0]};
    chroma_tag_value[TAG_MB_LAST_PAIR] = s_tag[TAG_PAIR_LSB] && write_line_reg[0];
  end

  assign chroma_tag_push = accept && (write_line_reg[2:1] == 2'd0);
  assign chroma_tag = chroma_tag_value;
  assign luma_tag_push = accept && (write_line_reg == 3'd0);

  // Line slots of each plane, behind the gate of the plane's lane
  genvar plane;
  generate
    for (plane = 0; plane < NUM_LANES; plane = plane + 1) begin : g_plane
      wire              plane_clk;
      wire [HALF_W-1:0] left_half = s_data[ROW_LINE_W*plane+:HALF_W];
      wire [HALF_W-1:0] right_half = s_data[ROW_LINE_W*plane+HALF_W+:HALF_W];
      reg  [HALF_W-1:0] left_reg                                             [ 0:LEFT_SLOTS-1];
      reg  [HALF_W-1:0] right_reg                                            [0:RIGHT_SLOTS-1];

      rsl_clkgate u_gate (
          .clk (clk),
          .en  (gate_en[plane]),
          .gclk(plane_clk)
      );

      always @(posedge plane_clk) begin
        if (accept) begin
          left_reg[write_left]      <= left_half;
          right_reg[write_line_reg] <= right_half;
        end
      end

      assign m_samples[HALF_W*plane+:HALF_W] = read_right_reg ? right_reg[read_line_reg] :
          left_reg[read_left];
    end
  endgenerate

endmodule
