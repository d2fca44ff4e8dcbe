// Alpha run and value chains, eight lanes per clock
module rsl_alpha_chain #(
    parameter SIDE_W = 20
) (
    input wire clk,
    input wire rst,
    input wire flush,

    // Tokens from rsl_alpha_token; s_first restarts both chains
    input wire              s_valid,
    input wire [       7:0] s_token,
    input wire              s_end,
    input wire [  8*12-1:0] s_run,
    input wire [  8*12-1:0] s_value,
    input wire              s_first,
    input wire [SIDE_W-1:0] s_side,

    // Tokens again with the run and value states in force before each lane
    output wire              m_valid,
    output wire [       7:0] m_token,
    output wire              m_end,
    output wire [  8*12-1:0] m_run,
    output wire [  8*12-1:0] m_value,
    output wire [   8*3-1:0] m_run_state,
    output wire [   8*3-1:0] m_value_state,
    output wire [SIDE_W-1:0] m_side
);

  // Latency 2 cycles

  `include "rsl_defs.vh"

  localparam LANE_N = ALPHA_SAMPLES;
  localparam BLOCK_N = 4;
  localparam MAP_W = 8 * STATE_W;
  localparam MAPS_W = LANE_N * MAP_W;
  localparam RUN_W = ALPHA_RUN_ESC_BITS;
  localparam VALUE_W = ALPHA_VALUE_ESC_BITS;
  localparam BITLEN_W = 4;
  localparam [BITLEN_W-1:0] BITLEN_CAP = 4'd8;

  reg                      valid1_reg;
  reg [        MAPS_W-1:0] run_block_reg;
  reg [        MAPS_W-1:0] value_block_reg;
  reg [        LANE_N-1:0] token1_reg;
  reg                      end1_reg;
  reg [  LANE_N*RUN_W-1:0] run1_reg;
  reg [LANE_N*VALUE_W-1:0] value1_reg;
  reg                      first1_reg;
  reg [        SIDE_W-1:0] side1_reg;

  reg                      valid2_reg;
  reg [        LANE_N-1:0] token2_reg;
  reg                      end2_reg;
  reg [  LANE_N*RUN_W-1:0] run2_reg;
  reg [LANE_N*VALUE_W-1:0] value2_reg;
  reg [LANE_N*STATE_W-1:0] run_state2_reg;
  reg [LANE_N*STATE_W-1:0] value_state2_reg;
  reg [        SIDE_W-1:0] side2_reg;

  reg [       STATE_W-1:0] run_state_reg;
  reg [       STATE_W-1:0] value_state_reg;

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
    input [RUN_W-1:0] value;
    integer bit_index;
    begin
      capped_bitlen = {BITLEN_W{1'b0}};
      for (bit_index = 0; bit_index < 7; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          capped_bitlen = bit_index[BITLEN_W-1:0] + 1'b1;
        end
      end
      if (|value[RUN_W-1:7]) begin
        capped_bitlen = BITLEN_CAP;
      end
    end
  endfunction

  // Sklansky prefix inside each block of four lanes
  function automatic [MAPS_W-1:0] block_prefix;
    input [MAPS_W-1:0] maps;
    integer step;
    integer position;
    integer source;
    begin
      block_prefix = maps;
      for (step = 0; step < 2; step = step + 1) begin
        for (position = 0; position < LANE_N; position = position + 1) begin
          if (position[step]) begin
            source = ((position >> step) << step) - 1;
            block_prefix[MAP_W*position+:MAP_W] =
                compose(block_prefix[MAP_W*source+:MAP_W], block_prefix[MAP_W*position+:MAP_W]);
          end
        end
      end
    end
  endfunction

  // Build each lane's maps and resolve blocks of four
  reg [MAPS_W-1:0] run_lane_map;
  reg [MAPS_W-1:0] value_lane_map;
  reg [MAP_W-1:0] identity;
  reg moves_run;
  always @(*) begin : lane_maps
    integer lane;
    integer state;
    identity = {MAP_W{1'b0}};
    for (state = 0; state < 8; state = state + 1) begin
      identity[STATE_W*state+:STATE_W] = state[STATE_W-1:0];
    end
    run_lane_map = {MAPS_W{1'b0}};
    value_lane_map = {MAPS_W{1'b0}};
    moves_run = 1'b0;
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      moves_run = s_token[lane] || (lane == LANE_N - 1 && s_end);
      run_lane_map[MAP_W*lane+:MAP_W] = moves_run ?
          value_map(capped_bitlen(s_run[RUN_W*lane+:RUN_W])) : identity;
      value_lane_map[MAP_W*lane+:MAP_W] = s_token[lane] ?
          value_map(capped_bitlen(s_value[VALUE_W*lane+:VALUE_W])) : identity;
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
    end else begin
      valid1_reg <= s_valid;
      valid2_reg <= valid1_reg;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      run_block_reg   <= block_prefix(run_lane_map);
      value_block_reg <= block_prefix(value_lane_map);
      token1_reg      <= s_token;
      end1_reg        <= s_end;
      run1_reg        <= s_run;
      value1_reg      <= s_value;
      first1_reg      <= s_first;
      side1_reg       <= s_side;
    end
  end

  // Apply the start states, looping only through the start of the next half line
  reg [STATE_W-1:0] run_start;
  reg [STATE_W-1:0] value_start;
  reg [STATE_W-1:0] run_middle;
  reg [STATE_W-1:0] value_middle;
  reg [LANE_N*STATE_W-1:0] run_state_next;
  reg [LANE_N*STATE_W-1:0] value_state_next;
  always @(*) begin : start_states
    integer lane;
    run_start = first1_reg ? ALPHA_RUN_STATE_INIT : run_state_reg;
    value_start = first1_reg ? ALPHA_VALUE_STATE_INIT : value_state_reg;
    run_middle = apply(run_block_reg[MAP_W*(BLOCK_N-1)+:MAP_W], run_start);
    value_middle = apply(value_block_reg[MAP_W*(BLOCK_N-1)+:MAP_W], value_start);
    run_state_next = {LANE_N * STATE_W{1'b0}};
    value_state_next = {LANE_N * STATE_W{1'b0}};
    run_state_next[0+:STATE_W] = run_start;
    value_state_next[0+:STATE_W] = value_start;
    run_state_next[STATE_W*BLOCK_N+:STATE_W] = run_middle;
    value_state_next[STATE_W*BLOCK_N+:STATE_W] = value_middle;
    for (lane = 1; lane < BLOCK_N; lane = lane + 1) begin
      run_state_next[STATE_W*lane+:STATE_W] =
          apply(run_block_reg[MAP_W*(lane-1)+:MAP_W], run_start);
      value_state_next[STATE_W*lane+:STATE_W] =
          apply(value_block_reg[MAP_W*(lane-1)+:MAP_W], value_start);
      run_state_next[STATE_W*(lane+BLOCK_N)+:STATE_W] =
          apply(run_block_reg[MAP_W*(lane+BLOCK_N-1)+:MAP_W], run_middle);
      value_state_next[STATE_W*(lane+BLOCK_N)+:STATE_W] =
          apply(value_block_reg[MAP_W*(lane+BLOCK_N-1)+:MAP_W], value_middle);
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      run_state_reg   <= ALPHA_RUN_STATE_INIT;
      value_state_reg <= ALPHA_VALUE_STATE_INIT;
    end else if (valid1_reg) begin
      run_state_reg   <= apply(run_block_reg[MAP_W*(LANE_N-1)+:MAP_W], run_middle);
      value_state_reg <= apply(value_block_reg[MAP_W*(LANE_N-1)+:MAP_W], value_middle);
    end
  end

  always @(posedge clk) begin
    if (valid1_reg) begin
      token2_reg       <= token1_reg;
      end2_reg         <= end1_reg;
      run2_reg         <= run1_reg;
      value2_reg       <= value1_reg;
      run_state2_reg   <= run_state_next;
      value_state2_reg <= value_state_next;
      side2_reg        <= side1_reg;
    end
  end

  assign m_valid       = valid2_reg;
  assign m_token       = token2_reg;
  assign m_end         = end2_reg;
  assign m_run         = run2_reg;
  assign m_value       = value2_reg;
  assign m_run_state   = run_state2_reg;
  assign m_value_state = value_state2_reg;
  assign m_side        = side2_reg;

endmodule
