// Alpha line prediction and tokens
module rsl_alpha_token (
    input wire clk,
    input wire rst,
    input wire flush,

    // Macroblock lines; s_valid only while s_room is high
    input  wire             s_valid,
    output wire             s_room,
    input  wire [16*12-1:0] s_line,
    input  wire [      3:0] s_line_index,
    input  wire             s_mb_first,
    input  wire             s_mb_last,
    input  wire             s_group_last,
    input  wire [     17:0] s_slice,
    input  wire             s_depth12,

    // Half lines of eight values: token flags, runs and values less one per lane,
    // and an end run in the last lane
    output wire            m_valid,
    output wire [     7:0] m_token,
    output wire            m_end,
    output wire [8*12-1:0] m_run,
    output wire [8*12-1:0] m_value,
    output wire            m_first,
    output wire            m_last,
    output wire            m_group_last,
    output wire [    17:0] m_slice
);

  // Latency 3 cycles from the line

  `include "rsl_defs.vh"

  localparam LINE_N = 16;
  localparam LANE_N = ALPHA_SAMPLES;
  localparam LANE_BITS = 3;
  localparam LINE_W = LINE_N * SAMPLE_W;
  localparam RUN_W = ALPHA_RUN_ESC_BITS;
  localparam VALUE_W = ALPHA_VALUE_ESC_BITS;
  localparam INDEX_W = ALPHA_TAG_LINE_W;
  localparam [INDEX_W-1:0] INDEX_LAST = 4'd15;
  localparam [SAMPLE_W-1:0] MASK12 = 12'hFFF;
  localparam [SAMPLE_W-1:0] MASK10 = 12'h3FF;
  localparam [SAMPLE_W-1:0] HALF12 = 12'd2048;
  localparam [SAMPLE_W-1:0] HALF10 = 12'd512;
  localparam [RUN_W-1:0] HALF_LANES = 12'd8;
  localparam SIGN10 = 9;
  localparam SIGN12 = 11;

  // Line stage
  reg                         line_valid_reg;
  reg                         half_reg;
  reg  [          LINE_W-1:0] line_reg;
  reg  [         INDEX_W-1:0] index_reg;
  reg                         mb_first_reg;
  reg                         mb_last_reg;
  reg                         mb_group_last_reg;
  reg  [         SLICE_W-1:0] slice_reg;
  reg                         depth12_reg;

  // Prediction state
  reg  [        SAMPLE_W-1:0] left_reg          [0:LINE_N-1];
  reg  [        SAMPLE_W-1:0] above_reg;
  reg  [           RUN_W-1:0] run_carry_reg;

  // Value stage
  reg                         a_valid_reg;
  reg  [  LANE_N*VALUE_W-1:0] a_value_reg;
  reg  [          LANE_N-1:0] a_nonzero_reg;
  reg  [          LANE_N-1:0] a_found_reg;
  reg  [LANE_N*LANE_BITS-1:0] a_local_reg;
  reg  [           RUN_W-1:0] a_carry_reg;
  reg                         a_first_reg;
  reg                         a_last_reg;
  reg                         a_group_last_reg;
  reg  [         SLICE_W-1:0] a_slice_reg;

  // Token stage
  reg                         b_valid_reg;
  reg  [          LANE_N-1:0] b_token_reg;
  reg                         b_end_reg;
  reg  [    LANE_N*RUN_W-1:0] b_run_reg;
  reg  [  LANE_N*VALUE_W-1:0] b_value_reg;
  reg                         b_first_reg;
  reg                         b_last_reg;
  reg                         b_group_last_reg;
  reg  [         SLICE_W-1:0] b_slice_reg;

  wire                        issue;
  wire                        beat_first;
  wire                        beat_last;
  wire                        beat_group_last;

  assign s_room = !line_valid_reg || half_reg;
  assign issue  = line_valid_reg;

  // Hold each line for its two halves
  always @(posedge clk) begin
    if (rst || flush) begin
      line_valid_reg <= 1'b0;
      half_reg       <= 1'b0;
    end else if (s_valid) begin
      line_valid_reg <= 1'b1;
      half_reg       <= 1'b0;
    end else if (line_valid_reg) begin
      line_valid_reg <= !half_reg;
      half_reg       <= !half_reg;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      line_reg          <= s_line;
      index_reg         <= s_line_index;
      mb_first_reg      <= s_mb_first;
      mb_last_reg       <= s_mb_last;
      mb_group_last_reg <= s_group_last;
      slice_reg         <= s_slice;
      depth12_reg       <= s_depth12;
    end
  end

  assign beat_first = mb_first_reg && (index_reg == {INDEX_W{1'b0}}) && !half_reg;
  assign beat_last = mb_last_reg && (index_reg == INDEX_LAST) && half_reg;
  assign beat_group_last = mb_group_last_reg && (index_reg == INDEX_LAST) && half_reg;

  // Predict, map and find the runs inside the half line
  reg [SAMPLE_W-1:0] mask;
  reg [SAMPLE_W-1:0] first_pred;
  reg [LINE_W-1:0] previous;
  reg [SAMPLE_W-1:0] current;
  reg [SAMPLE_W-1:0] pred;
  reg [SAMPLE_W-1:0] difference;
  reg sign;
  reg [SAMPLE_W-1:0] mapped;
  reg [LANE_N*VALUE_W-1:0] value_next;
  reg [LANE_N-1:0] nonzero_next;
  reg [LANE_N-1:0] found_next;
  reg [LANE_N*LANE_BITS-1:0] local_next;
  reg [LANE_BITS-1:0] last_nonzero;
  reg [RUN_W-1:0] carry_in;
  reg [RUN_W-1:0] run_carry_next;
  // Lane distances are formed in 32 bits and only the low bits are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] distance;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin : values
    integer lane;
    integer earlier;
    mask = depth12_reg ? MASK12 : MASK10;
    if (!mb_first_reg) begin
      first_pred = left_reg[index_reg];
    end else if (index_reg != {INDEX_W{1'b0}}) begin
      first_pred = above_reg;
    end else begin
      first_pred = depth12_reg ? HALF12 : HALF10;
    end
    previous = {line_reg[0+:LINE_W-SAMPLE_W], first_pred};

    value_next = {LANE_N * VALUE_W{1'b0}};
    nonzero_next = {LANE_N{1'b0}};
    current = {SAMPLE_W{1'b0}};
    pred = {SAMPLE_W{1'b0}};
    difference = {SAMPLE_W{1'b0}};
    sign = 1'b0;
    mapped = {SAMPLE_W{1'b0}};
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      if (half_reg) begin
        current = line_reg[SAMPLE_W*(lane+LANE_N)+:SAMPLE_W];
        pred = previous[SAMPLE_W*(lane+LANE_N)+:SAMPLE_W];
      end else begin
        current = line_reg[SAMPLE_W*lane+:SAMPLE_W];
        pred = previous[SAMPLE_W*lane+:SAMPLE_W];
      end
      difference = (current - pred) & mask;
      sign = depth12_reg ? difference[SIGN12] : difference[SIGN10];
      mapped = ({difference[SAMPLE_W-2:0], 1'b0} ^ {SAMPLE_W{sign}}) & mask;
      nonzero_next[lane] = |difference;
      value_next[VALUE_W*lane+:VALUE_W] = mapped - 1'b1;
    end

    // Zeros since the last nonzero lane before each lane
    found_next = {LANE_N{1'b0}};
    local_next = {LANE_N * LANE_BITS{1'b0}};
    distance   = 32'd0;
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      for (earlier = 0; earlier < lane; earlier = earlier + 1) begin
        if (nonzero_next[earlier]) begin
          found_next[lane] = 1'b1;
          distance = lane - 1 - earlier;
          local_next[LANE_BITS*lane+:LANE_BITS] = distance[LANE_BITS-1:0];
        end
      end
    end

    last_nonzero = {LANE_BITS{1'b0}};
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      if (nonzero_next[lane]) begin
        distance = lane;
        last_nonzero = distance[LANE_BITS-1:0];
      end
    end

    // Carry the zeros at the end of the half line to the next one
    carry_in = beat_first ? {RUN_W{1'b0}} : run_carry_reg;
    if (|nonzero_next) begin
      run_carry_next = {{(RUN_W - LANE_BITS) {1'b0}}, ~last_nonzero};
    end else begin
      run_carry_next = carry_in + HALF_LANES;
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      run_carry_reg <= {RUN_W{1'b0}};
    end else if (issue) begin
      run_carry_reg <= run_carry_next;
    end
  end

  // Keep the last column for the next macroblock and the first for the next line
  always @(posedge clk) begin
    if (issue && half_reg) begin
      left_reg[index_reg] <= line_reg[LINE_W-SAMPLE_W+:SAMPLE_W];
    end
    if (issue && !half_reg) begin
      above_reg <= line_reg[0+:SAMPLE_W];
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= line_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      a_value_reg      <= value_next;
      a_nonzero_reg    <= nonzero_next;
      a_found_reg      <= found_next;
      a_local_reg      <= local_next;
      a_carry_reg      <= carry_in;
      a_first_reg      <= beat_first;
      a_last_reg       <= beat_last;
      a_group_last_reg <= beat_group_last;
      a_slice_reg      <= slice_reg;
    end
  end

  // Add the carried run and close the slice with its end run
  reg [LANE_N*RUN_W-1:0] run_next;
  reg [RUN_W-1:0] run;
  reg end_next;
  // Lane indices are formed in 32 bits and only the low bits are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] lane_index;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin : runs
    integer lane;
    run_next = {LANE_N * RUN_W{1'b0}};
    run = {RUN_W{1'b0}};
    lane_index = 32'd0;
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      lane_index = lane;
      if (a_found_reg[lane]) begin
        run = {{(RUN_W - LANE_BITS) {1'b0}}, a_local_reg[LANE_BITS*lane+:LANE_BITS]};
      end else begin
        run = a_carry_reg + lane_index[RUN_W-1:0];
      end
      run_next[RUN_W*lane+:RUN_W] = run;
    end
    end_next = a_last_reg && !a_nonzero_reg[LANE_N-1];
    if (end_next) begin
      run_next[RUN_W*(LANE_N-1)+:RUN_W] = run + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (a_valid_reg) begin
      b_token_reg      <= a_nonzero_reg;
      b_end_reg        <= end_next;
      b_run_reg        <= run_next;
      b_value_reg      <= a_value_reg;
      b_first_reg      <= a_first_reg;
      b_last_reg       <= a_last_reg;
      b_group_last_reg <= a_group_last_reg;
      b_slice_reg      <= a_slice_reg;
    end
  end

  assign m_valid      = b_valid_reg;
  assign m_token      = b_token_reg;
  assign m_end        = b_end_reg;
  assign m_run        = b_run_reg;
  assign m_value      = b_value_reg;
  assign m_first      = b_first_reg;
  assign m_last       = b_last_reg;
  assign m_group_last = b_group_last_reg;
  assign m_slice      = b_slice_reg;

endmodule
