// One exact bit counter
module rsl_rcount_counter #(
    parameter NUM_LANES = 2
) (
    input wire clk,
    input wire rst,
    input wire flush,

    // Weighted beat from the bank's rsl_qpre, with this counter's RS(s)
    input wire                      s_valid,
    input wire [               3:0] s_operand_en,
    input wire [8*NUM_LANES*19-1:0] s_mag,
    input wire [   8*NUM_LANES-1:0] s_neg,
    input wire [              16:0] s_recip,
    input wire [   8*NUM_LANES-1:0] s_dc,
    input wire                      s_chroma,
    input wire                      s_first,
    input wire                      s_last,
    input wire                      s_slice_last,

    // Padded 8-lane groups of a last beat, always 0 on two lanes
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [1:0] s_pad,
    /* verilator lint_on UNUSEDSIGNAL */

    // Byte counts of the slice, valid for one cycle
    output wire        m_valid,
    output wire [15:0] m_luma_bytes,
    output wire [15:0] m_chroma_bytes
);

  // Latency 11 cycles

  `include "rsl_defs.vh"
  `include "rsl_lanes.vh"
  `include "rsl_token.vh"

  localparam LANE_N = CORE_LANES;
  localparam LANE_GROUP_N = 4;
  localparam SIDE_STAGES = 9;
  localparam BEAT_BITS_W = 10;
  localparam COMP_BITS_W = 18;
  localparam BYTES_W = 16;
  localparam [COMP_BITS_W-1:0] PAD_BITS = 18'd7;

  wire                         level_valid;
  wire [   LANE_N*LEVEL_W-1:0] level;
  wire                         token_valid;
  wire [   LANE_N*TOKEN_W-1:0] token;
  wire                         token_first;
  wire                         token_last;
  wire                         chain_valid;
  wire [   LANE_N*TOKEN_W-1:0] chain_token;
  wire [  LANE_N*STATES_W-1:0] chain_state;
  // The chain states restart on their own, so the first-beat flag is spare
  /* verilator lint_off UNUSEDSIGNAL */
  wire                         chain_first;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                         chain_last;
  // Every lane's valid is the same
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           LANE_N-1:0] code_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANE_N*CODE_LEN_W-1:0] code_length;
  wire [  CORE_SCAN_PAD_W-1:0] pad_side;

  reg  [      SIDE_STAGES-1:0] chroma_side_reg;
  reg  [      SIDE_STAGES-1:0] slice_last_side_reg;
  reg  [           LANE_N-1:0] dc_side_reg         [0:1];
  reg  [                  1:0] first_side_reg;
  reg  [                  1:0] last_side_reg;
  reg  [                  1:0] end_side_reg;
  reg                          sum_valid_reg;
  reg  [      BEAT_BITS_W-1:0] sum_reg;
  reg                          sum_chroma_reg;
  reg                          sum_last_reg;
  reg                          sum_slice_last_reg;
  reg  [      COMP_BITS_W-1:0] acc_reg;
  reg  [          BYTES_W-1:0] luma_bytes_reg;
  reg  [          BYTES_W-1:0] chroma_bytes_reg;
  reg                          done_reg;

  // Zero the bank's magnitudes while a pass leaves this counter out
  reg  [     LANE_N*MAG_W-1:0] mag;
  reg  [           LANE_N-1:0] neg;
  always @(*) begin : operand_isolation
    integer lane;
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      mag[MAG_W*lane+:MAG_W] = s_mag[MAG_W*lane+:MAG_W] &
          {MAG_W{s_operand_en[lane/(LANE_N/LANE_GROUP_N)]}};
      neg[lane] = s_neg[lane] && s_operand_en[lane/(LANE_N/LANE_GROUP_N)];
    end
  end

  // Quantize at this counter's scale
  rsl_qmul #(
      .NUM_LANES(NUM_LANES)
  ) u_qmul (
      .clk    (clk),
      .rst    (rst),
      .flush  (flush),
      .ce     (1'b1),
      .s_valid(s_valid),
      .s_mag  (mag),
      .s_neg  (neg),
      .s_recip(s_recip),
      .m_valid(level_valid),
      .m_level(level)
  );

  // Tokens, chain states and code lengths
  rsl_tokenize #(
      .NUM_LANES(NUM_LANES)
  ) u_tokenize (
      .clk    (clk),
      .rst    (rst),
      .flush  (flush),
      .ce     (1'b1),
      .s_valid(level_valid),
      .s_level(level),
      .s_dc   (dc_side_reg[1]),
      .s_first(first_side_reg[1]),
      .s_last (last_side_reg[1]),
      .s_pad  (pad_side),
      .m_valid(token_valid),
      .m_token(token),
      .m_first(token_first),
      .m_last (token_last)
  );

  rsl_chain #(
      .NUM_LANES(NUM_LANES)
  ) u_chain (
      .clk    (clk),
      .rst    (rst),
      .flush  (flush),
      .ce     (1'b1),
      .s_valid(token_valid),
      .s_token(token),
      .s_first(token_first),
      .s_last (token_last),
      .m_valid(chain_valid),
      .m_token(chain_token),
      .m_state(chain_state),
      .m_first(chain_first),
      .m_last (chain_last)
  );

  genvar glane;
  generate
    for (glane = 0; glane < LANE_N; glane = glane + 1) begin : g_code
      /* verilator lint_off PINCONNECTEMPTY */
      rsl_code u_code (
          .clk     (clk),
          .rst     (rst),
          .flush   (flush),
          .ce      (1'b1),
          .s_valid (chain_valid),
          .s_token (chain_token[TOKEN_W*glane+:TOKEN_W]),
          .s_state (chain_state[STATES_W*glane+:STATES_W]),
          .m_valid (code_valid[glane]),
          .m_length(code_length[CODE_LEN_W*glane+:CODE_LEN_W]),
          .m_bits  ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // Delay the beat flags to the tokenizer, the chain and the code lengths
  always @(posedge clk) begin
    if (s_valid) begin
      dc_side_reg[0]    <= s_dc;
      first_side_reg[0] <= s_first;
      last_side_reg[0]  <= s_last;
    end
    dc_side_reg[1]    <= dc_side_reg[0];
    first_side_reg[1] <= first_side_reg[0];
    last_side_reg[1]  <= last_side_reg[0];
    end_side_reg      <= {end_side_reg[0], chain_last};
  end

  always @(posedge clk) begin
    if (s_valid) begin
      chroma_side_reg[0]     <= s_chroma;
      slice_last_side_reg[0] <= s_slice_last;
    end
    chroma_side_reg[SIDE_STAGES-1:1]     <= chroma_side_reg[SIDE_STAGES-2:0];
    slice_last_side_reg[SIDE_STAGES-1:1] <= slice_last_side_reg[SIDE_STAGES-2:0];
  end

  // Delay the padding beside the last-beat flag
  generate
    if (NUM_LANES == 3) begin : g_pad_side
      reg [CORE_SCAN_PAD_W-1:0] pad_side_reg[0:1];
      always @(posedge clk) begin
        if (s_valid) begin
          pad_side_reg[0] <= s_pad;
        end
        pad_side_reg[1] <= pad_side_reg[0];
      end
      assign pad_side = pad_side_reg[1];
    end else begin : g_no_pad_side
      assign pad_side = {CORE_SCAN_PAD_W{1'b0}};
    end
  endgenerate

  // Sum the beat
  reg [BEAT_BITS_W-1:0] sum_next;
  always @(*) begin : beat_sum
    integer lane;
    sum_next = {BEAT_BITS_W{1'b0}};
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      sum_next = sum_next + {{(BEAT_BITS_W - CODE_LEN_W) {1'b0}},
                             code_length[CODE_LEN_W*lane+:CODE_LEN_W]};
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= code_valid[0];
    end
  end

  always @(posedge clk) begin
    if (code_valid[0]) begin
      sum_reg            <= sum_next;
      sum_chroma_reg     <= chroma_side_reg[SIDE_STAGES-1];
      sum_last_reg       <= end_side_reg[1];
      sum_slice_last_reg <= slice_last_side_reg[SIDE_STAGES-1];
    end
  end

  // Accumulate each component and round it up to bytes
  reg [COMP_BITS_W-1:0] total;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [COMP_BITS_W-1:0] padded;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin
    total  = acc_reg + {{(COMP_BITS_W - BEAT_BITS_W) {1'b0}}, sum_reg};
    padded = total + PAD_BITS;
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      acc_reg  <= {COMP_BITS_W{1'b0}};
      done_reg <= 1'b0;
    end else begin
      done_reg <= sum_valid_reg && sum_slice_last_reg;
      if (sum_valid_reg) begin
        acc_reg <= sum_last_reg ? {COMP_BITS_W{1'b0}} : total;
      end
    end
  end

  always @(posedge clk) begin
    if (sum_valid_reg && sum_last_reg) begin
      if (sum_chroma_reg) begin
        chroma_bytes_reg <= {1'b0, padded[COMP_BITS_W-1:3]};
      end else begin
        luma_bytes_reg <= {1'b0, padded[COMP_BITS_W-1:3]};
      end
    end
  end

  assign m_valid        = done_reg;
  assign m_luma_bytes   = luma_bytes_reg;
  assign m_chroma_bytes = chroma_bytes_reg;

endmodule
