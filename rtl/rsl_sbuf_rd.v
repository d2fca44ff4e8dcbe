// Scan-order reader of the slice buffers

module rsl_sbuf_rd #(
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

    // Macro reads
    output wire                               req_valid,
    output wire [                        1:0] req_buf,
    output wire [                       11:0] req_ce,
    output wire [$clog2(32*MAX_SLICE_MB)-1:0] req_addr_low,
    output wire [$clog2(32*MAX_SLICE_MB)-1:0] req_addr_high,
    input  wire [                4*12*32-1:0] bank_rdata,

    // Scan-order beats
    output wire            m_valid,
    input  wire            m_ready,
    output wire [8*32-1:0] m_data,
    output wire [    79:0] m_tag
);

  `include "rsl_defs.vh"

  localparam RAM_ADDR_W = $clog2(32 * MAX_SLICE_MB);
  localparam MACROS = 12;
  localparam BUFFERS = 4;
  localparam integer HALF_DEPTH = 16 * MAX_SLICE_MB;
  localparam [RAM_ADDR_W-1:0] HALF = HALF_DEPTH[RAM_ADDR_W-1:0];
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
  localparam SELECT_W = 4;

  integer                              request_pair;
  integer                              beat_pair;
  integer                              select_buf;

  // Address side
  reg     [                       1:0] read_buf_reg;
  wire                                 scan_valid;
  wire                                 scan_last;
  wire    [            RAM_ADDR_W-1:0] scan_beat;
  wire                                 scan_comp;
  wire                                 scan_chroma444;
  wire    [                       2:0] scan_rotation;
  wire                                 issue;
  wire                                 scan_done;
  wire                                 take_load;
  wire    [              RECORD_W-1:0] take_record;
  wire                                 record_ready;

  // Request stage
  reg                                  req_valid_reg;
  reg                                  req_last_reg;
  reg     [                       1:0] req_buf_reg;
  reg     [                MACROS-1:0] req_ce_reg;
  reg     [            RAM_ADDR_W-1:0] req_addr_low_reg;
  reg     [            RAM_ADDR_W-1:0] req_addr_high_reg;
  reg     [            8*SELECT_W-1:0] req_select_reg;
  reg     [                MACROS-1:0] req_ce_next;
  reg     [            RAM_ADDR_W-1:0] req_addr_low_next;
  reg     [            8*SELECT_W-1:0] req_select_next;
  reg     [                       2:0] logical;

  // Macro and bank register stages
  reg                                  macro_valid_reg;
  reg     [                       1:0] macro_buf_reg;
  reg     [            8*SELECT_W-1:0] macro_select_reg;
  reg                                  bank_valid_reg;
  reg     [                       1:0] bank_buf_reg;
  reg     [            8*SELECT_W-1:0] bank_select_reg;
  reg     [             MACROS*32-1:0] bank_words;
  reg     [                  8*32-1:0] beat_data;
  reg     [              SELECT_W-1:0] select;

  // Read-ahead FIFO
  wire    [          FIFO_LEVEL_W-1:0] fifo_level;
  wire                                 fifo_valid;
  wire    [                  8*32-1:0] fifo_data;
  wire    [                       2:0] inflight;
  wire                                 credit;

  // Output side
  wire                                 record_valid;
  wire    [              RECORD_W-1:0] record_data;
  wire                                 out_valid;
  wire                                 out_last;
  wire                                 out_load;
  wire                                 pop;
  wire    [            SCAN_TAG_W-1:0] scan_tag;

  // Outputs that one side of the reader does not need
  wire    [            SCAN_TAG_W-1:0] unused_address_tag;
  wire    [$clog2(RECORD_DEPTH+1)-1:0] unused_record_level;
  wire    [            RAM_ADDR_W-1:0] unused_tag_beat;
  wire                                 unused_tag_comp;
  wire                                 unused_tag_chroma444;
  wire    [                       2:0] unused_tag_rotation;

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

  rsl_scan #(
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
      .beat            (scan_beat),
      .comp            (scan_comp),
      .chroma444       (scan_chroma444),
      .rotation        (scan_rotation),
      .tag             (unused_address_tag)
  );

  // Address the macros of the beat and pick a macro for every output pair
  always @(*) begin
    if (!scan_comp) begin
      req_ce_next = 12'h0ff;
      req_addr_low_next = scan_beat;
    end else if (!scan_chroma444) begin
      req_ce_next = 12'h0ff;
      req_addr_low_next = HALF + scan_beat;
    end else begin
      req_ce_next = scan_beat[0] ? 12'hff0 : 12'hf0f;
      req_addr_low_next = HALF + (scan_beat >> 1);
    end

    for (request_pair = 0; request_pair < PAIRS; request_pair = request_pair + 1) begin
      logical = request_pair[2:0] + scan_rotation;
      if (!scan_comp || !scan_chroma444) begin
        req_select_next[request_pair*SELECT_W+:SELECT_W] = {1'b0, logical};
      end else if (!logical[2]) begin
        req_select_next[request_pair*SELECT_W+:SELECT_W] = {2'b10, logical[1:0]};
      end else begin
        req_select_next[request_pair*SELECT_W+:SELECT_W] = {1'b0, scan_beat[0], logical[1:0]};
      end
    end
  end

  // Request, macro and bank register stages
  always @(posedge clk) begin
    if (rst || flush) begin
      req_valid_reg <= 1'b0;
      req_last_reg <= 1'b0;
      req_ce_reg <= {MACROS{1'b0}};
      macro_valid_reg <= 1'b0;
      bank_valid_reg <= 1'b0;
    end else begin
      req_valid_reg <= issue;
      req_last_reg <= scan_done;
      req_ce_reg <= issue ? req_ce_next : {MACROS{1'b0}};
      macro_valid_reg <= req_valid_reg;
      bank_valid_reg <= macro_valid_reg;
    end
  end

  always @(posedge gclk) begin
    if (issue) begin
      req_buf_reg <= read_buf_reg;
      req_addr_low_reg <= req_addr_low_next;
      req_addr_high_reg <= scan_beat;
    end
    if (req_valid_reg) begin
      macro_buf_reg <= req_buf_reg;
    end
    if (macro_valid_reg) begin
      bank_buf_reg <= macro_buf_reg;
    end
  end

  // Register the pair selects
  // They are reset because an unknown 4-bit select can point past the twelve words
  // and put X on the beat before the first read.
  always @(posedge gclk) begin
    if (rst) begin
      req_select_reg   <= {8 * SELECT_W{1'b0}};
      macro_select_reg <= {8 * SELECT_W{1'b0}};
      bank_select_reg  <= {8 * SELECT_W{1'b0}};
    end else begin
      if (issue) begin
        req_select_reg <= req_select_next;
      end
      if (req_valid_reg) begin
        macro_select_reg <= req_select_reg;
      end
      if (macro_valid_reg) begin
        bank_select_reg <= macro_select_reg;
      end
    end
  end

  // Put the pairs of the beat in scan order
  // Every reader sees the outputs of all four buffers, which the other readers keep moving, so
  // the buffer select is one-hot and selects nothing between beats.
  always @(*) begin
    bank_words = {MACROS * 32{1'b0}};
    for (select_buf = 0; select_buf < BUFFERS; select_buf = select_buf + 1) begin
      if (bank_valid_reg && (bank_buf_reg == select_buf[1:0])) begin
        bank_words = bank_words | bank_rdata[select_buf*MACROS*32+:MACROS*32];
      end
    end
    for (beat_pair = 0; beat_pair < PAIRS; beat_pair = beat_pair + 1) begin
      select = bank_select_reg[beat_pair*SELECT_W+:SELECT_W];
      beat_data[beat_pair*32+:32] = bank_words[select*32+:32];
    end
  end

  // Hold the beats until the consumer takes them
  generate
    if (AHEAD_ROWS > 0) begin : g_ahead
      rsl_sbuf_ahead #(
          .WIDTH(8 * 32),
          .ROWS (AHEAD_ROWS),
          .QUEUE(AHEAD_QUEUE)
      ) u_fifo (
          .clk    (clk),
          .gclk   (gclk),
          .rst    (rst || flush),
          .s_valid(bank_valid_reg),
          .s_data (beat_data),
          .m_valid(fifo_valid),
          .m_ready(pop),
          .m_data (fifo_data),
          .level  (fifo_level)
      );
    end else begin : g_short
      wire unused_fifo_ready;

      rsl_fifo #(
          .WIDTH(8 * 32),
          .DEPTH(SHORT_DEPTH)
      ) u_fifo (
          .clk    (gclk),
          .rst    (rst || flush),
          .s_valid(bank_valid_reg),
          .s_ready(unused_fifo_ready),
          .s_data (beat_data),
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

  // Rebuild the beat tags in step with the beats leaving
  assign out_load = record_valid && (!out_valid || (pop && out_last));

  rsl_scan #(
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
      .beat            (unused_tag_beat),
      .comp            (unused_tag_comp),
      .chroma444       (unused_tag_chroma444),
      .rotation        (unused_tag_rotation),
      .tag             (scan_tag)
  );

  // Turn the scan positions of the tag into raster indices
  genvar tag_pair;
  generate
    for (tag_pair = 0; tag_pair < PAIRS; tag_pair = tag_pair + 1) begin : g_raster
      rsl_scan_raster u_raster (
          .field   (scan_tag[SCAN_FIELD]),
          .position(scan_tag[SCAN_RASTER_LSB+SCAN_RASTER_W*tag_pair+:SCAN_RASTER_W]),
          .raster  (m_tag[SCAN_RASTER_LSB+SCAN_RASTER_W*tag_pair+:SCAN_RASTER_W])
      );
    end
  endgenerate

  assign m_tag[SCAN_TAG_W-1:PAIRS*SCAN_RASTER_W] = scan_tag[SCAN_TAG_W-1:PAIRS*SCAN_RASTER_W];

  assign m_valid = fifo_valid && out_valid && !rst && !flush;
  assign pop = m_valid && m_ready;
  assign m_data = fifo_data;

  assign req_valid = req_valid_reg;
  assign req_buf = req_buf_reg;
  assign req_ce = req_ce_reg;
  assign req_addr_low = req_addr_low_reg;
  assign req_addr_high = req_addr_high_reg;
  assign release_valid = req_valid_reg && req_last_reg;
  assign release_buf = req_buf_reg;
  assign idle = !scan_valid && !req_valid_reg && !macro_valid_reg && !bank_valid_reg &&
      (fifo_level == {FIFO_LEVEL_W{1'b0}}) && !out_valid && !record_valid;

endmodule
