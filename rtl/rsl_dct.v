// Rossland-VENC forward DCT
module rsl_dct #(
    parameter TAG_W = 32
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 flush,
    input  wire [1:0]           gate_en,
    output wire [1:0]           active,
    input  wire                 s_row_valid,
    output wire                 s_row_ready,
    input  wire [16*12-1:0]     s_row_data,
    input  wire [TAG_W-1:0]     s_row_tag,
    output wire                 m_coef_valid,
    input  wire                 m_coef_ready,
    output wire [8*32-1:0]      m_coef_data,
    output wire [2:0]           m_coef_col,
    output wire [TAG_W-1:0]     m_coef_tag
);

  // Placeholder until the unit body lands
  assign active = 2'b00;
  assign s_row_ready = 1'b1;
  assign m_coef_valid = 1'b0;
  assign m_coef_data = {8 * 32{1'b0}};
  assign m_coef_col = 3'd0;
  assign m_coef_tag = {TAG_W{1'b0}};

endmodule
