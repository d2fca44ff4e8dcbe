// FIFO and skid buffer stimulus

module tb_stream_case #(
    parameter int KIND  = 0,
    parameter int WIDTH = 16,
    parameter int DEPTH = 4,
    parameter int SEED  = 1
) (
    input  logic       clk,
    input  logic       rst,
    input  logic [1:0] phase,
    input  logic       finish,
    output int         errors,
    output int         transfers
);

  localparam int KIND_FIFO = 0;
  localparam int LEVEL_W = $clog2(DEPTH + 1);

  logic                      s_valid;
  logic                      s_ready;
  logic        [  WIDTH-1:0] s_data;
  logic                      m_valid;
  logic                      m_ready;
  logic        [  WIDTH-1:0] m_data;
  logic        [LEVEL_W-1:0] level;
  logic        [  WIDTH-1:0] expected            [$];
  logic        [  WIDTH-1:0] sequence_number;
  int unsigned               rng;
  int                        valid_percent;
  int                        ready_percent;
  int                        full_rate_cycles;
  int                        full_rate_transfers;
  logic                      rst_previous;

  if (KIND == KIND_FIFO) begin : g_fifo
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
  end else begin : g_skid
    rsl_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data (s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (m_data)
    );
    assign level = '0;
  end

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  // Pick rates for the phase
  always_comb begin
    case (phase)
      2'd0: begin
        valid_percent = 60;
        ready_percent = 60;
      end
      2'd1: begin
        valid_percent = 100;
        ready_percent = 100;
      end
      2'd2: begin
        valid_percent = 90;
        ready_percent = 20;
      end
      default: begin
        valid_percent = 20;
        ready_percent = 90;
      end
    endcase
  end

  initial begin
    rng = SEED;
    errors = 0;
    transfers = 0;
    sequence_number = '0;
    full_rate_cycles = 0;
    full_rate_transfers = 0;
    s_valid = 1'b0;
    s_data = '0;
    m_ready = 1'b0;
    rst_previous = 1'b1;
  end

  // Drive, score and check
  always @(posedge clk) begin
    rst_previous <= rst;
    if (rst) begin
      expected.delete();
      s_valid <= 1'b0;
      m_ready <= 1'b0;
    end else begin
      if (rst_previous && (!s_ready || m_valid)) begin
        $display("%m: not empty and ready in the first cycle after reset");
        errors++;
      end
      if (KIND == KIND_FIFO && int'(level) != expected.size()) begin
        $display("%m: level %0d, holding %0d", level, expected.size());
        errors++;
      end

      if (m_valid && m_ready) begin
        transfers++;
        if (expected.size() == 0) begin
          $display("%m: output with nothing stored");
          errors++;
        end else begin
          if (m_data !== expected[0]) begin
            $display("%m: got %h, expected %h", m_data, expected[0]);
            errors++;
          end
          void'(expected.pop_front());
        end
      end
      if (s_valid && s_ready) begin
        expected.push_back(s_data);
      end

      // Count full-rate cycles once the pipe has filled
      if (phase == 2'd1) begin
        full_rate_cycles++;
        if (m_valid && m_ready) begin
          full_rate_transfers++;
        end
      end

      if (!s_valid || s_ready) begin
        s_valid <= (next_random() % 100) < valid_percent;
        s_data <= sequence_number;
        sequence_number <= sequence_number + 1'b1;
      end
      m_ready <= (next_random() % 100) < ready_percent;
    end
  end

  // Check full-rate throughput at the end
  always @(posedge finish) begin
    if (full_rate_cycles == 0 || full_rate_transfers + 4 < full_rate_cycles) begin
      $display("%m: %0d transfers in %0d full-rate cycles", full_rate_transfers, full_rate_cycles);
      errors++;
    end
  end

endmodule
