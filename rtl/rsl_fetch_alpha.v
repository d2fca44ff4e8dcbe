// Alpha line sequencer of the tile ring

module rsl_fetch_alpha #(
    parameter RD_DATA_W    = 256,
    parameter MAX_SLICE_MB = 8
) (
    input  wire        clk,
    input  wire        gclk,
    input  wire        rst,
    input  wire        start,
    input  wire        stop,
    input  wire        clear,
    input  wire        gate_en,
    input  wire        cfg_depth12,
    input  wire [ 1:0] cfg_slice_log2,
    input  wire [ 9:0] cfg_mb_cols,
    input  wire [ 8:0] cfg_mb_rows,
    input  wire        cfg_interlaced,
    input  wire        cfg_bottom_first,
    input  wire [ 8:0] cfg_field_rows,
    input  wire [12:0] cfg_first_height,
    input  wire [12:0] cfg_second_height,
    input  wire [13:0] cfg_width,
    output wire        running,
    output wire        frame_done,
    output wire        busy,

    // Tile ring
    input  wire                                              tile_ready,
    output wire                                              tile_done,
    output wire                                              rd_en,
    output wire [          ((RD_DATA_W == 512) ? 9 : 8)-1:0] rd_addr,
    input  wire [((RD_DATA_W == 512) ? 256 : RD_DATA_W)-1:0] rd_data,

    // Alpha lines
    output wire             m_valid,
    input  wire             m_ready,
    output wire [16*12-1:0] m_data,
    output wire [     31:0] m_tag,
    output wire [     39:0] m_place
);

  `include "rsl_defs.vh"

  localparam SAMPLE_SHIFT = (RD_DATA_W == 512) ? 5 : ((RD_DATA_W == 256) ? 4 : 3);
  localparam READ_SHIFT = (SAMPLE_SHIFT > 4) ? 4 : SAMPLE_SHIFT;
  localparam READ_SAMPLES = 1 << READ_SHIFT;
  localparam LX_W = SAMPLE_SHIFT + 4;
  localparam WORD_W = LX_W - READ_SHIFT;
  localparam MB_COUNT_W = (SAMPLE_SHIFT > 4) ? 5 : 4;
  localparam TILE_SAMPLES = 1 << LX_W;
  localparam [13:0] TILE_SAMPLES_W = TILE_SAMPLES;
  localparam [LX_W-1:0] LX_FULL = TILE_SAMPLES - 1;
  localparam TILE_MB_LAST = TILE_SAMPLES / 16 - 1;
  localparam [MB_COUNT_W-1:0] MB_LAST = TILE_MB_LAST[MB_COUNT_W-1:0];
  localparam [9:0] GROUP_MBS_MAX = MAX_SLICE_MB[9:0];
  localparam SAMPLE_OUT_W = READ_SAMPLES * 12;
  localparam OP_W = READ_SAMPLES + READ_SHIFT + ALPHA_TAG_W + PLACE_W;
  localparam OUT_DEPTH = 4;
  localparam OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam [OUT_LEVEL_W-1:0] OUT_ROOM = OUT_DEPTH;
  localparam OUT_W = 16 * 12 + ALPHA_TAG_W + PLACE_W;

  reg                     running_reg;
  reg                     running_next;
  reg                     lane_reg;
  reg                     lane_next;
  reg  [             3:0] line_reg;
  reg  [             3:0] line_next;
  reg  [  MB_COUNT_W-1:0] mb_reg;
  reg  [  MB_COUNT_W-1:0] mb_next;
  reg  [             8:0] row_reg;
  reg  [             8:0] row_next;
  reg  [             9:0] col_reg;
  reg  [             9:0] col_next;
  reg  [            13:0] left_reg;
  reg  [            13:0] left_next;
  reg  [            12:0] h_left_reg;
  reg  [            12:0] h_left_next;
  reg  [             2:0] group_mb_reg;
  reg  [             2:0] group_mb_next;
  reg  [             9:0] group_left_reg;
  reg  [             9:0] group_left_next;
  reg  [            17:0] first_slice_reg;
  reg  [            17:0] first_slice_next;
  reg  [             8:0] field_row_reg;
  reg  [             8:0] field_row_next;
  reg                     second_reg;
  reg                     second_next;

  reg  [             1:0] valid_reg;
  reg  [             1:0] push_reg;
  reg  [        OP_W-1:0] op_early_reg;
  reg  [        OP_W-1:0] op_late_reg;

  wire                    room;
  wire                    issue;
  wire                    lane_last;
  wire                    line_end;
  wire                    mb_end;
  wire                    mb_last;
  wire                    col_last;
  wire                    row_last;
  wire                    field_last;
  wire [             3:0] last_line;
  wire [             3:0] line_eff;
  wire [        LX_W-1:0] lx;
  wire [      WORD_W-1:0] word;
  wire [      WORD_W-1:0] last_word;
  wire [      WORD_W-1:0] word_eff;
  wire [READ_SAMPLES-1:0] mask;
  wire [             3:0] group_mbs;
  wire [             2:0] slice_round;
  wire [             3:0] group_slices;
  wire                    group_end;
  wire                    frame_last_group;
  wire [             2:0] slice_mb;
  wire [            31:0] tag;
  wire [     PLACE_W-1:0] place;
  wire                    parity;
  wire                    proxy_last;
  wire [             7:0] proxy_lx;

  wire [        OP_W-1:0] op_in;
  wire [READ_SAMPLES-1:0] op_mask;
  wire [  READ_SHIFT-1:0] op_rep;
  wire [            31:0] op_tag;
  wire [     PLACE_W-1:0] op_place;
  wire [            11:0] edge_sample;
  wire [SAMPLE_OUT_W-1:0] beat_out;
  wire [       16*12-1:0] line_out;
  wire [             1:0] pending;
  wire                    out_valid;
  wire [       OUT_W-1:0] out_data;
  wire [ OUT_LEVEL_W-1:0] out_level;
  /* verilator lint_off UNUSEDSIGNAL */
  // Credit at issue keeps room for every line in flight
  wire                    out_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the position
  assign lane_last = (SAMPLE_SHIFT >= 4) || lane_reg;
  assign mb_last = (mb_reg == MB_LAST);
  assign col_last = (col_reg == cfg_mb_cols - 10'd1);
  assign row_last = (row_reg == cfg_mb_rows - 9'd1);
  assign field_last = cfg_interlaced && (row_reg == cfg_field_rows - 9'd1);

  // Keep room in the queue for every line in flight
  assign pending = {1'b0, push_reg[0]} + {1'b0, push_reg[1]};
  assign room = (out_level + {{(OUT_LEVEL_W - 2) {1'b0}}, pending}) < OUT_ROOM;
  assign issue = running_reg && tile_ready && gate_en && !clear && room;
  assign line_end = issue && lane_last;
  assign mb_end = line_end && (line_reg == 4'd15);

  // Replicate the last line below the picture
  assign last_line = (h_left_reg > 13'd15) ? 4'd15 : h_left_reg[3:0] - 4'd1;
  assign line_eff = (line_reg > last_line) ? last_line : line_reg;

  // Replicate the last column beyond the right edge
  assign lx = (left_reg > TILE_SAMPLES_W) ? LX_FULL : left_reg[LX_W-1:0] - 1'b1;
  assign last_word = lx[LX_W-1:READ_SHIFT];

  generate
    if (SAMPLE_SHIFT >= 4) begin : g_word_256
      assign word = mb_reg;
    end else begin : g_word_128
      assign word = {mb_reg[2:0], lane_reg};
    end
  endgenerate

  assign word_eff = (word > last_word) ? last_word : word;

  genvar sample;
  generate
    for (sample = 0; sample < READ_SAMPLES; sample = sample + 1) begin : g_mask
      localparam [READ_SHIFT-1:0] SAMPLE_INDEX = sample;
      assign mask[sample] = ({word, SAMPLE_INDEX} > lx);
    end
  endgenerate

  // Read the ring and release each tile after its last line
  assign rd_en = issue;
  assign rd_addr = {line_eff, word_eff};
  assign tile_done = mb_end && (mb_last || col_last);

  // Track the group geometry as the row sequencer does
  assign group_mbs = (group_left_reg > GROUP_MBS_MAX) ? GROUP_MBS_MAX[3:0] : group_left_reg[3:0];
  assign slice_round = (3'd1 << cfg_slice_log2) - 3'd1;
  assign group_slices = (group_mbs + {1'b0, slice_round}) >> cfg_slice_log2;
  assign group_end = ({1'b0, group_mb_reg} == group_mbs - 4'd1);
  assign frame_last_group = row_last && (group_left_reg <= GROUP_MBS_MAX);
  assign slice_mb = group_mb_reg & slice_round;

  // Tag the line
  assign tag[ALPHA_TAG_LINE_LSB+:ALPHA_TAG_LINE_W] = line_reg;
  assign tag[ALPHA_TAG_SLICE_FIRST] = (slice_mb == 3'd0);
  assign tag[ALPHA_TAG_SLICE_LAST] = (slice_mb == slice_round) || group_end;
  assign tag[ALPHA_TAG_GROUP_LAST] = group_end;
  assign tag[ALPHA_TAG_FRAME_LAST] = frame_last_group;
  assign tag[ALPHA_TAG_SLICE_LSB+:SLICE_W] = first_slice_reg +
      {15'd0, group_mb_reg >> cfg_slice_log2};
  assign tag[ALPHA_TAG_W-1:ALPHA_TAG_SLICE_LSB+SLICE_W] = {(ALPHA_TAG_W - ALPHA_TAG_SLICE_LSB -
      SLICE_W) {1'b0}};

  // Place the line for the proxy, whose tiles are at most 256 samples wide
  assign parity = cfg_interlaced && (cfg_bottom_first ^ second_reg);

  generate
    if (LX_W > 8) begin : g_proxy_half
      assign proxy_last = (mb_reg[3:0] == 4'd15);
      assign proxy_lx   = (lx[8] && !mb_reg[4]) ? 8'd255 : lx[7:0];
    end else if (LX_W == 8) begin : g_proxy_whole
      assign proxy_last = mb_last;
      assign proxy_lx   = lx;
    end else begin : g_proxy_narrow
      assign proxy_last = mb_last;
      assign proxy_lx   = {{(8 - LX_W) {1'b0}}, lx};
    end
  endgenerate

  assign place[PLACE_CHROMA] = 1'b0;
  assign place[PLACE_HALF] = 1'b0;
  assign place[PLACE_LINE_LSB+:PLACE_LINE_W] = line_reg;
  assign place[PLACE_COL_LSB+:PLACE_COL_W] = col_reg;
  assign place[PLACE_COL_LAST] = col_last;
  assign place[PLACE_TILE_END] = (line_reg == 4'd15) && (proxy_last || col_last);
  assign place[PLACE_ROW_LSB+:PLACE_ROW_W] = field_row_reg;
  assign place[PLACE_FIELD] = parity;
  assign place[PLACE_LAST_LINE_LSB+:PLACE_LAST_LINE_W] = last_line;
  assign place[PLACE_LAST_X_LSB+:PLACE_LAST_X_W] = proxy_lx;

  assign running = running_reg;
  assign frame_done = mb_end && col_last && row_last;

  // Advance lane, line, macroblock, tile and group
  always @(*) begin
    running_next     = running_reg;
    lane_next        = lane_reg;
    line_next        = line_reg;
    mb_next          = mb_reg;
    row_next         = row_reg;
    col_next         = col_reg;
    left_next        = left_reg;
    h_left_next      = h_left_reg;
    group_mb_next    = group_mb_reg;
    group_left_next  = group_left_reg;
    first_slice_next = first_slice_reg;
    field_row_next   = field_row_reg;
    second_next      = second_reg;

    if (start) begin
      running_next     = 1'b1;
      lane_next        = 1'b0;
      line_next        = 4'd0;
      mb_next          = {MB_COUNT_W{1'b0}};
      row_next         = 9'd0;
      col_next         = 10'd0;
      left_next        = cfg_width;
      h_left_next      = cfg_first_height;
      group_mb_next    = 3'd0;
      group_left_next  = cfg_mb_cols;
      first_slice_next = 18'd0;
      field_row_next   = 9'd0;
      second_next      = 1'b0;
    end else if (stop) begin
      running_next = 1'b0;
    end else if (issue) begin
      lane_next = !lane_last;
      if (line_end) begin
        line_next = line_reg + 4'd1;
      end

      if (mb_end) begin
        if (group_end) begin
          group_mb_next    = 3'd0;
          group_left_next  = group_left_reg - {6'd0, group_mbs};
          first_slice_next = first_slice_reg + {14'd0, group_slices};
        end else begin
          group_mb_next = group_mb_reg + 3'd1;
        end

        if (col_last) begin
          running_next    = !row_last;
          row_next        = row_reg + 9'd1;
          col_next        = 10'd0;
          mb_next         = {MB_COUNT_W{1'b0}};
          left_next       = cfg_width;
          h_left_next     = field_last ? cfg_second_height : h_left_reg - 13'd16;
          group_left_next = cfg_mb_cols;
          field_row_next  = field_last ? 9'd0 : field_row_reg + 9'd1;
          second_next     = second_reg || field_last;
        end else begin
          col_next = col_reg + 10'd1;
          if (mb_last) begin
            mb_next   = {MB_COUNT_W{1'b0}};
            left_next = left_reg - TILE_SAMPLES_W;
          end else begin
            mb_next = mb_reg + 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      running_reg     <= 1'b0;
      lane_reg        <= 1'b0;
      line_reg        <= 4'd0;
      mb_reg          <= {MB_COUNT_W{1'b0}};
      row_reg         <= 9'd0;
      col_reg         <= 10'd0;
      left_reg        <= 14'd0;
      h_left_reg      <= 13'd0;
      group_mb_reg    <= 3'd0;
      group_left_reg  <= 10'd0;
      first_slice_reg <= 18'd0;
      field_row_reg   <= 9'd0;
      second_reg      <= 1'b0;
    end else begin
      running_reg     <= running_next;
      lane_reg        <= lane_next;
      line_reg        <= line_next;
      mb_reg          <= mb_next;
      row_reg         <= row_next;
      col_reg         <= col_next;
      left_reg        <= left_next;
      h_left_reg      <= h_left_next;
      group_mb_reg    <= group_mb_next;
      group_left_reg  <= group_left_next;
      first_slice_reg <= first_slice_next;
      field_row_reg   <= field_row_next;
      second_reg      <= second_next;
    end
  end

  // Follow each read across the ring latency
  assign op_in = {mask, lx[READ_SHIFT-1:0], tag, place};
  assign {op_mask, op_rep, op_tag, op_place} = op_late_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      valid_reg <= 2'b00;
      push_reg  <= 2'b00;
    end else begin
      valid_reg <= {valid_reg[0], issue};
      push_reg  <= {push_reg[0], line_end};
    end
  end

  always @(posedge gclk) begin
    if (issue) begin
      op_early_reg <= op_in;
    end
    if (valid_reg[0]) begin
      op_late_reg <= op_early_reg;
    end
  end

  // Replicate the tail and mask to the bit depth
  assign edge_sample = rd_data[op_rep*16+:12];

  generate
    for (sample = 0; sample < READ_SAMPLES; sample = sample + 1) begin : g_sample
      wire [11:0] container;

      assign container = op_mask[sample] ? edge_sample : rd_data[sample*16+:12];
      assign beat_out[sample*12+:12] = cfg_depth12 ? container : {2'b00, container[9:0]};
    end
  endgenerate

  // Join the two halves of a line on the narrow bus
  generate
    if (SAMPLE_SHIFT >= 4) begin : g_line_256
      assign line_out = beat_out;
    end else begin : g_line_128
      reg [SAMPLE_OUT_W-1:0] left_half_reg;

      always @(posedge gclk) begin
        if (valid_reg[1] && !push_reg[1]) begin
          left_half_reg <= beat_out;
        end
      end

      assign line_out = {beat_out, left_half_reg};
    end
  endgenerate

  // Queue lines for the alpha coder
  rsl_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (gclk),
      .rst    (rst || clear),
      .s_valid(push_reg[1]),
      .s_ready(out_ready),
      .s_data ({op_place, op_tag, line_out}),
      .m_valid(out_valid),
      .m_ready(m_ready),
      .m_data (out_data),
      .level  (out_level)
  );

  assign busy = (|valid_reg) || out_valid;
  assign m_valid = out_valid && !clear && !rst;
  assign m_data = out_data[0+:16*12];
  assign m_tag = out_data[16*12+:ALPHA_TAG_W];
  assign m_place = out_data[16*12+ALPHA_TAG_W+:PLACE_W];

endmodule
