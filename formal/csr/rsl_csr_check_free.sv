// Descriptor check with free results

// The queue proof does not depend on what the check decides, so the geometry and
// the verdict are left undriven and become free values in the proof.
module rsl_csr_check #(
    parameter int MAX_WIDTH    = 8192,
    parameter int MAX_SLICE_MB = 8,
    parameter int LOW_W        = 35,
    parameter int ALPHA_LOW_W  = 10
) (
    input  logic         clk,
    input  logic         rst,
    input  logic [ 15:0] width,
    input  logic [ 15:0] height,
    input  logic [  1:0] chroma,
    input  logic [  3:0] depth,
    input  logic [  3:0] slice_mbs,
    input  logic         interlaced,
    input  logic         bottom_first,
    input  logic [LOW_W-1:0] low_bits,
    input  logic [ 23:0] y_stride,
    input  logic [ 23:0] c_stride,
    input  logic         alpha,
    input  logic [ALPHA_LOW_W-1:0] alpha_low_bits,
    input  logic [ 23:0] alpha_stride,
    input  logic [ 31:0] out_size,
    input  logic [ 31:0] target,
    input  logic [511:0] matrix_y,
    input  logic [511:0] matrix_c,
    output logic [  9:0] mb_cols,
    output logic [  8:0] mb_rows,
    output logic [  8:0] field_rows,
    output logic [ 17:0] num_slices,
    output logic [ 17:0] first_slices,
    output logic [ 31:0] data_offset,
    output logic [  1:0] slice_log2,
    output logic         descriptor_ok
);

  logic free_ok;
  logic ok_reg;

  // Register the free verdict so that every reader sees one value
  always_ff @(posedge clk) begin
    ok_reg <= free_ok;
  end

  assign descriptor_ok = ok_reg;

endmodule
