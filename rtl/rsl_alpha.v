// Rossland-VENC alpha plane coder
module rsl_alpha #(
    parameter MAX_SLICE_MB = 8
) (
    input  wire clk,
    input  wire rst,
    input  wire flush,
    input  wire coder_gate_en,
    input  wire buffer_gate_en,
    output wire coder_active,
    output wire buffer_active,
    output wire idle,

    // Frame
    input wire frame_start,
    input wire cfg_alpha,
    input wire cfg_depth12,

    // Alpha lines from the fetch, one macroblock line a beat
    input  wire             s_line_valid,
    output wire             s_line_ready,
    input  wire [16*12-1:0] s_line_data,
    input  wire [     31:0] s_line_tag,

    // Alpha size of every slice to the search
    output wire        m_size_valid,
    input  wire        m_size_ready,
    output wire [13:0] m_size_bytes,
    output wire [17:0] m_size_slice,

    // Alpha words of every slice to the pack, byte 0 at bits [7:0]
    output wire         m_word_valid,
    input  wire         m_word_ready,
    output wire [255:0] m_word_data,
    output wire [  5:0] m_word_bytes,
    output wire         m_word_last,
    output wire [ 17:0] m_word_slice
);

  `include "rsl_defs.vh"

  localparam LANE_N = ALPHA_SAMPLES;
  localparam RUN_W = ALPHA_RUN_ESC_BITS;
  localparam VALUE_W = ALPHA_VALUE_ESC_BITS;
  localparam SIDE_W = SLICE_W + 2;
  localparam SIDE_LAST = 0;
  localparam SIDE_GROUP_LAST = 1;
  localparam SIDE_SLICE_LSB = 2;
  localparam CHUNK_W = 256;
  localparam CHUNK_LEN_W = 9;
  localparam CODE_LEN_W = 6;
  localparam CODE_BITS_W = 32;
  localparam FLIGHT_W = 4;
  localparam [FLIGHT_W-1:0] FLIGHT_ZERO = 4'd0;
  localparam [FLIGHT_W-1:0] FLIGHT_ONE = 4'd1;
  localparam [FLIGHT_W-1:0] FLIGHT_LINE = 4'd2;
  localparam SIZE_RECORD_W = ALPHA_BYTES_W + SLICE_W;
  localparam SIZE_DEPTH = 4 * MAX_SLICE_MB;
  localparam SIZE_COUNT_W = $clog2(SIZE_DEPTH + 1);
  localparam [SIZE_COUNT_W-1:0] SIZE_COUNT_ONE = 1;
  localparam integer SIZE_LAST_INDEX = SIZE_DEPTH - 1;
  localparam [SIZE_COUNT_W-1:0] SIZE_COUNT_LAST = SIZE_LAST_INDEX[SIZE_COUNT_W-1:0];
  localparam WORDS_W = 9;
  localparam BYTES_W = 6;
  localparam BUF_W = 2;
  localparam [BUF_W-1:0] BUF_ONE = 2'd1;
  localparam LINE_INDEX_W = ALPHA_TAG_LINE_W;
  localparam [LINE_INDEX_W-1:0] LINE_LAST = 4'd15;
  localparam [WORDS_W-1:0] WORDS_ONE = 9'd1;
  localparam WORD_BYTES_LOG2 = 5;

  wire                          coder_clk;
  wire                          buffer_clk;
  wire                          restart;

  // Line intake
  wire [      LINE_INDEX_W-1:0] line_index;
  wire                          line_mb_first;
  wire                          line_mb_last;
  wire                          line_group_last;
  wire [           SLICE_W-1:0] line_slice;
  wire                          line_starts_slice;
  wire                          line_ends_group;
  wire                          token_room;
  wire                          take;
  wire                          claim;
  wire [                   3:0] buffer_free;
  reg                           group_start_reg;
  reg  [             BUF_W-1:0] fill_buffer_reg;
  reg  [      SIZE_COUNT_W-1:0] size_count_reg;
  reg  [      SIZE_COUNT_W-1:0] size_count_next;
  reg                           size_room_reg;

  // Coder pipeline
  wire                          token_valid;
  wire [            LANE_N-1:0] token_flags;
  wire                          token_end;
  wire [      LANE_N*RUN_W-1:0] token_run;
  wire [    LANE_N*VALUE_W-1:0] token_value;
  wire                          token_first;
  wire                          token_last;
  wire                          token_group_last;
  wire [           SLICE_W-1:0] token_slice;
  wire                          chain_valid;
  wire [            LANE_N-1:0] chain_token;
  wire                          chain_end;
  wire [      LANE_N*RUN_W-1:0] chain_run;
  wire [    LANE_N*VALUE_W-1:0] chain_value;
  wire [    LANE_N*STATE_W-1:0] chain_run_state;
  wire [    LANE_N*STATE_W-1:0] chain_value_state;
  wire [            SIDE_W-1:0] chain_side;
  wire                          code_valid;
  wire [ LANE_N*CODE_LEN_W-1:0] code_length;
  wire [LANE_N*CODE_BITS_W-1:0] code_bits;
  wire [            SIDE_W-1:0] code_side;
  wire                          pack_valid;
  wire [           CHUNK_W-1:0] pack_chunk;
  wire [       CHUNK_LEN_W-1:0] pack_length;
  wire [            SIDE_W-1:0] pack_side;

  // Word assembly
  wire                          word_valid;
  wire [      ALPHA_WORD_W-1:0] word_data;
  wire [           BYTES_W-1:0] word_bytes;
  wire                          word_last;
  wire                          word_group_last;
  wire [           SLICE_W-1:0] word_slice;
  wire                          word_busy;
  reg  [           WORDS_W-1:0] slice_words_reg;
  wire [           WORDS_W-1:0] slice_words;
  wire [     ALPHA_BYTES_W-1:0] slice_bytes;

  // Size records
  wire                          size_push;
  // The size count keeps room for every slice taken, so the FIFO's own ready is unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire                          size_room;
  wire [      SIZE_COUNT_W-1:0] size_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                          size_valid;
  wire                          size_pop;
  wire [     SIZE_RECORD_W-1:0] size_data;

  reg  [          FLIGHT_W-1:0] flight_reg;
  reg  [          FLIGHT_W-1:0] flight_next;
  wire                          coder_busy;
  wire                          buffer_busy;

  rsl_clkgate u_coder_gate (
      .clk (clk),
      .en  (coder_gate_en),
      .gclk(coder_clk)
  );

  rsl_clkgate u_buffer_gate (
      .clk (clk),
      .en  (buffer_gate_en),
      .gclk(buffer_clk)
  );

  // Groups restart at buffer 0 in every frame with alpha
  assign restart = frame_start && cfg_alpha;

  // Split the line tag
  assign line_index = s_line_tag[ALPHA_TAG_LINE_LSB+:LINE_INDEX_W];
  assign line_mb_first = s_line_tag[ALPHA_TAG_SLICE_FIRST];
  assign line_mb_last = s_line_tag[ALPHA_TAG_SLICE_LAST];
  assign line_group_last = s_line_tag[ALPHA_TAG_GROUP_LAST];
  assign line_slice = s_line_tag[ALPHA_TAG_SLICE_LSB+:SLICE_W];
  assign line_starts_slice = line_mb_first && (line_index == {LINE_INDEX_W{1'b0}});
  assign line_ends_group = line_group_last && (line_index == LINE_LAST);

  // Take a line when the line stage has room, the group a free buffer and the slice a size entry
  assign s_line_ready = coder_gate_en && !rst && !flush && cfg_alpha &&
      token_room && (!group_start_reg || (buffer_gate_en && buffer_free[fill_buffer_reg])) &&
      (!line_starts_slice || size_room_reg);
  assign take = s_line_valid && s_line_ready;
  assign claim = take && group_start_reg;

  always @(posedge coder_clk) begin
    if (rst || flush || restart) begin
      group_start_reg <= 1'b1;
      fill_buffer_reg <= {BUF_W{1'b0}};
    end else if (take) begin
      group_start_reg <= line_ends_group;
      if (line_ends_group) begin
        fill_buffer_reg <= fill_buffer_reg + BUF_ONE;
      end
    end
  end

  // Count slices taken and not yet sized to the search
  always @(*) begin
    size_count_next = size_count_reg;
    if (take && line_starts_slice && !size_pop) begin
      size_count_next = size_count_reg + SIZE_COUNT_ONE;
    end else if (size_pop && !(take && line_starts_slice)) begin
      size_count_next = size_count_reg - SIZE_COUNT_ONE;
    end
  end

  always @(posedge coder_clk) begin
    if (rst || flush) begin
      size_count_reg <= {SIZE_COUNT_W{1'b0}};
      size_room_reg  <= 1'b1;
    end else begin
      size_count_reg <= size_count_next;
      size_room_reg  <= (size_count_next <= SIZE_COUNT_LAST);
    end
  end

  // Values and tokens
  rsl_alpha_token u_token (
      .clk         (coder_clk),
      .rst         (rst),
      .flush       (flush),
      .s_valid     (take),
      .s_room      (token_room),
      .s_line      (s_line_data),
      .s_line_index(line_index),
      .s_mb_first  (line_mb_first),
      .s_mb_last   (line_mb_last),
      .s_group_last(line_group_last),
      .s_slice     (line_slice),
      .s_depth12   (cfg_depth12),
      .m_valid     (token_valid),
      .m_token     (token_flags),
      .m_end       (token_end),
      .m_run       (token_run),
      .m_value     (token_value),
      .m_first     (token_first),
      .m_last      (token_last),
      .m_group_last(token_group_last),
      .m_slice     (token_slice)
  );

  // Chain states
  rsl_alpha_chain #(
      .SIDE_W(SIDE_W)
  ) u_chain (
      .clk          (coder_clk),
      .rst          (rst),
      .flush        (flush),
      .s_valid      (token_valid),
      .s_token      (token_flags),
      .s_end        (token_end),
      .s_run        (token_run),
      .s_value      (token_value),
      .s_first      (token_first),
      .s_side       ({token_slice, token_group_last, token_last}),
      .m_valid      (chain_valid),
      .m_token      (chain_token),
      .m_end        (chain_end),
      .m_run        (chain_run),
      .m_value      (chain_value),
      .m_run_state  (chain_run_state),
      .m_value_state(chain_value_state),
      .m_side       (chain_side)
  );

  // Code of every lane
  rsl_alpha_code #(
      .SIDE_W(SIDE_W)
  ) u_code (
      .clk          (coder_clk),
      .rst          (rst),
      .flush        (flush),
      .s_valid      (chain_valid),
      .s_token      (chain_token),
      .s_end        (chain_end),
      .s_run        (chain_run),
      .s_value      (chain_value),
      .s_run_state  (chain_run_state),
      .s_value_state(chain_value_state),
      .s_side       (chain_side),
      .m_valid      (code_valid),
      .m_length     (code_length),
      .m_bits       (code_bits),
      .m_side       (code_side)
  );

  // Merge the lane codes into one chunk per half line
  rsl_alpha_pack #(
      .SIDE_W(SIDE_W)
  ) u_pack (
      .clk     (coder_clk),
      .rst     (rst),
      .flush   (flush),
      .s_valid (code_valid),
      .s_value (code_bits),
      .s_length(code_length),
      .s_side  (code_side),
      .m_valid (pack_valid),
      .m_chunk (pack_chunk),
      .m_length(pack_length),
      .m_side  (pack_side)
  );

  // Join the chunks into words for the group buffer
  rsl_alpha_word u_word (
      .clk         (coder_clk),
      .rst         (rst),
      .flush       (flush),
      .s_valid     (pack_valid),
      .s_chunk     (pack_chunk),
      .s_length    (pack_length),
      .s_last      (pack_side[SIDE_LAST]),
      .s_group_last(pack_side[SIDE_GROUP_LAST]),
      .s_slice     (pack_side[SIDE_SLICE_LSB+:SLICE_W]),
      .m_valid     (word_valid),
      .m_data      (word_data),
      .m_bytes     (word_bytes),
      .m_last      (word_last),
      .m_group_last(word_group_last),
      .m_slice     (word_slice),
      .busy        (word_busy)
  );

  // Count half lines taken and not yet merged
  always @(*) begin
    flight_next = flight_reg;
    if (take) begin
      flight_next = flight_next + FLIGHT_LINE;
    end
    if (pack_valid) begin
      flight_next = flight_next - FLIGHT_ONE;
    end
  end

  always @(posedge coder_clk) begin
    if (rst || flush) begin
      flight_reg <= FLIGHT_ZERO;
    end else begin
      flight_reg <= flight_next;
    end
  end

  // Count the words of the open slice for its size record
  always @(posedge coder_clk) begin
    if (rst || flush) begin
      slice_words_reg <= {WORDS_W{1'b0}};
    end else if (word_valid) begin
      slice_words_reg <= word_last ? {WORDS_W{1'b0}} : slice_words_reg + WORDS_ONE;
    end
  end

  assign slice_words = slice_words_reg + WORDS_ONE;
  assign slice_bytes = {slice_words_reg, {WORD_BYTES_LOG2{1'b0}}} +
      {{(ALPHA_BYTES_W - BYTES_W) {1'b0}}, word_bytes};

  // Offer the size of each slice once its last word is written
  assign size_push = word_valid && word_last;

  rsl_fifo #(
      .WIDTH(SIZE_RECORD_W),
      .DEPTH(SIZE_DEPTH)
  ) u_sizes (
      .clk    (coder_clk),
      .rst    (rst || flush),
      .s_valid(size_push),
      .s_ready(size_room),
      .s_data ({word_slice, slice_bytes}),
      .m_valid(size_valid),
      .m_ready(m_size_ready && !rst && !flush),
      .m_data (size_data),
      .level  (size_level)
  );

  assign size_pop = size_valid && m_size_ready && !rst && !flush;
  assign m_size_valid = size_valid && !rst && !flush;
  assign m_size_bytes = size_data[0+:ALPHA_BYTES_W];
  assign m_size_slice = size_data[ALPHA_BYTES_W+:SLICE_W];

  // Group buffers and the reader
  rsl_alpha_buf #(
      .MAX_SLICE_MB(MAX_SLICE_MB)
  ) u_buf (
      .clk          (buffer_clk),
      .rst          (rst),
      .flush        (flush),
      .restart      (restart),
      .claim        (claim),
      .claim_buffer (fill_buffer_reg),
      .free         (buffer_free),
      .wr_valid     (word_valid),
      .wr_data      (word_data),
      .wr_last      (word_last),
      .wr_group_last(word_group_last),
      .wr_words     (slice_words),
      .wr_tail_bytes(word_bytes),
      .wr_slice     (word_slice),
      .m_word_valid (m_word_valid),
      .m_word_ready (m_word_ready),
      .m_word_data  (m_word_data),
      .m_word_bytes (m_word_bytes),
      .m_word_last  (m_word_last),
      .m_word_slice (m_word_slice),
      .busy         (buffer_busy)
  );

  // Report activity per clock region
  assign coder_busy = (flight_reg != FLIGHT_ZERO) || word_busy || size_valid;
  assign coder_active = coder_busy || s_line_valid || restart;
  assign buffer_active = buffer_busy || (s_line_valid && group_start_reg) || restart;
  assign idle = !coder_busy && !buffer_busy;

endmodule
