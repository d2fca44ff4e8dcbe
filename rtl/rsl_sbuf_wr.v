// Slice buffer write pipeline

module rsl_sbuf_wr #(
    parameter MAX_SLICE_MB = 8
) (
    input  wire       clk,
    input  wire       gclk,
    input  wire       rst,
    input  wire       flush,
    input  wire       restart,
    input  wire       gate_en,
    input  wire [3:0] granted,
    input  wire       cfg_chroma444,
    input  wire [1:0] cfg_slice_log2,
    input  wire       cfg_interlaced,
    output wire       idle,

    // Coefficient pairs from the DCT
    input  wire            s_coef_valid,
    output wire            s_coef_ready,
    input  wire [8*32-1:0] s_coef_data,
    input  wire [     2:0] s_coef_col,
    input  wire [    31:0] s_coef_tag,

    // Group record
    output wire        record_write,
    output wire [ 1:0] record_buf,
    output wire        record_chroma444,
    output wire [ 1:0] record_slice_log2,
    output wire [ 3:0] record_group_mbs,
    output wire [17:0] record_first_slice,
    output wire        record_frame_last,
    output wire        record_field,

    // Macro writes
    output wire                                  wr_valid,
    output wire [                           1:0] wr_buf,
    output wire [                          11:0] wr_ce,
    output wire [12*$clog2(32*MAX_SLICE_MB)-1:0] wr_addr,
    output wire [                     12*32-1:0] wr_data,
    output wire                                  release_valid,
    output wire [                           1:0] release_buf
);

  `include "rsl_defs.vh"

  localparam RAM_ADDR_W = $clog2(32 * MAX_SLICE_MB);
  localparam MACROS = 12;
  localparam MB_W = 4;

  // Beats per macroblock in 4:4:4 chroma and in the other components
  localparam integer WIDE_MB_BEATS_VALUE = 32;
  localparam integer MB_BEATS_VALUE = 16;
  localparam [RAM_ADDR_W-1:0] WIDE_MB_BEATS = WIDE_MB_BEATS_VALUE[RAM_ADDR_W-1:0];

  localparam [RAM_ADDR_W-1:0] MB_BEATS = MB_BEATS_VALUE[RAM_ADDR_W-1:0];

  localparam PAIRS_W = 6;
  localparam INDEX_W = 5;
  localparam PRODUCT_W = 11;
  localparam BEAT_W = PRODUCT_W - 3;
  localparam integer HALF_DEPTH = 16 * MAX_SLICE_MB;
  localparam [RAM_ADDR_W-1:0] HALF = HALF_DEPTH[RAM_ADDR_W-1:0];
  localparam [MB_W-1:0] MB_ONE = 1;
  localparam [2:0] LAST_COL = 3'd7;

  integer                         b_lane;
  integer                         c_lane;
  integer                         c_reg_lane;
  integer                         d_lane;
  integer                         route_lane;
  integer                         macro;

  // Fill ownership
  reg     [                  1:0] fill_buf_reg;
  reg                             started_reg;
  wire                            accept;
  wire                            group_last;

  // Stage A: accepted beat
  reg                             a_valid_reg;
  reg                             a_last_reg;
  reg     [                  1:0] a_buf_reg;
  reg     [             8*32-1:0] a_data_reg;
  reg     [                  2:0] a_col_reg;
  reg                             a_comp_reg;
  reg     [                  1:0] a_pair_reg;
  reg     [                  2:0] a_mb_reg;
  reg     [             MB_W-1:0] a_group_mbs_reg;
  reg                             a_chroma444_reg;
  reg     [                  1:0] a_slice_log2_reg;
  reg                             a_field_reg;

  // Stage B: slice geometry and scan positions
  reg                             b_valid_reg;
  reg                             b_last_reg;
  reg     [                  1:0] b_buf_reg;
  reg     [             8*32-1:0] b_data_reg;
  reg                             b_comp_reg;
  reg                             b_chroma444_reg;
  reg     [          INDEX_W-1:0] b_index_reg;
  reg     [          PAIRS_W-1:0] b_pairs_reg;
  reg     [       RAM_ADDR_W-1:0] b_base_reg;
  reg                             b_field_reg;
  reg     [          PAIRS_W-1:0] b_position_reg   [0:PAIRS-1];
  wire    [          PAIRS_W-1:0] b_position_next  [0:PAIRS-1];
  reg     [             MB_W-1:0] b_width;
  reg     [             MB_W-1:0] b_mb_first;
  reg     [             MB_W-1:0] b_mb_local;
  reg     [             MB_W-1:0] b_remaining;
  reg     [             MB_W-1:0] b_mbs;
  reg                             b_wide;
  reg     [          INDEX_W-1:0] b_index_next;
  reg     [          PAIRS_W-1:0] b_pairs_next;
  reg     [       RAM_ADDR_W-1:0] b_base_next;

  // Stage C: logical bank and beat of every lane
  reg                             c_valid_reg;
  reg                             c_last_reg;
  reg     [                  1:0] c_buf_reg;
  reg     [             8*32-1:0] c_data_reg;
  reg                             c_comp_reg;
  reg                             c_chroma444_reg;
  reg     [       RAM_ADDR_W-1:0] c_base_reg;
  reg     [                  2:0] c_bank_reg       [0:PAIRS-1];
  reg     [           BEAT_W-1:0] c_beat_reg       [0:PAIRS-1];
  wire    [                  2:0] c_rotation       [0:PAIRS-1];
  reg     [        PRODUCT_W-1:0] c_entry          [0:PAIRS-1];

  // Stage D: macro writes
  reg                             d_valid_reg;
  reg                             d_last_reg;
  reg     [                  1:0] d_buf_reg;
  reg     [           MACROS-1:0] d_ce_reg;
  reg     [MACROS*RAM_ADDR_W-1:0] d_addr_reg;
  reg     [        MACROS*32-1:0] d_data_reg;
  reg     [       RAM_ADDR_W-1:0] d_beat           [0:PAIRS-1];
  reg     [                  3:0] d_macro          [0:PAIRS-1];
  reg     [       RAM_ADDR_W-1:0] d_addr           [0:PAIRS-1];
  reg     [           MACROS-1:0] d_ce_next;
  reg     [MACROS*RAM_ADDR_W-1:0] d_addr_next;
  reg     [        MACROS*32-1:0] d_data_next;

  // Accept a beat while this stage owns the fill buffer
  assign s_coef_ready = !rst && !flush && !restart && gate_en && granted[fill_buf_reg];
  assign accept = s_coef_valid && s_coef_ready;
  assign group_last = s_coef_tag[TAG_MB_LAST_PAIR] && s_coef_tag[TAG_GROUP_LAST_MB] &&
      (s_coef_col == LAST_COL);

  // Record the group geometry with its first beat
  assign record_write = accept && !started_reg;
  assign record_buf = fill_buf_reg;
  assign record_chroma444 = cfg_chroma444;
  assign record_slice_log2 = cfg_slice_log2;
  assign record_group_mbs = s_coef_tag[TAG_GROUP_MBS_LSB+:TAG_GROUP_MBS_W];
  assign record_first_slice = s_coef_tag[TAG_FIRST_SLICE_LSB+:SLICE_W];
  assign record_frame_last = s_coef_tag[TAG_FRAME_LAST_GROUP];
  assign record_field = cfg_interlaced;

  // Track the group being filled, from buffer 0 in every frame
  always @(posedge clk) begin
    if (rst || flush || restart) begin
      fill_buf_reg <= 2'd0;
      started_reg  <= 1'b0;
    end else if (accept) begin
      if (group_last) begin
        fill_buf_reg <= fill_buf_reg + 2'd1;
        started_reg  <= 1'b0;
      end else begin
        started_reg <= 1'b1;
      end
    end
  end

  // Stage A valid bits
  always @(posedge clk) begin
    if (rst || flush) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= accept;
    end
  end

  // Stage A payload
  always @(posedge gclk) begin
    if (accept) begin
      a_last_reg <= group_last;
      a_buf_reg <= fill_buf_reg;
      a_data_reg <= s_coef_data;
      a_col_reg <= s_coef_col;
      a_comp_reg <= s_coef_tag[TAG_COMP];
      a_pair_reg <= s_coef_tag[TAG_PAIR_LSB+:TAG_PAIR_W];
      a_mb_reg <= s_coef_tag[TAG_MB_LSB+:TAG_MB_W];
      a_group_mbs_reg <= s_coef_tag[TAG_GROUP_MBS_LSB+:TAG_GROUP_MBS_W];
      a_chroma444_reg <= cfg_chroma444;
      a_slice_log2_reg <= cfg_slice_log2;
      a_field_reg <= cfg_interlaced;
    end
  end

  // Find the slice of the macroblock and the pair index within it
  always @(*) begin
    b_width = MB_ONE << a_slice_log2_reg;
    b_mb_local = {1'b0, a_mb_reg} & (b_width - MB_ONE);
    b_mb_first = {1'b0, a_mb_reg} - b_mb_local;
    b_remaining = a_group_mbs_reg - b_mb_first;
    b_mbs = (b_remaining < b_width) ? b_remaining : b_width;
    b_wide = a_comp_reg && a_chroma444_reg;
    if (b_wide) begin
      b_index_next = {b_mb_local[2:0], a_pair_reg};
      b_pairs_next = {b_mbs, 2'b00};
      b_base_next  = {{(RAM_ADDR_W - MB_W) {1'b0}}, b_mb_first} * WIDE_MB_BEATS;
    end else begin
      b_index_next = {1'b0, b_mb_local[2:0], a_pair_reg[0]};
      b_pairs_next = {1'b0, b_mbs, 1'b0};
      b_base_next  = {{(RAM_ADDR_W - MB_W) {1'b0}}, b_mb_first} * MB_BEATS;
    end
  end

  // Look up the scan position of every row of the column
  genvar row;
  generate
    for (row = 0; row < PAIRS; row = row + 1) begin : g_position
      localparam [2:0] ROW_INDEX = row;

      rsl_scan_pos u_pos (
          .field   (a_field_reg),
          .raster  ({ROW_INDEX, a_col_reg}),
          .position(b_position_next[row])
      );
    end
  endgenerate

  // Stage B valid bits
  always @(posedge clk) begin
    if (rst || flush) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
  end

  // Stage B payload
  always @(posedge gclk) begin
    if (a_valid_reg) begin
      b_last_reg <= a_last_reg;
      b_buf_reg <= a_buf_reg;
      b_data_reg <= a_data_reg;
      b_comp_reg <= a_comp_reg;
      b_chroma444_reg <= a_chroma444_reg;
      b_index_reg <= b_index_next;
      b_pairs_reg <= b_pairs_next;
      b_base_reg <= b_base_next;
      b_field_reg <= a_field_reg;
      for (b_lane = 0; b_lane < PAIRS; b_lane = b_lane + 1) begin
        b_position_reg[b_lane] <= b_position_next[b_lane];
      end
    end
  end

  // Rotate the banks of every lane by its scan position
  generate
    for (row = 0; row < PAIRS; row = row + 1) begin : g_rotation
      rsl_scan_rot u_rot (
          .field    (b_field_reg),
          .position (b_position_reg[row]),
          .pairs_low(b_pairs_reg[2:0]),
          .rotation (c_rotation[row])
      );
    end
  endgenerate

  // Place every lane in the scan of its component
  always @(*) begin
    for (c_lane = 0; c_lane < PAIRS; c_lane = c_lane + 1) begin
      c_entry[c_lane] = {5'b00000, b_position_reg[c_lane]} * {5'b00000, b_pairs_reg} +
          {6'b000000, b_index_reg};
    end
  end

  // Stage C valid bits
  always @(posedge clk) begin
    if (rst || flush) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
  end

  // Stage C payload
  always @(posedge gclk) begin
    if (b_valid_reg) begin
      c_last_reg <= b_last_reg;
      c_buf_reg <= b_buf_reg;
      c_data_reg <= b_data_reg;
      c_comp_reg <= b_comp_reg;
      c_chroma444_reg <= b_chroma444_reg;
      c_base_reg <= b_base_reg;
      for (c_reg_lane = 0; c_reg_lane < PAIRS; c_reg_lane = c_reg_lane + 1) begin
        c_bank_reg[c_reg_lane] <= c_entry[c_reg_lane][2:0] + c_rotation[c_reg_lane];
        c_beat_reg[c_reg_lane] <= c_entry[c_reg_lane][PRODUCT_W-1:3];
      end
    end
  end

  // Map every lane to its macro and address
  always @(*) begin
    for (d_lane = 0; d_lane < PAIRS; d_lane = d_lane + 1) begin
      d_beat[d_lane] = c_base_reg + c_beat_reg[d_lane][RAM_ADDR_W-1:0];
      if (!c_comp_reg) begin
        d_macro[d_lane] = {1'b0, c_bank_reg[d_lane]};
        d_addr[d_lane]  = d_beat[d_lane];
      end else if (!c_chroma444_reg) begin
        d_macro[d_lane] = {1'b0, c_bank_reg[d_lane]};
        d_addr[d_lane]  = HALF + d_beat[d_lane];
      end else if (!c_bank_reg[d_lane][2]) begin
        d_macro[d_lane] = {2'b10, c_bank_reg[d_lane][1:0]};
        d_addr[d_lane]  = d_beat[d_lane];
      end else begin
        d_macro[d_lane] = {1'b0, d_beat[d_lane][0], c_bank_reg[d_lane][1:0]};
        d_addr[d_lane]  = HALF + (d_beat[d_lane] >> 1);
      end
    end
  end

  // Route every lane to its macro
  always @(*) begin
    d_ce_next   = {MACROS{1'b0}};
    d_addr_next = {MACROS * RAM_ADDR_W{1'b0}};
    d_data_next = {MACROS * 32{1'b0}};
    for (macro = 0; macro < MACROS; macro = macro + 1) begin
      for (route_lane = 0; route_lane < PAIRS; route_lane = route_lane + 1) begin
        if (d_macro[route_lane] == macro[3:0]) begin
          d_ce_next[macro] = 1'b1;
          d_addr_next[macro*RAM_ADDR_W+:RAM_ADDR_W] = d_addr_next[macro*RAM_ADDR_W+:RAM_ADDR_W] | d_addr[route_lane];
          d_data_next[macro*32+:32] = d_data_next[macro*32+:32] | c_data_reg[route_lane*32+:32];
        end
      end
    end
  end

  // Stage D valid bits
  always @(posedge clk) begin
    if (rst || flush) begin
      d_valid_reg <= 1'b0;
      d_ce_reg <= {MACROS{1'b0}};
    end else begin
      d_valid_reg <= c_valid_reg;
      d_ce_reg <= c_valid_reg ? d_ce_next : {MACROS{1'b0}};
    end
  end

  // Stage D payload
  always @(posedge gclk) begin
    if (c_valid_reg) begin
      d_last_reg <= c_last_reg;
      d_buf_reg  <= c_buf_reg;
      d_addr_reg <= d_addr_next;
      d_data_reg <= d_data_next;
    end
  end

  assign wr_valid = d_valid_reg;
  assign wr_buf = d_buf_reg;
  assign wr_ce = d_ce_reg;
  assign wr_addr = d_addr_reg;
  assign wr_data = d_data_reg;
  assign release_valid = d_valid_reg && d_last_reg;
  assign release_buf = d_buf_reg;
  assign idle = !started_reg && !a_valid_reg && !b_valid_reg && !c_valid_reg && !d_valid_reg;

endmodule
