// Rossland-VENC forward DCT

module rsl_dct #(
    parameter TAG_W = 32
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             flush,
    input  wire [      1:0] gate_en,
    output wire [      1:0] active,
    input  wire             s_row_valid,
    output wire             s_row_ready,
    input  wire [16*12-1:0] s_row_data,
    input  wire [TAG_W-1:0] s_row_tag,
    output wire             m_coef_valid,
    input  wire             m_coef_ready,
    output wire [ 8*32-1:0] m_coef_data,
    output wire [      2:0] m_coef_col,
    output wire [TAG_W-1:0] m_coef_tag
);

  localparam LANES = 2;
  localparam LANE_IN_W = 8 * 12;
  localparam LANE_OUT_W = 8 * 16;
  localparam COEF_W = 16;
  localparam BEAT_W = 8 * 32;
  localparam [2:0] LAST = 3'd7;

  // Output FIFO holds everything the column pass may have in flight, so the
  // column pass never stalls and credits decide when a column is read.
  localparam OUT_DEPTH = 5;
  localparam OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam TAG_DEPTH = 4;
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
  wire [LANE_OUT_W-1:0] lane_coefs[0:LANES-1];

  // Row landing waits while its bank still holds an unread block
  wire row_hold = row3_valid_reg && full_reg[land_bank_reg];
  wire land = row3_valid_reg && !row_hold;
  wire accept = s_row_valid && s_row_ready;

  // Read a column when its block is complete and the output FIFO has room
  wire [1:0] in_flight = {1'b0, col1_valid_reg} + {1'b0, col2_valid_reg} + {1'b0, col3_valid_reg};
  wire [OUT_LEVEL_W:0] committed = {1'b0, out_level} + {{(OUT_LEVEL_W - 1) {1'b0}}, in_flight};
  wire issue = full_reg[read_bank_reg] && (committed < OUT_DEPTH);
  wire pop = m_coef_valid && m_coef_ready;

  assign s_row_ready = !clear && !row_hold;
  assign m_coef_valid = out_valid && !clear;
  assign m_coef_col = out_col_reg;
  assign active = {LANES{s_row_valid || row1_valid_reg || row2_valid_reg || row3_valid_reg ||
      (|full_reg) || col1_valid_reg || col2_valid_reg || col3_valid_reg}};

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
      row1_valid_next = accept;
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
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      rsl_dct_lane u_lane (
          .clk      (clk),
          .gate_en  (gate_en[lane]),
          .row_hold (row_hold),
          .row_valid(s_row_valid),
          .samples  (s_row_data[LANE_IN_W*lane+:LANE_IN_W]),
          .land_en  (land),
          .land_bank(land_bank_reg),
          .land_row (land_row_reg),
          .read_bank(read_bank_reg),
          .read_col (read_col_reg),
          .read_en  (issue),
          .coefs    (lane_coefs[lane])
      );
    end
  endgenerate

  // Pair the lanes' coefficients of each vertical frequency
  genvar pair;
  generate
    for (pair = 0; pair < 8; pair = pair + 1) begin : g_pair
      assign beat[32*pair+:32] = {
        lane_coefs[1][COEF_W*pair+:COEF_W], lane_coefs[0][COEF_W*pair+:COEF_W]
      };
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
      .s_valid(accept && in_row_reg == 3'd0),
      .s_ready(tag_ready),
      .s_data (s_row_tag),
      .m_valid(tag_valid),
      .m_ready(pop && out_col_reg == LAST),
      .m_data (m_coef_tag),
      .level  (tag_level)
  );

endmodule
