// Rossland-VENC final quantizer
module rsl_quant (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    flush,
    input  wire                    gate_en,
    output wire                    active,
    output wire                    idle,

    // Frame
    input  wire [511:0]            cfg_matrix_y,
    input  wire [511:0]            cfg_matrix_c,

    // Chosen scale, one record per slice
    input  wire                    s_scale_valid,
    output wire                    s_scale_ready,
    input  wire [6:0]              s_scale_data,
    input  wire [17:0]             s_scale_slice,

    // Scan-order coefficients from the coding reader
    input  wire                    s_scan_valid,
    output wire                    s_scan_ready,
    input  wire [8*32-1:0]         s_scan_data,
    input  wire [79:0]             s_scan_tag,

    // Levels in scan order, level i at bits [15*i +: 15]
    output wire                    m_level_valid,
    input  wire                    m_level_ready,
    output wire [16*15-1:0]        m_level_data,
    output wire [79:0]             m_level_tag
);

  // Placeholder until the unit body lands
  assign active = 1'b0;
  assign idle = 1'b1;
  assign s_scale_ready = 1'b1;
  assign s_scan_ready = 1'b1;
  assign m_level_valid = 1'b0;
  assign m_level_data = {16 * 15{1'b0}};
  assign m_level_tag = 80'd0;

endmodule
