// FIFO state lemmas for induction

module rsl_fifo_lemma #(
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst,
    input logic [  $clog2(DEPTH)-1:0] wr_ptr_reg,
    input logic [  $clog2(DEPTH)-1:0] rd_ptr_reg,
    input logic [$clog2(DEPTH+1)-1:0] level_reg,
    input logic                       full_reg,
    input logic                       empty_reg
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int LEVEL_W = $clog2(DEPTH + 1);

  logic [  PTR_W:0] ptr_sum;
  logic [PTR_W-1:0] wr_ptr_expected;

  // Wrap the read pointer by the level
  assign ptr_sum = {1'b0, rd_ptr_reg} + (PTR_W + 1)'(level_reg);
  assign wr_ptr_expected = (ptr_sum >= (PTR_W + 1)'(DEPTH)) ? PTR_W'(ptr_sum - (PTR_W + 1)'(DEPTH)) :
      PTR_W'(ptr_sum);

  l_level_max :
  assert property (@(posedge clk) rst || level_reg <= LEVEL_W'(DEPTH));
  l_full :
  assert property (@(posedge clk) rst || full_reg == (level_reg == LEVEL_W'(DEPTH)));
  l_empty :
  assert property (@(posedge clk) rst || empty_reg == (level_reg == '0));
  l_pointers :
  assert property (@(posedge clk) rst ||
      ({1'b0, rd_ptr_reg} < (PTR_W + 1)'(DEPTH) && wr_ptr_reg == wr_ptr_expected));

endmodule

bind rsl_fifo rsl_fifo_lemma #(
    .DEPTH(DEPTH)
) u_rsl_fifo_lemma (
    .clk       (clk),
    .rst       (rst),
    .wr_ptr_reg(wr_ptr_reg),
    .rd_ptr_reg(rd_ptr_reg),
    .level_reg (level_reg),
    .full_reg  (full_reg),
    .empty_reg (empty_reg)
);
