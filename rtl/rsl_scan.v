// Interleaved scan beat generator

module rsl_scan #(
    parameter MAX_SLICE_MB = 8,
    parameter ROUNDS = 1
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               load,
    input  wire                               load_chroma444,
    input  wire [                        1:0] load_slice_log2,
    input  wire [                        3:0] load_group_mbs,
    input  wire [                       17:0] load_first_slice,
    input  wire                               load_frame_last,
    input  wire                               load_field,
    input  wire                               advance,
    output wire                               valid,
    output wire                               last,
    output wire [$clog2(32*MAX_SLICE_MB)-1:0] beat,
    output wire                               comp,
    output wire                               chroma444,
    output wire [                        2:0] rotation,
    output wire [                       79:0] tag
);

  `include "rsl_defs.vh"

  localparam BEAT_W = $clog2(32 * MAX_SLICE_MB);
  localparam MB_W = 4;

  // Beats per macroblock in 4:4:4 chroma and in the other components
  localparam integer WIDE_MB_BEATS_VALUE = 32;
  localparam integer MB_BEATS_VALUE = 16;
  localparam [BEAT_W-1:0] WIDE_MB_BEATS = WIDE_MB_BEATS_VALUE[BEAT_W-1:0];
  localparam [BEAT_W-1:0] MB_BEATS = MB_BEATS_VALUE[BEAT_W-1:0];

  localparam PAIRS_W = 6;
  localparam INDEX_W = 5;
  localparam WIDE_W = 9;
  localparam [WIDE_W-1:0] WIDE_ONE = 1;
  localparam [INDEX_W:0] STEP = 8;

  integer                  setup_pair;
  integer                  step_pair;
  integer                  next_pair;
  integer                  reg_pair;
  integer                  tag_pair;

  // Group geometry
  reg                      chroma444_reg;
  reg                      chroma444_next;
  reg     [           1:0] slice_log2_reg;
  reg     [           1:0] slice_log2_next;
  reg     [      MB_W-1:0] group_mbs_reg;
  reg     [      MB_W-1:0] group_mbs_next;
  reg                      frame_last_reg;
  reg                      frame_last_next;
  reg                      field_reg;
  reg                      field_next;

  // Current component
  reg                      valid_reg;
  reg                      valid_next;
  reg     [   SLICE_W-1:0] slice_reg;
  reg     [   SLICE_W-1:0] slice_next;
  reg     [      MB_W-1:0] mb_first_reg;
  reg     [      MB_W-1:0] mb_first_next;
  reg     [      MB_W-1:0] mbs_reg;
  reg     [      MB_W-1:0] mbs_next;
  reg                      last_slice_reg;
  reg                      last_slice_next;
  reg                      round_reg;
  reg                      round_next;
  reg                      comp_reg;
  reg                      comp_next;
  reg     [   PAIRS_W-1:0] pairs_reg;
  reg     [   PAIRS_W-1:0] pairs_next;
  reg     [    WIDE_W-1:0] pairs2_reg;
  reg     [    WIDE_W-1:0] pairs2_next;
  reg     [    WIDE_W-1:0] pairs3_reg;
  reg     [    WIDE_W-1:0] pairs3_next;
  reg     [    WIDE_W-1:0] pairs4_reg;
  reg     [    WIDE_W-1:0] pairs4_next;
  reg     [    WIDE_W-1:0] left_reg;
  reg     [    WIDE_W-1:0] left_next;
  reg                      first_reg;
  reg                      first_next;
  reg                      end_reg;
  reg                      end_next;
  reg     [    BEAT_W-1:0] beat_reg;
  reg     [    BEAT_W-1:0] beat_next;
  reg     [   PAIRS_W-1:0] position_reg           [0:PAIRS-1];
  reg     [   PAIRS_W-1:0] position_next          [0:PAIRS-1];
  reg     [   INDEX_W-1:0] index_reg              [0:PAIRS-1];
  reg     [   INDEX_W-1:0] index_next             [0:PAIRS-1];

  // Component after the current one
  reg                      follow_valid_reg;
  reg                      follow_valid_next;
  reg     [   SLICE_W-1:0] follow_slice_reg;
  reg     [   SLICE_W-1:0] follow_slice_next;
  reg     [      MB_W-1:0] follow_mb_first_reg;
  reg     [      MB_W-1:0] follow_mb_first_next;
  reg     [      MB_W-1:0] follow_mbs_reg;
  reg     [      MB_W-1:0] follow_mbs_next;
  reg                      follow_last_slice_reg;
  reg                      follow_last_slice_next;
  reg                      follow_round_reg;
  reg                      follow_round_next;
  reg                      follow_comp_reg;
  reg                      follow_comp_next;

  // Component setup, shared by load and component change
  reg     [   SLICE_W-1:0] setup_slice;
  reg     [      MB_W-1:0] setup_mb_first;
  reg     [      MB_W-1:0] setup_mbs;
  reg                      setup_last_slice;
  reg                      setup_round;
  reg                      setup_comp;
  reg                      setup_chroma444;
  reg     [   PAIRS_W-1:0] setup_pairs;
  reg     [    WIDE_W-1:0] setup_pairs2;
  reg     [    WIDE_W-1:0] setup_pairs3;
  reg     [    WIDE_W-1:0] setup_pairs4;
  reg     [    WIDE_W-1:0] setup_beats;
  reg     [    BEAT_W-1:0] setup_base;
  reg     [           2:0] setup_count            [0:PAIRS-1];
  reg     [   PAIRS_W-1:0] setup_position         [0:PAIRS-1];
  reg     [   INDEX_W-1:0] setup_index            [0:PAIRS-1];

  // Slice widths and remaining macroblocks
  reg     [      MB_W-1:0] load_width;
  reg     [      MB_W-1:0] slice_width;
  reg     [      MB_W-1:0] next_mb_first;
  reg     [      MB_W-1:0] next_remaining;
  reg     [      MB_W-1:0] after_next_mb_first;

  // Beat step
  reg     [     INDEX_W:0] step_offset            [0:PAIRS-1];
  reg     [           2:0] step_count             [0:PAIRS-1];
  reg     [   INDEX_W-1:0] step_index             [0:PAIRS-1];
  reg     [   PAIRS_W-1:0] step_position          [0:PAIRS-1];

  wire    [           2:0] rotation_value;
  reg     [SCAN_TAG_W-1:0] tag_value;

  // Count whole multiples of the pairs per position in an offset
  function automatic [2:0] multiples;
    input [WIDE_W-1:0] offset;
    input [WIDE_W-1:0] pairs1;
    input [WIDE_W-1:0] pairs2;
    input [WIDE_W-1:0] pairs3;
    input [WIDE_W-1:0] pairs4;
    begin
      multiples = {2'b00, offset >= pairs1} + {2'b00, offset >= pairs2} +
          {2'b00, offset >= pairs3} + {2'b00, offset >= pairs4};
    end
  endfunction

  // Remove the counted multiples from an offset
  // Only the low bits are kept, because the remainder is below the pairs per position.
  function automatic [INDEX_W-1:0] remainder;
    input [INDEX_W-1:0] offset;
    input [2:0] count;
    input [INDEX_W-1:0] pairs1;
    input [INDEX_W-1:0] pairs2;
    input [INDEX_W-1:0] pairs3;
    input [INDEX_W-1:0] pairs4;
    begin
      case (count)
        3'd0: remainder = offset;
        3'd1: remainder = offset - pairs1;
        3'd2: remainder = offset - pairs2;
        3'd3: remainder = offset - pairs3;
        default: remainder = offset - pairs4;
      endcase
    end
  endfunction

  // Pick the slice geometry of the following component
  always @(*) begin
    slice_width = WIDE_ONE[MB_W-1:0] << slice_log2_reg;
    next_mb_first = mb_first_reg + slice_width;
    next_remaining = group_mbs_reg - next_mb_first;
    after_next_mb_first = next_mb_first + slice_width;

    follow_valid_next = 1'b1;
    follow_slice_next = slice_reg;
    follow_mb_first_next = mb_first_reg;
    follow_mbs_next = mbs_reg;
    follow_last_slice_next = last_slice_reg;
    follow_round_next = round_reg;
    follow_comp_next = 1'b1;

    if (comp_reg) begin
      follow_comp_next = 1'b0;
      if ((ROUNDS > 1) && !round_reg) begin
        follow_round_next = 1'b1;
      end else if (!last_slice_reg) begin
        follow_round_next = 1'b0;
        follow_slice_next = slice_reg + 1'b1;
        follow_mb_first_next = next_mb_first;
        follow_mbs_next = (next_remaining < slice_width) ? next_remaining : slice_width;
        follow_last_slice_next = (after_next_mb_first >= group_mbs_reg);
      end else begin
        follow_valid_next = 1'b0;
      end
    end
  end

  // Set up a component from a new group or from the following component
  always @(*) begin
    load_width = WIDE_ONE[MB_W-1:0] << load_slice_log2;
    if (load) begin
      setup_slice = load_first_slice;
      setup_mb_first = {MB_W{1'b0}};
      setup_mbs = (load_group_mbs < load_width) ? load_group_mbs : load_width;
      setup_last_slice = (load_width >= load_group_mbs);
      setup_round = 1'b0;
      setup_comp = 1'b0;
      setup_chroma444 = load_chroma444;
    end else begin
      setup_slice = follow_slice_reg;
      setup_mb_first = follow_mb_first_reg;
      setup_mbs = follow_mbs_reg;
      setup_last_slice = follow_last_slice_reg;
      setup_round = follow_round_reg;
      setup_comp = follow_comp_reg;
      setup_chroma444 = chroma444_reg;
    end

    // Luma and 4:2:2 chroma have two pairs per macroblock, 4:4:4 chroma four
    if (setup_comp && setup_chroma444) begin
      setup_pairs = {setup_mbs, 2'b00};
      setup_base  = {{(BEAT_W - MB_W) {1'b0}}, setup_mb_first} * WIDE_MB_BEATS;
    end else begin
      setup_pairs = {1'b0, setup_mbs, 1'b0};
      setup_base  = {{(BEAT_W - MB_W) {1'b0}}, setup_mb_first} * MB_BEATS;
    end
    setup_pairs2 = {2'b00, setup_pairs, 1'b0};
    setup_pairs3 = setup_pairs2 + {3'b000, setup_pairs};
    setup_pairs4 = {1'b0, setup_pairs, 2'b00};
    setup_beats  = {setup_pairs, 3'b000};

    for (setup_pair = 0; setup_pair < PAIRS; setup_pair = setup_pair + 1) begin
      setup_count[setup_pair] = multiples(setup_pair[WIDE_W-1:0], {3'b000, setup_pairs},
                                          setup_pairs2, setup_pairs3, setup_pairs4);
      setup_position[setup_pair] = {3'b000, setup_count[setup_pair]};
      setup_index[setup_pair] = remainder(
        setup_pair[INDEX_W-1:0],
        setup_count[setup_pair],
        setup_pairs[INDEX_W-1:0],
        setup_pairs2[INDEX_W-1:0],
        setup_pairs3[INDEX_W-1:0],
        setup_pairs4[INDEX_W-1:0]
      );
    end
  end

  // Step every pair by eight scan entries
  always @(*) begin
    for (step_pair = 0; step_pair < PAIRS; step_pair = step_pair + 1) begin
      step_offset[step_pair] = {1'b0, index_reg[step_pair]} + STEP;
      step_count[step_pair] = multiples(
        {
          {(WIDE_W - INDEX_W - 1) {1'b0}}, step_offset[step_pair]
        },
        {
          3'b000, pairs_reg
        },
        pairs2_reg,
        pairs3_reg,
        pairs4_reg
      );
      step_index[step_pair] = remainder(
        step_offset[step_pair][INDEX_W-1:0],
        step_count[step_pair],
        pairs_reg[INDEX_W-1:0],
        pairs2_reg[INDEX_W-1:0],
        pairs3_reg[INDEX_W-1:0],
        pairs4_reg[INDEX_W-1:0]
      );
      step_position[step_pair] = position_reg[step_pair] + {3'b000, step_count[step_pair]};
    end
  end

  // Load, step or change component
  always @(*) begin
    chroma444_next = chroma444_reg;
    slice_log2_next = slice_log2_reg;
    group_mbs_next = group_mbs_reg;
    frame_last_next = frame_last_reg;
    field_next = field_reg;
    valid_next = valid_reg;
    slice_next = slice_reg;
    mb_first_next = mb_first_reg;
    mbs_next = mbs_reg;
    last_slice_next = last_slice_reg;
    round_next = round_reg;
    comp_next = comp_reg;
    pairs_next = pairs_reg;
    pairs2_next = pairs2_reg;
    pairs3_next = pairs3_reg;
    pairs4_next = pairs4_reg;
    left_next = left_reg;
    first_next = first_reg;
    end_next = end_reg;
    beat_next = beat_reg;
    for (next_pair = 0; next_pair < PAIRS; next_pair = next_pair + 1) begin
      position_next[next_pair] = position_reg[next_pair];
      index_next[next_pair] = index_reg[next_pair];
    end

    if (load) begin
      chroma444_next  = load_chroma444;
      slice_log2_next = load_slice_log2;
      group_mbs_next  = load_group_mbs;
      frame_last_next = load_frame_last;
      field_next      = load_field;
    end

    if (load || (advance && valid_reg && end_reg && follow_valid_reg)) begin
      valid_next = 1'b1;
      slice_next = setup_slice;
      mb_first_next = setup_mb_first;
      mbs_next = setup_mbs;
      last_slice_next = setup_last_slice;
      round_next = setup_round;
      comp_next = setup_comp;
      pairs_next = setup_pairs;
      pairs2_next = setup_pairs2;
      pairs3_next = setup_pairs3;
      pairs4_next = setup_pairs4;
      left_next = setup_beats - WIDE_ONE;
      first_next = 1'b1;
      end_next = 1'b0;
      beat_next = setup_base;
      for (next_pair = 0; next_pair < PAIRS; next_pair = next_pair + 1) begin
        position_next[next_pair] = setup_position[next_pair];
        index_next[next_pair] = setup_index[next_pair];
      end
    end else if (advance && valid_reg && end_reg) begin
      valid_next = 1'b0;
    end else if (advance && valid_reg) begin
      left_next  = left_reg - WIDE_ONE;
      first_next = 1'b0;
      end_next   = (left_reg == WIDE_ONE);
      beat_next  = beat_reg + 1'b1;
      for (next_pair = 0; next_pair < PAIRS; next_pair = next_pair + 1) begin
        position_next[next_pair] = step_position[next_pair];
        index_next[next_pair] = step_index[next_pair];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      chroma444_reg <= 1'b0;
      slice_log2_reg <= 2'd0;
      group_mbs_reg <= {MB_W{1'b0}};
      frame_last_reg <= 1'b0;
      field_reg <= 1'b0;
      valid_reg <= 1'b0;
      slice_reg <= {SLICE_W{1'b0}};
      mb_first_reg <= {MB_W{1'b0}};
      mbs_reg <= {MB_W{1'b0}};
      last_slice_reg <= 1'b0;
      round_reg <= 1'b0;
      comp_reg <= 1'b0;
      pairs_reg <= {PAIRS_W{1'b0}};
      pairs2_reg <= {WIDE_W{1'b0}};
      pairs3_reg <= {WIDE_W{1'b0}};
      pairs4_reg <= {WIDE_W{1'b0}};
      left_reg <= {WIDE_W{1'b0}};
      first_reg <= 1'b0;
      end_reg <= 1'b0;
      beat_reg <= {BEAT_W{1'b0}};
      follow_valid_reg <= 1'b0;
      follow_slice_reg <= {SLICE_W{1'b0}};
      follow_mb_first_reg <= {MB_W{1'b0}};
      follow_mbs_reg <= {MB_W{1'b0}};
      follow_last_slice_reg <= 1'b0;
      follow_round_reg <= 1'b0;
      follow_comp_reg <= 1'b0;
      for (reg_pair = 0; reg_pair < PAIRS; reg_pair = reg_pair + 1) begin
        position_reg[reg_pair] <= {PAIRS_W{1'b0}};
        index_reg[reg_pair] <= {INDEX_W{1'b0}};
      end
    end else begin
      chroma444_reg <= chroma444_next;
      slice_log2_reg <= slice_log2_next;
      group_mbs_reg <= group_mbs_next;
      frame_last_reg <= frame_last_next;
      field_reg <= field_next;
      valid_reg <= valid_next;
      slice_reg <= slice_next;
      mb_first_reg <= mb_first_next;
      mbs_reg <= mbs_next;
      last_slice_reg <= last_slice_next;
      round_reg <= round_next;
      comp_reg <= comp_next;
      pairs_reg <= pairs_next;
      pairs2_reg <= pairs2_next;
      pairs3_reg <= pairs3_next;
      pairs4_reg <= pairs4_next;
      left_reg <= left_next;
      first_reg <= first_next;
      end_reg <= end_next;
      beat_reg <= beat_next;
      follow_valid_reg <= follow_valid_next;
      follow_slice_reg <= follow_slice_next;
      follow_mb_first_reg <= follow_mb_first_next;
      follow_mbs_reg <= follow_mbs_next;
      follow_last_slice_reg <= follow_last_slice_next;
      follow_round_reg <= follow_round_next;
      follow_comp_reg <= follow_comp_next;
      for (reg_pair = 0; reg_pair < PAIRS; reg_pair = reg_pair + 1) begin
        position_reg[reg_pair] <= position_next[reg_pair];
        index_reg[reg_pair] <= index_next[reg_pair];
      end
    end
  end

  // Rotate the banks by the position of the first pair
  rsl_scan_rot u_rot (
      .field    (field_reg),
      .position (position_reg[0]),
      .pairs_low(pairs_reg[2:0]),
      .rotation (rotation_value)
  );

  // Assemble the beat tag
  // The tag carries scan positions, which the reader turns into raster indices at its port.
  always @(*) begin
    tag_value = {SCAN_TAG_W{1'b0}};
    for (tag_pair = 0; tag_pair < PAIRS; tag_pair = tag_pair + 1) begin
      tag_value[SCAN_RASTER_LSB+tag_pair*SCAN_RASTER_W+:SCAN_RASTER_W] = position_reg[tag_pair];
    end
    tag_value[SCAN_SLICE_LSB+:SLICE_W] = slice_reg;
    tag_value[SCAN_COMP] = comp_reg;
    tag_value[SCAN_SLICE_FIRST] = first_reg && !comp_reg;
    tag_value[SCAN_SLICE_LAST] = end_reg && comp_reg;
    tag_value[SCAN_COMP_FIRST] = first_reg;
    tag_value[SCAN_COMP_LAST] = end_reg;
    tag_value[SCAN_FRAME_LAST] = frame_last_reg && last_slice_reg;
    tag_value[SCAN_ROUND] = round_reg;
    tag_value[SCAN_MBS_LSB+:SCAN_MBS_W] = mbs_reg;
    tag_value[SCAN_FIELD] = field_reg;
  end

  assign valid = valid_reg;
  assign last = end_reg && !follow_valid_reg;
  assign beat = beat_reg;
  assign comp = comp_reg;
  assign chroma444 = chroma444_reg;
  assign rotation = rotation_value;
  assign tag = tag_value;

endmodule
