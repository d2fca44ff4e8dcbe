// Descriptor check field rules formal wrapper

module rsl_csr_check_fields_formal (
    input logic         clk,
    input logic         rst,
    input logic [ 15:0] width,
    input logic [ 15:0] height,
    input logic [  1:0] chroma,
    input logic [  3:0] depth,
    input logic [  3:0] slice_mbs,
    input logic [ 34:0] low_bits,
    input logic [ 23:0] y_stride,
    input logic [ 23:0] c_stride,
    input logic         alpha,
    input logic [  9:0] alpha_low_bits,
    input logic [ 23:0] alpha_stride,
    input logic [ 31:0] out_size,
    input logic [ 31:0] target,
    input logic [511:0] matrix_y,
    input logic [511:0] matrix_c
);

  localparam int SETTLE_CYCLES = 8;
  localparam int FIELDS_W = 16 + 16 + 2 + 4 + 4 + 35 + 24 + 24 + 1 + 10 + 24 + 32 + 32 + 512 + 512;
  localparam int OUTPUTS_W = 10 + 9 + 9 + 18 + 18 + 32 + 2;

  logic                       started_reg = 1'b0;
  logic [          3:0]       settle_reg;
  logic [ FIELDS_W-1:0]       fields;
  logic [ FIELDS_W-1:0]       fields_reg;
  logic                       settled;
  logic                       size_valid;
  logic [OUTPUTS_W-1:0]       outputs_frame;
  logic [OUTPUTS_W-1:0]       outputs_bottom;
  logic [OUTPUTS_W-1:0]       outputs_top_first;
  logic [OUTPUTS_W-1:0]       outputs_bottom_first;
  logic [OUTPUTS_W-1:0]       outputs_roomy;
  logic                       ok_frame;
  logic                       ok_bottom;
  logic                       ok_top_first;
  logic                       ok_bottom_first;
  logic                       ok_roomy;
  logic [         12:0]       top_rows;
  logic [         12:0]       bottom_rows;
  logic [         12:0]       slices_per_row;
  logic [         31:0]       offset_top_first;
  logic [         31:0]       offset_bottom_first;
  logic [         17:0]       slices_top_first_reg;
  logic [         17:0]       slices_bottom_first_reg;
  logic [          1:0][31:0] offset_top_first_reg;
  logic [          1:0][31:0] offset_bottom_first_reg;

  assign fields = {
    width,
    height,
    chroma,
    depth,
    slice_mbs,
    low_bits,
    y_stride,
    c_stride,
    alpha,
    alpha_low_bits,
    alpha_stride,
    out_size,
    target,
    matrix_y,
    matrix_c
  };

  // Start in reset and count cycles since it ended
  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
    fields_reg  <= fields;
    if (rst) begin
      settle_reg <= '0;
    end else if (32'(settle_reg) != SETTLE_CYCLES) begin
      settle_reg <= settle_reg + 4'd1;
    end
  end

  // Hold one descriptor for the whole trace, as the shadow holds it during the check
  always_comb begin
    if (!started_reg) begin
      assume (rst);
    end else begin
      assume (fields == fields_reg);
    end
  end

  assign settled = started_reg && !rst && 32'(settle_reg) == SETTLE_CYCLES;

  function automatic logic [31:0] offset_from_slices(input logic [17:0] slices);
    return 32'd160 + 32'd32 * ((32'(slices) * 2 + 31) / 32);
  endfunction

  // Keep the slice counts and data offsets of the cycles before, so that each property
  // compares values that the check derived in one cycle. A product compared with one
  // of an earlier cycle would need the solver to prove two multipliers equal.
  always_ff @(posedge clk) begin
    slices_top_first_reg <= outputs_top_first[45:28];
    slices_bottom_first_reg <= outputs_bottom_first[45:28];
    offset_top_first_reg <= {offset_top_first_reg[0], offset_top_first};
    offset_bottom_first_reg <= {offset_bottom_first_reg[0], offset_bottom_first};
  end

  // Field rows and slices as the interface document gives them, for sizes the check accepts
  assign size_valid = (width >= 16'd16) && (width <= 16'd8192) && (height >= 16'd16) &&
      (height <= 16'd4320) &&
      ((slice_mbs == 4'd1) || (slice_mbs == 4'd2) || (slice_mbs == 4'd4) || (slice_mbs == 4'd8));
  assign top_rows = 13'(((32'(height) + 1) / 2 + 15) / 16);
  assign bottom_rows = 13'((32'(height) / 2 + 15) / 16);
  assign slices_per_row = (slice_mbs == 4'd8) ? 13'(((32'(width) + 15) / 16 + 7) / 8) :
      (slice_mbs == 4'd4) ? 13'(((32'(width) + 15) / 16 + 3) / 4) :
      (slice_mbs == 4'd2) ? 13'(((32'(width) + 15) / 16 + 1) / 2) : 13'((32'(width) + 15) / 16);
  assign offset_top_first = outputs_top_first[95:64];
  assign offset_bottom_first = outputs_bottom_first[95:64];

  // Check the descriptor progressive, with bit 26 alone, in both field orders, and with a
  // target and buffer so large that only the other rules decide
  rsl_csr_check u_frame (
      .clk           (clk),
      .rst           (rst),
      .width         (width),
      .height        (height),
      .chroma        (chroma),
      .depth         (depth),
      .slice_mbs     (slice_mbs),
      .interlaced    (1'b0),
      .bottom_first  (1'b0),
      .low_bits      (low_bits),
      .y_stride      (y_stride),
      .c_stride      (c_stride),
      .alpha         (alpha),
      .alpha_low_bits(alpha_low_bits),
      .alpha_stride  (alpha_stride),
      .out_size      (out_size),
      .target        (target),
      .matrix_y      (matrix_y),
      .matrix_c      (matrix_c),
      .mb_cols       (outputs_frame[9:0]),
      .mb_rows       (outputs_frame[18:10]),
      .field_rows    (outputs_frame[27:19]),
      .num_slices    (outputs_frame[45:28]),
      .first_slices  (outputs_frame[63:46]),
      .data_offset   (outputs_frame[95:64]),
      .slice_log2    (outputs_frame[97:96]),
      .descriptor_ok (ok_frame)
  );

  rsl_csr_check u_bottom (
      .clk           (clk),
      .rst           (rst),
      .width         (width),
      .height        (height),
      .chroma        (chroma),
      .depth         (depth),
      .slice_mbs     (slice_mbs),
      .interlaced    (1'b0),
      .bottom_first  (1'b1),
      .low_bits      (low_bits),
      .y_stride      (y_stride),
      .c_stride      (c_stride),
      .alpha         (alpha),
      .alpha_low_bits(alpha_low_bits),
      .alpha_stride  (alpha_stride),
      .out_size      (out_size),
      .target        (target),
      .matrix_y      (matrix_y),
      .matrix_c      (matrix_c),
      .mb_cols       (outputs_bottom[9:0]),
      .mb_rows       (outputs_bottom[18:10]),
      .field_rows    (outputs_bottom[27:19]),
      .num_slices    (outputs_bottom[45:28]),
      .first_slices  (outputs_bottom[63:46]),
      .data_offset   (outputs_bottom[95:64]),
      .slice_log2    (outputs_bottom[97:96]),
      .descriptor_ok (ok_bottom)
  );

  rsl_csr_check u_top_first (
      .clk           (clk),
      .rst           (rst),
      .width         (width),
      .height        (height),
      .chroma        (chroma),
      .depth         (depth),
      .slice_mbs     (slice_mbs),
      .interlaced    (1'b1),
      .bottom_first  (1'b0),
      .low_bits      (low_bits),
      .y_stride      (y_stride),
      .c_stride      (c_stride),
      .alpha         (alpha),
      .alpha_low_bits(alpha_low_bits),
      .alpha_stride  (alpha_stride),
      .out_size      (out_size),
      .target        (target),
      .matrix_y      (matrix_y),
      .matrix_c      (matrix_c),
      .mb_cols       (outputs_top_first[9:0]),
      .mb_rows       (outputs_top_first[18:10]),
      .field_rows    (outputs_top_first[27:19]),
      .num_slices    (outputs_top_first[45:28]),
      .first_slices  (outputs_top_first[63:46]),
      .data_offset   (outputs_top_first[95:64]),
      .slice_log2    (outputs_top_first[97:96]),
      .descriptor_ok (ok_top_first)
  );

  rsl_csr_check u_bottom_first (
      .clk           (clk),
      .rst           (rst),
      .width         (width),
      .height        (height),
      .chroma        (chroma),
      .depth         (depth),
      .slice_mbs     (slice_mbs),
      .interlaced    (1'b1),
      .bottom_first  (1'b1),
      .low_bits      (low_bits),
      .y_stride      (y_stride),
      .c_stride      (c_stride),
      .alpha         (alpha),
      .alpha_low_bits(alpha_low_bits),
      .alpha_stride  (alpha_stride),
      .out_size      (out_size),
      .target        (target),
      .matrix_y      (matrix_y),
      .matrix_c      (matrix_c),
      .mb_cols       (outputs_bottom_first[9:0]),
      .mb_rows       (outputs_bottom_first[18:10]),
      .field_rows    (outputs_bottom_first[27:19]),
      .num_slices    (outputs_bottom_first[45:28]),
      .first_slices  (outputs_bottom_first[63:46]),
      .data_offset   (outputs_bottom_first[95:64]),
      .slice_log2    (outputs_bottom_first[97:96]),
      .descriptor_ok (ok_bottom_first)
  );

  rsl_csr_check u_roomy (
      .clk           (clk),
      .rst           (rst),
      .width         (width),
      .height        (height),
      .chroma        (chroma),
      .depth         (depth),
      .slice_mbs     (slice_mbs),
      .interlaced    (1'b0),
      .bottom_first  (1'b0),
      .low_bits      (low_bits),
      .y_stride      (y_stride),
      .c_stride      (c_stride),
      .alpha         (alpha),
      .alpha_low_bits(alpha_low_bits),
      .alpha_stride  (alpha_stride),
      .out_size      (32'hFFFF_FFFF),
      .target        (32'hFFFF_FFFF),
      .matrix_y      (matrix_y),
      .matrix_c      (matrix_c),
      .mb_cols       (outputs_roomy[9:0]),
      .mb_rows       (outputs_roomy[18:10]),
      .field_rows    (outputs_roomy[27:19]),
      .num_slices    (outputs_roomy[45:28]),
      .first_slices  (outputs_roomy[63:46]),
      .data_offset   (outputs_roomy[95:64]),
      .slice_log2    (outputs_roomy[97:96]),
      .descriptor_ok (ok_roomy)
  );

  // Bit 26 alone changes nothing, and a progressive frame is one field of no first slices
  a_bottom_ignored :
  assert property (@(posedge clk) rst || !started_reg ||
      (ok_bottom == ok_frame && outputs_bottom == outputs_frame));
  a_progressive_fields :
  assert property (@(posedge clk) !settled ||
      (outputs_frame[27:19] == outputs_frame[18:10] && outputs_frame[63:46] == 18'd0));

  // Rows of both fields, the first coded field and the slices of a row
  a_top_first_rows :
  assert property (@(posedge clk) !settled || !size_valid ||
      (outputs_top_first[18:10] == 9'(top_rows + bottom_rows) &&
       outputs_top_first[27:19] == 9'(top_rows)));
  a_bottom_first_rows :
  assert property (@(posedge clk) !settled || !size_valid ||
      (outputs_bottom_first[18:10] == 9'(top_rows + bottom_rows) &&
       outputs_bottom_first[27:19] == 9'(bottom_rows)));
  a_slices_per_row :
  assert property (@(posedge clk) !settled || !size_valid ||
      (u_top_first.slices_per_row_reg == slices_per_row &&
       u_bottom_first.slices_per_row_reg == slices_per_row));

  // The data offset follows the slice count, and only the size rule sees it
  a_top_first_offset :
  assert property (@(posedge clk) !settled || !size_valid ||
      (offset_top_first == offset_from_slices(
      slices_top_first_reg
  )));
  a_bottom_first_offset :
  assert property (@(posedge clk) !settled || !size_valid ||
      (offset_bottom_first == offset_from_slices(
      slices_bottom_first_reg
  )));
  a_top_first_verdict :
  assert property (@(posedge clk) !settled ||
      (ok_top_first == (ok_roomy && target >= offset_top_first_reg[1] &&
                        out_size >= offset_top_first_reg[1])));
  a_bottom_first_verdict :
  assert property (@(posedge clk) !settled ||
      (ok_bottom_first == (ok_roomy && target >= offset_bottom_first_reg[1] &&
                           out_size >= offset_bottom_first_reg[1])));

  // Reach an interlaced descriptor rejected only for its larger table, and valid fields of
  // different row counts in both orders
  c_table_grows :
  cover property (@(posedge clk) settled && ok_frame && !ok_top_first);
  c_top_first_longer :
  cover property (@(posedge clk) settled && ok_top_first &&
      outputs_top_first[27:19] != 9'(bottom_rows));
  c_bottom_first_shorter :
  cover property (@(posedge clk) settled && ok_bottom_first &&
      outputs_bottom_first[27:19] != 9'(top_rows));

endmodule
