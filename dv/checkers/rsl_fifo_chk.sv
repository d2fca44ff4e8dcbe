// FIFO checker

module rsl_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [          WIDTH-1:0] s_data,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] level
);

  logic             push;
  logic             pop;
  logic [WIDTH-1:0] expected[$];

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Producer holds its offer
  a_s_hold :
  assert property (@(posedge clk) disable iff (rst) s_valid && !s_ready |=> rst || (s_valid && $stable(
      s_data
  )));

  // FIFO holds its offer
  a_m_hold :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> rst || (m_valid && $stable(
      m_data
  )));

  // No overflow or underflow
  a_level_max :
  assert property (@(posedge clk) disable iff (rst) int'(level) <= DEPTH);
  a_full_not_ready :
  assert property (@(posedge clk) disable iff (rst) int'(level) == DEPTH |-> !s_ready);
  a_room_ready :
  assert property (@(posedge clk) disable iff (rst) int'(level) != DEPTH |-> s_ready);
  a_valid_level :
  assert property (@(posedge clk) disable iff (rst) m_valid == (level != 0));
  a_level_step :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> rst || (int'(level) == int'($past(
      level
  )) + int'($past(
      push
  )) - int'($past(
      pop
  ))));

  // Words leave in order, none lost or repeated
  always @(posedge clk) begin
    if (rst) begin
      expected.delete();
    end else begin
      if (pop) begin
        a_order : assert (expected.size() != 0 && expected[0] == m_data);
        if (expected.size() != 0) begin
          void'(expected.pop_front());
        end
      end
      if (push) begin
        expected.push_back(s_data);
      end
    end
  end

endmodule

bind rsl_fifo rsl_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_rsl_fifo_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);
