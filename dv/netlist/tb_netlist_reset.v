// Netlist reset test from unknown state
`timescale 1ns / 10ps

module tb_netlist_reset #(
    parameter NUM_LANES = 2
);

  localparam AXI_DATA_W = 256;
  localparam RD_DATA_W = (NUM_LANES == 3) ? 512 : AXI_DATA_W;
  localparam RESET_CYCLES = 8;
  localparam RUN_CYCLES = 32;
  localparam CONTROL_N = 11;

  reg                        clk;
  reg                        rst;
  integer                    cycle;
  integer                    failures;

  // Inputs held idle
  reg                        s_axil_awvalid;
  reg     [            11:0] s_axil_awaddr;
  reg     [             2:0] s_axil_awprot;
  reg                        s_axil_wvalid;
  reg     [            31:0] s_axil_wdata;
  reg     [             3:0] s_axil_wstrb;
  reg                        s_axil_bready;
  reg                        s_axil_arvalid;
  reg     [            11:0] s_axil_araddr;
  reg     [             2:0] s_axil_arprot;
  reg                        s_axil_rready;
  reg                        m_axi_arready;
  reg                        m_axi_rvalid;
  reg     [   RD_DATA_W-1:0] m_axi_rdata;
  reg     [             1:0] m_axi_rresp;
  reg                        m_axi_rlast;
  reg     [             3:0] m_axi_rid;
  reg                        m_axi_awready;
  reg                        m_axi_wready;
  reg                        m_axi_bvalid;
  reg     [             1:0] m_axi_bresp;
  reg     [             3:0] m_axi_bid;

  wire                       s_axil_awready;
  wire                       s_axil_wready;
  wire                       s_axil_bvalid;
  wire    [             1:0] s_axil_bresp;
  wire                       s_axil_arready;
  wire                       s_axil_rvalid;
  wire    [            31:0] s_axil_rdata;
  wire    [             1:0] s_axil_rresp;
  wire                       m_axi_arvalid;
  wire    [            39:0] m_axi_araddr;
  wire    [             7:0] m_axi_arlen;
  wire    [             2:0] m_axi_arsize;
  wire    [             1:0] m_axi_arburst;
  wire    [             3:0] m_axi_arid;
  wire    [             3:0] m_axi_arcache;
  wire    [             2:0] m_axi_arprot;
  wire                       m_axi_rready;
  wire                       m_axi_awvalid;
  wire    [            39:0] m_axi_awaddr;
  wire    [             7:0] m_axi_awlen;
  wire    [             2:0] m_axi_awsize;
  wire    [             1:0] m_axi_awburst;
  wire    [             3:0] m_axi_awid;
  wire    [             3:0] m_axi_awcache;
  wire    [             2:0] m_axi_awprot;
  wire                       m_axi_wvalid;
  wire    [  AXI_DATA_W-1:0] m_axi_wdata;
  wire    [AXI_DATA_W/8-1:0] m_axi_wstrb;
  wire                       m_axi_wlast;
  wire                       m_axi_bready;
  wire                       irq;

  // Every VALID and READY output and the interrupt, with the low-in-reset ones marked
  wire    [   CONTROL_N-1:0] control;
  wire    [   CONTROL_N-1:0] low_in_reset;
  reg     [        8*16-1:0] control_name   [0:CONTROL_N-1];

  assign control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    irq
  };
  assign low_in_reset = 11'b11111_1_0_1_1_0_0;

  rsl_venc #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arid    (m_axi_arid),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rid     (m_axi_rid),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bid     (m_axi_bid),
      .irq           (irq)
  );

  // Report every unknown control output, and every one that is high in reset
  task check_controls;
    input in_reset;
    integer index;
    begin
      for (index = 0; index < CONTROL_N; index = index + 1) begin
        if (control[CONTROL_N-1-index] !== 1'b0 && control[CONTROL_N-1-index] !== 1'b1) begin
          $display("FAIL cycle %0d: %0s is %b", cycle, control_name[index],
                   control[CONTROL_N-1-index]);
          failures = failures + 1;
        end else if (in_reset && low_in_reset[CONTROL_N-1-index] && control[CONTROL_N-1-index]) begin
          $display("FAIL cycle %0d: %0s is high in reset", cycle, control_name[index]);
          failures = failures + 1;
        end
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    control_name[0]  = "s_axil_awready";
    control_name[1]  = "s_axil_wready";
    control_name[2]  = "s_axil_bvalid";
    control_name[3]  = "s_axil_arready";
    control_name[4]  = "s_axil_rvalid";
    control_name[5]  = "m_axi_arvalid";
    control_name[6]  = "m_axi_rready";
    control_name[7]  = "m_axi_awvalid";
    control_name[8]  = "m_axi_wvalid";
    control_name[9]  = "m_axi_bready";
    control_name[10] = "irq";
    failures         = 0;
    cycle            = 0;

    // Hold every input idle and the reset high from the first edge
    rst              = 1'b1;
    s_axil_awvalid   = 1'b0;
    s_axil_awaddr    = 12'd0;
    s_axil_awprot    = 3'd0;
    s_axil_wvalid    = 1'b0;
    s_axil_wdata     = 32'd0;
    s_axil_wstrb     = 4'd0;
    s_axil_bready    = 1'b0;
    s_axil_arvalid   = 1'b0;
    s_axil_araddr    = 12'd0;
    s_axil_arprot    = 3'd0;
    s_axil_rready    = 1'b0;
    m_axi_arready    = 1'b0;
    m_axi_rvalid     = 1'b0;
    m_axi_rdata      = {RD_DATA_W{1'b0}};
    m_axi_rresp      = 2'd0;
    m_axi_rlast      = 1'b0;
    m_axi_rid        = 4'd0;
    m_axi_awready    = 1'b0;
    m_axi_wready     = 1'b0;
    m_axi_bvalid     = 1'b0;
    m_axi_bresp      = 2'd0;
    m_axi_bid        = 4'd0;

    // Check the outputs in the last reset cycle
    $display("netlist reset: %0d lanes, %0d cycles of reset from unknown state", NUM_LANES,
             RESET_CYCLES);
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
    end
    check_controls(1'b1);

    // Release the reset and check every cycle after it
    rst = 1'b0;
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_controls(1'b0);
    end

    $display("netlist reset: %0d cycles after reset checked", RUN_CYCLES);
    if (failures == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL, %0d unknown or wrong control values", failures);
    end
    $finish;
  end

endmodule
