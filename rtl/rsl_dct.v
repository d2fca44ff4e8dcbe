// Rossland-VENC forward DCT

module rsl_dct #(
    parameter TAG_W = 32,
    parameter NUM_LANES = 2,
    // Row beat width, ROW_W of rsl_lanes.vh
    parameter ROW_DATA_W = ((NUM_LANES == 3) ? 3 : 1) * 16 * 12
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  flush,
    // Read on three lanes only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                  cfg_chroma444,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ NUM_LANES-1:0] gate_en,
    output wire [ NUM_LANES-1:0] active,
    input  wire                  s_row_valid,
    output wire                  s_row_ready,
    input  wire [ROW_DATA_W-1:0] s_row_data,
    input  wire [     TAG_W-1:0] s_row_tag,
    output wire                  m_coef_valid,
    input  wire                  m_coef_ready,
    output wire [      8*32-1:0] m_coef_data,
    output wire [           2:0] m_coef_col,
    output wire [     TAG_W-1:0] m_coef_tag,
    output wire                  m_luma_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                  m_luma_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [      8*32-1:0] m_luma_data,
    output wire [           2:0] m_luma_col,
    output wire [     TAG_W-1:0] m_luma_tag
);

  localparam LANE_IN_W = 8 * 12;
  localparam LANE_OUT_W = 8 * 16;
  localparam COEF_W = 16;
  localparam BEAT_W = 8 * 32;
  localparam [2:0] LAST = 3'd7;

  // Output FIFO holds everything the column pass may have in flight, so the
  // column pass never stalls and credits decide when a column is read.
  localparam OUT_DEPTH = 5;
  localparam OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);

  // Three lanes in 4:4:4 keep a tag per chroma block pair, up to five of them
  localparam TAG_DEPTH = (NUM_LANES == 3) ? 6 : 4;
  localparam TAG_LEVEL_W = $clog2(TAG_DEPTH + 1);

  wire clear = rst || flush;

  reg [2:0] in_row_reg;
  reg [2:0] in_row_next;
  reg row1_valid_reg;
  reg row1_valid_next;
  reg row2_valid_reg;
  reg row2_valid_next;
  reg row3_valid_reg;
  reg row3_valid_next;
  reg [2:0] land_row_reg;
  reg [2:0] land_row_next;
  reg land_bank_reg;
  reg land_bank_next;
  reg [1:0] full_reg;
  reg [1:0] full_next;
  reg read_bank_reg;
  reg read_bank_next;
  reg [2:0] read_col_reg;
  reg [2:0] read_col_next;
  reg col1_valid_reg;
  reg col1_valid_next;
  reg col2_valid_reg;
  reg col2_valid_next;
  reg col3_valid_reg;
  reg col3_valid_next;
  reg [2:0] out_col_reg;
  reg [2:0] out_col_next;

  wire [OUT_LEVEL_W-1:0] out_level;
  wire out_valid;
  wire out_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Credits and the block count bound these, the checker watches them
  wire out_room;
  wire tag_ready;
  wire tag_valid;
  wire [TAG_LEVEL_W-1:0] tag_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BEAT_W-1:0] beat;
  wire [NUM_LANES*LANE_IN_W-1:0] lane_samples;
  wire [NUM_LANES*LANE_OUT_W-1:0] lane_coefs;
  wire [NUM_LANES-1:0] lane_row_valid;
  wire [NUM_LANES-1:0] lane_land;
  wire [NUM_LANES-1:0] lane_read;
  wire [LANE_OUT_W-1:0] low_coefs;
  wire [LANE_OUT_W-1:0] high_coefs;
  wire luma_room;
  wire tag_push;
  wire [TAG_W-1:0] tag_data;

  // Row landing waits while its bank still holds an unread block
  wire row_hold = row3_valid_reg && full_reg[land_bank_reg];
  wire land = row3_valid_reg && !row_hold;
  wire accept = s_row_valid && s_row_ready;
  wire row_take;

  // Read a column when its block is complete and the output FIFOs have room
  wire [1:0] in_flight = {1'b0, col1_valid_reg} + {1'b0, col2_valid_reg} + {1'b0, col3_valid_reg};
  wire [OUT_LEVEL_W:0] committed = {1'b0, out_level} + {{(OUT_LEVEL_W - 1) {1'b0}}, in_flight};
  wire issue = full_reg[read_bank_reg] && (committed < OUT_DEPTH) && luma_room;
  wire pop = m_coef_valid && m_coef_ready;
  wire busy = s_row_valid || row1_valid_reg || row2_valid_reg || row3_valid_reg || (|full_reg) ||
      col1_valid_reg || col2_valid_reg || col3_valid_reg;

  assign m_coef_valid = out_valid && !clear;
  assign m_coef_col   = out_col_reg;

  // Advance row, bank and column state
  always @(*) begin
    in_row_next     = in_row_reg;
    row1_valid_next = row1_valid_reg;
    row2_valid_next = row2_valid_reg;
    row3_valid_next = row3_valid_reg;
    land_row_next   = land_row_reg;
    land_bank_next  = land_bank_reg;
    full_next       = full_reg;
    read_bank_next  = read_bank_reg;
    read_col_next   = read_col_reg;
    out_col_next    = out_col_reg;

    if (accept) begin
      in_row_next = in_row_reg + 3'd1;
    end

    if (!row_hold) begin
      row1_valid_next = row_take;
      row2_valid_next = row1_valid_reg;
      row3_valid_next = row2_valid_reg;
    end

    if (land) begin
      land_row_next = land_row_reg + 3'd1;
      if (land_row_reg == LAST) begin
        land_bank_next = !land_bank_reg;
        full_next[land_bank_reg] = 1'b1;
      end
    end

    if (issue) begin
      read_col_next = read_col_reg + 3'd1;
      if (read_col_reg == LAST) begin
        read_bank_next = !read_bank_reg;
        full_next[read_bank_reg] = 1'b0;
      end
    end

    col1_valid_next = issue;
    col2_valid_next = col1_valid_reg;
    col3_valid_next = col2_valid_reg;

    if (pop) begin
      out_col_next = out_col_reg + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      in_row_reg     <= 3'd0;
      row1_valid_reg <= 1'b0;
      row2_valid_reg <= 1'b0;
      row3_valid_reg <= 1'b0;
      land_row_reg   <= 3'd0;
      land_bank_reg  <= 1'b0;
      full_reg       <= 2'b00;
      read_bank_reg  <= 1'b0;
      read_col_reg   <= 3'd0;
      col1_valid_reg <= 1'b0;
      col2_valid_reg <= 1'b0;
      col3_valid_reg <= 1'b0;
      out_col_reg    <= 3'd0;
    end else begin
      in_row_reg     <= in_row_next;
      row1_valid_reg <= row1_valid_next;
      row2_valid_reg <= row2_valid_next;
      row3_valid_reg <= row3_valid_next;
      land_row_reg   <= land_row_next;
      land_bank_reg  <= land_bank_next;
      full_reg       <= full_next;
      read_bank_reg  <= read_bank_next;
      read_col_reg   <= read_col_next;
      col1_valid_reg <= col1_valid_next;
      col2_valid_reg <= col2_valid_next;
      col3_valid_reg <= col3_valid_next;
      out_col_reg    <= out_col_next;
    end
  end

  // Lanes
  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      rsl_dct_lane u_lane (
          .clk      (clk),
          .gate_en  (gate_en[lane]),
          .row_hold (row_hold),
          .row_valid(lane_row_valid[lane]),
          .samples  (lane_samples[LANE_IN_W*lane+:LANE_IN_W]),
          .land_en  (lane_land[lane]),
          .land_bank(land_bank_reg),
          .land_row (land_row_reg),
          .read_bank(read_bank_reg),
          .read_col (read_col_reg),
          .read_en  (lane_read[lane]),
          .coefs    (lane_coefs[LANE_OUT_W*lane+:LANE_OUT_W])
      );
    end
  endgenerate

  generate
    if (NUM_LANES == 3) begin : g_three
      wire                   planar = cfg_chroma444;
      wire                   feed_ready;
      wire                   feed_valid;
      wire [3*LANE_IN_W-1:0] feed_samples;
      wire                   feed_held;
      wire                   chroma_tag_push;
      wire [           31:0] chroma_tag;
      wire                   luma_tag_push;
      wire [OUT_LEVEL_W-1:0] luma_level;
      wire                   luma_busy;
      reg                    read_right_reg;
      reg                    col1_right_reg;
      reg                    col2_right_reg;
      reg                    col3_right_reg;

      if (TAG_W != 32) begin : g_bad_tag
        $error(
            "rsl_dct: three lanes rewrite the block-pair tag of rsl_defs.vh, so TAG_W must be 32"
        );
      end

      // Take rows from the line feed in 4:4:4, else straight from the stream
      // into lanes 0 and 1. Lane 2 is then held still and its gate can stay
      // closed.
      wire row_valid = planar ? feed_valid : s_row_valid;

      assign row_take = row_valid && !row_hold && !clear;
      assign s_row_ready = planar ? feed_ready : !clear && !row_hold;
      assign lane_row_valid = planar ? {3{feed_valid}} : {1'b0, {2{s_row_valid}}};
      assign lane_samples = planar ? feed_samples : {{LANE_IN_W{1'b0}}, s_row_data[0+:2*LANE_IN_W]};
      assign lane_land = {land && planar, {2{land}}};
      assign lane_read = {issue && planar, {2{issue}}};

      rsl_dct_feed #(
          .NUM_LANES (NUM_LANES),
          .ROW_DATA_W(ROW_DATA_W)
      ) u_feed (
          .clk            (clk),
          .clear          (clear),
          .gate_en        (gate_en),
          .s_valid        (s_row_valid && planar),
          .s_ready        (feed_ready),
          .s_data         (s_row_data),
          .s_tag          (s_row_tag),
          .m_valid        (feed_valid),
          .m_take         (row_take && planar),
          .m_samples      (feed_samples),
          .chroma_tag_push(chroma_tag_push),
          .chroma_tag     (chroma_tag),
          .luma_tag_push  (luma_tag_push),
          .held           (feed_held)
      );

      // Track which block of a line group is read, left (2i) or right (2i+1)
      always @(posedge clk) begin
        if (clear) begin
          read_right_reg <= 1'b0;
          col1_right_reg <= 1'b0;
          col2_right_reg <= 1'b0;
          col3_right_reg <= 1'b0;
        end else begin
          if (issue && planar && read_col_reg == LAST) begin
            read_right_reg <= !read_right_reg;
          end
          col1_right_reg <= issue && planar && read_right_reg;
          col2_right_reg <= col1_right_reg;
          col3_right_reg <= col2_right_reg;
        end
      end

      // Read a right block only while the luma FIFO has room for its columns
      wire [1:0] right_in_flight = {1'b0, col1_right_reg} + {1'b0, col2_right_reg} +
          {1'b0, col3_right_reg};
      wire [OUT_LEVEL_W:0] luma_committed = {1'b0, luma_level} +
          {{(OUT_LEVEL_W - 1) {1'b0}}, right_in_flight};

      assign luma_room = !(planar && read_right_reg) || (luma_committed < OUT_DEPTH);

      rsl_dct_luma #(
          .DEPTH(OUT_DEPTH)
      ) u_luma (
          .clk      (clk),
          .clear    (clear),
          .gate_en  (gate_en[0]),
          .col_valid(col3_valid_reg && planar),
          .col_right(col3_right_reg),
          .coefs    (lane_coefs[0+:LANE_OUT_W]),
          .tag_push (luma_tag_push),
          .tag      (s_row_tag),
          .level    (luma_level),
          .busy     (luma_busy),
          .m_valid  (m_luma_valid),
          .m_ready  (m_luma_ready),
          .m_data   (m_luma_data),
          .m_col    (m_luma_col),
          .m_tag    (m_luma_tag)
      );

      // Pair Cb with Cr in 4:4:4, else the left block with the right one
      assign low_coefs = planar ? lane_coefs[LANE_OUT_W+:LANE_OUT_W] : lane_coefs[0+:LANE_OUT_W];
      assign high_coefs = planar ? lane_coefs[2*LANE_OUT_W+:LANE_OUT_W] :
          lane_coefs[LANE_OUT_W+:LANE_OUT_W];

      assign tag_push = planar ? chroma_tag_push : accept && in_row_reg == 3'd0;
      assign tag_data = planar ? chroma_tag : s_row_tag;

      assign active = {
        planar && (busy || feed_held || luma_busy), {2{busy || feed_held || luma_busy}}
      };
    end else begin : g_two
      assign row_take = accept;
      assign s_row_ready = !clear && !row_hold;
      assign lane_row_valid = {NUM_LANES{s_row_valid}};
      assign lane_samples = s_row_data[0+:NUM_LANES*LANE_IN_W];
      assign lane_land = {NUM_LANES{land}};
      assign lane_read = {NUM_LANES{issue}};
      assign luma_room = 1'b1;
      assign low_coefs = lane_coefs[0+:LANE_OUT_W];
      assign high_coefs = lane_coefs[LANE_OUT_W+:LANE_OUT_W];
      assign tag_push = accept && in_row_reg == 3'd0;
      assign tag_data = s_row_tag;
      assign active = {NUM_LANES{busy}};

      // Two lanes carry nothing on the luma stream
      assign m_luma_valid = 1'b0;
      assign m_luma_data = {BEAT_W{1'b0}};
      assign m_luma_col = 3'd0;
      assign m_luma_tag = {TAG_W{1'b0}};
    end
  endgenerate

  // Pair the lanes' coefficients of each vertical frequency
  genvar pair;
  generate
    for (pair = 0; pair < 8; pair = pair + 1) begin : g_pair
      assign beat[32*pair+:32] = {high_coefs[COEF_W*pair+:COEF_W], low_coefs[COEF_W*pair+:COEF_W]};
    end
  endgenerate

  // Output and tag FIFOs
  assign out_ready = m_coef_ready && !clear;

  rsl_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk    (clk),
      .rst    (clear),
      .s_valid(col3_valid_reg),
      .s_ready(out_room),
      .s_data (beat),
      .m_valid(out_valid),
      .m_ready(out_ready),
      .m_data (m_coef_data),
      .level  (out_level)
  );

  // One tag per block pair, pushed with its first row and popped after its last beat
  rsl_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk    (clk),
      .rst    (clear),
      .s_valid(tag_push),
      .s_ready(tag_ready),
      .s_data (tag_data),
      .m_valid(tag_valid),
      .m_ready(pop && out_col_reg == LAST),
      .m_data (m_coef_tag),
      .level  (tag_level)
  );

endmodule
