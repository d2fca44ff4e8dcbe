// AXI4 read master checker

module rsl_axi_rd_chk #(
    parameter int RD_DATA_W = 256
) (
    input logic        clk,
    input logic        rst,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic [39:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic [ 2:0] m_axi_arsize,
    input logic [ 1:0] m_axi_arburst,
    input logic [ 3:0] m_axi_arid,
    input logic [ 3:0] m_axi_arcache,
    input logic [ 2:0] m_axi_arprot,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic        m_axi_rlast
);

  localparam int BYTES = RD_DATA_W / 8;
  localparam int OFFSET_W = $clog2(BYTES);
  localparam logic [2:0] BEAT_SIZE = 3'(OFFSET_W);
  localparam int MAX_BEATS = 16;
  localparam int MAX_OUTSTANDING = 16;
  localparam int PAGE_BYTES = 4096;

  // Starts clear so that random initial state before the first edge is not checked
  bit   rst_seen = 1'b0;
  logic ar_done;
  logic burst_done;
  int   outstanding;

  assign ar_done    = m_axi_arvalid && m_axi_arready;
  assign burst_done = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  // Count bursts in flight
  always @(posedge clk) begin
    rst_seen <= rst;
    if (rst) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(ar_done) - int'(burst_done);
    end
  end

  // Quiet during reset, from the first reset edge on
  a_ar_reset :
  assert property (@(posedge clk) rst && rst_seen |-> !m_axi_arvalid);

  // Address held until accepted
  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid, m_axi_arcache,
       m_axi_arprot}
  ));

  // Burst shape
  a_ar_len :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> int'(m_axi_arlen) < MAX_BEATS);
  a_ar_size :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> m_axi_arsize == BEAT_SIZE);
  a_ar_burst :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> m_axi_arburst == 2'b01);
  a_ar_id :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> m_axi_arid == 4'd0);
  a_ar_cache :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> m_axi_arcache == 4'b0011);
  a_ar_prot :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> m_axi_arprot == 3'b000);
  a_ar_align :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |->
      m_axi_araddr[OFFSET_W-1:0] == '0);
  a_ar_page :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |->
      int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * BYTES <= PAGE_BYTES);

  // Bursts in flight
  a_ar_outstanding :
  assert property (@(posedge clk) disable iff (rst) outstanding <= MAX_OUTSTANDING);
  a_ar_over :
  assert property (@(posedge clk) disable iff (rst) ar_done && !burst_done |->
      outstanding < MAX_OUTSTANDING);

endmodule

bind rsl_venc rsl_axi_rd_chk #(
    .RD_DATA_W(RD_DATA_W)
) u_rsl_axi_rd_chk (
    .clk          (clk),
    .rst          (rst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arid   (m_axi_arid),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rlast  (m_axi_rlast)
);
