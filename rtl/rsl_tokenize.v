// Run-level tokenizer, 16 or 24 levels per clock
module rsl_tokenize #(
    parameter NUM_LANES = 2
) (
    input wire clk,
    input wire rst,
    input wire flush,
    input wire ce,

    // Levels in scan order; s_dc marks lanes at scan position 0
    input wire                      s_valid,
    input wire [8*NUM_LANES*15-1:0] s_level,
    input wire [   8*NUM_LANES-1:0] s_dc,
    input wire                      s_first,
    input wire                      s_last,

    // Padded 8-lane groups at the top of a last beat, always 0 on two lanes
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [1:0] s_pad,
    /* verilator lint_on UNUSEDSIGNAL */

    // Token of lane l at bits [29*l +: 29] (fields in rsl_token.vh)
    output wire                      m_valid,
    output wire [8*NUM_LANES*29-1:0] m_token,
    output wire                      m_first,
    output wire                      m_last
);

  // Latency 2 cycles of ce

  `include "rsl_defs.vh"
  `include "rsl_lanes.vh"
  `include "rsl_token.vh"

  localparam LANE_N = CORE_LANES;
  localparam LANE_BITS = $clog2(LANE_N);
  localparam VALUE_W = 16;
  localparam PAD_LANES = 2 * CORE_PAD_GROUP;
  localparam [31:0] LANE_COUNT = LANE_N;
  localparam [31:0] LAST_INDEX = LANE_N - 1;
  localparam [TOKEN_RUN_W-1:0] BEAT_LANES = LANE_COUNT[TOKEN_RUN_W-1:0];
  localparam [LANE_BITS-1:0] LAST_LANE = LAST_INDEX[LANE_BITS-1:0];

  reg [                 1:0] valid_reg;
  reg [     TOKEN_RUN_W-1:0] run_carry_reg;
  reg [       2*LEVEL_W-1:0] prev_level_reg;
  reg [          LANE_N-1:0] dc_reg;
  reg [          LANE_N-1:0] nonzero_reg;
  reg [          LANE_N-1:0] neg_reg;
  reg [  LANE_N*VALUE_W-1:0] value_reg;
  reg [          LANE_N-1:0] found_reg;
  reg [LANE_N*LANE_BITS-1:0] local_reg;
  reg [     TOKEN_RUN_W-1:0] carry_reg;
  reg                        first1_reg;
  reg                        last1_reg;
  reg [  LANE_N*TOKEN_W-1:0] token_reg;
  reg                        first2_reg;
  reg                        last2_reg;

  always @(posedge clk) begin
    if (rst || flush) begin
      valid_reg <= 2'b00;
    end else if (ce) begin
      valid_reg <= {valid_reg[0], s_valid};
    end
  end

  // Classify lanes, map DC differences, find local runs
  reg [LANE_N-1:0] dc_next;
  reg [LANE_N-1:0] nonzero_next;
  reg [LANE_N-1:0] neg_next;
  reg [LANE_N*VALUE_W-1:0] value_next;
  reg [LANE_N-1:0] found_next;
  reg [LANE_N*LANE_BITS-1:0] local_next;
  reg [TOKEN_RUN_W-1:0] run_carry_next;
  reg [2*LEVEL_W-1:0] prev_level_next;
  reg [LEVEL_W-1:0] level;
  reg [LEVEL_W-1:0] pred;
  // Lane arithmetic in 32 bits, of which only the low bits are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] distance;
  /* verilator lint_on UNUSEDSIGNAL */
  // A level in range has a 14-bit magnitude
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LEVEL_W-1:0] magnitude;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [VALUE_W-1:0] diff;
  reg [VALUE_W-1:0] dc_value;
  reg [LANE_N-1:0] restart;
  reg [LANE_N-1:0] padded;
  reg [LANE_BITS-1:0] last_restart;
  always @(*) begin : classify
    integer lane;
    integer earlier;
    dc_next = s_dc;
    nonzero_next = {LANE_N{1'b0}};
    neg_next = {LANE_N{1'b0}};
    value_next = {LANE_N * VALUE_W{1'b0}};
    restart = {LANE_N{1'b0}};
    padded = {LANE_N{1'b0}};
    level = {LEVEL_W{1'b0}};
    pred = {LEVEL_W{1'b0}};
    diff = {VALUE_W{1'b0}};
    dc_value = {VALUE_W{1'b0}};
    magnitude = {LEVEL_W{1'b0}};
    distance = 32'd0;
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      level = s_level[LEVEL_W*lane+:LEVEL_W];
      if (lane >= 2) begin
        pred = s_level[LEVEL_W*(lane-2)+:LEVEL_W];
      end else begin
        pred = prev_level_reg[LEVEL_W*lane+:LEVEL_W];
      end
      diff = {level[LEVEL_W-1], level} - {pred[LEVEL_W-1], pred};
      dc_value = {diff[VALUE_W-2:0], 1'b0} ^ {VALUE_W{diff[VALUE_W-1]}};
      magnitude = level[LEVEL_W-1] ? -level : level;
      padded[lane] = (NUM_LANES == 3) && (lane >= LANE_N - PAD_LANES * s_pad);
      nonzero_next[lane] = |level && !padded[lane];
      neg_next[lane] = level[LEVEL_W-1];
      if (s_dc[lane]) begin
        value_next[VALUE_W*lane+:VALUE_W] = dc_value;
      end else begin
        value_next[VALUE_W*lane+:VALUE_W] = {
          {(VALUE_W - TOKEN_LEVEL_W) {1'b0}}, magnitude[TOKEN_LEVEL_W-1:0] - 1'b1
        };
      end
      restart[lane] = s_dc[lane] || nonzero_next[lane];
    end

    // Zeros since the last DC or nonzero lane before each lane
    found_next = {LANE_N{1'b0}};
    local_next = {LANE_N * LANE_BITS{1'b0}};
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      for (earlier = 0; earlier < lane; earlier = earlier + 1) begin
        if (restart[earlier]) begin
          found_next[lane] = 1'b1;
          distance = lane - 1 - earlier;
          local_next[LANE_BITS*lane+:LANE_BITS] = distance[LANE_BITS-1:0];
        end
      end
    end

    last_restart = {LANE_BITS{1'b0}};
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      if (restart[lane]) begin
        distance = lane;
        last_restart = distance[LANE_BITS-1:0];
      end
    end

    // Carry the run and the DC predictors to the next beat
    run_carry_next  = {TOKEN_RUN_W{1'b0}};
    prev_level_next = {2 * LEVEL_W{1'b0}};
    if (!s_last) begin
      if (|restart) begin
        run_carry_next = {{(TOKEN_RUN_W - LANE_BITS) {1'b0}}, LAST_LANE - last_restart};
      end else begin
        run_carry_next = run_carry_reg + BEAT_LANES;
      end
      prev_level_next = s_level[LEVEL_W*(LANE_N-2)+:2*LEVEL_W];
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      run_carry_reg  <= {TOKEN_RUN_W{1'b0}};
      prev_level_reg <= {2 * LEVEL_W{1'b0}};
    end else if (ce && s_valid) begin
      run_carry_reg  <= run_carry_next;
      prev_level_reg <= prev_level_next;
    end
  end

  // Load the lane data on every advance because valid_reg marks the beats, so the
  // valid drives no wide enable
  always @(posedge clk) begin
    if (ce) begin
      dc_reg      <= dc_next;
      nonzero_reg <= nonzero_next;
      neg_reg     <= neg_next;
      value_reg   <= value_next;
      found_reg   <= found_next;
      local_reg   <= local_next;
      carry_reg   <= run_carry_reg;
    end
  end

  always @(posedge clk) begin
    if (ce && s_valid) begin
      first1_reg <= s_first;
      last1_reg  <= s_last;
    end
  end

  // Hold the padding of the beat
  wire [CORE_SCAN_PAD_W-1:0] pad1;
  generate
    if (NUM_LANES == 3) begin : g_pad
      reg [CORE_SCAN_PAD_W-1:0] pad1_reg;
      always @(posedge clk) begin
        if (ce && s_valid) begin
          pad1_reg <= s_pad;
        end
      end
      assign pad1 = pad1_reg;
    end else begin : g_no_pad
      assign pad1 = {CORE_SCAN_PAD_W{1'b0}};
    end
  endgenerate

  // Add the carried run and form the tokens. The end run sits on the last lane that
  // holds a coefficient, below any padding.
  reg [LANE_N*TOKEN_W-1:0] token_next;
  reg [TOKEN_RUN_W-1:0] run;
  reg [TOKEN_RUN_W-1:0] local_run;
  reg [TOKEN_W-1:0] token;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] lane_index;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin : form_tokens
    integer lane;
    token_next = {LANE_N * TOKEN_W{1'b0}};
    token = {TOKEN_W{1'b0}};
    run = {TOKEN_RUN_W{1'b0}};
    local_run = {TOKEN_RUN_W{1'b0}};
    lane_index = 32'd0;
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      local_run = {{(TOKEN_RUN_W - LANE_BITS) {1'b0}}, local_reg[LANE_BITS*lane+:LANE_BITS]};
      if (found_reg[lane]) begin
        run = local_run;
      end else begin
        lane_index = lane;
        run = carry_reg + lane_index[TOKEN_RUN_W-1:0];
      end
      token = {TOKEN_W{1'b0}};
      if (dc_reg[lane]) begin
        token[TOKEN_KIND_LSB+:TOKEN_KIND_W] = KIND_DC;
        token[TOKEN_DC_LSB+:TOKEN_DC_W] = value_reg[VALUE_W*lane+:VALUE_W];
      end else if (nonzero_reg[lane]) begin
        token[TOKEN_KIND_LSB+:TOKEN_KIND_W] = KIND_AC;
        token[TOKEN_SIGN] = neg_reg[lane];
        token[TOKEN_LEVEL_LSB+:TOKEN_LEVEL_W] = value_reg[VALUE_W*lane+:TOKEN_LEVEL_W];
        token[TOKEN_RUN_LSB+:TOKEN_RUN_W] = run;
      end else if (lane == LANE_N - 1 - PAD_LANES * pad1 && last1_reg) begin
        token[TOKEN_KIND_LSB+:TOKEN_KIND_W] = KIND_END;
        token[TOKEN_RUN_LSB+:TOKEN_RUN_W]   = run + 1'b1;
      end
      token_next[TOKEN_W*lane+:TOKEN_W] = token;
    end
  end

  always @(posedge clk) begin
    if (ce) begin
      token_reg <= token_next;
    end
  end

  always @(posedge clk) begin
    if (ce && valid_reg[0]) begin
      first2_reg <= first1_reg;
      last2_reg  <= last1_reg;
    end
  end

  assign m_valid = valid_reg[1];
  assign m_token = token_reg;
  assign m_first = first2_reg;
  assign m_last  = last2_reg;

endmodule
