// Tokenizer checker

module rsl_tokenize_chk #(
    parameter int NUM_LANES = 2
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      flush,
    input logic                      ce,
    input logic                      s_valid,
    input logic [   8*NUM_LANES-1:0] s_dc,
    input logic                      s_first,
    input logic                      s_last,
    input logic [               1:0] s_pad,
    input logic [              11:0] run_carry_reg,
    input logic [              29:0] prev_level_reg,
    input logic                      stage1_valid,
    input logic [               1:0] pad1,
    input logic [8*NUM_LANES*29-1:0] token_next
);

  localparam int LANES = 8 * NUM_LANES;
  localparam int TOKEN_W = 29;
  localparam int PAD_LANES = 8;
  localparam int MAX_PAD = (NUM_LANES == 3) ? 2 : 0;
  localparam logic [1:0] KIND_END = 2'd3;

  logic take;
  logic stage2;

  assign take   = ce && s_valid;
  assign stage2 = ce && stage1_valid;

  // Run and DC predictors are back at zero when a component starts
  a_run_restart :
  assert property (@(posedge clk) disable iff (rst || flush) take && s_first |-> run_carry_reg == '0);
  a_dc_restart :
  assert property (@(posedge clk) disable iff (rst || flush) take && s_first |-> prev_level_reg == '0);

  // DC lanes lead the beat, and the last beat holds none
  a_dc_prefix :
  assert property (@(posedge clk) disable iff (rst || flush) take |-> (s_dc & (s_dc + 1'b1)) == '0);
  a_last_no_dc :
  assert property (@(posedge clk) disable iff (rst || flush) take && s_last |-> s_dc == '0);

  // Padding only in a last beat, at most two groups, none on two lanes
  a_pad_range :
  assert property (@(posedge clk) disable iff (rst || flush) take |-> int'(s_pad) <= MAX_PAD);
  a_pad_last :
  assert property (@(posedge clk) disable iff (rst || flush) take && s_pad != '0 |-> s_last);

  // Find lanes with a token that padding forbids: any token in a padded lane, or an end
  // run anywhere but on the last lane that holds a coefficient
  function automatic logic misplaced(logic [LANES*TOKEN_W-1:0] tokens, logic [1:0] pad);
    int last_real;
    logic [1:0] kind;
    last_real = LANES - 1 - PAD_LANES * int'(pad);
    misplaced = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      kind = tokens[TOKEN_W*lane+:2];
      if (lane > last_real && kind != 2'd0) misplaced = 1'b1;
      if (lane != last_real && kind == KIND_END) misplaced = 1'b1;
    end
  endfunction

  a_pad_no_token :
  assert property (@(posedge clk) disable iff (rst || flush) stage2 |-> !misplaced(
      token_next, pad1
  ));

endmodule

bind rsl_tokenize rsl_tokenize_chk #(
    .NUM_LANES(NUM_LANES)
) u_rsl_tokenize_chk (
    .clk           (clk),
    .rst           (rst),
    .flush         (flush),
    .ce            (ce),
    .s_valid       (s_valid),
    .s_dc          (s_dc),
    .s_first       (s_first),
    .s_last        (s_last),
    .s_pad         (s_pad),
    .run_carry_reg (run_carry_reg),
    .prev_level_reg(prev_level_reg),
    .stage1_valid  (valid_reg[0]),
    .pad1          (pad1),
    .token_next    (token_next)
);
