// DCT luma pairs of three lanes

module rsl_dct_luma #(
    parameter DEPTH = 5
) (
    input  wire                       clk,
    input  wire                       clear,
    input  wire                       gate_en,
    input  wire                       col_valid,
    input  wire                       col_right,
    input  wire [           8*16-1:0] coefs,
    input  wire                       tag_push,
    input  wire [               31:0] tag,
    output wire [$clog2(DEPTH+1)-1:0] level,
    output wire                       busy,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [           8*32-1:0] m_data,
    output wire [                2:0] m_col,
    output wire [               31:0] m_tag
);

  `include "rsl_defs.vh"

  localparam BEAT_W = 8 * PAIR_W;
  localparam COLUMN_W = 8 * COEF_W;
  localparam TAG_DEPTH = 4;
  localparam TAG_LEVEL_W = $clog2(TAG_DEPTH + 1);
  localparam [2:0] LAST = 3'd7;

  reg  [            2:0] col_reg;
  reg  [            2:0] out_col_reg;
  reg  [   COLUMN_W-1:0] hold_reg    [0:7];

  wire                   luma_clk;
  wire [   COLUMN_W-1:0] left;
  wire [     BEAT_W-1:0] beat;
  wire                   out_valid;
  wire                   pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Credits and the group count bound these, the checker watches them
  wire                   out_room;
  wire                   tag_ready;
  wire                   tag_valid;
  wire [TAG_LEVEL_W-1:0] tag_level;
  /* verilator lint_on UNUSEDSIGNAL */

  rsl_clkgate u_gate (
      .clk (clk),
      .en  (gate_en),
      .gclk(luma_clk)
  );

  // Count columns of both blocks of a pair
  always @(posedge clk) begin
    if (clear) begin
      col_reg <= 3'd0;
    end else if (col_valid) begin
      col_reg <= col_reg + 3'd1;
    end
  end

  // Hold block 2i until block 2i+1 leaves the column pass
  always @(posedge luma_clk) begin
    if (col_valid && !col_right) begin
      hold_reg[col_reg] <= coefs;
    end
  end

  assign left = hold_reg[col_reg];

  genvar pair;
  generate
    for (pair = 0; pair < 8; pair = pair + 1) begin : g_pair
      assign beat[PAIR_W*pair+:PAIR_W] = {coefs[COEF_W*pair+:COEF_W], left[COEF_W*pair+:COEF_W]};
    end
  endgenerate

  // Output FIFO, behind the same gate as the hold
  rsl_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(DEPTH)
  ) u_out_fifo (
      .clk    (luma_clk),
      .rst    (clear),
      .s_valid(col_valid && col_right),
      .s_ready(out_room),
      .s_data (beat),
      .m_valid(out_valid),
      .m_ready(m_ready && !clear),
      .m_data (m_data),
      .level  (level)
  );

  assign m_valid = out_valid && !clear;
  assign busy = out_valid;
  assign pop = m_valid && m_ready;
  assign m_col = out_col_reg;

  always @(posedge clk) begin
    if (clear) begin
      out_col_reg <= 3'd0;
    end else if (pop) begin
      out_col_reg <= out_col_reg + 3'd1;
    end
  end

  // One tag per line group, popped after its last beat
  rsl_fifo #(
      .WIDTH(32),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk    (clk),
      .rst    (clear),
      .s_valid(tag_push),
      .s_ready(tag_ready),
      .s_data (tag),
      .m_valid(tag_valid),
      .m_ready(pop && out_col_reg == LAST),
      .m_data (m_tag),
      .level  (tag_level)
  );

endmodule
