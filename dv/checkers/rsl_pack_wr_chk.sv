// rsl_pack_wr checker

module rsl_pack_wr_chk #(
    parameter int AXI_DATA_W = 256
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    flush,
    input logic                    quiet,
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic [            39:0] m_axi_awaddr,
    input logic [             7:0] m_axi_awlen,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready,
    input logic [  AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic                    m_axi_wlast,
    input logic                    m_axi_bvalid
);

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int PAGE_BYTES = 4096;

  logic       aw_done;
  logic       w_done;
  int         aw_pending;
  int         b_pending;
  int         w_count;
  logic [7:0] burst_len    [$];
  logic       flush_d1;
  logic       beat_flushed;

  assign aw_done = m_axi_awvalid && m_axi_awready;
  assign w_done  = m_axi_wvalid && m_axi_wready;

  // Requests held until accepted
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // Burst shape and 4 KB pages
  a_aw_len :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> m_axi_awlen <= 8'd15);
  a_aw_align :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> m_axi_awaddr[4:0] == 5'd0);
  a_aw_page :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |->
      int'(m_axi_awaddr[11:0]) + (int'(m_axi_awlen) + 1) * BEAT_BYTES <= PAGE_BYTES);

  // Track bursts from AW to their last W beat and B
  always @(posedge clk) begin
    if (rst) begin
      aw_pending <= 0;
      b_pending  <= 0;
      w_count    <= 0;
      burst_len.delete();
    end else begin
      if (w_done) begin
        a_w_last :
        assert (burst_len.size() != 0 && m_axi_wlast == (w_count == int'(burst_len[0])))
        else $error("WLAST %0d on beat %0d of the oldest burst", m_axi_wlast, w_count);
        w_count <= m_axi_wlast ? 0 : w_count + 1;
        if (m_axi_wlast && burst_len.size() != 0) begin
          void'(burst_len.pop_front());
        end
      end
      if (aw_done) begin
        burst_len.push_back(m_axi_awlen);
      end
      aw_pending <= aw_pending + int'(aw_done) - int'(w_done && m_axi_wlast);
      b_pending  <= b_pending + int'(w_done && m_axi_wlast) - int'(m_axi_bvalid);
    end
  end

  // Note which W beats were loaded during a flush
  always @(posedge clk) begin
    flush_d1 <= !rst && flush;
    if (rst) begin
      beat_flushed <= 1'b0;
    end else if (!m_axi_wvalid || m_axi_wready) begin
      beat_flushed <= flush_d1;
    end
  end

  // W beats only for accepted bursts, with no gap while one waits
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid |-> aw_pending != 0);
  a_w_progress :
  assert property (@(posedge clk) disable iff (rst) aw_pending != 0 && !m_axi_wvalid |=>
      aw_pending == 0 || m_axi_wvalid);

  // Flush sends remaining beats without strobes and starts no burst
  a_flush_strb :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid && beat_flushed |->
      m_axi_wstrb == '0);
  a_flush_no_aw :
  assert property (@(posedge clk) disable iff (rst) flush && !(m_axi_awvalid && !m_axi_awready) |=>
      !m_axi_awvalid);

  // Quiet only with nothing outstanding
  a_quiet :
  assert property (@(posedge clk) disable iff (rst) quiet |->
      !m_axi_awvalid && !m_axi_wvalid && aw_pending == 0 && b_pending == 0);

endmodule

bind rsl_pack_wr rsl_pack_wr_chk #(
    .AXI_DATA_W(AXI_DATA_W)
) u_rsl_pack_wr_chk (
    .clk          (clk),
    .rst          (rst),
    .flush        (flush),
    .quiet        (quiet),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid)
);
