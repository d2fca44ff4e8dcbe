// FIFO formal wrapper

module rsl_fifo_formal #(
    parameter int DEPTH = 2,
    parameter int WIDTH = 4
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready,
    input logic             pick
);

  localparam int READY_WAIT = 3;
  localparam int WAIT_W = 4;

  localparam int LEVEL_W = $clog2(DEPTH + 1);

  logic               s_ready;
  logic               m_valid;
  logic [  WIDTH-1:0] m_data;
  logic [LEVEL_W-1:0] level;

  logic               push;
  logic               pop;
  logic               started_reg = 1'b0;
  logic [LEVEL_W-1:0] count_reg;
  logic               tracking_reg;
  logic [  WIDTH-1:0] tracked_data_reg;
  logic [LEVEL_W-1:0] ahead_reg;
  logic               tracked_out;
  logic               stalled_reg;
  logic [  WIDTH-1:0] stalled_data_reg;
  logic [ WAIT_W-1:0] m_wait_reg;
  logic [ WAIT_W-1:0] s_wait_reg;

  rsl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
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

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Start in reset
  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) begin
      assume (rst);
    end
    if (m_valid && 32'(m_wait_reg) >= READY_WAIT) begin
      assume (m_ready);
    end
  end

  // Count cycles that each side waits
  always_ff @(posedge clk) begin
    if (rst) begin
      m_wait_reg <= '0;
      s_wait_reg <= '0;
    end else begin
      m_wait_reg <= (m_valid && !m_ready) ? m_wait_reg + 1'b1 : '0;
      s_wait_reg <= (s_valid && !s_ready) ? s_wait_reg + 1'b1 : '0;
    end
  end

  // Count words inside
  always_ff @(posedge clk) begin
    if (rst) begin
      count_reg <= '0;
    end else begin
      count_reg <= count_reg + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // Follow one word picked at its push
  assign tracked_out = tracking_reg && pop && (ahead_reg == '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      tracking_reg     <= 1'b0;
      tracked_data_reg <= '0;
      ahead_reg        <= '0;
    end else if (tracking_reg) begin
      if (tracked_out) begin
        tracking_reg <= 1'b0;
      end else if (pop) begin
        ahead_reg <= ahead_reg - 1'b1;
      end
    end else if (push && pick) begin
      tracking_reg     <= 1'b1;
      tracked_data_reg <= s_data;
      ahead_reg        <= count_reg - LEVEL_W'(pop);
    end
  end

  // Remember a stalled output
  always_ff @(posedge clk) begin
    stalled_reg      <= !rst && m_valid && !m_ready;
    stalled_data_reg <= m_data;
  end

  // Tracked word leaves at its own position
  a_order :
  assert property (@(posedge clk) rst || !tracked_out || m_data == tracked_data_reg);
  a_tracked_inside :
  assert property (@(posedge clk) rst || !tracking_reg || ahead_reg < count_reg);

  // Level bounds and flags
  a_level :
  assert property (@(posedge clk) rst || !started_reg || level == count_reg);
  a_level_max :
  assert property (@(posedge clk) rst || !started_reg || count_reg <= LEVEL_W'(DEPTH));
  a_valid_level :
  assert property (@(posedge clk) rst || !started_reg || m_valid == (count_reg != '0));
  a_ready_room :
  assert property (@(posedge clk) rst || !started_reg || s_ready == (count_reg != LEVEL_W'(DEPTH)));

  // With the consumer ready within READY_WAIT cycles, every offer is taken within one more
  a_progress :
  assert property (@(posedge clk) rst || !started_reg || 32'(s_wait_reg) <= READY_WAIT + 1);
  a_stall_held :
  assert property (@(posedge clk) rst || !started_reg || !s_valid || s_ready || m_valid);

  // Output held while stalled
  a_m_hold :
  assert property (@(posedge clk) rst || !stalled_reg || (m_valid && m_data == stalled_data_reg));

  // Reach a full FIFO and a tracked word out
  c_full :
  cover property (@(posedge clk) !rst && started_reg && count_reg == LEVEL_W'(DEPTH));
  c_tracked_out :
  cover property (@(posedge clk) !rst && tracked_out && ahead_reg == '0 && count_reg == LEVEL_W'(DEPTH));

endmodule
