// Adaptation chain checker

module rsl_chain_chk #(
    parameter int NUM_LANES = 2
) (
    input logic       clk,
    input logic       rst,
    input logic       flush,
    input logic       ce,
    input logic [2:0] valid_reg,
    input logic [2:0] first_reg,
    input logic [2:0] dc_state_reg,
    input logic [2:0] run_state_reg,
    input logic [2:0] level_state_reg,

    input logic                      s_valid,
    input logic [8*NUM_LANES*29-1:0] s_token,
    input logic                      s_first,
    input logic                      m_valid,
    input logic [ 8*NUM_LANES*9-1:0] m_state
);

  localparam logic [2:0] DC_INIT = 3'd3;
  localparam logic [2:0] RUN_INIT = 3'd0;
  localparam logic [2:0] LEVEL_INIT = 3'd0;

  logic start;

  // A component's first beat takes the start states
  assign start = ce && valid_reg[1] && first_reg[1];

  a_dc_restart :
  assert property (@(posedge clk) disable iff (rst || flush) start |-> dc_state_reg == DC_INIT);
  a_run_restart :
  assert property (@(posedge clk) disable iff (rst || flush) start |-> run_state_reg == RUN_INIT);
  a_level_restart :
  assert property (@(posedge clk) disable iff (rst || flush) start |-> level_state_reg == LEVEL_INIT);

  // Ripple the format's rule lane by lane as the reference
  localparam int LANES = 8 * NUM_LANES;
  localparam int TOKEN_W = 29;
  localparam logic [8:0] START = {LEVEL_INIT, RUN_INIT, DC_INIT};

  function automatic logic [2:0] step(logic [2:0] state, logic [15:0] value);
    int bits = 0;
    for (int index = 0; index < 16; index++) begin
      if (value[index]) bits = index + 1;
    end
    if (bits > 8) bits = 8;
    return 3'((int'(state) + bits) >> 1);
  endfunction

  function automatic logic [8:0] token_step(logic [8:0] states, logic [TOKEN_W-1:0] token);
    logic [2:0] dc = states[2:0];
    logic [2:0] run = states[5:3];
    logic [2:0] level = states[8:6];
    case (token[1:0])
      2'd1: dc = step(dc, token[18:3]);
      2'd2: begin
        run   = step(run, {4'd0, token[28:17]});
        level = step(level, {2'd0, token[16:3]});
      end
      2'd3: run = step(run, {4'd0, token[28:17]});
      default: ;
    endcase
    return {level, run, dc};
  endfunction

  logic [        8:0] carry;
  logic [        8:0] ripple_states;
  logic [LANES*9-1:0] ripple_beat;
  logic [LANES*9-1:0] expected       [$];
  logic [LANES*9-1:0] expected_head;
  int                 expected_count;

  always @(posedge clk) begin
    if (rst || flush) begin
      carry = START;
      expected.delete();
    end else begin
      if (ce && m_valid && expected.size() != 0) begin
        void'(expected.pop_front());
      end
      if (ce && s_valid) begin
        ripple_states = s_first ? START : carry;
        for (int lane = 0; lane < LANES; lane++) begin
          ripple_beat[9*lane+:9] = ripple_states;
          ripple_states = token_step(ripple_states, s_token[TOKEN_W*lane+:TOKEN_W]);
        end
        carry = ripple_states;
        expected.push_back(ripple_beat);
      end
    end
    expected_count = expected.size();
    expected_head  = (expected.size() != 0) ? expected[0] : '0;
  end

  // Every lane's states equal the plain ripple over the same tokens
  a_ripple :
  assert property (@(posedge clk) disable iff (rst || flush) m_valid |->
      expected_count != 0 && m_state == expected_head);

endmodule

bind rsl_chain rsl_chain_chk #(
    .NUM_LANES(NUM_LANES)
) u_rsl_chain_chk (
    .clk            (clk),
    .rst            (rst),
    .flush          (flush),
    .ce             (ce),
    .valid_reg      (valid_reg),
    .first_reg      (first_reg),
    .dc_state_reg   (dc_state_reg),
    .run_state_reg  (run_state_reg),
    .level_state_reg(level_state_reg),
    .s_valid        (s_valid),
    .s_token        (s_token),
    .s_first        (s_first),
    .m_valid        (m_valid),
    .m_state        (m_state)
);
