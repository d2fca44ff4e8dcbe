// Rossland-VENC top-level testbench

module tb_rsl_venc;

  import tb_pkg::*;

  parameter int MAX_SLICE_MB = 8;
  parameter int NUM_COUNTERS = 8;
  parameter int AXI_DATA_W = 256;
  parameter int MAX_WIDTH = 8192;
  parameter int NUM_LANES = 2;

  localparam int RD_DATA_W = NUM_LANES == 3 ? 512 : AXI_DATA_W;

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
  logic [   RD_DATA_W-1:0] rdata;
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
      .MAX_WIDTH   (MAX_WIDTH),
      .NUM_LANES   (NUM_LANES)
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
      .DATA_W   (RD_DATA_W),
      .NUM_LANES(NUM_LANES)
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
      .ctl    (ctl),
      .axil   (axil)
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

  // Cover points of the directed alpha cases
  tb_alpha_cover u_alpha_cover (
      .clk(clk),
      .ctl(ctl)
  );
  tb_alpha_long_cover u_alpha_long_cover (
      .clk(clk),
      .ctl(ctl)
  );

  // Cover points of interlaced frames
  tb_interlaced_cover u_interlaced_cover (
      .clk(clk),
      .ctl(ctl)
  );

  // Cover points of the proxy
  tb_proxy_cover u_proxy_cover (
      .clk(clk),
      .ctl(ctl)
  );

  // Signals the tests watch
  assign ctl.irq     = irq;
  assign ctl.arvalid = arvalid;
  assign ctl.awvalid = awvalid;
  assign ctl.awready = awready;
  assign ctl.wvalid  = wvalid;
  assign ctl.wready  = wready;

  // Watch the outputs that reset holds low: the VALIDs of both masters and the READYs and
  // VALIDs of the AXI4-Lite slave, from ARVALID down to RVALID
  logic [7:0] reset_outputs;
  assign reset_outputs = {
    arvalid, awvalid, wvalid, axil.awready, axil.wready, axil.arready, axil.bvalid, axil.rvalid
  };
  always @(posedge clk) begin
    if (ctl.rst) begin
      ctl.reset_edges <= ctl.reset_edges + 1;
      if (reset_outputs != '0) begin
        ctl.reset_loud_edges   <= ctl.reset_loud_edges + 1;
        ctl.reset_loud_outputs <= reset_outputs;
        ctl.reset_loud_cycle   <= ctl.cycle;
      end
    end
  end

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

  // Names of the proxy constants in the register header
  localparam string PROXY_HEADER_NAMES[21] = '{
      "RESULT_PROXY_BYTES",
      "PROXY_Y_ADDR_LO",
      "PROXY_Y_ADDR_HI",
      "PROXY_CB_ADDR_LO",
      "PROXY_CB_ADDR_HI",
      "PROXY_CR_ADDR_LO",
      "PROXY_CR_ADDR_HI",
      "PROXY_ALPHA_ADDR_LO",
      "PROXY_ALPHA_ADDR_HI",
      "PROXY_Y_STRIDE",
      "PROXY_C_STRIDE",
      "PROXY_OUT_ADDR_LO",
      "PROXY_OUT_ADDR_HI",
      "PROXY_OUT_SIZE",
      "PROXY_INDEX_ADDR_LO",
      "PROXY_INDEX_ADDR_HI",
      "PROXY_TARGET",
      "FORMAT_PROXY",
      "RESULT_PROXY_INDEX_VALID",
      "RESULT_PROXY_PASS",
      "PROXY_MIN_SIZE"
  };

  // Register header values by name, from the C side
  import "DPI-C" function longint tb_reg_header(input string name);

  // Compare the register constants of the testbench with the register header
  function automatic int check_register_header();
    string  names          [$];
    longint values         [$];
    int     mismatches = 0;
    names = '{
        "ID",
        "STATUS",
        "CONTROL",
        "IRQ_STATUS",
        "IRQ_ENABLE",
        "ERROR",
        "SUBMIT",
        "RESULT",
        "RESULT_BYTES",
        "RESULT_POP",
        "CONFIG",
        "Y_ADDR_LO",
        "Y_ADDR_HI",
        "CB_ADDR_LO",
        "CB_ADDR_HI",
        "CR_ADDR_LO",
        "CR_ADDR_HI",
        "Y_STRIDE",
        "C_STRIDE",
        "OUT_ADDR_LO",
        "OUT_ADDR_HI",
        "OUT_SIZE",
        "INDEX_ADDR_LO",
        "INDEX_ADDR_HI",
        "SIZE",
        "FORMAT",
        "TARGET",
        "TAG",
        "ALPHA_ADDR_LO",
        "ALPHA_ADDR_HI",
        "ALPHA_STRIDE",
        "MATRIX_Y",
        "MATRIX_C",
        "ACTIVITY",
        "ID_VALUE",
        "STATUS_IDLE",
        "STATUS_BUSY",
        "STATUS_QUEUE_FULL",
        "STATUS_RESULT_VALID",
        "STATUS_QUEUE_LSB",
        "STATUS_RESULTS_LSB",
        "CONTROL_ABORT",
        "CONTROL_STOP",
        "IRQ_DONE",
        "IRQ_ERROR",
        "IRQ_QUEUE_SPACE",
        "ERROR_SUBMIT_FULL",
        "ERROR_POP_EMPTY",
        "FORMAT_CHROMA_LSB",
        "FORMAT_CHROMA_W",
        "FORMAT_DEPTH_LSB",
        "FORMAT_DEPTH_W",
        "FORMAT_SLICE_MBS_LSB",
        "FORMAT_SLICE_MBS_W",
        "FORMAT_ALPHA",
        "FORMAT_INTERLACED",
        "FORMAT_BOTTOM_FIRST",
        "CHROMA_422",
        "CHROMA_444",
        "SIZE_HEIGHT_LSB",
        "RESULT_OK",
        "RESULT_READ_ERROR",
        "RESULT_WRITE_ERROR",
        "RESULT_OVERFLOW",
        "RESULT_ABORTED",
        "RESULT_INVALID",
        "RESULT_INDEX_VALID",
        "RESULT_TAG_LSB",
        "QUEUE_DEPTH",
        "RESULT_DEPTH",
        "CONFIG_LANES_LSB",
        "CONFIG_LANES_W",
        "CONFIG_READ_BEAT_LSB",
        "CONFIG_READ_BEAT_W",
        "CONFIG_PLANE_ALIGN_LSB",
        "CONFIG_PLANE_ALIGN_W",
        "ALIGN",
        "ALIGN_THREE_LANE"
    };
    values = '{
        REG_ID,
        REG_STATUS,
        REG_CONTROL,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_ERROR,
        REG_SUBMIT,
        REG_RESULT,
        REG_RESULT_BYTES,
        REG_RESULT_POP,
        REG_CONFIG,
        REG_Y_ADDR_LO,
        REG_Y_ADDR_HI,
        REG_CB_ADDR_LO,
        REG_CB_ADDR_HI,
        REG_CR_ADDR_LO,
        REG_CR_ADDR_HI,
        REG_Y_STRIDE,
        REG_C_STRIDE,
        REG_OUT_ADDR_LO,
        REG_OUT_ADDR_HI,
        REG_OUT_SIZE,
        REG_INDEX_ADDR_LO,
        REG_INDEX_ADDR_HI,
        REG_SIZE,
        REG_FORMAT,
        REG_TARGET,
        REG_TAG,
        REG_ALPHA_ADDR_LO,
        REG_ALPHA_ADDR_HI,
        REG_ALPHA_STRIDE,
        REG_MATRIX_Y,
        REG_MATRIX_C,
        REG_ACTIVITY,
        REG_ID_VALUE,
        STATUS_IDLE,
        STATUS_BUSY,
        STATUS_QUEUE_FULL,
        STATUS_RESULT_VALID,
        STATUS_QUEUE_LSB,
        STATUS_RESULTS_LSB,
        CONTROL_ABORT,
        CONTROL_STOP,
        IRQ_DONE,
        IRQ_ERROR,
        IRQ_QUEUE_SPACE,
        ERROR_SUBMIT_FULL,
        ERROR_POP_EMPTY,
        FORMAT_CHROMA_LSB,
        FORMAT_CHROMA_W,
        FORMAT_DEPTH_LSB,
        FORMAT_DEPTH_W,
        FORMAT_SLICE_MBS_LSB,
        FORMAT_SLICE_MBS_W,
        FORMAT_ALPHA,
        FORMAT_INTERLACED,
        FORMAT_BOTTOM_FIRST,
        CHROMA_422,
        CHROMA_444,
        16,
        RESULT_OK,
        RESULT_READ_ERROR,
        RESULT_WRITE_ERROR,
        RESULT_OVERFLOW,
        RESULT_ABORTED,
        RESULT_INVALID,
        RESULT_INDEX_VALID,
        RESULT_TAG_LSB,
        QUEUE_DEPTH,
        RESULT_DEPTH,
        0,
        4,
        8,
        8,
        16,
        8,
        32,
        64
    };
    foreach (names[i]) begin
      longint header = tb_reg_header(names[i]);
      if (header != values[i]) begin
        mismatches++;
        $display("FAIL register header: %s is %0d (0x%0h) in the header, %0d (0x%0h) here",
                 names[i], header, header, values[i], values[i]);
      end
    end
    $display("register header: %0d of %0d names agree", names.size() - mismatches, names.size());
    return mismatches;
  endfunction

  // Run the tests named on the command line, comma separated
  initial begin
    tb_tests tests;
    string   names;
    string   name;
    int      failures;
    int      header_mismatches;
    header_mismatches = check_register_header();
    tests = new(axil, ctl, MAX_WIDTH, MAX_SLICE_MB, AXI_DATA_W, NUM_LANES);
    $display("build: MAX_SLICE_MB=%0d NUM_COUNTERS=%0d AXI_DATA_W=%0d MAX_WIDTH=%0d NUM_LANES=%0d",
             MAX_SLICE_MB, NUM_COUNTERS, AXI_DATA_W, MAX_WIDTH, NUM_LANES);
    tests.check(header_mismatches == 0,
                "testbench register constants agree with the register header");
    if (!$value$plusargs("test=%s", names)) names = "csr_regs";

    // Take the proxy names from the register header for the proxy register test
    for (int i = 0; i + 10 <= names.len(); i++) begin
      if (names.substr(i, i + 9) == "proxy_regs") begin
        foreach (PROXY_HEADER_NAMES[k]) begin
          tests.proxy_header_values[PROXY_HEADER_NAMES[k]] = tb_reg_header(PROXY_HEADER_NAMES[k]);
        end
        break;
      end
    end
    name = "";
    for (int i = 0; i <= names.len(); i++) begin
      if (i == names.len() || names[i] == ",") begin
        if (name != "") tests.run(name);
        name = "";
      end else begin
        name = {name, names.substr(i, i)};
      end
    end
    // Let the cover points sample the last published result
    repeat (2) @(posedge clk);
    tests.test_name = "read samples";
    tests.check(u_rd_mem.outside_reads == 0, $sformatf(
                "%0d read bursts outside the active frame's picture samples", u_rd_mem.outside_reads
                ));
    if (u_rd_mem.beat_errors != 0) begin
      tests.fail($sformatf("%0d read bursts off the %0d-byte read beat", u_rd_mem.beat_errors,
                           RD_DATA_W / 8));
    end
    failures = tests.finish();
    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    $display("PASS");
    $finish;
  end

endmodule
