// Pack write master formal wrapper

module rsl_pack_wr_formal #(
    parameter int AXI_DATA_W = 256
) (
    input logic         clk,
    input logic         rst,
    input logic         flush,
    input logic         frame_start,
    input logic [ 39:0] cfg_data_addr,
    input logic         s_beat_valid,
    input logic [255:0] s_beat_data,
    input logic         s_beat_partial,
    input logic [ 31:0] s_beat_strb,
    input logic         data_final,
    input logic         s_single_valid,
    input logic [ 39:0] s_single_addr,
    input logic [255:0] s_single_data,
    input logic [ 31:0] s_single_strb,
    input logic         m_axi_awready,
    input logic         m_axi_wready,
    input logic         m_axi_bvalid,
    input logic [  1:0] m_axi_bresp
);

  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int RATIO = 256 / AXI_DATA_W;
  localparam int COUNT_W = 5;
  localparam int QUEUE_DEPTH = 10;
  localparam int ORDER_DEPTH = 8;
  localparam int SLAVE_LIMIT = 16;

  logic                        s_beat_ready;
  logic                        s_single_ready;
  logic                        s_proxy_ready;
  logic                        quiet;
  logic                        write_error;
  logic                        m_axi_awvalid;
  logic [           39:0]      m_axi_awaddr;
  logic [            7:0]      m_axi_awlen;
  logic [            2:0]      m_axi_awsize;
  logic [            1:0]      m_axi_awburst;
  logic [            3:0]      m_axi_awid;
  logic [            3:0]      m_axi_awcache;
  logic [            2:0]      m_axi_awprot;
  logic                        m_axi_wvalid;
  logic [ AXI_DATA_W-1:0]      m_axi_wdata;
  logic [ AXI_STRB_W-1:0]      m_axi_wstrb;
  logic                        m_axi_wlast;
  logic                        m_axi_bready;

  logic                        started_reg = 1'b0;
  logic                        aw_done;
  logic                        w_done;
  logic                        w_last_done;
  logic [    COUNT_W-1:0]      aw_pending_reg;
  logic [    COUNT_W-1:0]      b_pending_reg;
  logic [QUEUE_DEPTH-1:0][7:0] burst_len_reg;
  logic [    COUNT_W-1:0]      push_slot;
  logic [            7:0]      w_count_reg;
  logic                        flush_d1_reg;
  logic                        beat_flushed_reg;
  logic                        aw_stalled_reg;
  logic [           39:0]      aw_addr_reg;
  logic [            7:0]      aw_len_reg;
  logic                        w_stalled_reg;
  logic [ AXI_STRB_W-1:0]      w_strb_reg;
  logic                        w_last_reg;
  logic [            7:0]      w_data_reg;
  logic                        w_idle_reg;
  logic [           12:0]      aw_end;
  logic [    COUNT_W-1:0]      order_level;
  logic                        last_held;
  logic [            7:0]      next_index;
  logic [ORDER_DEPTH-1:0][7:0] order_len;

  rsl_pack_wr #(
      .AXI_DATA_W(AXI_DATA_W)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .flush         (flush),
      .frame_start   (frame_start),
      .cfg_data_addr (cfg_data_addr),
      .s_beat_valid  (s_beat_valid),
      .s_beat_ready  (s_beat_ready),
      .s_beat_data   (s_beat_data),
      .s_beat_partial(s_beat_partial),
      .s_beat_strb   (s_beat_strb),
      .data_final    (data_final),
      .s_single_valid(s_single_valid),
      .s_single_ready(s_single_ready),
      .s_single_addr (s_single_addr),
      .s_single_data (s_single_data),
      .s_single_strb (s_single_strb),
      .s_proxy_valid (1'b0),
      .s_proxy_ready (s_proxy_ready),
      .s_proxy_addr  (40'd0),
      .s_proxy_beats (5'd0),
      .s_proxy_data  (256'd0),
      .s_proxy_strb  (32'd0),
      .s_proxy_last  (1'b0),
      .quiet         (quiet),
      .write_error   (write_error),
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
      .m_axi_bid     (4'd0)
  );

  assign aw_done     = m_axi_awvalid && m_axi_awready;
  assign w_done      = m_axi_wvalid && m_axi_wready;
  assign w_last_done = w_done && m_axi_wlast;

  // Start in reset
  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // Environment of rsl_pack and the write slave
  always_comb begin
    if (!started_reg) begin
      assume (rst);
    end
    if (flush_d1_reg && !flush) begin
      assume (quiet);
    end
    if (frame_start) begin
      assume (quiet && !flush && cfg_data_addr[4:0] == 5'd0);
    end
    if (s_single_valid) begin
      assume (s_single_addr[4:0] == 5'd0);
    end
    if (m_axi_bvalid) begin
      assume (b_pending_reg != '0);
    end
    if (m_axi_awready) begin
      assume (32'(aw_pending_reg) + 32'(b_pending_reg) < SLAVE_LIMIT);
    end
  end

  // Count bursts waiting for W beats and for B
  always_ff @(posedge clk) begin
    if (rst) begin
      aw_pending_reg <= '0;
      b_pending_reg  <= '0;
      w_count_reg    <= '0;
    end else begin
      aw_pending_reg <= aw_pending_reg + COUNT_W'(aw_done) - COUNT_W'(w_last_done);
      b_pending_reg  <= b_pending_reg + COUNT_W'(w_last_done) - COUNT_W'(m_axi_bvalid);
      if (w_done) begin
        w_count_reg <= m_axi_wlast ? 8'd0 : w_count_reg + 8'd1;
      end
    end
  end

  // Queue burst lengths in AW order
  assign push_slot = aw_pending_reg - COUNT_W'(w_last_done);

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (w_last_done) begin
        burst_len_reg[slot] <= (slot + 1 < QUEUE_DEPTH) ? burst_len_reg[slot+1] : 8'd0;
      end
      if (aw_done && push_slot == COUNT_W'(slot)) begin
        burst_len_reg[slot] <= m_axi_awlen;
      end
    end
  end

  // Remember stalled requests and the flush state of each loaded W beat
  always_ff @(posedge clk) begin
    flush_d1_reg   <= !rst && flush;
    aw_stalled_reg <= !rst && m_axi_awvalid && !m_axi_awready;
    aw_addr_reg    <= m_axi_awaddr;
    aw_len_reg     <= m_axi_awlen;
    w_stalled_reg  <= !rst && m_axi_wvalid && !m_axi_wready;
    w_strb_reg     <= m_axi_wstrb;
    w_last_reg     <= m_axi_wlast;
    w_data_reg     <= m_axi_wdata[7:0];
    if (rst) begin
      beat_flushed_reg <= 1'b0;
    end else if (!m_axi_wvalid || m_axi_wready) begin
      beat_flushed_reg <= flush_d1_reg;
    end
  end

  // Note a burst waiting with no W beat offered
  always_ff @(posedge clk) begin
    w_idle_reg <= !rst && aw_pending_reg != '0 && !m_axi_wvalid;
  end

  assign aw_end = {1'b0, m_axi_awaddr[11:0]} + 13'(BEAT_BYTES) * ({5'd0, m_axi_awlen} + 13'd1);

  // No VALID while in reset, its first cycle included
  a_reset_quiet :
  assert property (@(posedge clk) !rst || (!m_axi_awvalid && !m_axi_wvalid));

  // Beats of each burst in AW order, WLAST on the last
  a_w_after_aw :
  assert property (@(posedge clk) rst || !m_axi_wvalid || aw_pending_reg != '0);
  a_w_last :
  assert property (@(posedge clk) rst || !w_done || m_axi_wlast == (w_count_reg == burst_len_reg[0]));
  a_w_count :
  assert property (@(posedge clk) rst || !started_reg ||
      (aw_pending_reg == '0 ? w_count_reg == '0 : w_count_reg <= burst_len_reg[0]));

  // Burst shape and 4 KB pages
  a_aw_len :
  assert property (@(posedge clk) rst || !m_axi_awvalid || m_axi_awlen <= 8'd15);
  a_aw_page :
  assert property (@(posedge clk) rst || !m_axi_awvalid || aw_end <= 13'd4096);
  a_aw_align :
  assert property (@(posedge clk) rst || !m_axi_awvalid || m_axi_awaddr[4:0] == 5'd0);

  // Requests held until accepted
  a_aw_hold :
  assert property (@(posedge clk) rst || !aw_stalled_reg ||
      (m_axi_awvalid && m_axi_awaddr == aw_addr_reg && m_axi_awlen == aw_len_reg));
  a_w_hold :
  assert property (@(posedge clk) rst || !w_stalled_reg ||
      (m_axi_wvalid && m_axi_wstrb == w_strb_reg && m_axi_wlast == w_last_reg &&
       m_axi_wdata[7:0] == w_data_reg));

  // Flush sends remaining beats without strobes and starts no burst
  a_flush_strb :
  assert property (@(posedge clk) rst || !m_axi_wvalid || !beat_flushed_reg || m_axi_wstrb == '0);
  a_flush_no_aw :
  assert property (@(posedge clk) rst || !flush_d1_reg || !m_axi_awvalid || aw_stalled_reg);

  // A waiting burst gets a W beat by the second cycle
  a_w_progress :
  assert property (@(posedge clk) rst || !w_idle_reg || aw_pending_reg == '0 || m_axi_wvalid);

  // Quiet only with nothing outstanding
  a_quiet :
  assert property (@(posedge clk) rst || !started_reg || !quiet ||
      (!m_axi_awvalid && !m_axi_wvalid && aw_pending_reg == '0 && b_pending_reg == '0));

  // Reach a flush with bursts in flight and a full order queue
  c_flush_beats :
  cover property (@(posedge clk) !rst && m_axi_wvalid && m_axi_wready && beat_flushed_reg && !m_axi_wlast);
  c_many_pending :
  cover property (@(posedge clk) !rst && aw_pending_reg == COUNT_W'(ORDER_DEPTH));
  c_page_cut :
  cover property (@(posedge clk) !rst && aw_done && aw_end == 13'd4096 && m_axi_awlen != 8'd15);

  // Lemmas on internal state so that induction closes
  assign order_level = COUNT_W'(u_dut.order_level);
  assign last_held   = u_dut.w_valid_reg && u_dut.w_last_reg;
  assign next_index  = 8'(u_dut.w_beat_reg) * 8'(RATIO) + 8'(u_dut.w_half_reg);

  l_slave_bound :
  assert property (@(posedge clk) rst || !started_reg ||
      32'(aw_pending_reg) + 32'(b_pending_reg) <= SLAVE_LIMIT);
  l_outstanding :
  assert property (@(posedge clk) rst || !started_reg ||
      u_dut.outstanding_reg == 10'(aw_pending_reg) + 10'(b_pending_reg));
  l_order_level :
  assert property (@(posedge clk) rst || !started_reg ||
      aw_pending_reg == order_level + COUNT_W'(last_held));
  l_order_room :
  assert property (@(posedge clk) rst || !started_reg ||
      order_level + COUNT_W'(u_dut.aw_valid_reg) <= COUNT_W'(ORDER_DEPTH));
  l_w_stage :
  assert property (@(posedge clk) rst || !started_reg ||
      (last_held ? (next_index == '0 && w_count_reg == burst_len_reg[0]) :
       u_dut.w_valid_reg ? (w_count_reg + 8'd1 == next_index && next_index <= burst_len_reg[0]) :
       (w_count_reg == next_index && (aw_pending_reg == '0 || next_index <= burst_len_reg[0]))));
  l_half :
  assert property (@(posedge clk) rst || !started_reg || RATIO != 1 || !u_dut.w_half_reg);
  l_flush :
  assert property (@(posedge clk) !started_reg || flush_d1_reg == u_dut.flush_reg);

  // The proxy source is idle in this proof, so its store stays empty
  l_proxy_idle :
  assert property (@(posedge clk) rst || !started_reg ||
      (!u_dut.proxy_burst_valid && u_dut.proxy_bank_m_valid == 2'b00 && !u_dut.aw_proxy_reg &&
       !u_dut.proxy_second_reg));

  l_data_align :
  assert property (@(posedge clk) rst || !started_reg || u_dut.data_addr_reg[4:0] == 5'd0);

  genvar position;
  generate
    for (position = 0; position < ORDER_DEPTH; position = position + 1) begin : g_order
      assign order_len[position] =
          8'(u_dut.u_order.mem[3'(u_dut.u_order.rd_ptr_reg + position)][4:0]) * 8'(RATIO) - 8'd1;

      l_order_entry :
      assert property (@(posedge clk) rst || !started_reg || COUNT_W'(position) >= order_level ||
          order_len[position] == burst_len_reg[position+(last_held?1:0)]);
      logic order_proxy;

      assign order_proxy = u_dut.u_order.mem[3'(u_dut.u_order.rd_ptr_reg + position)][38];

      l_order_stream :
      assert property (@(posedge clk) rst || !started_reg || COUNT_W'(position) >= order_level ||
          !order_proxy);
    end

    for (position = 0; position < QUEUE_DEPTH; position = position + 1) begin : g_queue
      l_queue_len :
      assert property (@(posedge clk) rst || !started_reg || COUNT_W'(position) >= aw_pending_reg ||
          burst_len_reg[position] <= 8'd15);
    end

    for (position = 0; position < 2; position = position + 1) begin : g_single
      logic [4:0] addr_low;

      assign addr_low = u_dut.u_single.mem[1'(u_dut.u_single.rd_ptr_reg+position)][292:288];

      l_single_align :
      assert property (@(posedge clk) rst || !started_reg || position >= 32'(u_dut.single_level) ||
          addr_low == 5'd0);
    end
  endgenerate

endmodule
