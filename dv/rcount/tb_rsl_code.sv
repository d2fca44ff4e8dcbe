// Code length and bits of one lane against the reference model

module tb_rsl_code;

  `include "rsl_token.vh"

  localparam int RANDOM_TOKENS = 200000;
  localparam int LATENCY = 2;

  import "DPI-C" function int tb_code_expect(
    input  int kind,
    input  int value,
    input  int run,
    input  int level_minus1,
    input  int negative,
    input  int dc_state,
    input  int run_state,
    input  int level_state,
    output int bits
  );

  typedef struct {
    int length;
    int bits;
    int kind;
  } expect_t;

  logic                       clk;
  logic                       rst;
  logic                       ce;
  logic                       s_valid;
  logic        [ TOKEN_W-1:0] s_token;
  logic        [STATES_W-1:0] s_state;
  logic                       m_valid;
  logic        [         5:0] m_length;
  logic        [        31:0] m_bits;

  expect_t                    pending  [$];
  int                         checked;
  int                         errors;
  int                         kind_seen[4];
  int unsigned                rng;

  rsl_code u_dut (
      .clk     (clk),
      .rst     (rst),
      .flush   (1'b0),
      .ce      (ce),
      .s_valid (s_valid),
      .s_token (s_token),
      .s_state (s_state),
      .m_valid (m_valid),
      .m_length(m_length),
      .m_bits  (m_bits)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction

  // Values spread over every code length, with their largest cases
  function automatic int spread(int max_value);
    int bits_wanted;
    case (pick(
        0, 3
    ))
      0: return pick(0, 15);
      1: return max_value - pick(0, 3);
      default: begin
        bits_wanted = pick(1, $clog2(max_value + 1));
        return pick(0, (1 << bits_wanted) - 1) % (max_value + 1);
      end
    endcase
  endfunction

  // Compare each code as it leaves
  always @(posedge clk) begin
    if (!rst && ce && m_valid) begin
      expect_t want;
      want = pending.pop_front();
      if (int'(m_length) != want.length || (want.length != 0 && m_bits != want.bits[31:0])) begin
        if (errors < 10) begin
          $display("code mismatch kind %0d: length %0d bits %h, expected %0d %h", want.kind,
                   m_length, m_bits, want.length, want.bits);
        end
        errors++;
      end
      checked++;
    end
  end

  task automatic drive_token(int kind, int value, int run, int level, int negative, int dc_state,
                             int run_state, int level_state);
    expect_t want;
    logic [TOKEN_W-1:0] token;
    token = '0;
    token[TOKEN_KIND_LSB+:TOKEN_KIND_W] = kind[1:0];
    if (kind == 1) begin
      token[TOKEN_DC_LSB+:TOKEN_DC_W] = value[15:0];
    end else begin
      token[TOKEN_SIGN] = negative[0];
      token[TOKEN_LEVEL_LSB+:TOKEN_LEVEL_W] = level[13:0];
      token[TOKEN_RUN_LSB+:TOKEN_RUN_W] = run[11:0];
    end
    want.kind = kind;
    want.length = tb_code_expect(kind, value, run, level, negative, dc_state, run_state,
                                 level_state, want.bits);
    kind_seen[kind]++;
    s_valid = 1'b1;
    s_token = token;
    s_state = {level_state[2:0], run_state[2:0], dc_state[2:0]};
    do begin
      ce = (pick(0, 7) != 0);
      @(posedge clk);
      #1;
    end while (!ce);
    pending.push_back(want);
    s_valid = 1'b0;
  endtask

  initial begin
    int index;
    rng = 32'h5eed_c0de;
    checked = 0;
    errors = 0;
    rst = 1'b1;
    ce = 1'b1;
    s_valid = 1'b0;
    s_token = '0;
    s_state = '0;
    repeat (4) @(posedge clk);
    #1 rst = 1'b0;

    // Every state against short values and the escape edges
    $display("directed codes");
    for (int state = 0; state < 8; state++) begin
      for (int value = 0; value < 300; value++) begin
        drive_token(1, value, 0, 0, 0, state, 0, 0);
        drive_token(3, 0, value, 0, 0, 0, state, 0);
        drive_token(2, 0, value, value, value & 1, 0, state, 7 - state);
      end
      drive_token(1, 65532, 0, 0, 0, state, 0, 0);
      drive_token(1, 65535, 0, 0, 0, state, 0, 0);
      drive_token(3, 0, 4095, 0, 0, 0, state, 0);
      drive_token(2, 0, 4095, 16382, 1, 0, state, state);
      drive_token(2, 0, 0, 16382, 0, 0, state, state);
    end

    $display("random codes");
    for (index = 0; index < RANDOM_TOKENS; index++) begin
      drive_token(pick(0, 3), spread(65532), spread(4095), spread(16382), pick(0, 1), pick(0, 7),
                  pick(0, 7), pick(0, 7));
      if (index % 50000 == 0) $display("  %0d codes, %0d errors", index, errors);
    end

    ce = 1'b1;
    repeat (LATENCY + 2) @(posedge clk);
    if (pending.size() != 0) begin
      $display("%0d codes never left", pending.size());
      errors++;
    end
    $display("kinds: %0d none, %0d DC, %0d tokens, %0d end runs", kind_seen[0], kind_seen[1],
             kind_seen[2], kind_seen[3]);
    $display("%0d passed, %0d failed", checked - errors, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $finish;
  end

endmodule
