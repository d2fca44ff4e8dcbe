// Scan-order reader of the three-lane slice buffers

module rsl_sbuf_rd3 #(
    parameter MAX_SLICE_MB = 8,
    parameter ROUNDS = 1,
    parameter AHEAD_ROWS = 0
) (
    input  wire clk,
    input  wire gclk,
    input  wire rst,
    input  wire flush,
    input  wire restart,
    input  wire gate_en,
    output wire idle,

    // Buffer handover
    output wire [ 1:0] take_buf,
    input  wire        take_granted,
    input  wire        take_chroma444,
    input  wire [ 1:0] take_slice_log2,
    input  wire [ 3:0] take_group_mbs,
    input  wire [17:0] take_first_slice,
    input  wire        take_frame_last,
    input  wire        take_field,
    output wire        release_valid,
    output wire [ 1:0] release_buf,
    output wire        finish_valid,
    output wire [ 1:0] finish_buf,

    // Row reads
    output wire                               req_valid,
    output wire [                        1:0] req_buf,
    output wire [                       15:0] req_ce,
    output wire [$clog2(24*MAX_SLICE_MB)-1:0] req_addr,
    input  wire [                4*16*32-1:0] bank_rdata,

    // Scan-order words
    output wire             m_valid,
    input  wire             m_ready,
    output wire [12*32-1:0] m_data,
    output wire [    103:0] m_tag
);

  `include "rsl_defs.vh"

  localparam NUM_LANES = 3;
  `include "rsl_lanes.vh"

  localparam RAM_ADDR_W = $clog2(24 * MAX_SLICE_MB);
  localparam MACROS = 16;
  localparam BUFFERS = 4;
  localparam WORD_W = CORE_PAIRS * 32;
  localparam QUAD_W = CORE_PAD_GROUP * 32;
  localparam SHORT_DEPTH = 6;
  localparam AHEAD_QUEUE = 4;
  localparam CAPACITY = (AHEAD_ROWS > 0) ? 2 * AHEAD_ROWS : SHORT_DEPTH;
  localparam FIFO_LEVEL_W = (AHEAD_ROWS > 0) ? $clog2(
      2 * AHEAD_ROWS + AHEAD_QUEUE + 1
  ) : $clog2(
      SHORT_DEPTH + 1
  );
  localparam integer CAPACITY_VALUE = CAPACITY;
  localparam [FIFO_LEVEL_W:0] LEVEL_LIMIT = CAPACITY_VALUE[FIFO_LEVEL_W:0];
  localparam RECORD_W = 1 + 2 + 4 + SLICE_W + 1 + 1;
  localparam RECORD_DEPTH = 8;

  integer                              select_buf;
  integer                              row_pair;
  integer                              word_quad;

  // Address side
  reg     [                       1:0] read_buf_reg;
  wire                                 scan_valid;
  wire                                 scan_last;
  wire                                 scan_fresh;
  wire    [                       1:0] scan_phase;
  wire    [                       1:0] scan_quads;
  wire    [            RAM_ADDR_W-1:0] scan_row;
  wire    [                      23:0] scan_selects;
  wire                                 issue;
  wire                                 scan_done;
  wire                                 take_load;
  wire    [              RECORD_W-1:0] take_record;
  wire                                 record_ready;

  // Request, macro and bank stages
  reg                                  req_valid_reg;
  reg                                  req_last_reg;
  reg                                  req_read_reg;
  reg     [                       1:0] req_buf_reg;
  reg     [            RAM_ADDR_W-1:0] req_addr_reg;
  reg     [                      23:0] req_select_reg;
  reg     [                       1:0] req_phase_reg;
  reg     [                       1:0] req_quads_reg;
  reg                                  macro_valid_reg;
  reg                                  macro_read_reg;
  reg     [                       1:0] macro_buf_reg;
  reg     [                      23:0] macro_select_reg;
  reg     [                       1:0] macro_phase_reg;
  reg     [                       1:0] macro_quads_reg;
  reg                                  bank_valid_reg;
  reg                                  bank_read_reg;
  reg     [                       1:0] bank_buf_reg;
  reg     [                      23:0] bank_select_reg;
  reg     [                       1:0] bank_phase_reg;
  reg     [                       1:0] bank_quads_reg;

  // Word assembly
  reg     [             MACROS*32-1:0] bank_words;
  reg     [             MACROS*32-1:0] row_data;
  reg     [             MACROS*32-1:0] held_row_reg;
  reg     [              8*QUAD_W-1:0] window;
  reg     [                WORD_W-1:0] word_data;
  reg     [                       2:0] window_quad;

  // Read-ahead FIFO
  wire    [          FIFO_LEVEL_W-1:0] fifo_level;
  wire                                 fifo_valid;
  wire    [                WORD_W-1:0] fifo_data;
  wire    [                       2:0] inflight;
  wire                                 credit;

  // Output side
  wire                                 record_valid;
  wire    [              RECORD_W-1:0] record_data;
  wire                                 out_valid;
  wire                                 out_last;
  wire                                 out_load;
  wire                                 pop;
  wire    [       CORE_SCAN_TAG_W-1:0] scan_tag;

  // Outputs that one side of the reader does not need
  wire    [       CORE_SCAN_TAG_W-1:0] unused_address_tag;
  wire    [$clog2(RECORD_DEPTH+1)-1:0] unused_record_level;
  wire                                 unused_tag_fresh;
  wire    [                       1:0] unused_tag_phase;
  wire    [                       1:0] unused_tag_quads;
  wire    [            RAM_ADDR_W-1:0] unused_tag_row;
  wire    [                      23:0] unused_tag_selects;

  // Take the next buffer as soon as it is handed over
  assign take_buf = scan_valid ? read_buf_reg + 2'd1 : read_buf_reg;
  assign inflight = {2'b00, req_valid_reg} + {2'b00, macro_valid_reg} + {2'b00, bank_valid_reg};
  assign credit = ({1'b0, fifo_level} + {{(FIFO_LEVEL_W - 2) {1'b0}}, inflight}) < LEVEL_LIMIT;
  assign issue = scan_valid && gate_en && credit;
  assign scan_done = issue && scan_last;
  assign take_load = take_granted && (!scan_valid || scan_done) && record_ready && !rst && !flush &&
      !restart;
  assign take_record = {
    take_chroma444, take_slice_log2, take_group_mbs, take_first_slice, take_frame_last, take_field
  };

  // Start every frame at buffer 0, as the fill does
  always @(posedge clk) begin
    if (rst || flush || restart) begin
      read_buf_reg <= 2'd0;
    end else if (take_load) begin
      read_buf_reg <= take_buf;
    end else if (scan_done) begin
      read_buf_reg <= read_buf_reg + 2'd1;
    end
  end

  rsl_scan_word #(
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .ROUNDS      (ROUNDS)
  ) u_address_scan (
      .clk             (clk),
      .rst             (rst || flush),
      .load            (take_load),
      .load_chroma444  (take_chroma444),
      .load_slice_log2 (take_slice_log2),
      .load_group_mbs  (take_group_mbs),
      .load_first_slice(take_first_slice),
      .load_frame_last (take_frame_last),
      .load_field      (take_field),
      .advance         (issue),
      .valid           (scan_valid),
      .last            (scan_last),
      .fresh           (scan_fresh),
      .phase           (scan_phase),
      .quads           (scan_quads),
      .row             (scan_row),
      .selects         (scan_selects),
      .tag             (unused_address_tag)
  );

  // Request, macro and bank register stages
  always @(posedge clk) begin
    if (rst || flush) begin
      req_valid_reg <= 1'b0;
      req_last_reg <= 1'b0;
      req_read_reg <= 1'b0;
      macro_valid_reg <= 1'b0;
      bank_valid_reg <= 1'b0;
    end else begin
      req_valid_reg <= issue;
      req_last_reg <= scan_done;
      req_read_reg <= issue && scan_fresh;
      macro_valid_reg <= req_valid_reg;
      bank_valid_reg <= macro_valid_reg;
    end
  end

  always @(posedge gclk) begin
    if (issue) begin
      req_buf_reg <= read_buf_reg;
      req_addr_reg <= scan_row;
      req_select_reg <= scan_selects;
      req_phase_reg <= scan_phase;
      req_quads_reg <= scan_quads;
    end
    if (req_valid_reg) begin
      macro_buf_reg <= req_buf_reg;
      macro_read_reg <= req_read_reg;
      macro_select_reg <= req_select_reg;
      macro_phase_reg <= req_phase_reg;
      macro_quads_reg <= req_quads_reg;
    end
    if (macro_valid_reg) begin
      bank_buf_reg <= macro_buf_reg;
      bank_read_reg <= macro_read_reg;
      bank_select_reg <= macro_select_reg;
      bank_phase_reg <= macro_phase_reg;
      bank_quads_reg <= macro_quads_reg;
    end
  end

  // Put the pairs of the row read in scan order, even pairs from the low half
  // Every reader sees the outputs of all four buffers, which the other readers keep moving, so
  // the buffer select is one-hot and selects nothing between reads.
  always @(*) begin
    bank_words = {MACROS * 32{1'b0}};
    for (select_buf = 0; select_buf < BUFFERS; select_buf = select_buf + 1) begin
      if (bank_valid_reg && bank_read_reg && (bank_buf_reg == select_buf[1:0])) begin
        bank_words = bank_words | bank_rdata[select_buf*MACROS*32+:MACROS*32];
      end
    end
    for (row_pair = 0; row_pair < MACROS; row_pair = row_pair + 1) begin
      row_data[row_pair*32+:32] = bank_words[
          {row_pair[0], bank_select_reg[3*(row_pair>>1)+:3]}*32+:32];
    end
  end

  // Take three quads from the rows, after the quads of the held row that are left
  always @(*) begin
    window = {row_data, held_row_reg};
    for (word_quad = 0; word_quad < 3; word_quad = word_quad + 1) begin
      window_quad = 3'd4 - {1'b0, bank_phase_reg} + word_quad[2:0];
      word_data[word_quad*QUAD_W+:QUAD_W] = (word_quad < bank_quads_reg) ?
          window[window_quad*QUAD_W+:QUAD_W] : {QUAD_W{1'b0}};
    end
  end

  always @(posedge gclk) begin
    if (bank_valid_reg && bank_read_reg) begin
      held_row_reg <= row_data;
    end
  end

  // Hold the words until the consumer takes them
  generate
    if (AHEAD_ROWS > 0) begin : g_ahead
      rsl_sbuf_ahead #(
          .WIDTH(WORD_W),
          .ROWS (AHEAD_ROWS),
          .QUEUE(AHEAD_QUEUE)
      ) u_fifo (
          .clk    (clk),
          .gclk   (gclk),
          .rst    (rst || flush),
          .s_valid(bank_valid_reg),
          .s_data (word_data),
          .m_valid(fifo_valid),
          .m_ready(pop),
          .m_data (fifo_data),
          .level  (fifo_level)
      );
    end else begin : g_short
      wire unused_fifo_ready;

      rsl_fifo #(
          .WIDTH(WORD_W),
          .DEPTH(SHORT_DEPTH)
      ) u_fifo (
          .clk    (gclk),
          .rst    (rst || flush),
          .s_valid(bank_valid_reg),
          .s_ready(unused_fifo_ready),
          .s_data (word_data),
          .m_valid(fifo_valid),
          .m_ready(pop),
          .m_data (fifo_data),
          .level  (fifo_level)
      );
    end
  endgenerate

  // Pass each group's geometry to the output side
  rsl_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .clk    (clk),
      .rst    (rst || flush),
      .s_valid(take_load),
      .s_ready(record_ready),
      .s_data (take_record),
      .m_valid(record_valid),
      .m_ready(out_load),
      .m_data (record_data),
      .level  (unused_record_level)
  );

  // Rebuild the word tags in step with the words leaving
  assign out_load = record_valid && (!out_valid || (pop && out_last));

  rsl_scan_word #(
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .ROUNDS      (ROUNDS)
  ) u_tag_scan (
      .clk             (clk),
      .rst             (rst || flush),
      .load            (out_load),
      .load_chroma444  (record_data[RECORD_W-1]),
      .load_slice_log2 (record_data[RECORD_W-2-:2]),
      .load_group_mbs  (record_data[RECORD_W-4-:4]),
      .load_first_slice(record_data[SLICE_W+1:2]),
      .load_frame_last (record_data[1]),
      .load_field      (record_data[0]),
      .advance         (pop),
      .valid           (out_valid),
      .last            (out_last),
      .fresh           (unused_tag_fresh),
      .phase           (unused_tag_phase),
      .quads           (unused_tag_quads),
      .row             (unused_tag_row),
      .selects         (unused_tag_selects),
      .tag             (scan_tag)
  );

  // Turn the scan positions of the tag into raster indices
  genvar tag_pair;
  generate
    for (tag_pair = 0; tag_pair < CORE_PAIRS; tag_pair = tag_pair + 1) begin : g_raster
      rsl_scan_raster u_raster (
          .field   (scan_tag[CORE_SCAN_FIELD]),
          .position(scan_tag[6*tag_pair+:6]),
          .raster  (m_tag[6*tag_pair+:6])
      );
    end
  endgenerate

  assign m_tag[CORE_SCAN_TAG_W-1:CORE_SCAN_TAIL] = scan_tag[CORE_SCAN_TAG_W-1:CORE_SCAN_TAIL];

  assign m_valid = fifo_valid && out_valid && !rst && !flush;
  assign pop = m_valid && m_ready;
  assign m_data = fifo_data;

  assign req_valid = req_valid_reg;
  assign req_buf = req_buf_reg;
  assign req_ce = {MACROS{req_read_reg}};
  assign req_addr = req_addr_reg;
  assign release_valid = req_valid_reg && req_last_reg;
  assign release_buf = req_buf_reg;
  assign finish_valid = scan_done;
  assign finish_buf = read_buf_reg;
  assign idle = !scan_valid && !req_valid_reg && !macro_valid_reg && !bank_valid_reg &&
      (fifo_level == {FIFO_LEVEL_W{1'b0}}) && !out_valid && !record_valid;

endmodule
