// DCT lane with transpose buffer

module rsl_dct_lane (
    input  wire            clk,
    input  wire            gate_en,
    input  wire            row_hold,
    input  wire [8*12-1:0] samples,
    input  wire            land_en,
    input  wire            land_bank,
    input  wire [     2:0] land_row,
    input  wire            read_bank,
    input  wire [     2:0] read_col,
    output wire [8*16-1:0] coefs
);

  localparam POINTS = 8;
  localparam ROW_W = 18;
  localparam LINE_W = POINTS * ROW_W;
  localparam LINES = 2 * POINTS;

  wire row_clk;
  wire lane_clk;

  // Row pass clock also stops while the landing row waits for its bank
  rsl_clkgate u_row_gate (
      .clk (clk),
      .en  (gate_en && !row_hold),
      .gclk(row_clk)
  );

  rsl_clkgate u_lane_gate (
      .clk (clk),
      .en  (gate_en),
      .gclk(lane_clk)
  );

  // Row pass
  wire [LINE_W-1:0] row_sums;

  rsl_dct_row u_row (
      .clk    (row_clk),
      .samples(samples),
      .sums   (row_sums)
  );

  // Transpose buffer, two banks of eight lines
  reg [LINE_W-1:0] line_reg[0:LINES-1];

  genvar line;
  generate
    for (line = 0; line < LINES; line = line + 1) begin : g_line
      always @(posedge lane_clk) begin
        if (land_en && {land_bank, land_row} == line) begin
          line_reg[line] <= row_sums;
        end
      end
    end
  endgenerate

  // Read one column of the bank
  wire [LINE_W-1:0] column;

  genvar y;
  generate
    for (y = 0; y < POINTS; y = y + 1) begin : g_column
      assign column[ROW_W*y+:ROW_W] = line_reg[{read_bank, y[2:0]}][ROW_W*read_col+:ROW_W];
    end
  endgenerate

  // Column pass
  rsl_dct_col u_col (
      .clk  (lane_clk),
      .rows (column),
      .coefs(coefs)
  );

endmodule
