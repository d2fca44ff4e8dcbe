// Rossland-VENC tile fetch
module rsl_fetch #(
    parameter MAX_WIDTH = 8192,
    parameter MAX_SLICE_MB = 8,
    parameter AXI_DATA_W = 256
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    flush,
    input  wire                    gate_en,
    output wire                    active,
    output wire                    idle,

    // Frame
    input  wire                    frame_start,
    input  wire [13:0]             cfg_width,
    input  wire [12:0]             cfg_height,
    input  wire                    cfg_chroma444,
    input  wire                    cfg_depth12,
    input  wire [1:0]              cfg_slice_log2,
    input  wire [9:0]              cfg_mb_cols,
    input  wire [8:0]              cfg_mb_rows,
    input  wire [39:0]             cfg_y_addr,
    input  wire [39:0]             cfg_cb_addr,
    input  wire [39:0]             cfg_cr_addr,
    input  wire [23:0]             cfg_y_stride,
    input  wire [23:0]             cfg_c_stride,
    output wire                    read_error,

    // AXI4 read master
    output wire                    m_axi_arvalid,
    input  wire                    m_axi_arready,
    output wire [39:0]             m_axi_araddr,
    output wire [7:0]              m_axi_arlen,
    output wire [2:0]              m_axi_arsize,
    output wire [1:0]              m_axi_arburst,
    output wire [3:0]              m_axi_arid,
    output wire [3:0]              m_axi_arcache,
    output wire [2:0]              m_axi_arprot,
    input  wire                    m_axi_rvalid,
    output wire                    m_axi_rready,
    input  wire [AXI_DATA_W-1:0]   m_axi_rdata,
    input  wire [1:0]              m_axi_rresp,
    input  wire                    m_axi_rlast,
    input  wire [3:0]              m_axi_rid,

    // Rows to the DCT
    output wire                    m_row_valid,
    input  wire                    m_row_ready,
    output wire [16*12-1:0]        m_row_data,
    output wire [31:0]             m_row_tag
);

  // Placeholder until the unit body lands
  assign active = 1'b0;
  assign idle = 1'b1;
  assign read_error = 1'b0;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_araddr = 40'd0;
  assign m_axi_arlen = 8'd0;
  assign m_axi_arsize = 3'd0;
  assign m_axi_arburst = 2'd1;
  assign m_axi_arid = 4'd0;
  assign m_axi_arcache = 4'd0;
  assign m_axi_arprot = 3'd0;
  assign m_axi_rready = 1'b1;
  assign m_row_valid = 1'b0;
  assign m_row_data = {16 * 12{1'b0}};
  assign m_row_tag = 32'd0;

endmodule
