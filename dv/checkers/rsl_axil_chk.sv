// AXI4-Lite slave checker

module rsl_axil_chk (
    input logic        clk,
    input logic        rst,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic [ 2:0] s_axil_awprot,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic [ 2:0] s_axil_arprot,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp
);

  // Starts clear so that random initial state before the first edge is not checked
  bit   rst_seen = 1'b0;

  logic aw_done;
  logic w_done;
  logic b_done;
  logic ar_done;
  logic r_done;
  int   writes_addressed;
  int   writes_with_data;
  int   addresses_left;
  int   data_left;
  int   reads_open;

  assign aw_done = s_axil_awvalid && s_axil_awready;
  assign w_done  = s_axil_wvalid && s_axil_wready;
  assign b_done  = s_axil_bvalid && s_axil_bready;
  assign ar_done = s_axil_arvalid && s_axil_arready;
  assign r_done  = s_axil_rvalid && s_axil_rready;

  // Write halves still open once this cycle's response is taken
  assign addresses_left = writes_addressed - int'(b_done);
  assign data_left = writes_with_data - int'(b_done);

  // Count accesses accepted and not yet answered
  always @(posedge clk) begin
    rst_seen <= rst;
    if (rst) begin
      writes_addressed <= 0;
      writes_with_data <= 0;
      reads_open <= 0;
    end else begin
      writes_addressed <= writes_addressed + int'(aw_done) - int'(b_done);
      writes_with_data <= writes_with_data + int'(w_done) - int'(b_done);
      reads_open <= reads_open + int'(ar_done) - int'(r_done);
    end
  end

  // Ready and valid outputs low during reset, from the first reset edge on
  a_reset :
  assert property (@(posedge clk) rst && rst_seen |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  // Responses held until taken, always OKAY
  a_b_hold :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid && !s_axil_bready |=>
      s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ));
  a_b_okay :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> s_axil_bresp == 2'b00);
  a_r_okay :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> s_axil_rresp == 2'b00);

  // A response only for an accepted access
  a_b_after_both :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |->
      writes_addressed > 0 && writes_with_data > 0);
  a_r_after_ar :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> reads_open > 0);

  // One write held behind the one that awaits its response, and one read at a time. A
  // second address or data beat is taken only while the open write has both halves.
  a_one_aw :
  assert property (@(posedge clk) disable iff (rst) aw_done |->
      addresses_left == 0 || (addresses_left == 1 && data_left >= 1));
  a_one_w :
  assert property (@(posedge clk) disable iff (rst) w_done |->
      data_left == 0 || (data_left == 1 && addresses_left >= 1));
  a_one_ar :
  assert property (@(posedge clk) disable iff (rst) ar_done |-> reads_open == int'(r_done));

  // The testbench side keeps its requests stable too
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst) s_axil_awvalid && !s_axil_awready |=>
      s_axil_awvalid && $stable(
      {s_axil_awaddr, s_axil_awprot}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (rst) s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst) s_axil_arvalid && !s_axil_arready |=>
      s_axil_arvalid && $stable(
      {s_axil_araddr, s_axil_arprot}
  ));

endmodule

bind rsl_venc rsl_axil_chk u_rsl_axil_chk (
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
    .s_axil_rresp  (s_axil_rresp)
);
