// Rossland-VENC output packer and write master
module rsl_pack #(
    parameter AXI_DATA_W = 256
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      flush,
    input  wire                      gate_en,
    output wire                      active,
    output wire                      idle,

    // Frame
    input  wire                      frame_start,
    input  wire [13:0]               cfg_width,
    input  wire [12:0]               cfg_height,
    input  wire                      cfg_chroma444,
    input  wire                      cfg_depth12,
    input  wire [1:0]                cfg_slice_log2,
    input  wire [17:0]               cfg_num_slices,
    input  wire [31:0]               cfg_data_offset,
    input  wire [39:0]               cfg_out_addr,
    input  wire [31:0]               cfg_out_size,
    input  wire [39:0]               cfg_index_addr,
    input  wire [511:0]              cfg_matrix_y,
    input  wire [511:0]              cfg_matrix_c,
    output wire                      frame_done,
    output wire [31:0]               frame_bytes,
    output wire                      write_error,
    output wire                      overflow,

    // Slice information from the search
    input  wire                      s_info_valid,
    output wire                      s_info_ready,
    input  wire [79:0]               s_info_data,

    // Slice data from the coder
    input  wire                      s_word_valid,
    output wire                      s_word_ready,
    input  wire [255:0]              s_word_data,
    input  wire [5:0]                s_word_bytes,
    input  wire                      s_word_last,
    input  wire [17:0]               s_word_slice,

    // AXI4 write master
    output wire                      m_axi_awvalid,
    input  wire                      m_axi_awready,
    output wire [39:0]               m_axi_awaddr,
    output wire [7:0]                m_axi_awlen,
    output wire [2:0]                m_axi_awsize,
    output wire [1:0]                m_axi_awburst,
    output wire [3:0]                m_axi_awid,
    output wire [3:0]                m_axi_awcache,
    output wire [2:0]                m_axi_awprot,
    output wire                      m_axi_wvalid,
    input  wire                      m_axi_wready,
    output wire [AXI_DATA_W-1:0]     m_axi_wdata,
    output wire [AXI_DATA_W/8-1:0]   m_axi_wstrb,
    output wire                      m_axi_wlast,
    input  wire                      m_axi_bvalid,
    output wire                      m_axi_bready,
    input  wire [1:0]                m_axi_bresp,
    input  wire [3:0]                m_axi_bid
);

  // Placeholder until the unit body lands
  assign active = 1'b0;
  assign idle = 1'b1;
  assign frame_done = 1'b0;
  assign frame_bytes = 32'd0;
  assign write_error = 1'b0;
  assign overflow = 1'b0;
  assign s_info_ready = 1'b1;
  assign s_word_ready = 1'b1;
  assign m_axi_awvalid = 1'b0;
  assign m_axi_awaddr = 40'd0;
  assign m_axi_awlen = 8'd0;
  assign m_axi_awsize = 3'd0;
  assign m_axi_awburst = 2'd1;
  assign m_axi_awid = 4'd0;
  assign m_axi_awcache = 4'd0;
  assign m_axi_awprot = 3'd0;
  assign m_axi_wvalid = 1'b0;
  assign m_axi_wdata = {AXI_DATA_W{1'b0}};
  assign m_axi_wstrb = {AXI_DATA_W / 8{1'b0}};
  assign m_axi_wlast = 1'b0;
  assign m_axi_bready = 1'b1;

endmodule
