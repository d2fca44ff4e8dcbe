// Descriptor geometry and validity

module rsl_csr_check #(
    parameter MAX_WIDTH    = 8192,
    parameter MAX_SLICE_MB = 8,
    parameter LOW_W        = 35,
    parameter ALPHA_LOW_W  = 10
) (
    input wire clk,
    input wire rst,

    // Descriptor fields
    input wire [           15:0] width,
    input wire [           15:0] height,
    input wire [            1:0] chroma,
    input wire [            3:0] depth,
    input wire [            3:0] slice_mbs,
    input wire                   interlaced,
    input wire                   bottom_first,
    input wire [      LOW_W-1:0] low_bits,
    input wire [           23:0] y_stride,
    input wire [           23:0] c_stride,
    input wire                   alpha,
    input wire [ALPHA_LOW_W-1:0] alpha_low_bits,
    input wire [           23:0] alpha_stride,
    input wire [           31:0] out_size,
    input wire [           31:0] target,
    input wire [          511:0] matrix_y,
    input wire [          511:0] matrix_c,

    // Derived values, settled CHECK_LATENCY cycles after the fields
    output wire [ 9:0] mb_cols,
    output wire [ 8:0] mb_rows,
    output wire [ 8:0] field_rows,
    output wire [17:0] num_slices,
    output wire [17:0] first_slices,
    output wire [31:0] data_offset,
    output wire [ 1:0] slice_log2,
    output wire        descriptor_ok
);

  localparam MIN_SIZE = 16;
  localparam MAX_HEIGHT = 4320;
  localparam MATRIX_ENTRIES = 128;
  localparam MATRIX_GROUPS = 16;
  localparam GROUP_ENTRIES = MATRIX_ENTRIES / MATRIX_GROUPS;
  localparam MB_W = 13;
  localparam PLANE_W = 17;
  localparam COUNT_W = 2 * MB_W;
  localparam [31:0] HEADER_BYTES = 32'd160;
  localparam [15:0] WIDTH_MIN = MIN_SIZE;
  localparam integer MAX_WIDTH_VALUE = MAX_WIDTH;
  localparam [15:0] WIDTH_MAX = MAX_WIDTH_VALUE[15:0];
  localparam [15:0] HEIGHT_MIN = MIN_SIZE;
  localparam [15:0] HEIGHT_MAX = MAX_HEIGHT;
  localparam integer MAX_SLICE_VALUE = MAX_SLICE_MB;
  localparam [3:0] SLICE_MAX = MAX_SLICE_VALUE[3:0];
  localparam [1:0] CHROMA_422_CODE = 2'd0;
  localparam [1:0] CHROMA_444_CODE = 2'd1;
  localparam [3:0] DEPTH_10 = 4'd10;
  localparam [3:0] DEPTH_12 = 4'd12;

  wire [MATRIX_ENTRIES*8-1:0] matrices;
  wire [            MB_W-1:0] mb_cols_full;
  wire [            MB_W-1:0] mb_rows_full;
  wire [            MB_W-1:0] top_rows;
  wire [            MB_W-1:0] bottom_rows;
  wire [         PLANE_W-1:0] luma_bytes;
  wire [                15:0] chroma_samples;
  wire [                 4:0] slice_mask;
  wire [           COUNT_W:0] table_bytes;

  reg  [            MB_W-1:0] mb_cols_reg;
  reg  [            MB_W-1:0] mb_rows_reg;
  reg  [                 8:0] field_rows_reg;
  reg  [                 1:0] slice_log2_reg;
  reg  [         PLANE_W-1:0] chroma_bytes_reg;
  reg                         format_ok_reg;
  reg                         align_ok_reg;
  reg  [   MATRIX_GROUPS-1:0] group_zero_reg;
  reg  [            MB_W-1:0] slices_per_row_reg;
  reg                         stride_ok_reg;
  reg                         matrix_ok_reg;
  reg  [         COUNT_W-1:0] num_slices_reg;
  reg  [                17:0] first_slices_reg;
  reg  [                31:0] data_offset_reg;
  reg                         size_ok_reg;
  reg                         descriptor_ok_reg;

  assign matrices = {matrix_c, matrix_y};
  assign mb_cols_full = {1'b0, width[15:4]} + {12'd0, |width[3:0]};
  assign mb_rows_full = {1'b0, height[15:4]} + {12'd0, |height[3:0]};

  // Count the rows of each field from H/32, because ceil(ceil(H/2)/16) equals ceil(H/32)
  // and ceil(floor(H/2)/16) rounds up only on bits 4:1. No half-height adder is needed.
  assign top_rows = {2'b00, height[15:5]} + {12'd0, |height[4:0]};
  assign bottom_rows = {2'b00, height[15:5]} + {12'd0, |height[4:1]};

  assign luma_bytes = {width, 1'b0};
  assign chroma_samples = (chroma == CHROMA_444_CODE) ? width :
      {1'b0, width[15:1]} + {15'd0, width[0]};
  assign slice_mask = {1'b0, slice_mbs} - 5'd1;

  // Round the slice table up to 32 bytes
  assign table_bytes = ({num_slices_reg, 1'b0} + {{(COUNT_W - 4) {1'b0}}, 5'd31}) &
      ~{{(COUNT_W - 4) {1'b0}}, 5'd31};

  // Decode fields
  always @(posedge clk) begin
    if (rst) begin
      mb_cols_reg      <= {MB_W{1'b0}};
      mb_rows_reg      <= {MB_W{1'b0}};
      field_rows_reg   <= 9'd0;
      slice_log2_reg   <= 2'd0;
      chroma_bytes_reg <= {PLANE_W{1'b0}};
      format_ok_reg    <= 1'b0;
      align_ok_reg     <= 1'b0;
    end else begin
      mb_cols_reg <= mb_cols_full;
      mb_rows_reg <= interlaced ? top_rows + bottom_rows : mb_rows_full;
      field_rows_reg <= !interlaced ? mb_rows_full[8:0] :
          bottom_first ? bottom_rows[8:0] : top_rows[8:0];
      slice_log2_reg <= {slice_mbs[3] | slice_mbs[2], slice_mbs[3] | slice_mbs[1]};
      chroma_bytes_reg <= {chroma_samples, 1'b0};
      format_ok_reg <= (width >= WIDTH_MIN) && (width <= WIDTH_MAX) &&
          (height >= HEIGHT_MIN) && (height <= HEIGHT_MAX) &&
          ((chroma == CHROMA_422_CODE) || (chroma == CHROMA_444_CODE)) &&
          ((depth == DEPTH_10) || (depth == DEPTH_12)) &&
          ((slice_mbs == 4'd1) || (slice_mbs == 4'd2) || (slice_mbs == 4'd4) ||
           (slice_mbs == 4'd8)) && (slice_mbs <= SLICE_MAX);
      align_ok_reg <= ~|low_bits && !(alpha && |alpha_low_bits);
    end
  end

  // Find zero matrix entries, eight per group
  genvar group;
  generate
    for (group = 0; group < MATRIX_GROUPS; group = group + 1) begin : g_group
      wire [GROUP_ENTRIES-1:0] entry_zero;

      genvar entry;
      for (entry = 0; entry < GROUP_ENTRIES; entry = entry + 1) begin : g_entry
        assign entry_zero[entry] = ~|matrices[(group*GROUP_ENTRIES+entry)*8+:8];
      end

      always @(posedge clk) begin
        if (rst) begin
          group_zero_reg[group] <= 1'b1;
        end else begin
          group_zero_reg[group] <= |entry_zero;
        end
      end
    end
  endgenerate

  // Count slices per row and check strides
  always @(posedge clk) begin
    if (rst) begin
      slices_per_row_reg <= {MB_W{1'b0}};
      stride_ok_reg      <= 1'b0;
      matrix_ok_reg      <= 1'b0;
    end else begin
      slices_per_row_reg <= (mb_cols_reg + {{(MB_W - 5) {1'b0}}, slice_mask}) >> slice_log2_reg;
      stride_ok_reg <= ({7'd0, y_stride} >= {14'd0, luma_bytes}) &&
          ({7'd0, c_stride} >= {14'd0, chroma_bytes_reg}) &&
          (!alpha || ({7'd0, alpha_stride} >= {14'd0, luma_bytes}));
      matrix_ok_reg <= ~|group_zero_reg;
    end
  end

  // Multiply out the slice count, then size the header and table
  always @(posedge clk) begin
    if (rst) begin
      num_slices_reg    <= {COUNT_W{1'b0}};
      first_slices_reg  <= 18'd0;
      data_offset_reg   <= 32'd0;
      size_ok_reg       <= 1'b0;
      descriptor_ok_reg <= 1'b0;
    end else begin
      num_slices_reg <= slices_per_row_reg * mb_rows_reg;

      // Take n0 from a 10 x 8 multiply, because a valid frame has at most 512 slices a row
      // and 135 rows a field. A progressive frame has no first field count.
      first_slices_reg <= interlaced ?
          {8'd0, slices_per_row_reg[9:0]} * {10'd0, field_rows_reg[7:0]} : 18'd0;

      data_offset_reg <= HEADER_BYTES + {{(32 - COUNT_W - 1) {1'b0}}, table_bytes};
      size_ok_reg <= (target >= data_offset_reg) && (out_size >= data_offset_reg);
      descriptor_ok_reg <= format_ok_reg && align_ok_reg && stride_ok_reg && matrix_ok_reg &&
          size_ok_reg;
    end
  end

  assign mb_cols = mb_cols_reg[9:0];
  assign mb_rows = mb_rows_reg[8:0];
  assign field_rows = field_rows_reg;
  assign num_slices = num_slices_reg[17:0];
  assign first_slices = first_slices_reg;
  assign data_offset = data_offset_reg;
  assign slice_log2 = slice_log2_reg;
  assign descriptor_ok = descriptor_ok_reg;

endmodule
