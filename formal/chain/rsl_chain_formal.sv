// Adaptation chain formal wrapper

module rsl_chain_formal #(
    parameter int NUM_LANES = 2
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      flush,
    input logic                      ce,
    input logic                      s_valid,
    input logic [8*NUM_LANES*29-1:0] s_token,
    input logic                      s_first,
    input logic                      s_last
);

  localparam int LANES = 8 * NUM_LANES;
  localparam int TOKEN_W = 29;
  localparam int STATE_W = 3;
  localparam int CHAINS = 3;
  localparam int LANE_STATES_W = CHAINS * STATE_W;
  localparam int BEAT_W = LANES * TOKEN_W;
  localparam int STATES_W = LANES * LANE_STATES_W;
  localparam int MAP_W = 8 * STATE_W;
  localparam logic [1:0] KIND_DC = 2'd1;
  localparam logic [1:0] KIND_AC = 2'd2;
  localparam logic [1:0] KIND_END = 2'd3;
  localparam logic [LANE_STATES_W-1:0] START = {3'd0, 3'd0, 3'd3};
  localparam logic [3:0] NO_STEP = 4'hf;

  logic                                                          m_valid;
  logic [       BEAT_W-1:0]                                      m_token;
  logic [     STATES_W-1:0]                                      m_state;
  logic                                                          m_first;
  logic                                                          m_last;

  logic                                                          started_reg = 1'b0;
  logic                                                          take;
  logic [              2:0]                                      valid_reg;
  logic [              2:0][BEAT_W-1:0]                          token_reg;
  logic [              2:0]                                      first_reg;
  logic [              2:0]                                      last_reg;
  logic                                                          last_in_reg;
  logic [LANE_STATES_W-1:0]                                      carry_reg;
  logic                                                          restart_reg;
  logic [       CHAINS-1:0][ LANES-1:0][       7:0][STATE_W-1:0] block_ref;
  logic [       CHAINS-1:0][ LANES-1:0][       7:0][STATE_W-1:0] prefix_ref;
  logic [LANE_STATES_W-1:0]                                      rippled_end;
  logic [     STATES_W-1:0]                                      rippled_states;
  logic [        LANES-1:0][CHAINS-1:0][ MAP_W-1:0]              beat_maps;
  logic [              1:0][ LANES-1:0][CHAINS-1:0][  MAP_W-1:0] maps_reg;
  logic [LANE_STATES_W-1:0]                                      beat_start;
  logic [     STATES_W-1:0]                                      expected_state;

  rsl_chain #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .clk    (clk),
      .rst    (rst),
      .flush  (flush),
      .ce     (ce),
      .s_valid(s_valid),
      .s_token(s_token),
      .s_first(s_first),
      .s_last (s_last),
      .m_valid(m_valid),
      .m_token(m_token),
      .m_state(m_state),
      .m_first(m_first),
      .m_last (m_last)
  );

  // Capped bit length b = min(bitlen(v), 8) of a coded value
  function automatic logic [3:0] capped_bits(input logic [15:0] value);
    capped_bits = 4'd0;
    for (int index = 0; index < 16; index++) begin
      if (value[index]) begin
        capped_bits = (index >= 8) ? 4'd8 : 4'(index + 1);
      end
    end
  endfunction

  // Give b for the DC, run and level chains of a token, NO_STEP where a chain stays
  function automatic logic [CHAINS*4-1:0] token_bits(input logic [TOKEN_W-1:0] token);
    logic [3:0] dc;
    logic [3:0] run;
    logic [3:0] level;
    dc = NO_STEP;
    run = NO_STEP;
    level = NO_STEP;
    case (token[1:0])
      KIND_DC:  dc = capped_bits(token[18:3]);
      KIND_AC: begin
        run   = capped_bits({4'd0, token[28:17]});
        level = capped_bits({2'd0, token[16:3]});
      end
      KIND_END: run = capped_bits({4'd0, token[28:17]});
      default:  ;
    endcase
    return {level, run, dc};
  endfunction

  // Move one chain from S to (S + b) >> 1
  function automatic logic [STATE_W-1:0] step(input logic [STATE_W-1:0] state,
                                              input logic [3:0] bits);
    logic [4:0] sum;
    sum = 5'(state) + 5'(bits);
    return (bits == NO_STEP) ? state : sum[STATE_W:1];
  endfunction

  // Transition maps of one token, one per chain, from the rule S' = (S + b) >> 1
  function automatic logic [CHAINS*MAP_W-1:0] token_maps(input logic [TOKEN_W-1:0] token);
    logic [CHAINS*4-1:0] bits;
    bits = token_bits(token);
    for (int chain = 0; chain < CHAINS; chain++) begin
      for (int from = 0; from < 8; from ++) begin
        token_maps[MAP_W*chain+STATE_W*from+:STATE_W] = step(STATE_W'(from), bits[4*chain+:4]);
      end
    end
  endfunction

  function automatic logic [STATE_W-1:0] apply(input logic [MAP_W-1:0] map,
                                               input logic [STATE_W-1:0] state);
    case (state)
      3'd0: return map[2:0];
      3'd1: return map[5:3];
      3'd2: return map[8:6];
      3'd3: return map[11:9];
      3'd4: return map[14:12];
      3'd5: return map[17:15];
      3'd6: return map[20:18];
      default: return map[23:21];
    endcase
  endfunction

  assign take = ce && s_valid;

  // Start in reset; a component's first beat follows the last beat of the one before
  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) begin
      assume (rst);
    end
    if (take) begin
      assume (s_first == last_in_reg);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      last_in_reg <= 1'b1;
    end else if (take) begin
      last_in_reg <= s_last;
    end
  end

  // Follow each beat through the three stages
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      valid_reg <= 3'b000;
    end else if (ce) begin
      valid_reg <= {valid_reg[1:0], s_valid};
    end
    if (take) begin
      maps_reg[0]  <= beat_maps;
      token_reg[0] <= s_token;
      first_reg[0] <= s_first;
      last_reg[0]  <= s_last;
    end
    if (ce && valid_reg[0]) begin
      maps_reg[1]  <= maps_reg[0];
      token_reg[1] <= token_reg[0];
      first_reg[1] <= first_reg[0];
      last_reg[1]  <= last_reg[0];
    end
    if (ce && valid_reg[1]) begin
      token_reg[2] <= token_reg[1];
      first_reg[2] <= first_reg[1];
      last_reg[2]  <= last_reg[1];
    end
  end

  // Build the transition maps of each lane from the rule
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      beat_maps[lane] = token_maps(s_token[TOKEN_W*lane+:TOKEN_W]);
    end
  end

  // Carry the reference state from beat to beat, restarting at a first beat
  assign beat_start = first_reg[1] ? START : carry_reg;

  always_comb begin
    logic [LANE_STATES_W-1:0] states;
    states = beat_start;
    for (int lane = 0; lane < LANES; lane++) begin
      rippled_states[LANE_STATES_W*lane+:LANE_STATES_W] = states;
      for (int chain = 0; chain < CHAINS; chain++) begin
        states[STATE_W*chain+:STATE_W] =
            apply(maps_reg[1][lane][chain], states[STATE_W*chain+:STATE_W]);
      end
    end
    rippled_end = states;
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      carry_reg   <= START;
      restart_reg <= 1'b1;
    end else if (ce && valid_reg[1]) begin
      restart_reg    <= last_reg[1];
      carry_reg      <= rippled_end;
      expected_state <= rippled_states;
    end
  end

  // Every lane holds the rippled states, tokens pass unchanged
  a_state :
  assert property (@(posedge clk) rst || !started_reg || !m_valid || m_state == expected_state);
  a_token :
  assert property (@(posedge clk) rst || !started_reg || !m_valid ||
      (m_token == token_reg[2] && m_first == first_reg[2] && m_last == last_reg[2]));
  a_valid :
  assert property (@(posedge clk) rst || !started_reg || m_valid == valid_reg[2]);

  // Reach a second beat of a component with a moved start state
  c_carried :
  cover property (@(posedge clk) started_reg && !rst && m_valid && !m_first &&
      m_state[LANE_STATES_W-1:0] != START && m_state[STATES_W-1-:LANE_STATES_W] != m_state[LANE_STATES_W-1:0]);

  // Lemmas on internal state so that induction closes
  l_valid :
  assert property (@(posedge clk) rst || !started_reg || u_dut.valid_reg == valid_reg);
  l_stage1 :
  assert property (@(posedge clk) rst || !started_reg || !valid_reg[0] ||
      (u_dut.token1_reg == token_reg[0] && u_dut.first_reg[0] == first_reg[0] &&
       u_dut.last_reg[0] == last_reg[0]));
  l_stage2 :
  assert property (@(posedge clk) rst || !started_reg || !valid_reg[1] ||
      (u_dut.token2_reg == token_reg[1] && u_dut.first_reg[1] == first_reg[1] &&
       u_dut.last_reg[1] == last_reg[1]));
  l_stage3 :
  assert property (@(posedge clk) rst || !started_reg || !valid_reg[2] ||
      (u_dut.token3_reg == token_reg[2] && u_dut.first_reg[2] == first_reg[2] &&
       u_dut.last_reg[2] == last_reg[2]));

  l_carry :
  assert property (@(posedge clk) rst || !started_reg ||
      {u_dut.level_state_reg, u_dut.run_state_reg, u_dut.dc_state_reg} ==
      (restart_reg ? START : carry_reg));
  l_first_stage2 :
  assert property (@(posedge clk) rst || !started_reg || !valid_reg[1] || first_reg[1] == restart_reg);
  l_first_stage1 :
  assert property (@(posedge clk) rst || !started_reg || !valid_reg[0] ||
      first_reg[0] == (valid_reg[1] ? last_reg[1] : restart_reg));
  l_last_in :
  assert property (@(posedge clk) rst || !started_reg ||
      last_in_reg == (valid_reg[0] ? last_reg[0] : valid_reg[1] ? last_reg[1] : restart_reg));

  // Compose lane maps in order, within blocks of four and over the beat
  always_comb begin
    for (int chain = 0; chain < CHAINS; chain++) begin
      for (int from = 0; from < 8; from ++) begin
        logic [STATE_W-1:0] block_state;
        logic [STATE_W-1:0] beat_state;
        block_state = STATE_W'(from);
        beat_state  = STATE_W'(from);
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane % 4 == 0) begin
            block_state = STATE_W'(from);
          end
          block_state = apply(maps_reg[0][lane][chain], block_state);
          beat_state = apply(maps_reg[1][lane][chain], beat_state);
          block_ref[chain][lane][from] = block_state;
          prefix_ref[chain][lane][from] = beat_state;
        end
      end
    end
  end

  genvar chain;
  generate
    for (chain = 0; chain < CHAINS; chain = chain + 1) begin : g_chain
      for (genvar map_lane = 0; map_lane < LANES; map_lane = map_lane + 1) begin : g_map_lane
        logic [MAP_W-1:0] block_map;
        logic [MAP_W-1:0] prefix_map;

        assign block_map  = u_dut.block_map_reg[LANES*MAP_W*chain+MAP_W*map_lane+:MAP_W];
        assign prefix_map = u_dut.prefix_map_reg[LANES*MAP_W*chain+MAP_W*map_lane+:MAP_W];

        l_block_map :
        assert property (@(posedge clk) rst || !started_reg || !valid_reg[0] ||
            block_map == block_ref[chain][map_lane]);
        l_prefix_map :
        assert property (@(posedge clk) rst || !started_reg || !valid_reg[1] ||
            prefix_map == prefix_ref[chain][map_lane]);
      end
    end
  endgenerate

  // Every lane map follows the rule
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      logic [CHAINS*MAP_W-1:0] rtl_maps;
      logic [CHAINS*MAP_W-1:0] rule_maps;

      assign rtl_maps = {
        u_dut.lane_map[LANES*MAP_W*2+MAP_W*lane+:MAP_W],
        u_dut.lane_map[LANES*MAP_W*1+MAP_W*lane+:MAP_W],
        u_dut.lane_map[MAP_W*lane+:MAP_W]
      };

      assign rule_maps = beat_maps[lane];

      a_lane_rule :
      assert property (@(posedge clk) rtl_maps == rule_maps);
    end
  endgenerate

endmodule
