// Code length and code bits of one lane
module rsl_code (
    input wire clk,
    input wire rst,
    input wire flush,
    input wire ce,

    // Token and chain states from rsl_chain
    input wire        s_valid,
    input wire [28:0] s_token,
    input wire [ 8:0] s_state,

    // Code of m_length bits (0 to 32), right-aligned in m_bits, first bit sent is the highest
    output wire        m_valid,
    output wire [ 5:0] m_length,
    output wire [31:0] m_bits
);

  // Latency 2 cycles of ce

  `include "rsl_defs.vh"
  `include "rsl_token.vh"

  localparam LENGTH_W = 6;
  localparam ONES_W = 5;
  localparam TAIL_LEN_W = 5;
  localparam HYBRID_VALUE_W = 16;
  localparam HYBRID_W = LENGTH_W + ONES_W + TAIL_LEN_W + HYBRID_VALUE_W;
  localparam [LENGTH_W-1:0] TOKEN_LIMIT = TOKEN_MAX_BITS;
  localparam [LENGTH_W-1:0] END_ESCAPE_BITS = RUN_ESC_ONES + RUN_ESC_BITS;
  localparam [ONES_W-1:0] DC_ONES_LIMIT = DC_ESC_ONES;
  localparam [ONES_W-1:0] RUN_ONES_LIMIT = RUN_ESC_ONES;

  reg  [               1:0] valid_reg;
  reg  [       TOKEN_W-1:0] token_reg;
  reg  [      LENGTH_W-1:0] dc_length_reg;
  reg  [        ONES_W-1:0] dc_ones_reg;
  reg  [    TOKEN_DC_W-1:0] dc_tail_reg;
  reg  [    TAIL_LEN_W-1:0] dc_tail_length_reg;
  reg  [      LENGTH_W-1:0] run_length_reg;
  reg  [        ONES_W-1:0] run_ones_reg;
  reg  [   TOKEN_RUN_W-1:0] run_tail_reg;
  reg  [    TAIL_LEN_W-1:0] run_tail_length_reg;
  reg  [      LENGTH_W-1:0] level_length_reg;
  reg  [        ONES_W-1:0] level_ones_reg;
  reg  [ TOKEN_LEVEL_W-1:0] level_tail_reg;
  reg  [    TAIL_LEN_W-1:0] level_tail_length_reg;
  reg  [      LENGTH_W-1:0] length_reg;
  reg  [   CODE_BITS_W-1:0] bits_reg;

  wire [      LENGTH_W-1:0] dc_length;
  wire [        ONES_W-1:0] dc_ones;
  wire [    TOKEN_DC_W-1:0] dc_tail;
  wire [    TAIL_LEN_W-1:0] dc_tail_length;
  wire [      LENGTH_W-1:0] run_length;
  wire [        ONES_W-1:0] run_ones;
  wire [   TOKEN_RUN_W-1:0] run_tail;
  // Tails of a run or a level fit their value widths
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HYBRID_VALUE_W-1:0] run_tail_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    TAIL_LEN_W-1:0] run_tail_length;
  wire [      LENGTH_W-1:0] level_length;
  wire [        ONES_W-1:0] level_ones;
  wire [ TOKEN_LEVEL_W-1:0] level_tail;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HYBRID_VALUE_W-1:0] level_tail_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    TAIL_LEN_W-1:0] level_tail_length;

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
  function automatic [CODE_BITS_W-1:0] low_mask;
    input [LENGTH_W-1:0] count;
    integer bit_index;
    begin
      low_mask = {CODE_BITS_W{1'b0}};
      for (bit_index = 0; bit_index < CODE_BITS_W; bit_index = bit_index + 1) begin
        low_mask[bit_index] = (bit_index < count);
      end
    end
  endfunction

  // Bits of a hybrid code from its parts
  function automatic [CODE_BITS_W-1:0] hybrid_bits;
    input [LENGTH_W-1:0] length;
    input [ONES_W-1:0] ones;
    input [CODE_BITS_W-1:0] tail;
    input [TAIL_LEN_W-1:0] tail_length;
    begin
      hybrid_bits = (low_mask(length) ^ low_mask(length - {1'b0, ones})) |
          (tail & low_mask({1'b0, tail_length}));
    end
  endfunction

  always @(posedge clk) begin
    if (rst || flush) begin
      valid_reg <= 2'b00;
    end else if (ce) begin
      valid_reg <= {valid_reg[0], s_valid};
    end
  end

  // Measure the DC, run and level codes
  assign {dc_length, dc_ones, dc_tail_length, dc_tail} = hybrid(
      s_token[TOKEN_DC_LSB+:TOKEN_DC_W], s_state[STATE_DC_LSB+:STATE_W], DC_RICE_LIMIT
  );
  assign {run_length, run_ones, run_tail_length, run_tail_wide} = hybrid(
      {
        {(HYBRID_VALUE_W - TOKEN_RUN_W) {1'b0}}, s_token[TOKEN_RUN_LSB+:TOKEN_RUN_W]
      },
      s_state[STATE_RUN_LSB+:STATE_W],
      RUN_RICE_LIMIT
  );
  assign {level_length, level_ones, level_tail_length, level_tail_wide} = hybrid(
      {
        {(HYBRID_VALUE_W - TOKEN_LEVEL_W) {1'b0}}, s_token[TOKEN_LEVEL_LSB+:TOKEN_LEVEL_W]
      },
      s_state[STATE_LEVEL_LSB+:STATE_W],
      LEVEL_RICE_LIMIT
  );
  assign run_tail = run_tail_wide[TOKEN_RUN_W-1:0];
  assign level_tail = level_tail_wide[TOKEN_LEVEL_W-1:0];

  // Load the code fields on every advance because valid_reg marks the beats. Every
  // lane shares one valid, which would otherwise enable all sixteen lanes' fields.
  always @(posedge clk) begin
    if (ce) begin
      token_reg             <= s_token;
      dc_length_reg         <= dc_length;
      dc_ones_reg           <= dc_ones;
      dc_tail_reg           <= dc_tail;
      dc_tail_length_reg    <= dc_tail_length;
      run_length_reg        <= run_length;
      run_ones_reg          <= run_ones;
      run_tail_reg          <= run_tail;
      run_tail_length_reg   <= run_tail_length;
      level_length_reg      <= level_length;
      level_ones_reg        <= level_ones;
      level_tail_reg        <= level_tail;
      level_tail_length_reg <= level_tail_length;
    end
  end

  // Choose the regular code or the escape
  reg [LENGTH_W-1:0] length_next;
  reg [CODE_BITS_W-1:0] bits_next;
  reg [CODE_BITS_W-1:0] dc_bits;
  reg [CODE_BITS_W-1:0] run_bits;
  reg [CODE_BITS_W-1:0] level_bits;
  reg [LENGTH_W:0] token_length;
  reg [TOKEN_KIND_W-1:0] kind;
  reg sign;
  reg [TOKEN_RUN_W-1:0] run;
  reg [TOKEN_LEVEL_W-1:0] level;
  reg [TOKEN_DC_W-1:0] dc_value;
  always @(*) begin
    kind = token_reg[TOKEN_KIND_LSB+:TOKEN_KIND_W];
    sign = token_reg[TOKEN_SIGN];
    run = token_reg[TOKEN_RUN_LSB+:TOKEN_RUN_W];
    level = token_reg[TOKEN_LEVEL_LSB+:TOKEN_LEVEL_W];
    dc_value = token_reg[TOKEN_DC_LSB+:TOKEN_DC_W];
    dc_bits = hybrid_bits(
      dc_length_reg,
      dc_ones_reg,
      {
        {(CODE_BITS_W - TOKEN_DC_W) {1'b0}}, dc_tail_reg
      },
      dc_tail_length_reg
    );
    run_bits = hybrid_bits(
      run_length_reg,
      run_ones_reg,
      {
        {(CODE_BITS_W - TOKEN_RUN_W) {1'b0}}, run_tail_reg
      },
      run_tail_length_reg
    );
    level_bits = hybrid_bits(
      level_length_reg,
      level_ones_reg,
      {
        {(CODE_BITS_W - TOKEN_LEVEL_W) {1'b0}}, level_tail_reg
      },
      level_tail_length_reg
    );
    token_length = {1'b0, run_length_reg} + {1'b0, level_length_reg} + 1'b1;
    length_next = {LENGTH_W{1'b0}};
    bits_next = {CODE_BITS_W{1'b0}};
    case (kind)
      KIND_DC: begin
        if (dc_ones_reg < DC_ONES_LIMIT && dc_length_reg <= TOKEN_LIMIT) begin
          length_next = dc_length_reg;
          bits_next   = dc_bits;
        end else begin
          length_next = TOKEN_LIMIT;
          bits_next   = {{DC_ESC_ONES{1'b1}}, dc_value};
        end
      end
      KIND_AC: begin
        if (run_ones_reg < RUN_ONES_LIMIT && token_length <= {1'b0, TOKEN_LIMIT}) begin
          length_next = token_length[LENGTH_W-1:0];
          bits_next   = (run_bits << (level_length_reg + 1'b1)) | (level_bits << 1) |
              {{(CODE_BITS_W - 1) {1'b0}}, sign};
        end else begin
          length_next = TOKEN_LIMIT;
          bits_next   = {{RUN_ESC_ONES{1'b1}}, run, level, sign};
        end
      end
      KIND_END: begin
        if (run_ones_reg < RUN_ONES_LIMIT) begin
          length_next = run_length_reg;
          bits_next   = run_bits;
        end else begin
          length_next = END_ESCAPE_BITS;
          bits_next = {
            {(CODE_BITS_W - RUN_ESC_ONES - RUN_ESC_BITS) {1'b0}}, {RUN_ESC_ONES{1'b1}}, run
          };
        end
      end
      default: begin
        length_next = {LENGTH_W{1'b0}};
        bits_next   = {CODE_BITS_W{1'b0}};
      end
    endcase
  end

  always @(posedge clk) begin
    if (ce) begin
      length_reg <= length_next;
      bits_reg   <= bits_next;
    end
  end

  assign m_valid  = valid_reg[1];
  assign m_length = length_reg;
  assign m_bits   = bits_reg;

endmodule
