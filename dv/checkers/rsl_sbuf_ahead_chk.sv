// Read-ahead FIFO checker

module rsl_sbuf_ahead_chk #(
    parameter int WIDTH = 256,
    parameter int ROWS = 64,
    parameter int QUEUE = 4,
    parameter int LEVEL_W = 8
) (
    input logic               clk,
    input logic               rst,
    input logic               s_valid,
    input logic [  WIDTH-1:0] s_data,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [LEVEL_W-1:0] level,
    input logic [        1:0] bank_ce,
    input logic               read_issue,
    input logic               ram_push
);

  logic [WIDTH-1:0] expected[$];

  // No push beyond the RAM space
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) s_valid |-> int'(level) < 2 * ROWS);

  // Output held until taken
  a_m_hold :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  // A read never meets a write in the same RAM
  a_one_access :
  assert property (@(posedge clk) disable iff (rst) read_issue && ram_push |-> bank_ce == 2'b11);

  // Entries leave in order, none lost or repeated
  always @(posedge clk) begin
    if (rst) begin
      expected.delete();
    end else begin
      if (m_valid && m_ready) begin
        a_order : assert (expected.size() != 0 && expected[0] == m_data);
        if (expected.size() != 0) begin
          void'(expected.pop_front());
        end
      end
      if (s_valid) begin
        expected.push_back(s_data);
      end
    end
  end

  // Level counts every stored entry
  a_level_count :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> int'(level) == int'($past(
      level
  )) + int'($past(
      s_valid
  )) - int'($past(
      m_valid && m_ready
  )));

endmodule

bind rsl_sbuf_ahead rsl_sbuf_ahead_chk #(
    .WIDTH  (WIDTH),
    .ROWS   (ROWS),
    .QUEUE  (QUEUE),
    .LEVEL_W($clog2(2 * ROWS + QUEUE + 1))
) u_rsl_sbuf_ahead_chk (
    .clk       (clk),
    .rst       (rst),
    .s_valid   (s_valid),
    .s_data    (s_data),
    .m_valid   (m_valid),
    .m_ready   (m_ready),
    .m_data    (m_data),
    .level     (level),
    .bank_ce   (bank_ce),
    .read_issue(read_issue),
    .ram_push  (ram_push)
);
