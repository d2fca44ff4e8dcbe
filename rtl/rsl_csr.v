// Rossland-VENC registers, descriptor queue and status
module rsl_csr #(
    parameter MAX_WIDTH = 8192,
    parameter MAX_SLICE_MB = 8
) (
    input  wire          clk,
    input  wire          rst,

    // AXI4-Lite slave
    input  wire          s_axil_awvalid,
    output wire          s_axil_awready,
    input  wire [11:0]   s_axil_awaddr,
    input  wire [2:0]    s_axil_awprot,
    input  wire          s_axil_wvalid,
    output wire          s_axil_wready,
    input  wire [31:0]   s_axil_wdata,
    input  wire [3:0]    s_axil_wstrb,
    output wire          s_axil_bvalid,
    input  wire          s_axil_bready,
    output wire [1:0]    s_axil_bresp,
    input  wire          s_axil_arvalid,
    output wire          s_axil_arready,
    input  wire [11:0]   s_axil_araddr,
    input  wire [2:0]    s_axil_arprot,
    output wire          s_axil_rvalid,
    input  wire          s_axil_rready,
    output wire [31:0]   s_axil_rdata,
    output wire [1:0]    s_axil_rresp,
    output wire          irq,

    // Active descriptor, stable from frame_start until the frame ends
    output wire          frame_start,
    output wire [13:0]   cfg_width,
    output wire [12:0]   cfg_height,
    output wire          cfg_chroma444,
    output wire          cfg_depth12,
    output wire [1:0]    cfg_slice_log2,
    output wire [9:0]    cfg_mb_cols,
    output wire [8:0]    cfg_mb_rows,
    output wire [17:0]   cfg_num_slices,
    output wire [31:0]   cfg_data_offset,
    output wire [39:0]   cfg_y_addr,
    output wire [39:0]   cfg_cb_addr,
    output wire [39:0]   cfg_cr_addr,
    output wire [23:0]   cfg_y_stride,
    output wire [23:0]   cfg_c_stride,
    output wire [39:0]   cfg_out_addr,
    output wire [31:0]   cfg_out_size,
    output wire [39:0]   cfg_index_addr,
    output wire [31:0]   cfg_target,
    output wire [511:0]  cfg_matrix_y,
    output wire [511:0]  cfg_matrix_c,

    // Frame end and errors
    input  wire          units_idle,
    input  wire          frame_done,
    input  wire [31:0]   frame_bytes,
    input  wire          read_error,
    input  wire          write_error,
    input  wire          overflow,
    output wire          flush,

    // Activity counters
    output wire [4:0]    count_sel,
    input  wire [31:0]   count_value
);

  // Placeholder until the unit body lands
  assign s_axil_awready = 1'b0;
  assign s_axil_wready = 1'b0;
  assign s_axil_bvalid = 1'b0;
  assign s_axil_bresp = 2'd0;
  assign s_axil_arready = 1'b0;
  assign s_axil_rvalid = 1'b0;
  assign s_axil_rdata = 32'd0;
  assign s_axil_rresp = 2'd0;
  assign irq = 1'b0;
  assign frame_start = 1'b0;
  assign cfg_width = 14'd0;
  assign cfg_height = 13'd0;
  assign cfg_chroma444 = 1'b0;
  assign cfg_depth12 = 1'b0;
  assign cfg_slice_log2 = 2'd0;
  assign cfg_mb_cols = 10'd0;
  assign cfg_mb_rows = 9'd0;
  assign cfg_num_slices = 18'd0;
  assign cfg_data_offset = 32'd0;
  assign cfg_y_addr = 40'd0;
  assign cfg_cb_addr = 40'd0;
  assign cfg_cr_addr = 40'd0;
  assign cfg_y_stride = 24'd0;
  assign cfg_c_stride = 24'd0;
  assign cfg_out_addr = 40'd0;
  assign cfg_out_size = 32'd0;
  assign cfg_index_addr = 40'd0;
  assign cfg_target = 32'd0;
  assign cfg_matrix_y = 512'd0;
  assign cfg_matrix_c = 512'd0;
  assign flush = 1'b0;
  assign count_sel = 5'd0;

endmodule
