// Adaptation chain checker

module rsl_chain_chk (
    input logic       clk,
    input logic       rst,
    input logic       flush,
    input logic       ce,
    input logic [2:0] valid_reg,
    input logic [2:0] first_reg,
    input logic [2:0] dc_state_reg,
    input logic [2:0] run_state_reg,
    input logic [2:0] level_state_reg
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

endmodule

bind rsl_chain rsl_chain_chk u_rsl_chain_chk (
    .clk            (clk),
    .rst            (rst),
    .flush          (flush),
    .ce             (ce),
    .valid_reg      (valid_reg),
    .first_reg      (first_reg),
    .dc_state_reg   (dc_state_reg),
    .run_state_reg  (run_state_reg),
    .level_state_reg(level_state_reg)
);
