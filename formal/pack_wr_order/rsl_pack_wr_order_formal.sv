// Pack write master order and ownership proof

module rsl_pack_wr_order_formal #(
    parameter int AXI_DATA_W = 256
) (
    input logic        clk,
    input logic        rst,
    input logic        flush,
    input logic        frame_start,
    input logic [15:0] data_offset,
    input logic        s_beat_valid,
    input logic        s_beat_partial,
    input logic [31:0] s_beat_strb,
    input logic        data_final,
    input logic        s_single_valid,
    input logic [15:0] single_offset,
    input logic [31:0] s_single_strb,
    input logic        s_proxy_valid,
    input logic [15:0] proxy_offset,
    input logic [ 4:0] s_proxy_beats,
    input logic [31:0] s_proxy_strb,
    input logic        s_proxy_last,
    input logic        m_axi_awready,
    input logic        m_axi_wready,
    input logic        m_axi_bvalid,
    input logic [ 1:0] m_axi_bresp
);

  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int RATIO = 256 / AXI_DATA_W;
  localparam int COUNT_W = 5;
  localparam int HELD_W = 7;
  localparam int SEQ_W = 6;
  localparam int QUEUE_DEPTH = 10;
  localparam int SLAVE_LIMIT = 16;
  localparam int TAG_W = 52;
  localparam logic [23:0] ADDR_HIGH = 24'h00_0001;
  localparam int TAG_PAD_W = AXI_DATA_W - TAG_W;
  localparam logic [1:0] SOURCE_DATA = 2'd0;
  localparam logic [1:0] SOURCE_SINGLE = 2'd1;
  localparam logic [1:0] SOURCE_PROXY = 2'd2;

  logic                         s_beat_ready;
  logic                         s_single_ready;
  logic                         s_proxy_ready;
  logic [ 39:0]                 cfg_data_addr;
  logic [ 39:0]                 s_single_addr;
  logic [ 39:0]                 s_proxy_addr;
  logic [255:0]                 s_beat_data;
  logic [255:0]                 s_single_data;
  logic [255:0]                 s_proxy_data;
  logic                         quiet;
  logic                         write_error;
  logic                         m_axi_awvalid;
  logic [ 39:0]                 m_axi_awaddr;
  logic [  7:0]                 m_axi_awlen;
  logic [  2:0]                 m_axi_awsize;
  logic [  1:0]                 m_axi_awburst;
  logic [  3:0]                 m_axi_awid;
  logic [  3:0]                 m_axi_awcache;
  logic [  2:0]                 m_axi_awprot;
  logic                         m_axi_wvalid;
  logic [AXI_DATA_W-1:0]        m_axi_wdata;
  logic [AXI_STRB_W-1:0]        m_axi_wstrb;
  logic                         m_axi_wlast;
  logic                         m_axi_bready;

  logic                         started_reg = 1'b0;
  logic                         framed_reg;
  logic                         final_reg;
  logic                         flush_d1_reg;
  logic                         flush_end;
  logic                         beat_push;
  logic                         single_push;
  logic                         proxy_push;
  logic                         aw_done;
  logic                         w_done;
  logic                         w_last_done;
  logic [ 39:0]                 data_addr_reg;
  logic [ 39:0]                 proxy_addr_reg;
  logic [  4:0]                 proxy_beats_reg;
  logic [  4:0]                 proxy_index_reg;
  logic [  2:0][   SEQ_W-1:0]   in_seq_reg;
  logic [  2:0][   SEQ_W-1:0]   out_seq_reg;
  logic [HELD_W-1:0]            held_data_reg;
  logic [HELD_W-1:0]            held_single_reg;
  logic [HELD_W-1:0]            held_proxy_reg;
  logic [  1:0]                 aw_source;
  logic [  4:0]                 aw_beats;
  logic [HELD_W-1:0]            aw_held;
  logic [COUNT_W-1:0]           aw_pending_reg;
  logic [COUNT_W-1:0]           b_pending_reg;
  logic [COUNT_W-1:0]           push_slot;
  logic [QUEUE_DEPTH-1:0][ 7:0] burst_len_reg;
  logic [QUEUE_DEPTH-1:0][ 1:0] burst_source_reg;
  logic [QUEUE_DEPTH-1:0][39:0] burst_addr_reg;
  logic [  7:0]                 w_count_reg;
  logic                         beat_flushed_reg;
  logic                         beat_flush_start_reg;
  logic                         error_reg;
  logic [  1:0]                 proxy_ahead_reg;
  logic [TAG_W-1:0]             w_tag;
  logic [  1:0]                 w_tag_source;
  logic [SEQ_W-1:0]             w_tag_seq;
  logic                         w_tag_half;
  logic [ 10:0]                 w_tag_addr;
  logic [ 31:0]                 w_tag_strb;
  logic [ 39:0]                 w_beat_addr;
  logic                         w_half;
  logic                         w_checked;

  // Tag every beat with its source, sequence number, byte address and strobes
  function automatic logic [255:0] tag_beat(input logic [1:0] source, input logic [SEQ_W-1:0] seq,
                                            input logic [39:0] addr, input logic [31:0] strb);
    logic [TAG_W-1:0] tag_low;
    logic [TAG_W-1:0] tag_high;
    tag_low  = {strb, addr[15:5], 1'b0, seq, source};
    tag_high = {strb, addr[15:5], 1'b1, seq, source};
    if (RATIO == 1) begin
      return {{(256 - TAG_W) {1'b0}}, tag_low};
    end
    return {{(128 - TAG_W) {1'b0}}, tag_high, {(128 - TAG_W) {1'b0}}, tag_low};
  endfunction

  // Keep every address in one 64 KB window to keep the proof small
  assign cfg_data_addr = {ADDR_HIGH, data_offset};
  assign s_single_addr = {ADDR_HIGH, single_offset};
  assign s_proxy_addr  = {ADDR_HIGH, proxy_offset};

  assign s_beat_data = tag_beat(SOURCE_DATA, in_seq_reg[SOURCE_DATA], data_addr_reg,
                                s_beat_partial ? s_beat_strb : 32'hFFFF_FFFF);
  assign s_single_data = tag_beat(SOURCE_SINGLE, in_seq_reg[SOURCE_SINGLE], s_single_addr,
                                  s_single_strb);
  assign s_proxy_data = tag_beat(SOURCE_PROXY, in_seq_reg[SOURCE_PROXY],
                                 s_proxy_addr + {30'd0, proxy_index_reg, 5'd0}, s_proxy_strb);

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
      .s_proxy_valid (s_proxy_valid),
      .s_proxy_ready (s_proxy_ready),
      .s_proxy_addr  (s_proxy_addr),
      .s_proxy_beats (s_proxy_beats),
      .s_proxy_data  (s_proxy_data),
      .s_proxy_strb  (s_proxy_strb),
      .s_proxy_last  (s_proxy_last),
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

  assign beat_push   = s_beat_valid && s_beat_ready;
  assign single_push = s_single_valid && s_single_ready && !flush;
  assign proxy_push  = s_proxy_valid && s_proxy_ready;
  assign aw_done     = m_axi_awvalid && m_axi_awready;
  assign w_done      = m_axi_wvalid && m_axi_wready;
  assign w_last_done = w_done && m_axi_wlast;
  assign flush_end   = flush_d1_reg && !flush;

  // Start in reset
  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // Environment of rsl_pack, rsl_proxy and the write slave
  always_comb begin
    if (!started_reg) begin
      assume (rst);
    end
    if (flush_end) begin
      assume (quiet);
    end
    if (frame_start) begin
      assume (quiet && !flush && cfg_data_addr[4:0] == 5'd0 && !s_beat_valid && !data_final);
    end
    if (s_beat_valid || data_final) begin
      assume (framed_reg && !final_reg);
    end
    if (s_beat_valid && s_beat_partial) begin
      assume (data_final == s_beat_ready);
    end
    if (data_final) begin
      assume (!s_beat_valid || s_beat_partial);
    end
    if (s_single_valid) begin
      assume (s_single_addr[4:0] == 5'd0);
    end
    if (s_proxy_valid) begin
      assume (s_proxy_beats != 5'd0 && s_proxy_beats <= 5'd16 && s_proxy_addr[4:0] == 5'd0);
      assume ({1'b0, s_proxy_addr[11:0]} + {3'd0, s_proxy_beats, 5'd0} <= 13'd4096);
      assume (s_proxy_last == (proxy_index_reg + 5'd1 == s_proxy_beats));
      assume (s_proxy_last || s_proxy_strb == 32'hFFFF_FFFF);
      if (proxy_index_reg != 5'd0) begin
        assume (s_proxy_addr == proxy_addr_reg && s_proxy_beats == proxy_beats_reg);
      end
    end
    if (m_axi_bvalid) begin
      assume (b_pending_reg != '0);
    end
    if (m_axi_awready) begin
      assume (32'(aw_pending_reg) + 32'(b_pending_reg) < SLAVE_LIMIT);
    end
  end

  // Frame, final beat and flush state of the sources
  always_ff @(posedge clk) begin
    flush_d1_reg <= !rst && flush;
    if (rst || flush) begin
      framed_reg <= 1'b0;
      final_reg  <= 1'b0;
    end else if (frame_start) begin
      framed_reg <= 1'b1;
      final_reg  <= 1'b0;
    end else if (data_final) begin
      final_reg <= 1'b1;
    end
  end

  // Addresses of the next data beat and of the proxy burst in progress
  always_ff @(posedge clk) begin
    if (rst) begin
      data_addr_reg <= 40'd0;
    end else if (frame_start) begin
      data_addr_reg <= cfg_data_addr;
    end else if (beat_push) begin
      data_addr_reg <= data_addr_reg + 40'd32;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      proxy_index_reg <= 5'd0;
      proxy_addr_reg  <= 40'd0;
      proxy_beats_reg <= 5'd0;
    end else if (proxy_push) begin
      proxy_index_reg <= s_proxy_last ? 5'd0 : proxy_index_reg + 5'd1;
      proxy_addr_reg  <= s_proxy_addr;
      proxy_beats_reg <= s_proxy_beats;
    end
  end

  // Source of the AW on the bus and the beats it announces
  assign aw_source = u_dut.aw_proxy_reg ? SOURCE_PROXY :
      u_dut.aw_single_reg ? SOURCE_SINGLE : SOURCE_DATA;
  assign aw_beats = 5'((m_axi_awlen + 8'd1) / 8'(RATIO));
  assign aw_held = (aw_source == SOURCE_PROXY) ? held_proxy_reg - HELD_W'(proxy_index_reg) :
      (aw_source == SOURCE_SINGLE) ? held_single_reg : held_data_reg;

  // Count beats taken and not yet announced, and number them per source
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      held_data_reg   <= '0;
      held_single_reg <= '0;
      held_proxy_reg  <= '0;
      in_seq_reg      <= '0;
    end else begin
      held_data_reg <= held_data_reg + HELD_W'(beat_push) -
          ((aw_done && aw_source == SOURCE_DATA) ? HELD_W'(aw_beats) : '0);
      held_single_reg <= held_single_reg + HELD_W'(single_push) -
          ((aw_done && aw_source == SOURCE_SINGLE) ? HELD_W'(aw_beats) : '0);
      held_proxy_reg <= held_proxy_reg + HELD_W'(proxy_push) -
          ((aw_done && aw_source == SOURCE_PROXY) ? HELD_W'(aw_beats) : '0);
      in_seq_reg[SOURCE_DATA]   <= in_seq_reg[SOURCE_DATA] + SEQ_W'(beat_push);
      in_seq_reg[SOURCE_SINGLE] <= in_seq_reg[SOURCE_SINGLE] + SEQ_W'(single_push);
      in_seq_reg[SOURCE_PROXY]  <= in_seq_reg[SOURCE_PROXY] + SEQ_W'(proxy_push);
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

  // Queue length, source and address of every accepted burst in AW order
  assign push_slot = aw_pending_reg - COUNT_W'(w_last_done);

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (w_last_done) begin
        burst_len_reg[slot]    <= (slot + 1 < QUEUE_DEPTH) ? burst_len_reg[slot+1] : 8'd0;
        burst_source_reg[slot] <= (slot + 1 < QUEUE_DEPTH) ? burst_source_reg[slot+1] : 2'd0;
        burst_addr_reg[slot]   <= (slot + 1 < QUEUE_DEPTH) ? burst_addr_reg[slot+1] : 40'd0;
      end
      if (aw_done && push_slot == COUNT_W'(slot)) begin
        burst_len_reg[slot]    <= m_axi_awlen;
        burst_source_reg[slot] <= aw_source;
        burst_addr_reg[slot]   <= m_axi_awaddr;
      end
    end
  end

  // Note W beats loaded in a flush, whose data may be dropped
  always_ff @(posedge clk) begin
    if (rst) begin
      beat_flushed_reg     <= 1'b0;
      beat_flush_start_reg <= 1'b0;
    end else if (!m_axi_wvalid || m_axi_wready) begin
      beat_flushed_reg     <= flush_d1_reg;
      beat_flush_start_reg <= flush;
    end
  end

  // Read the tag of the W beat on the bus
  assign w_tag        = m_axi_wdata[TAG_W-1:0];
  assign w_tag_source = w_tag[1:0];
  assign w_tag_seq    = w_tag[SEQ_W+1:2];
  assign w_tag_half   = w_tag[SEQ_W+2];
  assign w_tag_addr   = w_tag[SEQ_W+13:SEQ_W+3];
  assign w_tag_strb   = w_tag[TAG_W-1:TAG_W-32];
  assign w_half       = (RATIO == 2) && w_count_reg[0];
  assign w_beat_addr  = burst_addr_reg[0] + {27'd0, w_count_reg / 8'(RATIO), 5'd0};
  assign w_checked    = w_done && !beat_flushed_reg && !beat_flush_start_reg;

  // Number the W beats of each source
  always_ff @(posedge clk) begin
    if (rst || flush_end) begin
      out_seq_reg <= '0;
    end else if (w_checked && (RATIO == 1 || w_half)) begin
      out_seq_reg[burst_source_reg[0]] <= out_seq_reg[burst_source_reg[0]] + SEQ_W'(1);
    end
  end

  // Count proxy bursts loaded while the bitstream has one waiting
  always_ff @(posedge clk) begin
    if (rst || !u_dut.stream_eligible || u_dut.load_single || u_dut.load_burst) begin
      proxy_ahead_reg <= 2'd0;
    end else if (u_dut.load_proxy && proxy_ahead_reg != 2'd3) begin
      proxy_ahead_reg <= proxy_ahead_reg + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    error_reg <= !rst && m_axi_bvalid && m_axi_bresp[1];
  end

  // No address before all its beats are held
  a_aw_held :
  assert property (@(posedge clk) rst || !aw_done || flush_d1_reg ||
      HELD_W'(aw_beats) <= aw_held);

  // Every accepted address gets exactly its beats, in order, with WLAST on the last
  a_w_after_aw :
  assert property (@(posedge clk) rst || !m_axi_wvalid || aw_pending_reg != '0);
  a_w_last :
  assert property (@(posedge clk) rst || !w_done ||
      m_axi_wlast == (w_count_reg == burst_len_reg[0]));
  a_w_source :
  assert property (@(posedge clk) rst || !w_checked || w_tag_source == burst_source_reg[0]);
  a_w_seq :
  assert property (@(posedge clk) rst || !w_checked ||
      w_tag_seq == out_seq_reg[burst_source_reg[0]]);
  a_w_addr :
  assert property (@(posedge clk) rst || !w_checked ||
      (w_tag_addr == w_beat_addr[15:5] && w_tag_half == w_half));
  a_w_strb :
  assert property (@(posedge clk) rst || !w_checked ||
      m_axi_wstrb == AXI_STRB_W'(w_tag_strb >> (w_half ? AXI_STRB_W : 0)));
  a_aw_len :
  assert property (@(posedge clk) rst || !m_axi_awvalid || m_axi_awlen <= 8'd15);
  a_drained :
  assert property (@(posedge clk) rst || !started_reg || !quiet || flush || flush_d1_reg ||
      (in_seq_reg == out_seq_reg && held_data_reg == '0 && held_single_reg == '0 &&
       held_proxy_reg == '0));

  // Every B is counted, and an error response raises write_error
  a_b_counted :
  assert property (@(posedge clk) rst || !started_reg ||
      u_dut.outstanding_reg == 10'(aw_pending_reg) + 10'(b_pending_reg));
  a_quiet :
  assert property (@(posedge clk) rst || !started_reg || !quiet ||
      (!m_axi_awvalid && !m_axi_wvalid && aw_pending_reg == '0 && b_pending_reg == '0));
  a_write_error :
  assert property (@(posedge clk) rst || !started_reg || write_error == error_reg);

  // The bitstream waits behind at most one proxy burst
  a_proxy_turns :
  assert property (@(posedge clk) rst || proxy_ahead_reg <= 2'd1);

  // Reach proxy bursts, a split burst, turns with the bitstream and a flush with proxy beats held
  c_proxy_done :
  cover property (@(posedge clk) !rst && w_last_done && burst_source_reg[0] == SOURCE_PROXY &&
      w_checked);
  c_proxy_full :
  cover property (@(posedge clk) !rst && aw_done && aw_source == SOURCE_PROXY &&
      m_axi_awlen == 8'd15);
  c_proxy_turn :
  cover property (@(posedge clk) !rst && u_dut.load_proxy && u_dut.stream_eligible);
  c_stream_turn :
  cover property (@(posedge clk) !rst && u_dut.load_burst && u_dut.proxy_burst_valid);
  c_proxy_flush :
  cover property (@(posedge clk) !rst && flush && u_dut.proxy_burst_valid && aw_pending_reg != '0);
  c_proxy_error :
  cover property (@(posedge clk) !rst && write_error && !flush);

endmodule
