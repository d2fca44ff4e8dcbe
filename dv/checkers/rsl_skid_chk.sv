// Skid buffer checker

module rsl_skid_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  localparam int CAPACITY = 2;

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

  // Slice holds its offer
  a_m_hold :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> rst || (m_valid && $stable(
      m_data
  )));

  // Words leave in order, none lost or repeated
  always @(posedge clk) begin
    if (rst) begin
      expected.delete();
    end else begin
      a_valid_held : assert (m_valid == (expected.size() != 0));
      a_ready_room : assert (s_ready == (expected.size() < CAPACITY));
      if (pop) begin
        a_order : assert (expected.size() != 0 && expected[0] == m_data);
        if (expected.size() != 0) begin
          void'(expected.pop_front());
        end
      end
      if (push) begin
        a_overflow : assert (expected.size() < CAPACITY);
        expected.push_back(s_data);
      end
    end
  end

endmodule

bind rsl_skid rsl_skid_chk #(
    .WIDTH(WIDTH)
) u_rsl_skid_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
