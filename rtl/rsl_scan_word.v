// Interleaved scan word generator of the three-lane build

module rsl_scan_word #(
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
    output wire                               fresh,
    output wire [                        1:0] phase,
    output wire [                        1:0] quads,
    output wire [$clog2(24*MAX_SLICE_MB)-1:0] row,
    output wire [                       23:0] selects,
    output wire [                      103:0] tag
);

  `include "rsl_defs.vh"

  localparam NUM_LANES = 3;
  `include "rsl_lanes.vh"

  localparam RAM_ADDR_W = $clog2(24 * MAX_SLICE_MB);
  localparam MB_W = 4;
  localparam integer CHROMA_ROWS = 8 * MAX_SLICE_MB;
  localparam [RAM_ADDR_W-1:0] CHROMA_BASE = CHROMA_ROWS[RAM_ADDR_W-1:0];

  // Rows of a half per macroblock in 4:4:4 chroma and in the other components
  localparam integer WIDE_MB_ROWS_VALUE = 16;
  localparam integer MB_ROWS_VALUE = 8;
  localparam [RAM_ADDR_W-1:0] WIDE_MB_ROWS = WIDE_MB_ROWS_VALUE[RAM_ADDR_W-1:0];
  localparam [RAM_ADDR_W-1:0] MB_ROWS = MB_ROWS_VALUE[RAM_ADDR_W-1:0];

  localparam PAIRS_W = 6;
  localparam INDEX_W = 5;
  localparam WIDE_W = 9;
  localparam QUADS_W = 10;
  localparam [WIDE_W-1:0] WIDE_ONE = 1;
  localparam [QUADS_W-1:0] QUADS_THREE = 3;
  localparam [INDEX_W:0] STEP = CORE_PAIRS;

  integer                       setup_pair;
  integer                       step_pair;
  integer                       next_pair;
  integer                       reg_pair;
  integer                       tag_pair;
  integer                       select_pair;

  // Group geometry
  reg                           chroma444_reg;
  reg                           chroma444_next;
  reg     [                1:0] slice_log2_reg;
  reg     [                1:0] slice_log2_next;
  reg     [           MB_W-1:0] group_mbs_reg;
  reg     [           MB_W-1:0] group_mbs_next;
  reg                           frame_last_reg;
  reg                           frame_last_next;
  reg                           field_reg;
  reg                           field_next;

  // Current component
  reg                           valid_reg;
  reg                           valid_next;
  reg     [        SLICE_W-1:0] slice_reg;
  reg     [        SLICE_W-1:0] slice_next;
  reg     [           MB_W-1:0] mb_first_reg;
  reg     [           MB_W-1:0] mb_first_next;
  reg     [           MB_W-1:0] mbs_reg;
  reg     [           MB_W-1:0] mbs_next;
  reg                           last_slice_reg;
  reg                           last_slice_next;
  reg                           round_reg;
  reg                           round_next;
  reg                           comp_reg;
  reg                           comp_next;
  reg     [        PAIRS_W-1:0] pairs_reg;
  reg     [        PAIRS_W-1:0] pairs_next;
  reg     [         WIDE_W-1:0] pairs_times_reg        [           1:6];
  reg     [         WIDE_W-1:0] pairs_times_next       [           1:6];
  reg     [        QUADS_W-1:0] left_reg;
  reg     [        QUADS_W-1:0] left_next;
  reg                           first_reg;
  reg                           first_next;
  reg                           end_reg;
  reg                           end_next;
  reg     [                1:0] phase_reg;
  reg     [                1:0] phase_next;
  reg     [                5:0] count_reg;
  reg     [                5:0] count_next;
  reg     [     RAM_ADDR_W-1:0] row_reg;
  reg     [     RAM_ADDR_W-1:0] row_next;
  reg     [        PAIRS_W-1:0] position_reg           [0:CORE_PAIRS-1];
  reg     [        PAIRS_W-1:0] position_next          [0:CORE_PAIRS-1];
  reg     [        INDEX_W-1:0] index_reg              [0:CORE_PAIRS-1];
  reg     [        INDEX_W-1:0] index_next             [0:CORE_PAIRS-1];

  // Component after the current one
  reg                           follow_valid_reg;
  reg                           follow_valid_next;
  reg     [        SLICE_W-1:0] follow_slice_reg;
  reg     [        SLICE_W-1:0] follow_slice_next;
  reg     [           MB_W-1:0] follow_mb_first_reg;
  reg     [           MB_W-1:0] follow_mb_first_next;
  reg     [           MB_W-1:0] follow_mbs_reg;
  reg     [           MB_W-1:0] follow_mbs_next;
  reg                           follow_last_slice_reg;
  reg                           follow_last_slice_next;
  reg                           follow_round_reg;
  reg                           follow_round_next;
  reg                           follow_comp_reg;
  reg                           follow_comp_next;

  // Component setup, shared by load and component change
  reg     [        SLICE_W-1:0] setup_slice;
  reg     [           MB_W-1:0] setup_mb_first;
  reg     [           MB_W-1:0] setup_mbs;
  reg                           setup_last_slice;
  reg                           setup_round;
  reg                           setup_comp;
  reg                           setup_chroma444;
  reg     [        PAIRS_W-1:0] setup_pairs;
  reg     [         WIDE_W-1:0] setup_times            [           1:6];
  reg     [     RAM_ADDR_W-1:0] setup_base;
  reg     [                2:0] setup_count            [0:CORE_PAIRS-1];

  // Slice widths and remaining macroblocks
  reg     [           MB_W-1:0] load_width;
  reg     [           MB_W-1:0] slice_width;
  reg     [           MB_W-1:0] next_mb_first;
  reg     [           MB_W-1:0] next_remaining;
  reg     [           MB_W-1:0] after_next_mb_first;

  // Word step
  reg     [          INDEX_W:0] step_offset            [0:CORE_PAIRS-1];
  reg     [                2:0] step_count             [0:CORE_PAIRS-1];

  // Fresh row and its banks
  wire    [                1:0] word_quads;
  reg     [        PAIRS_W-1:0] fresh_position;
  wire    [                2:0] rotation;
  wire    [               23:0] odd_banks;
  reg     [               23:0] select_value;
  reg     [CORE_SCAN_TAG_W-1:0] tag_value;

  // Count whole multiples of the pairs per position in an offset
  function automatic [2:0] multiples;
    input [WIDE_W-1:0] offset;
    input [WIDE_W-1:0] times1;
    input [WIDE_W-1:0] times2;
    input [WIDE_W-1:0] times3;
    input [WIDE_W-1:0] times4;
    input [WIDE_W-1:0] times5;
    input [WIDE_W-1:0] times6;
    begin
      multiples = {2'b00, offset >= times1} + {2'b00, offset >= times2} +
          {2'b00, offset >= times3} + {2'b00, offset >= times4} + {2'b00, offset >= times5} +
          {2'b00, offset >= times6};
    end
  endfunction

  // Remove the counted multiples from an offset
  // Only the low bits are kept, because the remainder is below the pairs per position.
  function automatic [INDEX_W-1:0] remainder;
    input [INDEX_W-1:0] offset;
    input [2:0] count;
    input [INDEX_W-1:0] times1;
    input [INDEX_W-1:0] times2;
    input [INDEX_W-1:0] times3;
    input [INDEX_W-1:0] times4;
    input [INDEX_W-1:0] times5;
    input [INDEX_W-1:0] times6;
    begin
      case (count)
        3'd0: remainder = offset;
        3'd1: remainder = offset - times1;
        3'd2: remainder = offset - times2;
        3'd3: remainder = offset - times3;
        3'd4: remainder = offset - times4;
        3'd5: remainder = offset - times5;
        default: remainder = offset - times6;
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
      setup_base  = CHROMA_BASE + {{(RAM_ADDR_W - MB_W) {1'b0}}, setup_mb_first} * WIDE_MB_ROWS;
    end else begin
      setup_pairs = {1'b0, setup_mbs, 1'b0};
      setup_base  = {{(RAM_ADDR_W - MB_W) {1'b0}}, setup_mb_first} * MB_ROWS;
      if (setup_comp) begin
        setup_base = CHROMA_BASE + setup_base;
      end
    end
    setup_times[1] = {3'b000, setup_pairs};
    setup_times[2] = {2'b00, setup_pairs, 1'b0};
    setup_times[3] = setup_times[2] + setup_times[1];
    setup_times[4] = {1'b0, setup_pairs, 2'b00};
    setup_times[5] = setup_times[4] + setup_times[1];
    setup_times[6] = setup_times[4] + setup_times[2];

    for (setup_pair = 0; setup_pair < CORE_PAIRS; setup_pair = setup_pair + 1) begin
      setup_count[setup_pair] = multiples(
        setup_pair[WIDE_W-1:0],
        setup_times[1],
        setup_times[2],
        setup_times[3],
        setup_times[4],
        setup_times[5],
        setup_times[6]
      );
    end
  end

  // Step every pair by a word of scan entries
  always @(*) begin
    for (step_pair = 0; step_pair < CORE_PAIRS; step_pair = step_pair + 1) begin
      step_offset[step_pair] = {1'b0, index_reg[step_pair]} + STEP;
      step_count[step_pair] = multiples(
        {
          {(WIDE_W - INDEX_W - 1) {1'b0}}, step_offset[step_pair]
        },
        pairs_times_reg[1],
        pairs_times_reg[2],
        pairs_times_reg[3],
        pairs_times_reg[4],
        pairs_times_reg[5],
        pairs_times_reg[6]
      );
    end
  end

  // Take up to three quads of the component, and read a row when the held one runs out
  assign word_quads = (left_reg < QUADS_THREE) ? left_reg[1:0] : 2'd3;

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
    left_next = left_reg;
    first_next = first_reg;
    end_next = end_reg;
    phase_next = phase_reg;
    count_next = count_reg;
    row_next = row_reg;
    for (next_pair = 1; next_pair <= 6; next_pair = next_pair + 1) begin
      pairs_times_next[next_pair] = pairs_times_reg[next_pair];
    end
    for (next_pair = 0; next_pair < CORE_PAIRS; next_pair = next_pair + 1) begin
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
      left_next = {setup_pairs, 4'b0000};
      first_next = 1'b1;
      end_next = 1'b0;
      phase_next = 2'd0;
      count_next = 6'd0;
      row_next = setup_base;
      for (next_pair = 1; next_pair <= 6; next_pair = next_pair + 1) begin
        pairs_times_next[next_pair] = setup_times[next_pair];
      end
      for (next_pair = 0; next_pair < CORE_PAIRS; next_pair = next_pair + 1) begin
        position_next[next_pair] = {3'b000, setup_count[next_pair]};
        index_next[next_pair] = remainder(
          next_pair[INDEX_W-1:0],
          setup_count[next_pair],
          setup_times[1][INDEX_W-1:0],
          setup_times[2][INDEX_W-1:0],
          setup_times[3][INDEX_W-1:0],
          setup_times[4][INDEX_W-1:0],
          setup_times[5][INDEX_W-1:0],
          setup_times[6][INDEX_W-1:0]
        );
      end
    end else if (advance && valid_reg && end_reg) begin
      valid_next = 1'b0;
    end else if (advance && valid_reg) begin
      left_next  = left_reg - QUADS_THREE;
      first_next = 1'b0;
      end_next   = (left_reg <= 2 * QUADS_THREE);
      phase_next = phase_reg + 2'd1;
      row_next   = fresh ? row_reg + 1'b1 : row_reg;
      count_next = fresh ? count_reg + 6'd1 : count_reg;
      for (next_pair = 0; next_pair < CORE_PAIRS; next_pair = next_pair + 1) begin
        position_next[next_pair] = position_reg[next_pair] + {3'b000, step_count[next_pair]};
        index_next[next_pair] = remainder(
          step_offset[next_pair][INDEX_W-1:0],
          step_count[next_pair],
          pairs_times_reg[1][INDEX_W-1:0],
          pairs_times_reg[2][INDEX_W-1:0],
          pairs_times_reg[3][INDEX_W-1:0],
          pairs_times_reg[4][INDEX_W-1:0],
          pairs_times_reg[5][INDEX_W-1:0],
          pairs_times_reg[6][INDEX_W-1:0]
        );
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
      left_reg <= {QUADS_W{1'b0}};
      first_reg <= 1'b0;
      end_reg <= 1'b0;
      phase_reg <= 2'd0;
      count_reg <= 6'd0;
      row_reg <= {RAM_ADDR_W{1'b0}};
      follow_valid_reg <= 1'b0;
      follow_slice_reg <= {SLICE_W{1'b0}};
      follow_mb_first_reg <= {MB_W{1'b0}};
      follow_mbs_reg <= {MB_W{1'b0}};
      follow_last_slice_reg <= 1'b0;
      follow_round_reg <= 1'b0;
      follow_comp_reg <= 1'b0;
      for (reg_pair = 1; reg_pair <= 6; reg_pair = reg_pair + 1) begin
        pairs_times_reg[reg_pair] <= {WIDE_W{1'b0}};
      end
      for (reg_pair = 0; reg_pair < CORE_PAIRS; reg_pair = reg_pair + 1) begin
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
      left_reg <= left_next;
      first_reg <= first_next;
      end_reg <= end_next;
      phase_reg <= phase_next;
      count_reg <= count_next;
      row_reg <= row_next;
      follow_valid_reg <= follow_valid_next;
      follow_slice_reg <= follow_slice_next;
      follow_mb_first_reg <= follow_mb_first_next;
      follow_mbs_reg <= follow_mbs_next;
      follow_last_slice_reg <= follow_last_slice_next;
      follow_round_reg <= follow_round_next;
      follow_comp_reg <= follow_comp_next;
      for (reg_pair = 1; reg_pair <= 6; reg_pair = reg_pair + 1) begin
        pairs_times_reg[reg_pair] <= pairs_times_next[reg_pair];
      end
      for (reg_pair = 0; reg_pair < CORE_PAIRS; reg_pair = reg_pair + 1) begin
        position_reg[reg_pair] <= position_next[reg_pair];
        index_reg[reg_pair] <= index_next[reg_pair];
      end
    end
  end

  // Read a row when the word needs more quads than the last row still holds
  assign fresh = ({1'b0, word_quads} > {1'b0, phase_reg});

  // Select the banks of the fresh row from its first position
  always @(*) begin
    case (phase_reg)
      2'd1: fresh_position = position_reg[4];
      2'd2: fresh_position = position_reg[8];
      default: fresh_position = position_reg[0];
    endcase
  end

  rsl_scan_rot u_rot (
      .field    (field_reg),
      .position (fresh_position),
      .pairs_low(pairs_reg[3:1]),
      .rotation (rotation)
  );

  rsl_scan_odd_row u_odd (
      .field    (field_reg),
      .pairs_odd(pairs_reg[3:2]),
      .row      (count_reg),
      .banks    (odd_banks)
  );

  always @(*) begin
    for (select_pair = 0; select_pair < 8; select_pair = select_pair + 1) begin
      select_value[3*select_pair+:3] = pairs_reg[1] ? odd_banks[3*select_pair+:3] :
          select_pair[2:0] + rotation;
    end
  end

  // Assemble the word tag
  // The tag carries scan positions, which the reader turns into raster indices at its port.
  // Padding pairs carry position 0.
  always @(*) begin
    tag_value = {CORE_SCAN_TAG_W{1'b0}};
    for (tag_pair = 0; tag_pair < CORE_PAIRS; tag_pair = tag_pair + 1) begin
      if (tag_pair < 4 * word_quads) begin
        tag_value[6*tag_pair+:6] = position_reg[tag_pair];
      end
    end
    tag_value[CORE_SCAN_SLICE_LSB+:SLICE_W] = slice_reg;
    tag_value[CORE_SCAN_COMP] = comp_reg;
    tag_value[CORE_SCAN_SLICE_FIRST] = first_reg && !comp_reg;
    tag_value[CORE_SCAN_SLICE_LAST] = end_reg && comp_reg;
    tag_value[CORE_SCAN_COMP_FIRST] = first_reg;
    tag_value[CORE_SCAN_COMP_LAST] = end_reg;
    tag_value[CORE_SCAN_FRAME_LAST] = frame_last_reg && last_slice_reg;
    tag_value[CORE_SCAN_ROUND] = round_reg;
    tag_value[CORE_SCAN_MBS_LSB+:SCAN_MBS_W] = mbs_reg;
    tag_value[CORE_SCAN_FIELD] = field_reg;
    tag_value[CORE_SCAN_PAD_LSB+:CORE_SCAN_PAD_W] = 2'd3 - word_quads;
  end

  assign valid = valid_reg;
  assign last = end_reg && !follow_valid_reg;
  assign phase = phase_reg;
  assign quads = word_quads;
  assign row = row_reg;
  assign selects = select_value;
  assign tag = tag_value;

endmodule
