// Rossland-VENC slice coefficient buffers
module rsl_sbuf #(
    parameter MAX_SLICE_MB = 8,
    parameter NUM_COUNTERS = 8
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    flush,
    input  wire                    gate_en,
    output wire                    active,
    output wire                    idle,

    // Frame
    input  wire                    frame_start,
    input  wire                    cfg_chroma444,
    input  wire [1:0]              cfg_slice_log2,

    // Coefficient pairs from the DCT
    input  wire                    s_coef_valid,
    output wire                    s_coef_ready,
    input  wire [8*32-1:0]         s_coef_data,
    input  wire [2:0]              s_coef_col,
    input  wire [31:0]             s_coef_tag,

    // Coarse pass reader
    output wire                    m_coarse_valid,
    input  wire                    m_coarse_ready,
    output wire [8*32-1:0]         m_coarse_data,
    output wire [79:0]             m_coarse_tag,

    // Fine pass reader
    output wire                    m_fine_valid,
    input  wire                    m_fine_ready,
    output wire [8*32-1:0]         m_fine_data,
    output wire [79:0]             m_fine_tag,

    // Coding reader
    output wire                    m_code_valid,
    input  wire                    m_code_ready,
    output wire [8*32-1:0]         m_code_data,
    output wire [79:0]             m_code_tag
);

  // Placeholder until the unit body lands
  assign active = 1'b0;
  assign idle = 1'b1;
  assign s_coef_ready = 1'b1;
  assign m_coarse_valid = 1'b0;
  assign m_coarse_data = {8 * 32{1'b0}};
  assign m_coarse_tag = 80'd0;
  assign m_fine_valid = 1'b0;
  assign m_fine_data = {8 * 32{1'b0}};
  assign m_fine_tag = 80'd0;
  assign m_code_valid = 1'b0;
  assign m_code_data = {8 * 32{1'b0}};
  assign m_code_tag = 80'd0;

endmodule
