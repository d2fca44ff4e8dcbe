// DCT lane with transpose buffer

module rsl_dct_lane (
    input  wire            clk,
    input  wire            gate_en,
    input  wire            row_hold,
    input  wire            row_valid,
    input  wire [8*12-1:0] samples,
    input  wire            land_en,
    input  wire            land_bank,
    input  wire [     2:0] land_row,
    input  wire            read_bank,
    input  wire [     2:0] read_col,
    input  wire            read_en,
    output wire [8*16-1:0] coefs
);

  localparam POINTS = 8;
  localparam IN_W = POINTS * 12;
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

  // Zero the samples while no row is offered. The fetch FIFO shows a stale entry once its last
  // beat has left, and the row pass registers take a value on every enabled cycle.
  wire [  IN_W-1:0] row_samples = samples & {IN_W{row_valid}};

  // Row pass
  wire [LINE_W-1:0] row_sums;

  rsl_dct_row u_row (
      .clk    (row_clk),
      .samples(row_samples),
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

  // Zero the column while none is read, as rows land in the bank it points at
  wire [LINE_W-1:0] col_rows = column & {LINE_W{read_en}};

  // Column pass
  rsl_dct_col u_col (
      .clk  (lane_clk),
      .rows (col_rows),
      .coefs(coefs)
  );

endmodule
