// Pack write master order and ownership proof

module rsl_pack_wr_order_formal #(
    parameter int AXI_DATA_W   = 256,
    parameter int BURST_LEN    = 16,
    parameter int HALF_DEPTH   = 16,
    parameter int PROXY_BURSTS = 4,
    parameter bit SMALL_SIZE   = 1'b0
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
  localparam int RATIO_SHIFT = (RATIO == 2) ? 1 : 0;
  localparam int MAX_BEATS = BURST_LEN / RATIO;
  localparam int PROXY_MAX_BEATS = (2 * MAX_BEATS < 16) ? 2 * MAX_BEATS : 16;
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
      .AXI_DATA_W  (AXI_DATA_W),
      .BURST_LEN   (BURST_LEN),
      .HALF_DEPTH  (HALF_DEPTH),
      .PROXY_BURSTS(PROXY_BURSTS)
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
      assume (s_proxy_beats != 5'd0 && s_proxy_beats <= 5'(PROXY_MAX_BEATS) &&
              s_proxy_addr[4:0] == 5'd0);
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
  assign aw_beats = 5'((m_axi_awlen + 8'd1) >> RATIO_SHIFT);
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
  assign w_beat_addr  = burst_addr_reg[0] + {27'd0, w_count_reg >> RATIO_SHIFT, 5'd0};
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
  assert property (@(posedge clk) rst || !m_axi_awvalid || m_axi_awlen <= 8'(BURST_LEN - 1));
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
      m_axi_awlen == 8'(BURST_LEN - 1));
  c_proxy_turn :
  cover property (@(posedge clk) !rst && u_dut.load_proxy && u_dut.stream_eligible);
  c_stream_turn :
  cover property (@(posedge clk) !rst && u_dut.load_burst && u_dut.proxy_burst_valid);
  c_proxy_flush :
  cover property (@(posedge clk) !rst && flush && u_dut.proxy_burst_valid && aw_pending_reg != '0);
  c_proxy_error :
  cover property (@(posedge clk) !rst && write_error && !flush);

  // Tie the stores to the source counters for induction at the proof size
  generate
    if (SMALL_SIZE) begin : g_lemma
      localparam int ORDER_DEPTH = 8;
      localparam int STORE_DEPTH = 2 * HALF_DEPTH;
      localparam int PTR_W = $clog2(HALF_DEPTH);
      localparam int LEVEL_W = $clog2(HALF_DEPTH + 1);
      localparam int BURST_PTR_W = $clog2(PROXY_BURSTS);
      localparam int SUM_W = 8;
      localparam logic [31:0] STRB_ONES = 32'hFFFF_FFFF;

      logic                                  normal;
      logic                                  last_held;
      logic [     COUNT_W-1:0]               order_level;
      logic [       SUM_W-1:0]               next_index;
      logic [             1:0]               w_source;
      logic                                  w_final_half;
      logic [       SEQ_W-1:0]               w_done_beats;
      logic [             2:0][   SEQ_W-1:0] next_seq;
      logic [             2:0][   SEQ_W-1:0] unissued_seq;

      logic [ QUEUE_DEPTH-1:0][   SEQ_W-1:0] burst_seq_reg;
      logic [ QUEUE_DEPTH-1:0]               pending;
      logic [ QUEUE_DEPTH-1:0][   SEQ_W-1:0] burst_beats;
      logic [ QUEUE_DEPTH-1:0][   SEQ_W-1:0] burst_first;
      logic [ QUEUE_DEPTH-1:0][        31:0] burst_strb;
      logic [ QUEUE_DEPTH-1:0]               first_of_source;
      logic [ QUEUE_DEPTH-1:0]               last_of_source;
      logic [ QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] adjacent;
      logic [             2:0]               source_pending;

      logic [ ORDER_DEPTH-1:0][        38:0] order_entry;

      logic [       SUM_W-1:0]               aw_data_beats;
      logic [       SUM_W-1:0]               aw_proxy_beats;
      logic                                  aw_single;

      logic [       SUM_W-1:0]               data_count;
      logic [       SUM_W-1:0]               proxy_count;

      logic [PROXY_BURSTS-1:0][        76:0] burst_entry;
      logic [PROXY_BURSTS-1:0][   SEQ_W-1:0] queued_rem;
      logic [PROXY_BURSTS-1:0][        10:0] queued_base;
      logic [PROXY_BURSTS-1:0][   SEQ_W-1:0] queued_start;
      logic [       SUM_W-1:0]               queued_total;
      logic [       SUM_W-1:0]               queued_level;

      logic [             3:0][       287:0] wsingle_entry;
      logic [             1:0][       327:0] single_entry;
      logic [       SUM_W-1:0]               wsingle_level;
      logic [       SUM_W-1:0]               single_level;

      // Compare the tag fields of a stored beat
      function automatic logic tag_ok(input logic [255:0] word, input logic [1:0] source,
                                      input logic [SEQ_W-1:0] seq, input logic [10:0] addr,
                                      input logic [31:0] strb);
        logic [255:0] expected;
        expected = tag_beat(source, seq, {24'd0, addr, 5'd0}, strb);
        return word[TAG_W-1:0] == expected[TAG_W-1:0] &&
            (RATIO == 1 || word[128+:TAG_W] == expected[128+:TAG_W]);
      endfunction

      // Check the source and sequence number of a stored beat, and its two halves against each other
      function automatic logic tag_place_ok(input logic [255:0] word, input logic [1:0] source,
                                            input logic [SEQ_W-1:0] seq);
        return tag_ok(word, source, seq, word[SEQ_W+13:SEQ_W+3], word[TAG_W-1:TAG_W-32]);
      endfunction

      assign normal = !flush_d1_reg;
      assign last_held = u_dut.w_valid_reg && u_dut.w_last_reg;
      assign order_level = COUNT_W'(u_dut.u_order.level_reg);
      assign next_index = (SUM_W'(u_dut.w_beat_reg) << RATIO_SHIFT) + SUM_W'(u_dut.w_half_reg);
      assign w_source = burst_source_reg[0];
      assign w_final_half = u_dut.w_valid_reg && (RATIO == 1 || !u_dut.w_half_reg);
      assign w_done_beats = SEQ_W'(w_count_reg >> RATIO_SHIFT);

      // Sequence numbers of the next stored beat and of the oldest beat not yet announced
      always_comb begin
        for (int source = 0; source < 3; source++) begin
          next_seq[source] = out_seq_reg[source] +
              SEQ_W'(w_final_half && w_source == 2'(source));
        end
        unissued_seq[SOURCE_DATA]   = in_seq_reg[SOURCE_DATA] - SEQ_W'(held_data_reg);
        unissued_seq[SOURCE_SINGLE] = in_seq_reg[SOURCE_SINGLE] - SEQ_W'(held_single_reg);
        unissued_seq[SOURCE_PROXY]  = in_seq_reg[SOURCE_PROXY] - SEQ_W'(held_proxy_reg);
      end

      // Record the sequence number of each accepted burst's first beat
      always_ff @(posedge clk) begin
        for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
          if (w_last_done) begin
            burst_seq_reg[slot] <= (slot + 1 < QUEUE_DEPTH) ? burst_seq_reg[slot+1] : '0;
          end
          if (aw_done && push_slot == COUNT_W'(slot)) begin
            burst_seq_reg[slot] <= unissued_seq[aw_source];
          end
        end
      end

      // Read the order queue from its head
      for (genvar position = 0; position < ORDER_DEPTH; position++) begin : g_order
        assign order_entry[position] = u_dut.u_order.mem[3'(u_dut.u_order.rd_ptr_reg + position)];
      end

      // Describe every burst in AW order, and its neighbours of the same source
      for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_burst_view
        assign pending[slot] = COUNT_W'(slot) < aw_pending_reg;
        assign burst_beats[slot] = SEQ_W'((burst_len_reg[slot] >> RATIO_SHIFT) + 8'd1);
        assign burst_first[slot] = burst_seq_reg[slot] + ((slot == 0) ? w_done_beats : '0);
        if (slot == 0) begin : g_head
          assign burst_strb[slot] = last_held ? STRB_ONES : order_entry[0][36:5];
        end else if (slot <= ORDER_DEPTH) begin : g_mid
          assign burst_strb[slot] = last_held ? order_entry[slot-1][36:5] :
              (slot < ORDER_DEPTH) ? order_entry[slot%ORDER_DEPTH][36:5] : STRB_ONES;
        end else begin : g_tail
          assign burst_strb[slot] = STRB_ONES;
        end
      end

      always_comb begin
        source_pending = '0;
        for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
          first_of_source[slot] = 1'b1;
          last_of_source[slot]  = 1'b1;
          for (int other = 0; other < QUEUE_DEPTH; other++) begin
            if (pending[other] && burst_source_reg[other] == burst_source_reg[slot]) begin
              if (other < slot) begin
                first_of_source[slot] = 1'b0;
              end
              if (other > slot) begin
                last_of_source[slot] = 1'b0;
              end
            end
          end
          for (int later = 0; later < QUEUE_DEPTH; later++) begin
            adjacent[slot][later] = later > slot && pending[later] &&
                burst_source_reg[later] == burst_source_reg[slot];
            for (int other = 0; other < QUEUE_DEPTH; other++) begin
              if (other > slot && other < later &&
                  burst_source_reg[other] == burst_source_reg[slot]) begin
                adjacent[slot][later] = 1'b0;
              end
            end
          end
          if (pending[slot]) begin
            source_pending[burst_source_reg[slot]] = 1'b1;
          end
        end
      end

      assign aw_single = u_dut.aw_valid_reg && u_dut.aw_single_reg;
      assign aw_data_beats = (u_dut.aw_valid_reg && !u_dut.aw_single_reg && !u_dut.aw_proxy_reg) ?
          SUM_W'(u_dut.aw_beats_reg) : '0;
      assign aw_proxy_beats = (u_dut.aw_valid_reg && u_dut.aw_proxy_reg) ?
          SUM_W'(u_dut.aw_beats_reg) : '0;

      // Count the beats in both stores
      assign data_count = SUM_W'(u_dut.g_bank[0].u_beats.level_reg) +
          SUM_W'(u_dut.g_bank[1].u_beats.level_reg);
      assign proxy_count = SUM_W'(u_dut.g_proxy_bank[0].u_proxy_beats.level_reg) +
          SUM_W'(u_dut.g_proxy_bank[1].u_proxy_beats.level_reg);

      // Read the complete proxy bursts waiting for AW, placed after the AW stage
      assign queued_level = SUM_W'(u_dut.u_proxy_burst.level_reg);

      for (genvar entry = 0; entry < PROXY_BURSTS; entry++) begin : g_queued
        logic [4:0] beats;

        assign burst_entry[entry] = u_dut.u_proxy_burst.mem[
            BURST_PTR_W'(u_dut.u_proxy_burst.rd_ptr_reg + entry)];
        assign beats = burst_entry[entry][36:32];
        assign queued_rem[entry] = SEQ_W'(beats) -
            ((entry == 0 && u_dut.proxy_second_reg) ? SEQ_W'(MAX_BEATS) : '0);
        assign queued_base[entry] = burst_entry[entry][52:42] +
            ((entry == 0 && u_dut.proxy_second_reg) ? 11'(MAX_BEATS) : '0);

        l_queued_shape :
        assert property (@(posedge clk) rst || !started_reg || SUM_W'(entry) >= queued_level ||
            (beats != 5'd0 && beats <= 5'(PROXY_MAX_BEATS) &&
             {1'b0, burst_entry[entry][48:42]} + 8'(beats) <= 8'd128));
      end

      always_comb begin
        logic [SEQ_W-1:0] start;
        start = unissued_seq[SOURCE_PROXY] + SEQ_W'(aw_proxy_beats);
        queued_total = '0;
        for (int entry = 0; entry < PROXY_BURSTS; entry++) begin
          queued_start[entry] = start;
          if (SUM_W'(entry) < queued_level) begin
            start = start + queued_rem[entry];
            queued_total = queued_total + SUM_W'(queued_rem[entry]);
          end
        end
      end

      // Read the single writes before and after AW
      assign wsingle_level = SUM_W'(u_dut.u_wsingle.level_reg);
      assign single_level = SUM_W'(u_dut.u_single.level_reg);

      for (genvar entry = 0; entry < 4; entry++) begin : g_wsingle
        assign wsingle_entry[entry] = u_dut.u_wsingle.mem[2'(u_dut.u_wsingle.rd_ptr_reg + entry)];
      end

      for (genvar entry = 0; entry < 2; entry++) begin : g_single
        assign single_entry[entry] = u_dut.u_single.mem[1'(u_dut.u_single.rd_ptr_reg + entry)];
      end

      // Bound the counters, the W stage and the flush state
      l_slave_bound :
      assert property (@(posedge clk) rst || !started_reg ||
          32'(aw_pending_reg) + 32'(b_pending_reg) <= SLAVE_LIMIT);
      l_order_level :
      assert property (@(posedge clk) rst || !started_reg ||
          aw_pending_reg == order_level + COUNT_W'(last_held));
      l_order_room :
      assert property (@(posedge clk) rst || !started_reg ||
          order_level + COUNT_W'(u_dut.aw_valid_reg) <= COUNT_W'(ORDER_DEPTH));
      l_w_stage :
      assert property (@(posedge clk) rst || !started_reg ||
          (last_held ? (next_index == '0 && w_count_reg == burst_len_reg[0]) :
           u_dut.w_valid_reg ? (w_count_reg + 8'd1 == next_index &&
                                next_index <= SUM_W'(burst_len_reg[0])) :
           (w_count_reg == next_index &&
            (aw_pending_reg == '0 || next_index <= SUM_W'(burst_len_reg[0])))));
      l_w_count :
      assert property (@(posedge clk) rst || !started_reg ||
          (aw_pending_reg == '0 ? w_count_reg == '0 : w_count_reg <= burst_len_reg[0]));
      l_half :
      assert property (@(posedge clk) rst || !started_reg || RATIO != 1 || !u_dut.w_half_reg);
      l_flush :
      assert property (@(posedge clk) !started_reg || flush_d1_reg == u_dut.flush_reg);
      l_final :
      assert property (@(posedge clk) rst || !started_reg || final_reg == u_dut.final_reg);
      l_turn :
      assert property (@(posedge clk) rst || !started_reg ||
          proxy_ahead_reg == 2'd0 || (proxy_ahead_reg == 2'd1 && !u_dut.proxy_turn_reg));
      l_error :
      assert property (@(posedge clk) rst || !started_reg || write_error == error_reg);
      l_aw_stage :
      assert property (@(posedge clk) rst || !started_reg || !u_dut.aw_valid_reg ||
          (u_dut.aw_beats_reg != '0 && u_dut.aw_beats_reg <= 5'(MAX_BEATS) &&
           !(u_dut.aw_single_reg && u_dut.aw_proxy_reg) &&
           (!u_dut.aw_single_reg || u_dut.aw_beats_reg == 5'd1)));

      // The W beat on the bus matches its burst before it is taken
      l_w_beat :
      assert property (@(posedge clk) rst || !started_reg || !m_axi_wvalid || beat_flushed_reg ||
          beat_flush_start_reg ||
          (w_tag_source == burst_source_reg[0] && w_tag_seq == out_seq_reg[burst_source_reg[0]] &&
           w_tag_addr == w_beat_addr[15:5] && w_tag_half == w_half &&
           m_axi_wstrb == AXI_STRB_W'(w_tag_strb >> (w_half ? AXI_STRB_W : 0))));
      l_w_normal :
      assert property (@(posedge clk) rst || !started_reg || !normal || !m_axi_wvalid ||
          (!beat_flushed_reg && !beat_flush_start_reg));

      // Every order entry is the burst queued for it
      for (genvar position = 0; position < ORDER_DEPTH; position++) begin : g_order_check
        logic [7:0] queue_len;
        logic [1:0] queue_source;
        logic [1:0] source;

        assign queue_len = last_held ? burst_len_reg[position+1] : burst_len_reg[position];
        assign queue_source = last_held ? burst_source_reg[position+1] :
            burst_source_reg[position];
        assign source = order_entry[position][38] ? SOURCE_PROXY :
            order_entry[position][37] ? SOURCE_SINGLE : SOURCE_DATA;

        l_order_entry :
        assert property (@(posedge clk) rst || !started_reg || COUNT_W'(position) >= order_level ||
            ((8'(order_entry[position][4:0]) << RATIO_SHIFT) - 8'd1 == queue_len &&
             source == queue_source && !(order_entry[position][38] && order_entry[position][37])));
      end

      // Bursts of one source follow each other without a gap, from the bus to the stores
      for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_queue
        l_queue_shape :
        assert property (@(posedge clk) rst || !started_reg || !pending[slot] ||
            (burst_len_reg[slot] <= 8'(BURST_LEN - 1) && burst_source_reg[slot] != 2'd3 &&
             (RATIO == 1 || burst_len_reg[slot][0]) &&
             (burst_source_reg[slot] != SOURCE_SINGLE || burst_len_reg[slot] == 8'(RATIO - 1))));
        l_queue_first :
        assert property (@(posedge clk) rst || !started_reg || !normal || !pending[slot] ||
            !first_of_source[slot] || burst_first[slot] == out_seq_reg[burst_source_reg[slot]]);
        l_queue_last :
        assert property (@(posedge clk) rst || !started_reg || !normal || !pending[slot] ||
            !last_of_source[slot] ||
            burst_seq_reg[slot] + burst_beats[slot] == unissued_seq[burst_source_reg[slot]]);
        l_queue_span :
        assert property (@(posedge clk) rst || !started_reg || !normal || !pending[slot] ||
            (SUM_W'(SEQ_W'(burst_first[slot] - out_seq_reg[burst_source_reg[slot]])) <
             SUM_W'(SEQ_W'(burst_seq_reg[slot] + burst_beats[slot] -
                           out_seq_reg[burst_source_reg[slot]])) &&
             SEQ_W'(burst_seq_reg[slot] + burst_beats[slot] - out_seq_reg[burst_source_reg[slot]]) <=
             SEQ_W'(unissued_seq[burst_source_reg[slot]] - out_seq_reg[burst_source_reg[slot]])));
        l_queue_data :
        assert property (@(posedge clk) rst || !started_reg || !normal || !pending[slot] ||
            burst_source_reg[slot] != SOURCE_DATA ||
            (framed_reg && burst_addr_reg[slot][15:5] ==
             data_addr_reg[15:5] - 11'(SEQ_W'(in_seq_reg[SOURCE_DATA] - burst_seq_reg[slot]))));

        for (genvar later = slot + 1; later < QUEUE_DEPTH; later++) begin : g_next
          l_queue_next :
          assert property (@(posedge clk) rst || !started_reg || !normal ||
              !adjacent[slot][later] ||
              burst_seq_reg[later] == burst_seq_reg[slot] + burst_beats[slot]);
        end
      end

      for (genvar source = 0; source < 3; source++) begin : g_source
        l_source_idle :
        assert property (@(posedge clk) rst || !started_reg || !normal || source_pending[source] ||
            out_seq_reg[source] == unissued_seq[source]);
        l_source_span :
        assert property (@(posedge clk) rst || !started_reg || !normal ||
            SEQ_W'(unissued_seq[source] - out_seq_reg[source]) <=
            SEQ_W'(in_seq_reg[source] - out_seq_reg[source]));
      end

      // The stores are empty through a flush
      l_flush_empty :
      assert property (@(posedge clk) rst || !started_reg || normal ||
          (data_count == '0 && proxy_count == '0 && wsingle_level == '0 && single_level == '0 &&
           queued_level == '0 && u_dut.avail_reg == '0 && !u_dut.proxy_second_reg &&
           !u_dut.push_bank_reg && !u_dut.pop_bank_reg && !u_dut.proxy_push_bank_reg &&
           !u_dut.proxy_pop_bank_reg && u_dut.push_count_reg == '0 && u_dut.pop_count_reg == '0 &&
           !u_dut.partial_valid_reg && !framed_reg && held_data_reg == '0 &&
           held_single_reg == '0 && held_proxy_reg == '0 && in_seq_reg == '0 &&
           proxy_index_reg == '0));

      // Tie data beat counts, addresses and the partial last beat
      l_data_count :
      assert property (@(posedge clk) rst || !started_reg || !normal ||
          (SUM_W'(held_data_reg) == SUM_W'(u_dut.avail_reg) + aw_data_beats &&
           SUM_W'(u_dut.avail_reg) + aw_data_beats <= data_count &&
           data_count == SUM_W'(SEQ_W'(in_seq_reg[SOURCE_DATA] - next_seq[SOURCE_DATA])) &&
           u_dut.push_count_reg - u_dut.pop_count_reg == 6'(data_count) &&
           u_dut.push_bank_reg == (u_dut.pop_bank_reg ^ data_count[0])));
      l_data_banks :
      assert property (@(posedge clk) rst || !started_reg ||
          (u_dut.pop_bank_reg ? u_dut.g_bank[1].u_beats.level_reg :
           u_dut.g_bank[0].u_beats.level_reg) == LEVEL_W'((data_count + 1) >> 1));
      l_data_idle :
      assert property (@(posedge clk) rst || !started_reg || !normal || framed_reg ||
          (data_count == '0 && u_dut.avail_reg == '0 && aw_data_beats == '0 &&
           !u_dut.partial_valid_reg));
      l_data_addr :
      assert property (@(posedge clk) rst || !started_reg || !normal || !framed_reg ||
          (u_dut.data_addr_reg[15:5] + 11'(u_dut.avail_reg) == data_addr_reg[15:5] &&
           (aw_data_beats == '0 ||
            u_dut.aw_addr_reg[15:5] + 11'(aw_data_beats) == u_dut.data_addr_reg[15:5])));
      l_partial :
      assert property (@(posedge clk) rst || !started_reg || !u_dut.partial_valid_reg ||
          (u_dut.final_reg && u_dut.partial_index_reg == u_dut.push_count_reg - 6'd1));

      for (genvar bank = 0; bank < 2; bank++) begin : g_data_bank
        for (genvar index = 0; index < HALF_DEPTH; index++) begin : g_entry
          logic [  PTR_W-1:0] distance;
          logic               valid;
          logic [SUM_W-1:0]   place;
          logic [    255:0]   word;
          logic [SEQ_W-1:0]   seq;

          assign distance = PTR_W'(index) - u_dut.g_bank[bank].u_beats.rd_ptr_reg;
          assign valid = normal &&
              LEVEL_W'(distance) < u_dut.g_bank[bank].u_beats.level_reg;
          assign place = (SUM_W'(distance) << 1) + SUM_W'(u_dut.pop_bank_reg != 1'(bank));
          assign word = u_dut.g_bank[bank].u_beats.mem[index];
          assign seq = word[SEQ_W+1:2];

          l_data_place :
          assert property (@(posedge clk) rst || !started_reg || !valid ||
              tag_place_ok(word, SOURCE_DATA, next_seq[SOURCE_DATA] + SEQ_W'(place)));
          l_data_value :
          assert property (@(posedge clk) rst || !started_reg || !valid ||
              (word[SEQ_W+13:SEQ_W+3] ==
               data_addr_reg[15:5] - 11'(SEQ_W'(in_seq_reg[SOURCE_DATA] - seq)) &&
               word[TAG_W-1:TAG_W-32] ==
               ((u_dut.partial_valid_reg && seq + 1'b1 == in_seq_reg[SOURCE_DATA]) ?
                u_dut.partial_strb_reg : STRB_ONES)));
        end
      end

      // Tie single write counts and tags from the single queue to the W stage
      l_single_count :
      assert property (@(posedge clk) rst || !started_reg || !normal ||
          (SUM_W'(held_single_reg) == single_level + SUM_W'(aw_single) &&
           wsingle_level ==
           SUM_W'(SEQ_W'(unissued_seq[SOURCE_SINGLE] - next_seq[SOURCE_SINGLE])) &&
           wsingle_level + SUM_W'(aw_single) <= SUM_W'(4)));
      l_single_aw :
      assert property (@(posedge clk) rst || !started_reg || !normal || !aw_single ||
          tag_ok(u_dut.aw_payload_reg[287:32], SOURCE_SINGLE,
                 next_seq[SOURCE_SINGLE] + SEQ_W'(wsingle_level), u_dut.aw_addr_reg[15:5],
                 u_dut.aw_payload_reg[31:0]));

      for (genvar entry = 0; entry < 4; entry++) begin : g_wsingle_check
        for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_slot
          l_wsingle_tag :
          assert property (@(posedge clk) rst || !started_reg || !normal ||
              SUM_W'(entry) >= wsingle_level || !pending[slot] ||
              burst_source_reg[slot] != SOURCE_SINGLE ||
              burst_seq_reg[slot] != next_seq[SOURCE_SINGLE] + SEQ_W'(entry) ||
              tag_ok(wsingle_entry[entry][287:32], SOURCE_SINGLE, burst_seq_reg[slot],
                     burst_addr_reg[slot][15:5], wsingle_entry[entry][31:0]));
        end
      end

      for (genvar entry = 0; entry < 2; entry++) begin : g_single_check
        l_single_tag :
        assert property (@(posedge clk) rst || !started_reg || !normal ||
            SUM_W'(entry) >= single_level ||
            tag_ok(single_entry[entry][287:32], SOURCE_SINGLE,
                   unissued_seq[SOURCE_SINGLE] + SEQ_W'(aw_single) + SEQ_W'(entry),
                   single_entry[entry][303:293], single_entry[entry][31:0]));
      end

      // Tie proxy beat counts, the burst coming in and every stored tag
      l_proxy_count :
      assert property (@(posedge clk) rst || !started_reg || !normal ||
          (SUM_W'(held_proxy_reg) == aw_proxy_beats + queued_total + SUM_W'(proxy_index_reg) &&
           SUM_W'(held_proxy_reg) <= proxy_count &&
           proxy_count == SUM_W'(SEQ_W'(in_seq_reg[SOURCE_PROXY] - next_seq[SOURCE_PROXY])) &&
           u_dut.proxy_push_bank_reg == (u_dut.proxy_pop_bank_reg ^ proxy_count[0])));
      l_proxy_banks :
      assert property (@(posedge clk) rst || !started_reg ||
          (u_dut.proxy_pop_bank_reg ? u_dut.g_proxy_bank[1].u_proxy_beats.level_reg :
           u_dut.g_proxy_bank[0].u_proxy_beats.level_reg) == LEVEL_W'((proxy_count + 1) >> 1));
      l_proxy_second :
      assert property (@(posedge clk) rst || !started_reg || !u_dut.proxy_second_reg ||
          (queued_level != '0 && burst_entry[0][36:32] > 5'(MAX_BEATS)));
      l_proxy_index :
      assert property (@(posedge clk) rst || !started_reg || proxy_index_reg == '0 ||
          (proxy_index_reg < proxy_beats_reg && proxy_beats_reg <= 5'(PROXY_MAX_BEATS) &&
           {1'b0, proxy_addr_reg[11:5]} + 8'(proxy_beats_reg) <= 8'd128));

      for (genvar bank = 0; bank < 2; bank++) begin : g_proxy_bank
        for (genvar index = 0; index < HALF_DEPTH; index++) begin : g_entry
          logic [  PTR_W-1:0] distance;
          logic               valid;
          logic [SUM_W-1:0]   place;
          logic [    255:0]   word;
          logic [SEQ_W-1:0]   seq;
          logic [     10:0]   addr;
          logic [     31:0]   strb;
          logic [SEQ_W-1:0]   aw_offset;
          logic [SEQ_W-1:0]   incoming_offset;

          assign distance = PTR_W'(index) - u_dut.g_proxy_bank[bank].u_proxy_beats.rd_ptr_reg;
          assign valid = normal &&
              LEVEL_W'(distance) < u_dut.g_proxy_bank[bank].u_proxy_beats.level_reg;
          assign place = (SUM_W'(distance) << 1) +
              SUM_W'(u_dut.proxy_pop_bank_reg != 1'(bank));
          assign word = u_dut.g_proxy_bank[bank].u_proxy_beats.mem[index];
          assign seq = word[SEQ_W+1:2];
          assign addr = word[SEQ_W+13:SEQ_W+3];
          assign strb = word[TAG_W-1:TAG_W-32];
          assign aw_offset = seq - unissued_seq[SOURCE_PROXY];
          assign incoming_offset = seq - (in_seq_reg[SOURCE_PROXY] - SEQ_W'(proxy_index_reg));

          l_proxy_place :
          assert property (@(posedge clk) rst || !started_reg || !valid ||
              tag_place_ok(word, SOURCE_PROXY, next_seq[SOURCE_PROXY] + SEQ_W'(place)));

          for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_slot
            logic [SEQ_W-1:0] offset;

            assign offset = seq - burst_seq_reg[slot];

            l_proxy_burst :
            assert property (@(posedge clk) rst || !started_reg || !valid || !pending[slot] ||
                burst_source_reg[slot] != SOURCE_PROXY || offset >= burst_beats[slot] ||
                (addr == burst_addr_reg[slot][15:5] + 11'(offset) &&
                 strb == ((offset + 1'b1 == burst_beats[slot]) ? burst_strb[slot] : STRB_ONES)));
          end

          l_proxy_aw :
          assert property (@(posedge clk) rst || !started_reg || !valid ||
              SUM_W'(aw_offset) >= aw_proxy_beats ||
              (addr == u_dut.aw_addr_reg[15:5] + 11'(aw_offset) &&
               strb == ((SUM_W'(aw_offset) + 1'b1 == aw_proxy_beats) ?
                        u_dut.aw_payload_reg[31:0] : STRB_ONES)));

          for (genvar entry = 0; entry < PROXY_BURSTS; entry++) begin : g_queued
            logic [SEQ_W-1:0] offset;

            assign offset = seq - queued_start[entry];

            l_proxy_queued :
            assert property (@(posedge clk) rst || !started_reg || !valid ||
                SUM_W'(entry) >= queued_level || offset >= queued_rem[entry] ||
                (addr == queued_base[entry] + 11'(offset) &&
                 strb == ((offset + 1'b1 == queued_rem[entry]) ?
                          burst_entry[entry][31:0] : STRB_ONES)));
          end

          l_proxy_incoming :
          assert property (@(posedge clk) rst || !started_reg || !valid ||
              incoming_offset >= SEQ_W'(proxy_index_reg) ||
              (addr == proxy_addr_reg[15:5] + 11'(incoming_offset) && strb == STRB_ONES));
        end
      end
    end
  endgenerate

  // Reach whole bursts of each source at the proof size, also after a flush
  generate
    if (SMALL_SIZE) begin : g_small_cover
      logic flushed_reg;
      logic whole_done;

      always_ff @(posedge clk) begin
        if (rst) begin
          flushed_reg <= 1'b0;
        end else if (flush_end) begin
          flushed_reg <= 1'b1;
        end
      end

      assign whole_done = !rst && w_last_done && w_checked &&
          burst_len_reg[0] == 8'(BURST_LEN - 1);

      c_data_full :
      cover property (@(posedge clk) !rst && aw_done && aw_source == SOURCE_DATA &&
          m_axi_awlen == 8'(BURST_LEN - 1));
      c_single_done :
      cover property (@(posedge clk) !rst && w_last_done && w_checked &&
          burst_source_reg[0] == SOURCE_SINGLE);
      c_data_after_flush :
      cover property (@(posedge clk) flushed_reg && whole_done &&
          burst_source_reg[0] == SOURCE_DATA);
      c_proxy_after_flush :
      cover property (@(posedge clk) flushed_reg && whole_done &&
          burst_source_reg[0] == SOURCE_PROXY);
    end
  endgenerate

endmodule
