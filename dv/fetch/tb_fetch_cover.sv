// Fetch cover points

module rsl_cover_fetch_walk #(
    parameter int RD_DATA_W = 256
) (
    input logic       clk,
    input logic       rst,
    input logic       split_reg,
    input logic       m_req_valid,
    input logic       m_req_ready,
    input logic [3:0] m_req_beat
);

  // A tile line split at a 4 KB page on the 512-bit bus, its second burst taken. The point
  // stands in every build, so that the merged coverage counts it once.
  c_read_4k_split_512 :
  cover property (@(posedge clk) disable iff (rst)
      RD_DATA_W == 512 && m_req_valid && m_req_ready && split_reg && m_req_beat != 4'd0);

endmodule

bind rsl_fetch_walk rsl_cover_fetch_walk #(
    .RD_DATA_W(RD_DATA_W)
) u_rsl_cover_fetch_walk (
    .clk        (clk),
    .rst        (rst),
    .split_reg  (split_reg),
    .m_req_valid(m_req_valid),
    .m_req_ready(m_req_ready),
    .m_req_beat (m_req_beat)
);
