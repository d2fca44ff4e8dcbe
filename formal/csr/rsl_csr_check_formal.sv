// Descriptor check alpha rules formal wrapper

module rsl_csr_check_formal #(
    parameter  int PLANE_ALIGN = 32,
    localparam int ALIGN_W     = $clog2(PLANE_ALIGN),
    localparam int LOW_W       = 5 * ALIGN_W + 10
) (
    input logic         clk,
    input logic         rst,
    input logic [ 15:0] width,
    input logic [ 15:0] height,
    input logic [  1:0] chroma,
    input logic [  3:0] depth,
    input logic [  3:0] slice_mbs,
    input logic [LOW_W-1:0] low_bits,
    input logic [ 23:0] y_stride,
    input logic [ 23:0] c_stride,
    input logic [ 31:0] out_size,
    input logic [ 31:0] target,
    input logic [511:0] matrix_y,
    input logic [511:0] matrix_c,
    input logic [ 39:0] alpha_addr,
    input logic [ 23:0] alpha_stride
);

  localparam int SETTLE_CYCLES = 8;
  localparam int ALPHA_LOW_W = 2 * ALIGN_W;
  localparam int FIELDS_W = 16 + 16 + 2 + 4 + 4 + LOW_W + 24 + 24 + 32 + 32 + 512 + 512 + 40 + 24;

  logic                started_reg = 1'b0;
  logic [         3:0] settle_reg;
  logic [FIELDS_W-1:0] fields;
  logic [FIELDS_W-1:0] fields_reg;
  logic                alpha_rules;
  logic [        97:0] outputs_zero;
  logic [        97:0] outputs_off;
  logic [        97:0] outputs_on;
  logic                ok_zero;
  logic                ok_off;
  logic                ok_on;

  assign fields = {
    width,
    height,
    chroma,
    depth,
    slice_mbs,
    low_bits,
    y_stride,
    c_stride,
    out_size,
    target,
    matrix_y,
    matrix_c,
    alpha_addr,
    alpha_stride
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

  // Alpha rules as the interface document states them
  assign alpha_rules = (alpha_addr % 40'(PLANE_ALIGN) == 40'd0) &&
      (alpha_stride % 24'(PLANE_ALIGN) == 24'd0) &&
      (32'(alpha_stride) >= 2 * 32'(width));

  // Check the descriptor as release 1.0 leaves it, with the alpha bit clear and with it set
  rsl_csr_check #(
      .LOW_W      (LOW_W),
      .ALPHA_LOW_W(ALPHA_LOW_W)
  ) u_zero (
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
      .alpha         (1'b0),
      .alpha_low_bits('0),
      .alpha_stride  (24'd0),
      .out_size      (out_size),
      .target        (target),
      .matrix_y      (matrix_y),
      .matrix_c      (matrix_c),
      .mb_cols       (outputs_zero[9:0]),
      .mb_rows       (outputs_zero[18:10]),
      .field_rows    (outputs_zero[79:71]),
      .num_slices    (outputs_zero[36:19]),
      .first_slices  (outputs_zero[97:80]),
      .data_offset   (outputs_zero[68:37]),
      .slice_log2    (outputs_zero[70:69]),
      .descriptor_ok (ok_zero)
  );

  rsl_csr_check #(
      .LOW_W      (LOW_W),
      .ALPHA_LOW_W(ALPHA_LOW_W)
  ) u_off (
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
      .alpha         (1'b0),
      .alpha_low_bits({alpha_addr[ALIGN_W-1:0], alpha_stride[ALIGN_W-1:0]}),
      .alpha_stride  (alpha_stride),
      .out_size      (out_size),
      .target        (target),
      .matrix_y      (matrix_y),
      .matrix_c      (matrix_c),
      .mb_cols       (outputs_off[9:0]),
      .mb_rows       (outputs_off[18:10]),
      .field_rows    (outputs_off[79:71]),
      .num_slices    (outputs_off[36:19]),
      .first_slices  (outputs_off[97:80]),
      .data_offset   (outputs_off[68:37]),
      .slice_log2    (outputs_off[70:69]),
      .descriptor_ok (ok_off)
  );

  rsl_csr_check #(
      .LOW_W      (LOW_W),
      .ALPHA_LOW_W(ALPHA_LOW_W)
  ) u_on (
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
      .alpha         (1'b1),
      .alpha_low_bits({alpha_addr[ALIGN_W-1:0], alpha_stride[ALIGN_W-1:0]}),
      .alpha_stride  (alpha_stride),
      .out_size      (out_size),
      .target        (target),
      .matrix_y      (matrix_y),
      .matrix_c      (matrix_c),
      .mb_cols       (outputs_on[9:0]),
      .mb_rows       (outputs_on[18:10]),
      .field_rows    (outputs_on[79:71]),
      .num_slices    (outputs_on[36:19]),
      .first_slices  (outputs_on[97:80]),
      .data_offset   (outputs_on[68:37]),
      .slice_log2    (outputs_on[70:69]),
      .descriptor_ok (ok_on)
  );

  // With the bit clear the alpha fields change nothing, with it set they add exactly their rules
  a_alpha_ignored :
  assert property (@(posedge clk) rst || !started_reg ||
      (ok_off == ok_zero && outputs_off == outputs_zero));
  a_alpha_checked :
  assert property (@(posedge clk) rst || !started_reg || 32'(settle_reg) != SETTLE_CYCLES ||
      (ok_on == (ok_zero && alpha_rules) && outputs_on == outputs_zero));

  // Reach a valid alpha descriptor and one that only its alpha fields make invalid
  c_alpha_valid :
  cover property (@(posedge clk) !rst && 32'(settle_reg) == SETTLE_CYCLES && ok_on);
  c_alpha_invalid :
  cover property (@(posedge clk) !rst && 32'(settle_reg) == SETTLE_CYCLES && ok_zero && !ok_on);

endmodule
