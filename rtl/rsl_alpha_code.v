// Alpha code values, eight lanes per clock
module rsl_alpha_code #(
    parameter SIDE_W = 20
) (
    input wire clk,
    input wire rst,
    input wire flush,

    // Tokens and chain states from rsl_alpha_chain
    input wire              s_valid,
    input wire [       7:0] s_token,
    input wire              s_end,
    input wire [  8*12-1:0] s_run,
    input wire [  8*12-1:0] s_value,
    input wire [   8*3-1:0] s_run_state,
    input wire [   8*3-1:0] s_value_state,
    input wire [SIDE_W-1:0] s_side,

    // Code of each lane: length 0 to 32, bits right-aligned, first bit sent the highest
    output wire              m_valid,
    output wire [   8*6-1:0] m_length,
    output wire [  8*32-1:0] m_bits,
    output wire [SIDE_W-1:0] m_side
);

  // Latency 2 cycles

  `include "rsl_defs.vh"

  localparam LANE_N = ALPHA_SAMPLES;
  localparam RUN_W = ALPHA_RUN_ESC_BITS;
  localparam VALUE_W = ALPHA_VALUE_ESC_BITS;
  localparam LENGTH_W = 6;
  localparam ONES_W = 5;
  localparam TAIL_LEN_W = 5;
  localparam HYBRID_VALUE_W = 12;
  localparam HYBRID_W = LENGTH_W + ONES_W + TAIL_LEN_W + HYBRID_VALUE_W;
  localparam BITS_W = 32;
  localparam [LENGTH_W-1:0] TOKEN_LIMIT = TOKEN_MAX_BITS;
  localparam [LENGTH_W-1:0] TOKEN_ESCAPE_BITS = ALPHA_RUN_ESC_ONES + ALPHA_RUN_ESC_BITS +
      ALPHA_VALUE_ESC_BITS;
  localparam [LENGTH_W-1:0] END_ESCAPE_BITS = ALPHA_RUN_ESC_ONES + ALPHA_RUN_ESC_BITS;
  localparam [ONES_W-1:0] RUN_ONES_LIMIT = ALPHA_RUN_ESC_ONES;

  genvar lane;

  reg                        valid1_reg;
  reg                        valid2_reg;
  reg  [         SIDE_W-1:0] side1_reg;
  reg  [         SIDE_W-1:0] side2_reg;
  wire [LANE_N*LENGTH_W-1:0] length_lanes;
  wire [  LANE_N*BITS_W-1:0] bits_lanes;

  // H(v; k, R) as length, leading ones, tail length and tail. The code is the
  // leading ones, a zero and the low tail-length bits of the tail.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [HYBRID_W-1:0] hybrid;
    input [HYBRID_VALUE_W-1:0] value;
    input [STATE_W-1:0] param;
    input integer rice_limit;
    reg [HYBRID_VALUE_W-1:0] quotient;
    reg [HYBRID_VALUE_W-1:0] excess;
    reg [HYBRID_VALUE_W-1:0] limit;
    reg [HYBRID_VALUE_W-1:0] limit_less_one;
    reg [ONES_W-1:0] exponent;
    integer bit_index;
    begin
      limit = rice_limit[HYBRID_VALUE_W-1:0];
      limit_less_one = limit - 1'b1;
      quotient = value >> param;
      excess = quotient - limit_less_one;
      exponent = {ONES_W{1'b0}};

      // Rice part only
      if (quotient < limit) begin
        hybrid = {
          quotient[LENGTH_W-1:0] + {3'd0, param} + 1'b1, quotient[ONES_W-1:0], {2'd0, param}, value
        };

        // Exp-Golomb of the excess behind the Rice prefix
      end else begin
        for (bit_index = 1; bit_index < HYBRID_VALUE_W; bit_index = bit_index + 1) begin
          if (excess[bit_index]) begin
            exponent = bit_index[ONES_W-1:0];
          end
        end
        hybrid = {
          limit[LENGTH_W-1:0] + {exponent[ONES_W-2:0], 1'b1} + {3'd0, param},
          limit[ONES_W-1:0] + exponent,
          exponent + {2'd0, param},
          value - (limit_less_one << param)
        };
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Mask of the low count bits
  function automatic [BITS_W-1:0] low_mask;
    input [LENGTH_W-1:0] count;
    integer bit_index;
    begin
      low_mask = {BITS_W{1'b0}};
      for (bit_index = 0; bit_index < BITS_W; bit_index = bit_index + 1) begin
        low_mask[bit_index] = (bit_index < count);
      end
    end
  endfunction

  // Bits of a hybrid code from its parts
  function automatic [BITS_W-1:0] hybrid_bits;
    input [LENGTH_W-1:0] length;
    input [ONES_W-1:0] ones;
    input [HYBRID_VALUE_W-1:0] tail;
    input [TAIL_LEN_W-1:0] tail_length;
    begin
      hybrid_bits = (low_mask(length) ^ low_mask(length - {1'b0, ones})) |
          ({{(BITS_W - HYBRID_VALUE_W) {1'b0}}, tail} & low_mask({1'b0, tail_length}));
    end
  endfunction

  always @(posedge clk) begin
    if (rst || flush) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
    end else begin
      valid1_reg <= s_valid;
      valid2_reg <= valid1_reg;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      side1_reg <= s_side;
    end
    if (valid1_reg) begin
      side2_reg <= side1_reg;
    end
  end

  generate
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin : g_lane
      wire                      lane_end;
      wire [      LENGTH_W-1:0] run_length;
      wire [        ONES_W-1:0] run_ones;
      wire [    TAIL_LEN_W-1:0] run_tail_length;
      wire [HYBRID_VALUE_W-1:0] run_tail;
      wire [      LENGTH_W-1:0] value_length;
      wire [        ONES_W-1:0] value_ones;
      wire [    TAIL_LEN_W-1:0] value_tail_length;
      wire [HYBRID_VALUE_W-1:0] value_tail;

      reg                       token_reg;
      reg                       end_reg;
      reg  [         RUN_W-1:0] run_reg;
      reg  [       VALUE_W-1:0] value_reg;
      reg  [      LENGTH_W-1:0] run_length_reg;
      reg  [        ONES_W-1:0] run_ones_reg;
      reg  [    TAIL_LEN_W-1:0] run_tail_length_reg;
      reg  [HYBRID_VALUE_W-1:0] run_tail_reg;
      reg  [      LENGTH_W-1:0] value_length_reg;
      reg  [        ONES_W-1:0] value_ones_reg;
      reg  [    TAIL_LEN_W-1:0] value_tail_length_reg;
      reg  [HYBRID_VALUE_W-1:0] value_tail_reg;
      reg  [      LENGTH_W-1:0] length_reg;
      reg  [        BITS_W-1:0] bits_reg;

      reg  [      LENGTH_W-1:0] length_next;
      reg  [        BITS_W-1:0] bits_next;
      reg  [        BITS_W-1:0] run_bits;
      reg  [        BITS_W-1:0] value_bits;
      reg  [        LENGTH_W:0] token_length;

      if (lane == LANE_N - 1) begin : g_end
        assign lane_end = s_end;
      end else begin : g_no_end
        assign lane_end = 1'b0;
      end

      // Measure the run and value codes
      assign {run_length, run_ones, run_tail_length, run_tail} = hybrid(
          s_run[RUN_W*lane+:RUN_W], s_run_state[STATE_W*lane+:STATE_W], ALPHA_RUN_RICE_LIMIT
      );
      assign {value_length, value_ones, value_tail_length, value_tail} = hybrid(
          s_value[VALUE_W*lane+:VALUE_W],
          s_value_state[STATE_W*lane+:STATE_W],
          ALPHA_VALUE_RICE_LIMIT
      );

      always @(posedge clk) begin
        if (s_valid) begin
          token_reg             <= s_token[lane];
          end_reg               <= lane_end;
          run_reg               <= s_run[RUN_W*lane+:RUN_W];
          value_reg             <= s_value[VALUE_W*lane+:VALUE_W];
          run_length_reg        <= run_length;
          run_ones_reg          <= run_ones;
          run_tail_length_reg   <= run_tail_length;
          run_tail_reg          <= run_tail;
          value_length_reg      <= value_length;
          value_ones_reg        <= value_ones;
          value_tail_length_reg <= value_tail_length;
          value_tail_reg        <= value_tail;
        end
      end

      // Choose the regular code or the escape
      always @(*) begin
        run_bits = hybrid_bits(run_length_reg, run_ones_reg, run_tail_reg, run_tail_length_reg);
        value_bits =
            hybrid_bits(value_length_reg, value_ones_reg, value_tail_reg, value_tail_length_reg);
        token_length = {1'b0, run_length_reg} + {1'b0, value_length_reg};
        length_next = {LENGTH_W{1'b0}};
        bits_next = {BITS_W{1'b0}};
        if (token_reg) begin
          if (run_ones_reg < RUN_ONES_LIMIT && token_length <= {1'b0, TOKEN_LIMIT}) begin
            length_next = token_length[LENGTH_W-1:0];
            bits_next   = (run_bits << value_length_reg) | value_bits;
          end else begin
            length_next = TOKEN_ESCAPE_BITS;
            bits_next = {
              {(BITS_W - TOKEN_ESCAPE_BITS) {1'b0}}, {ALPHA_RUN_ESC_ONES{1'b1}}, run_reg, value_reg
            };
          end
        end else if (end_reg) begin
          if (run_ones_reg < RUN_ONES_LIMIT) begin
            length_next = run_length_reg;
            bits_next   = run_bits;
          end else begin
            length_next = END_ESCAPE_BITS;
            bits_next = {{(BITS_W - END_ESCAPE_BITS) {1'b0}}, {ALPHA_RUN_ESC_ONES{1'b1}}, run_reg};
          end
        end
      end

      always @(posedge clk) begin
        if (valid1_reg) begin
          length_reg <= length_next;
          bits_reg   <= bits_next;
        end
      end

      assign length_lanes[LENGTH_W*lane+:LENGTH_W] = length_reg;
      assign bits_lanes[BITS_W*lane+:BITS_W] = bits_reg;
    end
  endgenerate

  assign m_valid  = valid2_reg;
  assign m_length = length_lanes;
  assign m_bits   = bits_lanes;
  assign m_side   = side2_reg;

endmodule
