// Macroblock sequencer of the tile rings

module rsl_fetch_seq #(
    parameter RD_DATA_W    = 256,
    parameter MAX_SLICE_MB = 8,
    parameter NUM_LANES    = 2
) (
    input  wire        clk,
    input  wire        rst,
    input  wire        start,
    input  wire        stop,
    input  wire        cfg_chroma444,
    input  wire [ 1:0] cfg_slice_log2,
    input  wire [ 9:0] cfg_mb_cols,
    input  wire [ 8:0] cfg_mb_rows,
    input  wire        cfg_interlaced,
    input  wire        cfg_bottom_first,
    input  wire [ 8:0] cfg_field_rows,
    input  wire [12:0] cfg_first_height,
    input  wire [12:0] cfg_second_height,
    input  wire [13:0] cfg_y_width,
    input  wire [13:0] cfg_c_width,
    input  wire        issue_ok,
    output wire        running,
    output wire        frame_done,

    // Tile rings
    input  wire                                    y_ready,
    input  wire                                    c_ready,
    output wire                                    y_done,
    output wire                                    c_done,
    output wire                                    y_rd_en,
    output wire [((RD_DATA_W == 512) ? 9 : 8)-1:0] y_rd_addr,
    output wire                                    c_rd_en,
    output wire [((RD_DATA_W == 512) ? 9 : 8)-1:0] c_rd_addr,

    // Beat operation, two cycles ahead of the ring data
    output wire                                    m_op_valid,
    output wire                                    m_op_luma,
    output wire [                             1:0] m_op_half,
    output wire [                            15:0] m_op_mask,
    output wire [((RD_DATA_W >= 256) ? 4 : 3)-1:0] m_op_rep,
    output wire                                    m_op_left,
    output wire                                    m_op_push,
    output wire [                            31:0] m_op_tag,
    output wire [                            39:0] m_op_place
);

  `include "rsl_defs.vh"

  localparam SAMPLE_SHIFT = (RD_DATA_W == 512) ? 5 : ((RD_DATA_W == 256) ? 4 : 3);
  localparam READ_SHIFT = (SAMPLE_SHIFT > 4) ? 4 : SAMPLE_SHIFT;
  localparam GROUP_SHIFT = READ_SHIFT - 3;
  localparam LX_W = SAMPLE_SHIFT + 4;
  localparam GROUP_W = LX_W - 3;
  localparam MB_W = LX_W - 4;
  localparam WORD_W = LX_W - READ_SHIFT;
  localparam MB_COUNT_W = (SAMPLE_SHIFT > 4) ? 6 : 5;
  localparam TILE_SAMPLES = 1 << LX_W;
  localparam Y_TILE_MBS = TILE_SAMPLES / 16;
  localparam [13:0] TILE_SAMPLES_W = TILE_SAMPLES;
  localparam [LX_W-1:0] LX_FULL = TILE_SAMPLES - 1;
  localparam [MB_COUNT_W-1:0] Y_MB_LAST = Y_TILE_MBS - 1;
  localparam [MB_COUNT_W-1:0] C422_MB_LAST = 2 * Y_TILE_MBS - 1;
  localparam [4:0] LUMA_STEP_LAST = (SAMPLE_SHIFT >= 4) ? 5'd15 : 5'd31;
  localparam [9:0] GROUP_MBS_MAX = MAX_SLICE_MB[9:0];

  reg                   running_reg;
  reg                   running_next;
  reg                   chroma_reg;
  reg                   chroma_next;
  reg  [           4:0] step_reg;
  reg  [           4:0] step_next;
  reg  [           8:0] row_reg;
  reg  [           8:0] row_next;
  reg  [           9:0] col_reg;
  reg  [           9:0] col_next;
  reg  [MB_COUNT_W-1:0] y_mb_reg;
  reg  [MB_COUNT_W-1:0] y_mb_next;
  reg  [MB_COUNT_W-1:0] c_mb_reg;
  reg  [MB_COUNT_W-1:0] c_mb_next;
  reg  [          13:0] y_left_reg;
  reg  [          13:0] y_left_next;
  reg  [          13:0] c_left_reg;
  reg  [          13:0] c_left_next;
  reg  [          12:0] h_left_reg;
  reg  [          12:0] h_left_next;
  reg  [           2:0] group_mb_reg;
  reg  [           2:0] group_mb_next;
  reg  [           9:0] group_left_reg;
  reg  [           9:0] group_left_next;
  reg  [          17:0] first_slice_reg;
  reg  [          17:0] first_slice_next;
  reg  [           8:0] field_row_reg;
  reg  [           8:0] field_row_next;
  reg                   second_reg;
  reg                   second_next;

  wire                  triple;
  wire                  issue;
  wire                  step_last;
  wire                  mb_end;
  wire                  col_last;
  wire                  row_last;
  wire                  field_last;
  wire                  y_mb_last;
  wire                  c_mb_last;
  wire [           3:0] line;
  wire [           3:0] last_line;
  wire [           3:0] line_eff;
  wire                  half;
  wire                  lane_sel;
  wire [           1:0] pair;
  wire                  pair_last;
  wire [      LX_W-1:0] y_lx;
  wire [      LX_W-1:0] c_lx;
  wire [      LX_W-1:0] lx;
  wire [   GROUP_W-1:0] y_group0;
  wire [   GROUP_W-1:0] y_group1;
  wire [   GROUP_W-1:0] c_group;
  wire [   GROUP_W-1:0] group0;
  wire [   GROUP_W-1:0] group1;
  wire [    WORD_W-1:0] y_word;
  wire [    WORD_W-1:0] c_word;
  wire [    WORD_W-1:0] y_last_word;
  wire [    WORD_W-1:0] c_last_word;
  wire [    WORD_W-1:0] y_word_eff;
  wire [    WORD_W-1:0] c_word_eff;
  wire [           3:0] group_mbs;
  wire [           3:0] slice_round;
  wire [           3:0] group_slices;
  wire                  group_end;
  wire                  frame_last_group;
  wire [           9:0] group_left_rest;
  wire                  tile_end;
  wire                  y_proxy_last;
  wire                  c_proxy_last;
  wire [           7:0] proxy_lx;
  wire                  parity;

  // Mark lane samples beyond the plane's last column
  function [7:0] tail_mask;
    input [GROUP_W-1:0] group;
    input [LX_W-1:0] last;
    integer i;
    reg [2:0] index;
    begin
      tail_mask = 8'd0;
      for (i = 0; i < 8; i = i + 1) begin
        index = i[2:0];
        tail_mask[i] = ({group, index} > last);
      end
    end
  endfunction

  // Check the position
  assign step_last = chroma_reg ? (step_reg == (cfg_chroma444 ? 5'd31 : 5'd15)) :
      (step_reg == LUMA_STEP_LAST);
  assign col_last = (col_reg == cfg_mb_cols - 10'd1);
  assign row_last = (row_reg == cfg_mb_rows - 9'd1);
  assign field_last = cfg_interlaced && (row_reg == cfg_field_rows - 9'd1);
  assign y_mb_last = (y_mb_reg == Y_MB_LAST);
  assign c_mb_last = (c_mb_reg == (cfg_chroma444 ? Y_MB_LAST : C422_MB_LAST));

  // Read luma, Cb and Cr lines together in 4:4:4 on three lanes
  assign triple = (NUM_LANES == 3) && cfg_chroma444;

  assign issue = running_reg && issue_ok && (chroma_reg ? c_ready : (y_ready && (!triple || c_ready)));
  assign mb_end = issue && (chroma_reg || triple) && step_last;

  // Find the line, half and pair of this beat
  generate
    if (SAMPLE_SHIFT >= 4) begin : g_line_256
      assign line = (chroma_reg && cfg_chroma444) ? {step_reg[4], step_reg[2:0]} : step_reg[3:0];
      assign lane_sel = 1'b0;
    end else begin : g_line_128
      assign line = chroma_reg ? (cfg_chroma444 ? {step_reg[4], step_reg[2:0]} : step_reg[3:0]) :
          step_reg[4:1];
      assign lane_sel = step_reg[0];
    end
  endgenerate

  assign half = step_reg[3];
  assign pair = (chroma_reg && cfg_chroma444) ? step_reg[4:3] : {1'b0, line[3]};
  assign pair_last = chroma_reg && (pair == (cfg_chroma444 ? 2'd3 : 2'd1));
  assign last_line = (h_left_reg > 13'd15) ? 4'd15 : h_left_reg[3:0] - 4'd1;
  assign line_eff = (line > last_line) ? last_line : line;

  // Find the last column inside each tile
  assign y_lx = (y_left_reg > TILE_SAMPLES_W) ? LX_FULL : y_left_reg[LX_W-1:0] - 1'b1;
  assign c_lx = (c_left_reg > TILE_SAMPLES_W) ? LX_FULL : c_left_reg[LX_W-1:0] - 1'b1;
  assign lx = chroma_reg ? c_lx : y_lx;

  // Map eight-sample groups to slot words
  assign y_group0 = {y_mb_reg[MB_W-1:0], 1'b0};
  assign y_group1 = {y_mb_reg[MB_W-1:0], 1'b1};
  assign c_group = cfg_chroma444 ? {c_mb_reg[MB_W-1:0], half} : c_mb_reg[GROUP_W-1:0];
  assign group0 = chroma_reg ? c_group : y_group0;
  assign group1 = chroma_reg ? c_group : y_group1;

  generate
    if (SAMPLE_SHIFT >= 4) begin : g_word_256
      assign y_word = y_group0[GROUP_W-1:GROUP_SHIFT];
      assign c_word = c_group[GROUP_W-1:GROUP_SHIFT];
    end else begin : g_word_128
      assign y_word = lane_sel ? y_group1 : y_group0;
      assign c_word = c_group;
    end
  endgenerate

  assign y_last_word = y_lx[LX_W-1:READ_SHIFT];
  assign c_last_word = c_lx[LX_W-1:READ_SHIFT];
  assign y_word_eff = (y_word > y_last_word) ? y_last_word : y_word;
  assign c_word_eff = (c_word > c_last_word) ? c_last_word : c_word;

  // Read and release the rings
  assign y_rd_en = issue && !chroma_reg;
  assign y_rd_addr = {line_eff, y_word_eff};
  assign c_rd_en = issue && (chroma_reg || triple);
  assign c_rd_addr = {line_eff, c_word_eff};
  assign y_done = issue && !chroma_reg && step_last && (y_mb_last || col_last);
  assign c_done = mb_end && (c_mb_last || col_last);

  // Track the group geometry
  assign group_mbs = (group_left_reg > GROUP_MBS_MAX) ? GROUP_MBS_MAX[3:0] : group_left_reg[3:0];
  assign slice_round = (4'd1 << cfg_slice_log2) - 4'd1;
  assign group_slices = (group_mbs + slice_round) >> cfg_slice_log2;
  assign group_end = ({1'b0, group_mb_reg} == group_mbs - 4'd1);
  assign frame_last_group = row_last && (group_left_reg <= GROUP_MBS_MAX);
  assign group_left_rest = group_left_reg - {6'd0, group_mbs};

  // Describe the beat operation
  assign m_op_valid = issue;
  assign m_op_luma = !chroma_reg;
  assign m_op_half = (SAMPLE_SHIFT >= 4) ? {group1[0], group0[0]} : 2'b00;
  assign m_op_mask = {tail_mask(group1, lx), tail_mask(group0, lx)};
  assign m_op_rep = lx[READ_SHIFT-1:0];
  assign m_op_left = (SAMPLE_SHIFT >= 4) || chroma_reg || !lane_sel;
  assign m_op_push = (SAMPLE_SHIFT >= 4) || chroma_reg || lane_sel;

  assign m_op_tag[TAG_COMP] = chroma_reg;
  assign m_op_tag[TAG_PAIR_LSB+:TAG_PAIR_W] = pair;
  assign m_op_tag[TAG_MB_LSB+:TAG_MB_W] = group_mb_reg;
  assign m_op_tag[TAG_MB_LAST_PAIR] = pair_last;
  assign m_op_tag[TAG_GROUP_LAST_MB] = group_end;
  assign m_op_tag[TAG_FRAME_LAST_GROUP] = frame_last_group;
  assign m_op_tag[TAG_GROUP_MBS_LSB+:TAG_GROUP_MBS_W] = group_mbs;
  assign m_op_tag[TAG_FIRST_SLICE_LSB+:SLICE_W] = first_slice_reg;
  assign m_op_tag[TAG_W-1] = 1'b0;

  // Place the beat for the proxy, whose tiles are at most 256 samples wide
  generate
    if (LX_W > 8) begin : g_proxy_half
      assign y_proxy_last = (y_mb_reg[3:0] == 4'd15);
      assign c_proxy_last = cfg_chroma444 ? (c_mb_reg[3:0] == 4'd15) : (c_mb_reg[4:0] == 5'd31);
      assign proxy_lx = (lx[8] && !group0[GROUP_W-1]) ? 8'd255 : lx[7:0];
    end else if (LX_W == 8) begin : g_proxy_whole
      assign y_proxy_last = y_mb_last;
      assign c_proxy_last = c_mb_last;
      assign proxy_lx = lx;
    end else begin : g_proxy_narrow
      assign y_proxy_last = y_mb_last;
      assign c_proxy_last = c_mb_last;
      assign proxy_lx = {{(8 - LX_W) {1'b0}}, lx};
    end
  endgenerate

  assign tile_end = step_last && (chroma_reg ? (c_proxy_last || col_last) :
      (y_proxy_last || col_last));
  assign parity = cfg_interlaced && (cfg_bottom_first ^ second_reg);

  assign m_op_place[PLACE_CHROMA] = chroma_reg;
  assign m_op_place[PLACE_HALF] = chroma_reg && cfg_chroma444 && half;
  assign m_op_place[PLACE_LINE_LSB+:PLACE_LINE_W] = line;
  assign m_op_place[PLACE_COL_LSB+:PLACE_COL_W] = col_reg;
  assign m_op_place[PLACE_COL_LAST] = col_last;
  assign m_op_place[PLACE_TILE_END] = tile_end;
  assign m_op_place[PLACE_ROW_LSB+:PLACE_ROW_W] = field_row_reg;
  assign m_op_place[PLACE_FIELD] = parity;
  assign m_op_place[PLACE_LAST_LINE_LSB+:PLACE_LAST_LINE_W] = last_line;
  assign m_op_place[PLACE_LAST_X_LSB+:PLACE_LAST_X_W] = proxy_lx;

  assign running = running_reg;
  assign frame_done = mb_end && col_last && row_last;

  // Advance beat, macroblock, tile and group
  always @(*) begin
    running_next     = running_reg;
    chroma_next      = chroma_reg;
    step_next        = step_reg;
    row_next         = row_reg;
    col_next         = col_reg;
    y_mb_next        = y_mb_reg;
    c_mb_next        = c_mb_reg;
    y_left_next      = y_left_reg;
    c_left_next      = c_left_reg;
    h_left_next      = h_left_reg;
    group_mb_next    = group_mb_reg;
    group_left_next  = group_left_reg;
    first_slice_next = first_slice_reg;
    field_row_next   = field_row_reg;
    second_next      = second_reg;

    if (start) begin
      running_next     = 1'b1;
      chroma_next      = 1'b0;
      step_next        = 5'd0;
      row_next         = 9'd0;
      col_next         = 10'd0;
      y_mb_next        = {MB_COUNT_W{1'b0}};
      c_mb_next        = {MB_COUNT_W{1'b0}};
      y_left_next      = cfg_y_width;
      c_left_next      = cfg_c_width;
      h_left_next      = cfg_first_height;
      group_mb_next    = 3'd0;
      group_left_next  = cfg_mb_cols;
      first_slice_next = 18'd0;
      field_row_next   = 9'd0;
      second_next      = 1'b0;
    end else if (stop) begin
      running_next = 1'b0;
    end else if (issue) begin
      step_next = step_reg + 5'd1;
      if (step_last) begin
        step_next   = 5'd0;
        chroma_next = !chroma_reg && !triple;
      end

      if (mb_end) begin
        if (group_end) begin
          group_mb_next    = 3'd0;
          group_left_next  = group_left_rest;
          first_slice_next = first_slice_reg + {14'd0, group_slices};
        end else begin
          group_mb_next = group_mb_reg + 3'd1;
        end

        if (col_last) begin
          running_next    = !row_last;
          row_next        = row_reg + 9'd1;
          col_next        = 10'd0;
          y_mb_next       = {MB_COUNT_W{1'b0}};
          c_mb_next       = {MB_COUNT_W{1'b0}};
          y_left_next     = cfg_y_width;
          c_left_next     = cfg_c_width;
          h_left_next     = field_last ? cfg_second_height : h_left_reg - 13'd16;
          group_left_next = cfg_mb_cols;
          field_row_next  = field_last ? 9'd0 : field_row_reg + 9'd1;
          second_next     = second_reg || field_last;
        end else begin
          col_next = col_reg + 10'd1;
          if (y_mb_last) begin
            y_mb_next   = {MB_COUNT_W{1'b0}};
            y_left_next = y_left_reg - TILE_SAMPLES_W;
          end else begin
            y_mb_next = y_mb_reg + 1'b1;
          end
          if (c_mb_last) begin
            c_mb_next   = {MB_COUNT_W{1'b0}};
            c_left_next = c_left_reg - TILE_SAMPLES_W;
          end else begin
            c_mb_next = c_mb_reg + 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      running_reg     <= 1'b0;
      chroma_reg      <= 1'b0;
      step_reg        <= 5'd0;
      row_reg         <= 9'd0;
      col_reg         <= 10'd0;
      y_mb_reg        <= {MB_COUNT_W{1'b0}};
      c_mb_reg        <= {MB_COUNT_W{1'b0}};
      y_left_reg      <= 14'd0;
      c_left_reg      <= 14'd0;
      h_left_reg      <= 13'd0;
      group_mb_reg    <= 3'd0;
      group_left_reg  <= 10'd0;
      first_slice_reg <= 18'd0;
      field_row_reg   <= 9'd0;
      second_reg      <= 1'b0;
    end else begin
      running_reg     <= running_next;
      chroma_reg      <= chroma_next;
      step_reg        <= step_next;
      row_reg         <= row_next;
      col_reg         <= col_next;
      y_mb_reg        <= y_mb_next;
      c_mb_reg        <= c_mb_next;
      y_left_reg      <= y_left_next;
      c_left_reg      <= c_left_next;
      h_left_reg      <= h_left_next;
      group_mb_reg    <= group_mb_next;
      group_left_reg  <= group_left_next;
      first_slice_reg <= first_slice_next;
      field_row_reg   <= field_row_next;
      second_reg      <= second_next;
    end
  end

endmodule
