// Tokenizer checker

module rsl_tokenize_chk (
    input logic        clk,
    input logic        rst,
    input logic        flush,
    input logic        ce,
    input logic        s_valid,
    input logic [15:0] s_dc,
    input logic        s_first,
    input logic        s_last,
    input logic [11:0] run_carry_reg,
    input logic [29:0] prev_level_reg
);

  logic take;

  assign take = ce && s_valid;

  // Run and DC predictors are back at zero when a component starts
  a_run_restart :
  assert property (@(posedge clk) disable iff (rst || flush) take && s_first |-> run_carry_reg == '0);
  a_dc_restart :
  assert property (@(posedge clk) disable iff (rst || flush) take && s_first |-> prev_level_reg == '0);

  // DC lanes lead the beat, and the last beat holds none
  a_dc_prefix :
  assert property (@(posedge clk) disable iff (rst || flush) take |-> (s_dc & (s_dc + 16'd1)) == '0);
  a_last_no_dc :
  assert property (@(posedge clk) disable iff (rst || flush) take && s_last |-> s_dc == '0);

endmodule

bind rsl_tokenize rsl_tokenize_chk u_rsl_tokenize_chk (
    .clk           (clk),
    .rst           (rst),
    .flush         (flush),
    .ce            (ce),
    .s_valid       (s_valid),
    .s_dc          (s_dc),
    .s_first       (s_first),
    .s_last        (s_last),
    .run_carry_reg (run_carry_reg),
    .prev_level_reg(prev_level_reg)
);
