// Stream buffer progress checker

module rsl_stream_chk (
    input logic clk,
    input logic rst,
    input logic s_valid,
    input logic s_ready,
    input logic m_valid,
    input logic m_ready
);

  // A producer waits only behind a word that the consumer has not taken
  a_stall_held :
  assert property (@(posedge clk) disable iff (rst) s_valid && !s_ready |-> m_valid);

  // Every word taken makes room by the next cycle
  a_room_after_pop :
  assert property (@(posedge clk) disable iff (rst) m_valid && m_ready |=> rst || s_ready);

endmodule

bind rsl_fifo rsl_stream_chk u_rsl_stream_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready)
);

bind rsl_skid rsl_stream_chk u_rsl_stream_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready)
);
