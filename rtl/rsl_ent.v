// Rossland-VENC entropy coder
module rsl_ent #(
    parameter NUM_LANES = 2,
    // Level beat and scan tag, CORE_LANES * LEVEL_W and CORE_SCAN_TAG_W of rsl_lanes.vh
    parameter LEVEL_DATA_W = 8 * NUM_LANES * 15,
    parameter LEVEL_TAG_W = 24 * NUM_LANES + 32
) (
    input  wire clk,
    input  wire rst,
    input  wire flush,
    input  wire gate_en,
    output wire active,
    output wire idle,

    // Levels in scan order
    input  wire                    s_level_valid,
    output wire                    s_level_ready,
    input  wire [LEVEL_DATA_W-1:0] s_level_data,
    input  wire [ LEVEL_TAG_W-1:0] s_level_tag,

    // Slice data words, byte 0 at bits [7:0]; every slice starts a new word
    output wire         m_word_valid,
    input  wire         m_word_ready,
    output wire [255:0] m_word_data,
    output wire [  5:0] m_word_bytes,
    output wire         m_word_last,
    output wire [ 17:0] m_word_slice
);

  `include "rsl_defs.vh"
  `include "rsl_lanes.vh"
  `include "rsl_token.vh"

  localparam CORE_STAGES = 7;
  localparam SIDE_W = SLICE_W + 2;
  localparam SIDE_COMP_LAST = 0;
  localparam SIDE_SLICE_LAST = 1;
  localparam SIDE_SLICE_LSB = 2;
  localparam CHUNK_W = 32 * CORE_LANES;
  localparam CHUNK_LEN_W = 10;
  localparam FIFO_W = CHUNK_W + CHUNK_LEN_W + SIDE_W;
  localparam FIFO_DEPTH = 2;
  localparam FIFO_LEVEL_W = 2;
  localparam [FIFO_LEVEL_W-1:0] FIFO_FULL = 2'd2;
  localparam CE_COPIES = 4;
  localparam CE_FRONT = 0;
  localparam CE_CODE_LOW = 1;
  localparam CE_CODE_HIGH = 2;
  localparam CE_PACK = 3;
  localparam FLIGHT_W = 4;
  localparam [FLIGHT_W-1:0] FLIGHT_ZERO = 4'd0;
  localparam [FLIGHT_W-1:0] FLIGHT_ONE = 4'd1;

  genvar lane;
  integer i;

  // Check the header widths
  generate
    if (LEVEL_DATA_W != CORE_LANES * LEVEL_W || LEVEL_TAG_W != CORE_SCAN_TAG_W) begin : g_bad_width
      $error("rsl_ent: LEVEL_DATA_W and LEVEL_TAG_W must follow NUM_LANES");
    end
  endgenerate

  wire                              gclk;
  wire                              take;
  wire [            CORE_LANES-1:0] dc_lane;
  wire [                SIDE_W-1:0] side_in;
  wire [    CORE_LANES*LEVEL_W-1:0] level_data;
  wire [            CORE_LANES-1:0] level_dc;
  wire [       CORE_SCAN_PAD_W-1:0] level_pad;
  wire [            CORE_LANES-1:0] lane_pad;
  wire                              level_first;
  wire                              level_last;

  wire                              token_valid;
  wire [    CORE_LANES*TOKEN_W-1:0] token;
  wire                              token_first;
  wire                              token_last;
  wire                              chain_valid;
  wire [    CORE_LANES*TOKEN_W-1:0] chain_token;
  wire [   CORE_LANES*STATES_W-1:0] chain_state;

  // The side register carries the component flags, and every lane is valid with lane 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire                              chain_first;
  wire                              chain_last;
  wire [            CORE_LANES-1:0] code_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ CORE_LANES*CODE_LEN_W-1:0] code_length;
  wire [CORE_LANES*CODE_BITS_W-1:0] code_bits;

  wire                              pack_valid;
  wire [               CHUNK_W-1:0] pack_chunk;
  wire [           CHUNK_LEN_W-1:0] pack_length;
  wire [                SIDE_W-1:0] pack_side;

  wire                              push;
  wire                              chunk_room;
  wire                              pop;
  wire                              fifo_valid;
  wire [                FIFO_W-1:0] fifo_data;
  wire [          FIFO_LEVEL_W-1:0] fifo_level;
  wire [                SIDE_W-1:0] fifo_side;
  wire [               CHUNK_W-1:0] word_chunk;
  wire [           CHUNK_LEN_W-1:0] word_length;
  wire                              word_busy;

  reg  [                SIDE_W-1:0] side_reg        [0:CORE_STAGES-1];
  reg  [             CE_COPIES-1:0] ce_reg;
  reg                               ce_next;
  reg  [          FIFO_LEVEL_W-1:0] fifo_level_next;
  reg  [              FLIGHT_W-1:0] flight_reg;
  reg  [              FLIGHT_W-1:0] flight_next;

  rsl_clkgate u_gate (
      .clk (clk),
      .en  (gate_en),
      .gclk(gclk)
  );

  // Accept a beat when the lanes move
  assign s_level_ready = ce_reg[CE_FRONT] && gate_en;
  assign take = s_level_valid && s_level_ready;

  generate
    for (lane = 0; lane < CORE_LANES; lane = lane + 1) begin : g_dc
      assign dc_lane[lane] = (s_level_tag[SCAN_RASTER_W*(lane/2)+:SCAN_RASTER_W] == 6'd0)
          && !lane_pad[lane];
    end
  endgenerate

  // Mark the padded lanes of a last beat. The reader leaves their raster
  // indices undefined, so a padded lane must not pass for a DC coefficient.
  generate
    if (NUM_LANES == 3) begin : g_pad
      assign level_pad = s_level_tag[CORE_SCAN_PAD_LSB+:CORE_SCAN_PAD_W] & {CORE_SCAN_PAD_W{s_level_valid}};
      for (lane = 0; lane < CORE_LANES; lane = lane + 1) begin : g_lane_pad
        assign lane_pad[lane] = (lane >= CORE_LANES - 2 * CORE_PAD_GROUP * s_level_tag[CORE_SCAN_PAD_LSB+:CORE_SCAN_PAD_W]);
      end
    end else begin : g_no_pad
      assign level_pad = {CORE_SCAN_PAD_W{1'b0}};
      assign lane_pad  = {CORE_LANES{1'b0}};
    end
  endgenerate

  assign side_in = {
    s_level_tag[CORE_SCAN_SLICE_LSB+:SLICE_W],
    s_level_tag[CORE_SCAN_SLICE_LAST],
    s_level_tag[CORE_SCAN_COMP_LAST] || s_level_tag[CORE_SCAN_SLICE_LAST]
  };

  // Zero the tokenizer inputs while no beat is offered, because the quantizer's output FIFO
  // shows a stale entry once it runs empty
  assign level_data = s_level_data & {CORE_LANES * LEVEL_W{s_level_valid}};
  assign level_dc = dc_lane & {CORE_LANES{s_level_valid}};
  assign level_first = s_level_tag[CORE_SCAN_COMP_FIRST] && s_level_valid;
  assign level_last = s_level_tag[CORE_SCAN_COMP_LAST] && s_level_valid;

  // Tokens and chain states
  rsl_tokenize #(
      .NUM_LANES(NUM_LANES)
  ) u_tokenize (
      .clk    (gclk),
      .rst    (rst),
      .flush  (flush),
      .ce     (ce_reg[CE_FRONT]),
      .s_valid(take),
      .s_level(level_data),
      .s_dc   (level_dc),
      .s_first(level_first),
      .s_last (level_last),
      .s_pad  (level_pad),
      .m_valid(token_valid),
      .m_token(token),
      .m_first(token_first),
      .m_last (token_last)
  );

  rsl_chain #(
      .NUM_LANES(NUM_LANES)
  ) u_chain (
      .clk    (gclk),
      .rst    (rst),
      .flush  (flush),
      .ce     (ce_reg[CE_FRONT]),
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

  // Code of every lane
  generate
    for (lane = 0; lane < CORE_LANES; lane = lane + 1) begin : g_code
      rsl_code u_code (
          .clk     (gclk),
          .rst     (rst),
          .flush   (flush),
          .ce      (ce_reg[(lane<CORE_LANES/2)?CE_CODE_LOW : CE_CODE_HIGH]),
          .s_valid (chain_valid),
          .s_token (chain_token[TOKEN_W*lane+:TOKEN_W]),
          .s_state (chain_state[STATES_W*lane+:STATES_W]),
          .m_valid (code_valid[lane]),
          .m_length(code_length[CODE_LEN_W*lane+:CODE_LEN_W]),
          .m_bits  (code_bits[CODE_BITS_W*lane+:CODE_BITS_W])
      );
    end
  endgenerate

  // Carry slice index and ends beside the core
  always @(posedge gclk) begin
    if (ce_reg[CE_FRONT]) begin
      side_reg[0] <= side_in;
      for (i = 1; i < CORE_STAGES; i = i + 1) begin
        side_reg[i] <= side_reg[i-1];
      end
    end
  end

  // Merge the lane codes into one chunk per beat
  rsl_ent_pack #(
      .SIDE_W   (SIDE_W),
      .NUM_LANES(NUM_LANES)
  ) u_pack (
      .clk     (gclk),
      .rst     (rst),
      .flush   (flush),
      .ce      (ce_reg[CE_PACK]),
      .s_valid (code_valid[0]),
      .s_value (code_bits),
      .s_length(code_length),
      .s_side  (side_reg[CORE_STAGES-1]),
      .m_valid (pack_valid),
      .m_chunk (pack_chunk),
      .m_length(pack_length),
      .m_side  (pack_side)
  );

  // Buffer chunks ahead of the word assembly
  assign push = ce_reg[CE_PACK] && pack_valid;

  rsl_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_chunks (
      .clk    (gclk),
      .rst    (rst || flush),
      .s_valid(push),
      .s_ready(chunk_room),
      .s_data ({pack_side, pack_length, pack_chunk}),
      .m_valid(fifo_valid),
      .m_ready(pop),
      .m_data (fifo_data),
      .level  (fifo_level)
  );

  assign fifo_side   = fifo_data[CHUNK_W+CHUNK_LEN_W+:SIDE_W];

  // Zero the chunk into the word shifter while the chunk FIFO is empty
  assign word_chunk  = fifo_data[0+:CHUNK_W] & {CHUNK_W{fifo_valid}};
  assign word_length = fifo_data[CHUNK_W+:CHUNK_LEN_W] & {CHUNK_LEN_W{fifo_valid}};

  rsl_ent_word #(
      .NUM_LANES(NUM_LANES)
  ) u_word (
      .clk         (gclk),
      .rst         (rst),
      .flush       (flush),
      .s_valid     (fifo_valid),
      .s_ready     (pop),
      .s_chunk     (word_chunk),
      .s_length    (word_length),
      .s_comp_last (fifo_side[SIDE_COMP_LAST]),
      .s_slice_last(fifo_side[SIDE_SLICE_LAST]),
      .s_slice     (fifo_side[SIDE_SLICE_LSB+:SLICE_W]),
      .m_word_valid(m_word_valid),
      .m_word_ready(m_word_ready),
      .m_word_data (m_word_data),
      .m_word_bytes(m_word_bytes),
      .m_word_last (m_word_last),
      .m_word_slice(m_word_slice),
      .busy        (word_busy)
  );

  // Stall the lanes one cycle ahead of a full chunk FIFO
  always @(*) begin
    fifo_level_next = fifo_level;
    if (push && !pop) begin
      fifo_level_next = fifo_level + 2'd1;
    end else if (pop && !push) begin
      fifo_level_next = fifo_level - 2'd1;
    end
    ce_next     = (fifo_level_next != FIFO_FULL);

    flight_next = flight_reg;
    if (take && !(push && chunk_room)) begin
      flight_next = flight_reg + FLIGHT_ONE;
    end else if (push && chunk_room && !take) begin
      flight_next = flight_reg - FLIGHT_ONE;
    end
  end

  always @(posedge gclk) begin
    if (rst || flush) begin
      ce_reg     <= {CE_COPIES{1'b1}};
      flight_reg <= FLIGHT_ZERO;
    end else begin
      ce_reg     <= {CE_COPIES{ce_next}};
      flight_reg <= flight_next;
    end
  end

  assign idle   = (flight_reg == FLIGHT_ZERO) && !fifo_valid && !word_busy;
  assign active = !idle || s_level_valid;

endmodule
