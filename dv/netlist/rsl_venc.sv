// Top level around the synthesized netlist
module rsl_venc #(
    parameter MAX_SLICE_MB = 8,
    parameter NUM_COUNTERS = 8,
    parameter AXI_DATA_W = 256,
    parameter MAX_WIDTH = 8192
) (
    input wire clk,
    input wire rst,

    // AXI4-Lite slave
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // AXI4 read master
    output wire                  m_axi_arvalid,
    input  wire                  m_axi_arready,
    output wire [          39:0] m_axi_araddr,
    output wire [           7:0] m_axi_arlen,
    output wire [           2:0] m_axi_arsize,
    output wire [           1:0] m_axi_arburst,
    output wire [           3:0] m_axi_arid,
    output wire [           3:0] m_axi_arcache,
    output wire [           2:0] m_axi_arprot,
    input  wire                  m_axi_rvalid,
    output wire                  m_axi_rready,
    input  wire [AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [           1:0] m_axi_rresp,
    input  wire                  m_axi_rlast,
    input  wire [           3:0] m_axi_rid,

    // AXI4 write master
    output wire                    m_axi_awvalid,
    input  wire                    m_axi_awready,
    output wire [            39:0] m_axi_awaddr,
    output wire [             7:0] m_axi_awlen,
    output wire [             2:0] m_axi_awsize,
    output wire [             1:0] m_axi_awburst,
    output wire [             3:0] m_axi_awid,
    output wire [             3:0] m_axi_awcache,
    output wire [             2:0] m_axi_awprot,
    output wire                    m_axi_wvalid,
    input  wire                    m_axi_wready,
    output wire [  AXI_DATA_W-1:0] m_axi_wdata,
    output wire [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                    m_axi_wlast,
    input  wire                    m_axi_bvalid,
    output wire                    m_axi_bready,
    input  wire [             1:0] m_axi_bresp,
    input  wire [             3:0] m_axi_bid,

    output wire irq
);

  // Refuse any build but the default one, which is the one synthesized
  initial begin
    if (MAX_SLICE_MB != 8 || NUM_COUNTERS != 8 || AXI_DATA_W != 256 || MAX_WIDTH != 8192) begin
      $fatal(1, "FAIL, the netlist is of the default build only");
    end
  end

  rsl_venc_netlist u_netlist (.*);

endmodule
