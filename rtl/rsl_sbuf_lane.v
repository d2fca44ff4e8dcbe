// Slice buffer write pipeline of one stream, three lanes

module rsl_sbuf_lane #(
    parameter MAX_SLICE_MB = 8
) (
    input wire clk,
    input wire gclk,
    input wire rst,
    input wire flush,

    // Column of a block pair, taken in the cycle of issue
    input wire            issue,
    input wire            issue_last,
    input wire [     1:0] issue_buf,
    input wire [8*32-1:0] issue_data,
    input wire [     2:0] issue_col,
    input wire            issue_comp,
    input wire [     1:0] issue_pair,
    input wire [     2:0] issue_mb,
    input wire [     3:0] issue_group_mbs,
    input wire            issue_chroma444,
    input wire [     1:0] issue_slice_log2,
    input wire            issue_field,

    // Writes to eight RAMs of one half
    output wire                                 wr_valid,
    output wire                                 wr_last,
    output wire [                          1:0] wr_buf,
    output wire                                 wr_half,
    output wire [8*$clog2(24*MAX_SLICE_MB)-1:0] wr_addr,
    output wire [                     8*32-1:0] wr_data,
    output wire                                 busy
);

  `include "rsl_defs.vh"

  localparam RAM_ADDR_W = $clog2(24 * MAX_SLICE_MB);
  localparam MB_W = 4;
  localparam PAIRS_W = 6;
  localparam HALF_PAIRS_W = 5;
  localparam INDEX_W = 5;
  localparam PRODUCT_W = 11;
  localparam ROW_W = PRODUCT_W - 3;
  localparam integer CHROMA_ROWS = 8 * MAX_SLICE_MB;
  localparam [RAM_ADDR_W-1:0] CHROMA_BASE = CHROMA_ROWS[RAM_ADDR_W-1:0];

  // Rows of a half per macroblock in 4:4:4 chroma and in the other components
  localparam integer WIDE_MB_ROWS_VALUE = 16;
  localparam integer MB_ROWS_VALUE = 8;
  localparam [RAM_ADDR_W-1:0] WIDE_MB_ROWS = WIDE_MB_ROWS_VALUE[RAM_ADDR_W-1:0];
  localparam [RAM_ADDR_W-1:0] MB_ROWS = MB_ROWS_VALUE[RAM_ADDR_W-1:0];
  localparam [MB_W-1:0] MB_ONE = 1;

  integer                    b_lane;
  integer                    c_lane;
  integer                    c_reg_lane;
  integer                    route_bank;
  integer                    route_lane;

  // Stage A: issued column
  reg                        a_valid_reg;
  reg                        a_last_reg;
  reg     [             1:0] a_buf_reg;
  reg     [        8*32-1:0] a_data_reg;
  reg     [             2:0] a_col_reg;
  reg                        a_comp_reg;
  reg     [             1:0] a_pair_reg;
  reg     [             2:0] a_mb_reg;
  reg     [        MB_W-1:0] a_group_mbs_reg;
  reg                        a_chroma444_reg;
  reg     [             1:0] a_slice_log2_reg;
  reg                        a_field_reg;

  // Stage B: slice geometry and scan positions
  reg                        b_valid_reg;
  reg                        b_last_reg;
  reg     [             1:0] b_buf_reg;
  reg     [        8*32-1:0] b_data_reg;
  reg     [     INDEX_W-1:0] b_index_reg;
  reg     [HALF_PAIRS_W-1:0] b_half_pairs_reg;
  reg     [  RAM_ADDR_W-1:0] b_base_reg;
  reg                        b_field_reg;
  reg     [     PAIRS_W-1:0] b_position_reg    [0:PAIRS-1];
  wire    [     PAIRS_W-1:0] b_position_next   [0:PAIRS-1];
  reg     [        MB_W-1:0] b_width;
  reg     [        MB_W-1:0] b_mb_first;
  reg     [        MB_W-1:0] b_mb_local;
  reg     [        MB_W-1:0] b_remaining;
  reg     [        MB_W-1:0] b_mbs;
  reg     [     INDEX_W-1:0] b_index_next;
  reg     [HALF_PAIRS_W-1:0] b_half_pairs_next;
  reg     [  RAM_ADDR_W-1:0] b_base_next;

  // Stage C: bank and row of every lane within the half
  reg                        c_valid_reg;
  reg                        c_last_reg;
  reg     [             1:0] c_buf_reg;
  reg                        c_half_reg;
  reg     [        8*32-1:0] c_data_reg;
  reg     [  RAM_ADDR_W-1:0] c_base_reg;
  reg     [             2:0] c_bank_reg        [0:PAIRS-1];
  reg     [       ROW_W-1:0] c_row_reg         [0:PAIRS-1];
  wire    [             2:0] c_rotation        [0:PAIRS-1];
  wire    [             2:0] c_odd_bank        [0:PAIRS-1];
  reg     [   PRODUCT_W-1:0] c_entry           [0:PAIRS-1];

  // Stage D: RAM writes
  reg                        d_valid_reg;
  reg                        d_last_reg;
  reg     [             1:0] d_buf_reg;
  reg                        d_half_reg;
  reg     [8*RAM_ADDR_W-1:0] d_addr_reg;
  reg     [        8*32-1:0] d_data_reg;
  reg     [8*RAM_ADDR_W-1:0] d_addr_next;
  reg     [        8*32-1:0] d_data_next;

  // Stage A valid bits
  always @(posedge clk) begin
    if (rst || flush) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= issue;
    end
  end

  // Stage A payload
  always @(posedge gclk) begin
    if (issue) begin
      a_last_reg <= issue_last;
      a_buf_reg <= issue_buf;
      a_data_reg <= issue_data;
      a_col_reg <= issue_col;
      a_comp_reg <= issue_comp;
      a_pair_reg <= issue_pair;
      a_mb_reg <= issue_mb;
      a_group_mbs_reg <= issue_group_mbs;
      a_chroma444_reg <= issue_chroma444;
      a_slice_log2_reg <= issue_slice_log2;
      a_field_reg <= issue_field;
    end
  end

  // Find the slice of the macroblock, the pair index and the base row of the component
  always @(*) begin
    b_width = MB_ONE << a_slice_log2_reg;
    b_mb_local = {1'b0, a_mb_reg} & (b_width - MB_ONE);
    b_mb_first = {1'b0, a_mb_reg} - b_mb_local;
    b_remaining = a_group_mbs_reg - b_mb_first;
    b_mbs = (b_remaining < b_width) ? b_remaining : b_width;
    if (a_comp_reg && a_chroma444_reg) begin
      b_index_next = {b_mb_local[2:0], a_pair_reg};
      b_half_pairs_next = {b_mbs, 1'b0};
      b_base_next = CHROMA_BASE + {{(RAM_ADDR_W - MB_W) {1'b0}}, b_mb_first} * WIDE_MB_ROWS;
    end else begin
      b_index_next = {1'b0, b_mb_local[2:0], a_pair_reg[0]};
      b_half_pairs_next = {1'b0, b_mbs};
      b_base_next = {{(RAM_ADDR_W - MB_W) {1'b0}}, b_mb_first} * MB_ROWS;
      if (a_comp_reg) begin
        b_base_next = CHROMA_BASE + b_base_next;
      end
    end
  end

  // Look up the scan position of every row of the column
  genvar row;
  generate
    for (row = 0; row < PAIRS; row = row + 1) begin : g_position
      localparam [2:0] ROW_INDEX = row;

      rsl_scan_pos u_pos (
          .field   (a_field_reg),
          .raster  ({ROW_INDEX, a_col_reg}),
          .position(b_position_next[row])
      );
    end
  endgenerate

  // Stage B valid bits
  always @(posedge clk) begin
    if (rst || flush) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
  end

  // Stage B payload
  always @(posedge gclk) begin
    if (a_valid_reg) begin
      b_last_reg <= a_last_reg;
      b_buf_reg <= a_buf_reg;
      b_data_reg <= a_data_reg;
      b_index_reg <= b_index_next;
      b_half_pairs_reg <= b_half_pairs_next;
      b_base_reg <= b_base_next;
      b_field_reg <= a_field_reg;
      for (b_lane = 0; b_lane < PAIRS; b_lane = b_lane + 1) begin
        b_position_reg[b_lane] <= b_position_next[b_lane];
      end
    end
  end

  // Place every lane in the half that holds its pair, with half the pairs per position
  always @(*) begin
    for (c_lane = 0; c_lane < PAIRS; c_lane = c_lane + 1) begin
      c_entry[c_lane] = {5'b00000, b_position_reg[c_lane]} * {6'b000000, b_half_pairs_reg} +
          {7'b0000000, b_index_reg[INDEX_W-1:1]};
    end
  end

  // Rotate the banks at even pairs per position, look them up at odd
  generate
    for (row = 0; row < PAIRS; row = row + 1) begin : g_bank
      rsl_scan_rot u_rot (
          .field    (b_field_reg),
          .position (b_position_reg[row]),
          .pairs_low(b_half_pairs_reg[2:0]),
          .rotation (c_rotation[row])
      );

      rsl_scan_odd_bank u_odd (
          .field    (b_field_reg),
          .pairs_odd(b_half_pairs_reg[2:1]),
          .entry    (c_entry[row][8:0]),
          .bank     (c_odd_bank[row])
      );
    end
  endgenerate

  // Stage C valid bits
  always @(posedge clk) begin
    if (rst || flush) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
  end

  // Stage C payload
  always @(posedge gclk) begin
    if (b_valid_reg) begin
      c_last_reg <= b_last_reg;
      c_buf_reg  <= b_buf_reg;
      c_half_reg <= b_index_reg[0];
      c_data_reg <= b_data_reg;
      c_base_reg <= b_base_reg;
      for (c_reg_lane = 0; c_reg_lane < PAIRS; c_reg_lane = c_reg_lane + 1) begin
        c_bank_reg[c_reg_lane] <= b_half_pairs_reg[0] ? c_odd_bank[c_reg_lane] :
            c_entry[c_reg_lane][2:0] + c_rotation[c_reg_lane];
        c_row_reg[c_reg_lane] <= c_entry[c_reg_lane][PRODUCT_W-1:3];
      end
    end
  end

  // Route every lane to its bank
  always @(*) begin
    d_addr_next = {8 * RAM_ADDR_W{1'b0}};
    d_data_next = {8 * 32{1'b0}};
    for (route_bank = 0; route_bank < 8; route_bank = route_bank + 1) begin
      for (route_lane = 0; route_lane < PAIRS; route_lane = route_lane + 1) begin
        if (c_bank_reg[route_lane] == route_bank[2:0]) begin
          d_addr_next[route_bank*RAM_ADDR_W+:RAM_ADDR_W] =
              d_addr_next[route_bank*RAM_ADDR_W+:RAM_ADDR_W] |
              (c_base_reg + c_row_reg[route_lane][RAM_ADDR_W-1:0]);
          d_data_next[route_bank*32+:32] = d_data_next[route_bank*32+:32] |
              c_data_reg[route_lane*32+:32];
        end
      end
    end
  end

  // Stage D valid bits
  always @(posedge clk) begin
    if (rst || flush) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= c_valid_reg;
    end
  end

  // Stage D payload
  always @(posedge gclk) begin
    if (c_valid_reg) begin
      d_last_reg <= c_last_reg;
      d_buf_reg  <= c_buf_reg;
      d_half_reg <= c_half_reg;
      d_addr_reg <= d_addr_next;
      d_data_reg <= d_data_next;
    end
  end

  assign wr_valid = d_valid_reg;
  assign wr_last = d_last_reg;
  assign wr_buf = d_buf_reg;
  assign wr_half = d_half_reg;
  assign wr_addr = d_addr_reg;
  assign wr_data = d_data_reg;
  assign busy = a_valid_reg || b_valid_reg || c_valid_reg || d_valid_reg;

endmodule
