// Adaptation chains, 16 or 24 tokens per clock
module rsl_chain #(
    parameter NUM_LANES = 2
) (
    input wire clk,
    input wire rst,
    input wire flush,
    input wire ce,

    // Tokens from rsl_tokenize
    input wire                      s_valid,
    input wire [8*NUM_LANES*29-1:0] s_token,
    input wire                      s_first,
    input wire                      s_last,

    // Tokens again, with the DC, run and level states in force before lane l at [9*l +: 9]
    output wire                      m_valid,
    output wire [8*NUM_LANES*29-1:0] m_token,
    output wire [ 8*NUM_LANES*9-1:0] m_state,
    output wire                      m_first,
    output wire                      m_last
);

  // Latency 3 cycles of ce

  `include "rsl_defs.vh"
  `include "rsl_lanes.vh"
  `include "rsl_token.vh"

  localparam LANE_N = CORE_LANES;
  localparam PREFIX_LEVELS = $clog2(LANE_N);
  localparam CHAIN_N = 3;
  localparam CHAIN_DC = 0;
  localparam CHAIN_RUN = 1;
  localparam CHAIN_LEVEL = 2;
  localparam MAP_W = 8 * STATE_W;
  localparam CHAIN_MAPS_W = LANE_N * MAP_W;
  localparam VALUE_W = 16;
  localparam BITLEN_W = 4;
  localparam [BITLEN_W-1:0] BITLEN_CAP = 4'd8;

  reg [                     2:0] valid_reg;
  reg [CHAIN_N*CHAIN_MAPS_W-1:0] block_map_reg;
  reg [CHAIN_N*CHAIN_MAPS_W-1:0] prefix_map_reg;
  reg [             STATE_W-1:0] dc_state_reg;
  reg [             STATE_W-1:0] run_state_reg;
  reg [             STATE_W-1:0] level_state_reg;
  reg [      LANE_N*TOKEN_W-1:0] token1_reg;
  reg [      LANE_N*TOKEN_W-1:0] token2_reg;
  reg [      LANE_N*TOKEN_W-1:0] token3_reg;
  reg [     LANE_N*STATES_W-1:0] state_reg;
  reg [                     2:0] first_reg;
  reg [                     2:0] last_reg;

  // Map of one coded value: S to (S + b) >> 1
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [MAP_W-1:0] value_map;
    input [BITLEN_W-1:0] bits;
    reg [STATE_W:0] shifted;
    integer entry;
    begin
      value_map = {MAP_W{1'b0}};
      for (entry = 0; entry < 8; entry = entry + 1) begin
        shifted = entry[STATE_W:0] + bits;
        value_map[STATE_W*entry+:STATE_W] = shifted[STATE_W:1];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Map of two steps, the earlier one applied first
  function automatic [MAP_W-1:0] compose;
    input [MAP_W-1:0] earlier;
    input [MAP_W-1:0] later;
    reg [STATE_W-1:0] middle;
    integer entry;
    begin
      compose = {MAP_W{1'b0}};
      for (entry = 0; entry < 8; entry = entry + 1) begin
        middle = earlier[STATE_W*entry+:STATE_W];
        compose[STATE_W*entry+:STATE_W] = later[STATE_W*middle+:STATE_W];
      end
    end
  endfunction

  function automatic [STATE_W-1:0] apply;
    input [MAP_W-1:0] map;
    input [STATE_W-1:0] from;
    begin
      apply = map[STATE_W*from+:STATE_W];
    end
  endfunction

  // min(bitlen(v), 8)
  function automatic [BITLEN_W-1:0] capped_bitlen;
    input [VALUE_W-1:0] value;
    integer bit_index;
    begin
      capped_bitlen = {BITLEN_W{1'b0}};
      for (bit_index = 0; bit_index < 7; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          capped_bitlen = bit_index[BITLEN_W-1:0] + 1'b1;
        end
      end
      if (|value[VALUE_W-1:7]) begin
        capped_bitlen = BITLEN_CAP;
      end
    end
  endfunction

  // Sklansky prefix levels from first_level to last_level
  function automatic [CHAIN_MAPS_W-1:0] prefix_levels;
    input [CHAIN_MAPS_W-1:0] maps;
    input integer first_level;
    input integer last_level;
    integer step;
    integer position;
    integer source;
    begin
      prefix_levels = maps;
      for (step = first_level; step <= last_level; step = step + 1) begin
        for (position = 0; position < LANE_N; position = position + 1) begin
          if (position[step]) begin
            source = ((position >> step) << step) - 1;
            prefix_levels[MAP_W*position+:MAP_W] =
                compose(prefix_levels[MAP_W*source+:MAP_W], prefix_levels[MAP_W*position+:MAP_W]);
          end
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst || flush) begin
      valid_reg <= 3'b000;
    end else if (ce) begin
      valid_reg <= {valid_reg[1:0], s_valid};
    end
  end

  // Build each lane's maps and resolve blocks of four
  reg [CHAIN_N*CHAIN_MAPS_W-1:0] lane_map;
  reg [CHAIN_N*CHAIN_MAPS_W-1:0] block_map_next;
  // The sign does not move any chain
  /* verilator lint_off UNUSEDSIGNAL */
  reg [TOKEN_W-1:0] token;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [TOKEN_KIND_W-1:0] kind;
  reg [MAP_W-1:0] identity;
  always @(*) begin : block_maps
    integer lane;
    integer chain;
    integer state;
    identity = {MAP_W{1'b0}};
    for (state = 0; state < 8; state = state + 1) begin
      identity[STATE_W*state+:STATE_W] = state[STATE_W-1:0];
    end
    lane_map = {CHAIN_N * CHAIN_MAPS_W{1'b0}};
    token = {TOKEN_W{1'b0}};
    kind = KIND_NONE;
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      token = s_token[TOKEN_W*lane+:TOKEN_W];
      kind = token[TOKEN_KIND_LSB+:TOKEN_KIND_W];
      lane_map[CHAIN_MAPS_W*CHAIN_DC+MAP_W*lane+:MAP_W] = (kind == KIND_DC) ?
          value_map(capped_bitlen(token[TOKEN_DC_LSB+:TOKEN_DC_W])) : identity;
      lane_map[CHAIN_MAPS_W*CHAIN_RUN+MAP_W*lane+:MAP_W] = (kind == KIND_AC || kind == KIND_END) ?
          value_map(capped_bitlen({4'd0, token[TOKEN_RUN_LSB+:TOKEN_RUN_W]})) : identity;
      lane_map[CHAIN_MAPS_W*CHAIN_LEVEL+MAP_W*lane+:MAP_W] = (kind == KIND_AC) ?
          value_map(capped_bitlen({2'd0, token[TOKEN_LEVEL_LSB+:TOKEN_LEVEL_W]})) : identity;
    end
    for (chain = 0; chain < CHAIN_N; chain = chain + 1) begin
      block_map_next[CHAIN_MAPS_W*chain+:CHAIN_MAPS_W] =
          prefix_levels(lane_map[CHAIN_MAPS_W*chain+:CHAIN_MAPS_W], 0, 1);
    end
  end

  // Load the maps and tokens on every advance because valid_reg marks the beats, so
  // the valid drives no wide enable
  always @(posedge clk) begin
    if (ce) begin
      block_map_reg <= block_map_next;
      token1_reg    <= s_token;
    end
  end

  always @(posedge clk) begin
    if (ce && s_valid) begin
      first_reg[0] <= s_first;
      last_reg[0]  <= s_last;
    end
  end

  // Resolve the whole beat. The fifth level of a 24-lane beat shares this stage, as
  // each level is one 8:1 select of 3 bits.
  reg [CHAIN_N*CHAIN_MAPS_W-1:0] prefix_map_next;
  always @(*) begin : beat_maps
    integer chain;
    for (chain = 0; chain < CHAIN_N; chain = chain + 1) begin
      prefix_map_next[CHAIN_MAPS_W*chain+:CHAIN_MAPS_W] =
          prefix_levels(block_map_reg[CHAIN_MAPS_W*chain+:CHAIN_MAPS_W], 2, PREFIX_LEVELS - 1);
    end
  end

  always @(posedge clk) begin
    if (ce) begin
      prefix_map_reg <= prefix_map_next;
      token2_reg     <= token1_reg;
    end
  end

  always @(posedge clk) begin
    if (ce && valid_reg[0]) begin
      first_reg[1] <= first_reg[0];
      last_reg[1]  <= last_reg[0];
    end
  end

  // Apply the beat's start states; the start of the next beat is the only loop
  reg [LANE_N*STATES_W-1:0] state_next;
  reg [STATE_W-1:0] dc_state_next;
  reg [STATE_W-1:0] run_state_next;
  reg [STATE_W-1:0] level_state_next;
  reg [MAP_W-1:0] dc_map;
  reg [MAP_W-1:0] run_map;
  reg [MAP_W-1:0] level_map;
  always @(*) begin : start_states
    integer lane;
    state_next = {LANE_N * STATES_W{1'b0}};
    dc_map = {MAP_W{1'b0}};
    run_map = {MAP_W{1'b0}};
    level_map = {MAP_W{1'b0}};
    state_next[STATE_DC_LSB+:STATE_W] = dc_state_reg;
    state_next[STATE_RUN_LSB+:STATE_W] = run_state_reg;
    state_next[STATE_LEVEL_LSB+:STATE_W] = level_state_reg;
    for (lane = 1; lane < LANE_N; lane = lane + 1) begin
      dc_map = prefix_map_reg[CHAIN_MAPS_W*CHAIN_DC+MAP_W*(lane-1)+:MAP_W];
      run_map = prefix_map_reg[CHAIN_MAPS_W*CHAIN_RUN+MAP_W*(lane-1)+:MAP_W];
      level_map = prefix_map_reg[CHAIN_MAPS_W*CHAIN_LEVEL+MAP_W*(lane-1)+:MAP_W];
      state_next[STATES_W*lane+STATE_DC_LSB+:STATE_W] = apply(dc_map, dc_state_reg);
      state_next[STATES_W*lane+STATE_RUN_LSB+:STATE_W] = apply(run_map, run_state_reg);
      state_next[STATES_W*lane+STATE_LEVEL_LSB+:STATE_W] = apply(level_map, level_state_reg);
    end

    // Restore the start states after a component's last beat
    if (last_reg[1]) begin
      dc_state_next = DC_STATE_INIT;
      run_state_next = RUN_STATE_INIT;
      level_state_next = LEVEL_STATE_INIT;
    end else begin
      dc_state_next =
          apply(prefix_map_reg[CHAIN_MAPS_W*CHAIN_DC+MAP_W*(LANE_N-1)+:MAP_W], dc_state_reg);
      run_state_next =
          apply(prefix_map_reg[CHAIN_MAPS_W*CHAIN_RUN+MAP_W*(LANE_N-1)+:MAP_W], run_state_reg);
      level_state_next =
          apply(prefix_map_reg[CHAIN_MAPS_W*CHAIN_LEVEL+MAP_W*(LANE_N-1)+:MAP_W], level_state_reg);
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      dc_state_reg    <= DC_STATE_INIT;
      run_state_reg   <= RUN_STATE_INIT;
      level_state_reg <= LEVEL_STATE_INIT;
    end else if (ce && valid_reg[1]) begin
      dc_state_reg    <= dc_state_next;
      run_state_reg   <= run_state_next;
      level_state_reg <= level_state_next;
    end
  end

  always @(posedge clk) begin
    if (ce) begin
      state_reg  <= state_next;
      token3_reg <= token2_reg;
    end
  end

  always @(posedge clk) begin
    if (ce && valid_reg[1]) begin
      first_reg[2] <= first_reg[1];
      last_reg[2]  <= last_reg[1];
    end
  end

  assign m_valid = valid_reg[2];
  assign m_token = token3_reg;
  assign m_state = state_reg;
  assign m_first = first_reg[2];
  assign m_last  = last_reg[2];

endmodule
