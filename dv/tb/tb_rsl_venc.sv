// Rossland-VENC top-level testbench

module tb_rsl_venc;

  import tb_pkg::*;

  parameter int MAX_SLICE_MB = 8;
  parameter int NUM_COUNTERS = 8;
  parameter int AXI_DATA_W = 256;
  parameter int MAX_WIDTH = 8192;

  logic                    clk;
  logic                    irq;

  // Read master
  logic                    arvalid;
  logic                    arready;
  logic [            39:0] araddr;
  logic [             7:0] arlen;
  logic [             2:0] arsize;
  logic [             1:0] arburst;
  logic [             3:0] arid;
  logic [             3:0] arcache;
  logic [             2:0] arprot;
  logic                    rvalid;
  logic                    rready;
  logic [  AXI_DATA_W-1:0] rdata;
  logic [             1:0] rresp;
  logic                    rlast;
  logic [             3:0] rid;

  // Write master
  logic                    awvalid;
  logic                    awready;
  logic [            39:0] awaddr;
  logic [             7:0] awlen;
  logic [             2:0] awsize;
  logic [             1:0] awburst;
  logic [             3:0] awid;
  logic [             3:0] awcache;
  logic [             2:0] awprot;
  logic                    wvalid;
  logic                    wready;
  logic [  AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic                    wlast;
  logic                    bvalid;
  logic                    bready;
  logic [             1:0] bresp;
  logic [             3:0] bid;

  tb_ctl_if ctl (.clk(clk));
  tb_axil_if axil (
      .clk(clk),
      .rst(ctl.rst)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  rsl_venc #(
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .NUM_COUNTERS(NUM_COUNTERS),
      .AXI_DATA_W  (AXI_DATA_W),
      .MAX_WIDTH   (MAX_WIDTH)
  ) dut (
      .clk           (clk),
      .rst           (ctl.rst),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .m_axi_arvalid (arvalid),
      .m_axi_arready (arready),
      .m_axi_araddr  (araddr),
      .m_axi_arlen   (arlen),
      .m_axi_arsize  (arsize),
      .m_axi_arburst (arburst),
      .m_axi_arid    (arid),
      .m_axi_arcache (arcache),
      .m_axi_arprot  (arprot),
      .m_axi_rvalid  (rvalid),
      .m_axi_rready  (rready),
      .m_axi_rdata   (rdata),
      .m_axi_rresp   (rresp),
      .m_axi_rlast   (rlast),
      .m_axi_rid     (rid),
      .m_axi_awvalid (awvalid),
      .m_axi_awready (awready),
      .m_axi_awaddr  (awaddr),
      .m_axi_awlen   (awlen),
      .m_axi_awsize  (awsize),
      .m_axi_awburst (awburst),
      .m_axi_awid    (awid),
      .m_axi_awcache (awcache),
      .m_axi_awprot  (awprot),
      .m_axi_wvalid  (wvalid),
      .m_axi_wready  (wready),
      .m_axi_wdata   (wdata),
      .m_axi_wstrb   (wstrb),
      .m_axi_wlast   (wlast),
      .m_axi_bvalid  (bvalid),
      .m_axi_bready  (bready),
      .m_axi_bresp   (bresp),
      .m_axi_bid     (bid),
      .irq           (irq)
  );

  tb_axi_rd_mem #(
      .DATA_W(AXI_DATA_W)
  ) u_rd_mem (
      .clk    (clk),
      .rst    (ctl.rst),
      .arvalid(arvalid),
      .arready(arready),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arid   (arid),
      .rvalid (rvalid),
      .rready (rready),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rid    (rid),
      .ctl    (ctl)
  );

  tb_axi_wr_mem #(
      .DATA_W(AXI_DATA_W)
  ) u_wr_mem (
      .clk    (clk),
      .rst    (ctl.rst),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awid   (awid),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bresp  (bresp),
      .bid    (bid),
      .ctl    (ctl)
  );

  // Signals the tests watch
  assign ctl.irq     = irq;
  assign ctl.arvalid = arvalid;
  assign ctl.awvalid = awvalid;

  // Overall cycle limit, a backstop behind each test's own watchdog
  longint unsigned max_cycles;
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 20_000_000;
  end
  always @(posedge clk) begin
    if (ctl.cycle > max_cycles) begin
      $display("FAIL cycle limit of %0d reached", max_cycles);
      $display("0 passed, 1 failed");
      $fatal(1, "cycle limit");
    end
  end

  // Run the tests named on the command line, comma separated
  initial begin
    tb_tests tests;
    string   names;
    string   name;
    int      failures;
    tests = new(axil, ctl, MAX_WIDTH, MAX_SLICE_MB, AXI_DATA_W);
    if (!$value$plusargs("test=%s", names)) names = "csr_regs";
    name = "";
    for (int i = 0; i <= names.len(); i++) begin
      if (i == names.len() || names[i] == ",") begin
        if (name != "") tests.run(name);
        name = "";
      end else begin
        name = {name, names.substr(i, i)};
      end
    end
    failures = tests.finish();
    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    $display("PASS");
    $finish;
  end

endmodule
