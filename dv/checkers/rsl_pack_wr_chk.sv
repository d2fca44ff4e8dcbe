// rsl_pack_wr checker

module rsl_pack_wr_chk #(
    parameter int AXI_DATA_W = 256
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    flush,
    input logic                    quiet,
    input logic                    write_error,
    input logic                    s_beat_valid,
    input logic                    s_beat_ready,
    input logic                    s_single_valid,
    input logic                    s_single_ready,
    input logic                    s_proxy_valid,
    input logic                    s_proxy_ready,
    input logic [            39:0] s_proxy_addr,
    input logic [             4:0] s_proxy_beats,
    input logic [           255:0] s_proxy_data,
    input logic [            31:0] s_proxy_strb,
    input logic                    s_proxy_last,
    input logic                    aw_single_reg,
    input logic                    aw_proxy_reg,
    input logic                    stream_eligible,
    input logic                    load_proxy,
    input logic                    load_single,
    input logic                    load_burst,
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic [            39:0] m_axi_awaddr,
    input logic [             7:0] m_axi_awlen,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready,
    input logic [  AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic                    m_axi_wlast,
    input logic                    m_axi_bvalid,
    input logic [             1:0] m_axi_bresp
);

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int STRB_BYTES = AXI_DATA_W / 8;
  localparam int PAGE_BYTES = 4096;
  localparam int RATIO = 256 / AXI_DATA_W;

  typedef enum logic [1:0] {
    SOURCE_DATA,
    SOURCE_SINGLE,
    SOURCE_PROXY
  } source_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic [39:0]  addr;
  } proxy_beat_t;

  logic               aw_done;
  logic               w_done;
  int                 aw_pending;
  int                 b_pending;
  int                 w_count;
  logic        [ 7:0] burst_len      [$];
  logic               flush_d1;
  logic               beat_flushed;

  // Beats taken from each source and not yet announced on AW
  int                 held_data;
  int                 held_single;
  int                 held_proxy;
  int                 aw_beats;
  source_t            aw_source;

  // Proxy beats in arrival order, and the source and address of each accepted burst
  proxy_beat_t        proxy_beats_q  [$];
  source_t            burst_source_q [$];
  logic        [39:0] burst_addr_q   [$];
  int                 proxy_in_burst;
  int                 proxy_passed;

  assign aw_done = m_axi_awvalid && m_axi_awready;
  assign w_done  = m_axi_wvalid && m_axi_wready;

  // No VALID while in reset, also in its first cycle
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !m_axi_awvalid && !m_axi_wvalid);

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

  // Proxy bursts: held steady, one to sixteen whole beats inside a 4 KB page, only the last partial
  a_proxy_hold :
  assert property (@(posedge clk) disable iff (rst || flush) s_proxy_valid && !s_proxy_ready |=>
      s_proxy_valid && $stable(
      {s_proxy_addr, s_proxy_beats, s_proxy_data, s_proxy_strb, s_proxy_last}
  ));
  a_proxy_shape :
  assert property (@(posedge clk) disable iff (rst) s_proxy_valid |->
      s_proxy_beats != 5'd0 && s_proxy_beats <= 5'd16 && s_proxy_addr[4:0] == 5'd0 &&
      int'(s_proxy_addr[11:0]) + 32 * int'(s_proxy_beats) <= PAGE_BYTES);
  a_proxy_strb :
  assert property (@(posedge clk) disable iff (rst) s_proxy_valid && !s_proxy_last |->
      s_proxy_strb == '1);

  assign aw_beats  = (int'(m_axi_awlen) + 1) / RATIO;
  assign aw_source = aw_proxy_reg ? SOURCE_PROXY : aw_single_reg ? SOURCE_SINGLE : SOURCE_DATA;

  // Count held beats per source, and check that an address goes out only with all its beats held
  always @(posedge clk) begin
    if (rst || flush) begin
      held_data      <= 0;
      held_single    <= 0;
      held_proxy     <= 0;
      proxy_in_burst <= 0;
      proxy_beats_q.delete();
    end else begin
      held_data   <= held_data + int'(s_beat_valid && s_beat_ready) -
          (aw_done && aw_source == SOURCE_DATA ? aw_beats : 0);
      held_single <= held_single + int'(s_single_valid && s_single_ready) -
          (aw_done && aw_source == SOURCE_SINGLE ? aw_beats : 0);
      held_proxy  <= held_proxy + int'(s_proxy_valid && s_proxy_ready) -
          (aw_done && aw_source == SOURCE_PROXY ? aw_beats : 0);
      if (aw_done && !flush_d1) begin
        a_aw_held :
        assert (aw_beats <= (aw_source == SOURCE_PROXY ? held_proxy - proxy_in_burst :
                             aw_source == SOURCE_SINGLE ? held_single : held_data))
        else $error("AW at %h for %0d beats with too few beats held", m_axi_awaddr, aw_beats);
      end
      if (s_proxy_valid && s_proxy_ready) begin
        a_proxy_last :
        assert (s_proxy_last == (proxy_in_burst + 1 == int'(s_proxy_beats)))
        else
          $error("proxy last %0d on beat %0d of %0d", s_proxy_last, proxy_in_burst, s_proxy_beats);
        proxy_in_burst <= s_proxy_last ? 0 : proxy_in_burst + 1;
        proxy_beats_q.push_back('{data: s_proxy_data, strb: s_proxy_strb,
                                addr: s_proxy_addr + 40'(32 * proxy_in_burst)});
      end
    end
  end

  // Proxy W beats carry the proxy data in order, at the addresses of their burst
  always @(posedge clk) begin
    if (rst) begin
      burst_source_q.delete();
      burst_addr_q.delete();
      proxy_passed <= 0;
    end else begin
      if (w_done && burst_source_q.size() != 0) begin
        if (burst_source_q[0] == SOURCE_PROXY && !beat_flushed && proxy_beats_q.size() != 0) begin
          a_proxy_w :
          assert (proxy_beats_q[0].addr == burst_addr_q[0] + 40'(32 * (w_count / RATIO)) &&
                  m_axi_wdata == proxy_beats_q[0].data[AXI_DATA_W*(w_count%RATIO)+:AXI_DATA_W] &&
                  m_axi_wstrb == proxy_beats_q[0].strb[STRB_BYTES*(w_count%RATIO)+:STRB_BYTES])
          else
            $error(
                "proxy W beat %0d of the burst at %h is not the next proxy beat",
                w_count,
                burst_addr_q[0]
            );
          if (w_count % RATIO == RATIO - 1) begin
            void'(proxy_beats_q.pop_front());
            proxy_passed <= proxy_passed + 1;
          end
        end
        if (m_axi_wlast) begin
          void'(burst_source_q.pop_front());
          void'(burst_addr_q.pop_front());
        end
      end
      if (aw_done) begin
        burst_source_q.push_back(aw_source);
        burst_addr_q.push_back(m_axi_awaddr);
      end
    end
  end

  // The bitstream waits behind at most one proxy burst
  int proxy_ahead;

  always @(posedge clk) begin
    if (rst || !stream_eligible || load_single || load_burst) begin
      proxy_ahead <= 0;
    end else if (load_proxy) begin
      proxy_ahead <= proxy_ahead + 1;
    end
  end

  a_proxy_turns :
  assert property (@(posedge clk) disable iff (rst) proxy_ahead <= 1);

  // Every B is counted, and an error response of any write is a write error
  a_write_error :
  assert property (@(posedge clk) disable iff (rst) write_error == $past(
      m_axi_bvalid && m_axi_bresp[1]
  ));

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
    .clk            (clk),
    .rst            (rst),
    .flush          (flush),
    .quiet          (quiet),
    .write_error    (write_error),
    .s_beat_valid   (s_beat_valid),
    .s_beat_ready   (s_beat_ready),
    .s_single_valid (s_single_valid),
    .s_single_ready (s_single_ready),
    .s_proxy_valid  (s_proxy_valid),
    .s_proxy_ready  (s_proxy_ready),
    .s_proxy_addr   (s_proxy_addr),
    .s_proxy_beats  (s_proxy_beats),
    .s_proxy_data   (s_proxy_data),
    .s_proxy_strb   (s_proxy_strb),
    .s_proxy_last   (s_proxy_last),
    .aw_single_reg  (aw_single_reg),
    .aw_proxy_reg   (aw_proxy_reg),
    .stream_eligible(stream_eligible),
    .load_proxy     (load_proxy),
    .load_single    (load_single),
    .load_burst     (load_burst),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bresp    (m_axi_bresp)
);
