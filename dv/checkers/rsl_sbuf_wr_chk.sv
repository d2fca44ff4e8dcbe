// Slice buffer fill checker, two lanes

module rsl_sbuf_wr_chk (
    input logic       clk,
    input logic       rst,
    input logic       flush,
    input logic       restart,
    input logic [1:0] fill_buf
);

  // A frame start puts the fill back at buffer 0
  a_start_buffer :
  assert property (@(posedge clk) disable iff (rst || flush) restart |=> fill_buf == 2'd0);

endmodule

bind rsl_sbuf_wr rsl_sbuf_wr_chk u_rsl_sbuf_wr_chk (
    .clk     (clk),
    .rst     (rst),
    .flush   (flush),
    .restart (restart),
    .fill_buf(fill_buf_reg)
);
