// Proxy picture testbench

module tb_rsl_proxy
  import tb_fetch_pkg::*;
#(
    parameter int AXI_DATA_W = 256,
    parameter int MAX_SLICE_MB = 8,
    parameter int NUM_LANES = 2,
    parameter int SEED = 1
);

  `include "rsl_defs.vh"

  localparam int ROW_DATA_W = ((NUM_LANES == 3) ? 3 : 1) * 16 * 12;
  localparam int HOLD_CYCLES = 16;
  localparam int GATE_LIMIT = 64;
  localparam logic [39:0] PLANE_SPACING = 40'h01_0000_0000;
  localparam logic [39:0] PROXY_SPACING = 40'h00_1000_0000;

  // Clock, reset and frame controls
  logic                  clk;
  logic                  rst;
  logic                  flush;
  logic                  fetch_gate_en;
  logic                  fetch_active;
  logic                  fetch_idle;
  logic                  proxy_gate_en;
  logic                  proxy_active;
  logic                  proxy_idle;
  logic                  frame_start;
  logic [          13:0] cfg_width;
  logic [          12:0] cfg_height;
  logic                  cfg_chroma444;
  logic                  cfg_depth12;
  logic [           1:0] cfg_slice_log2;
  logic [           9:0] cfg_mb_cols;
  logic [           8:0] cfg_mb_rows;
  logic                  cfg_interlaced;
  logic                  cfg_bottom_first;
  logic [           8:0] cfg_field_rows;
  logic [          39:0] cfg_y_addr;
  logic [          39:0] cfg_cb_addr;
  logic [          39:0] cfg_cr_addr;
  logic [          23:0] cfg_y_stride;
  logic [          23:0] cfg_c_stride;
  logic                  cfg_alpha;
  logic [          39:0] cfg_alpha_addr;
  logic [          23:0] cfg_alpha_stride;
  logic                  cfg_proxy;
  logic [          39:0] cfg_proxy_y_addr;
  logic [          39:0] cfg_proxy_cb_addr;
  logic [          39:0] cfg_proxy_cr_addr;
  logic [          39:0] cfg_proxy_alpha_addr;
  logic [          23:0] cfg_proxy_y_stride;
  logic [          23:0] cfg_proxy_c_stride;
  logic                  read_error;

  // AXI read channel
  logic                  arvalid;
  logic                  arready;
  logic [          39:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic [           3:0] arid;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic                  rvalid;
  logic                  rready;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic [           3:0] rid;

  // Fetch to proxy
  logic                  fetch_row_valid;
  logic                  fetch_row_ready;
  logic [     16*12-1:0] fetch_row_data;
  logic [          31:0] fetch_row_tag;
  logic [   PLACE_W-1:0] fetch_row_place;
  logic                  fetch_alpha_valid;
  logic                  fetch_alpha_ready;
  logic [     16*12-1:0] fetch_alpha_data;
  logic [          31:0] fetch_alpha_tag;
  logic [   PLACE_W-1:0] fetch_alpha_place;

  // Streams as rsl_proxy sees them, with gaps and noise while valid is low
  logic                  stream_row_valid;
  logic                  stream_row_ready;
  logic [ROW_DATA_W-1:0] stream_row_data;
  logic [          31:0] stream_row_tag;
  logic [   PLACE_W-1:0] stream_row_place;
  logic                  stream_alpha_valid;
  logic                  stream_alpha_ready;
  logic [     16*12-1:0] stream_alpha_data;
  logic [          31:0] stream_alpha_tag;
  logic [   PLACE_W-1:0] stream_alpha_place;

  // Proxy to the consumers
  logic                  row_valid;
  logic                  row_ready;
  logic [ROW_DATA_W-1:0] row_data;
  logic [          31:0] row_tag;
  logic                  alpha_valid;
  logic                  alpha_ready;
  logic [     16*12-1:0] alpha_data;
  logic [          31:0] alpha_tag;

  // Proxy bursts
  logic                  wr_valid;
  logic                  wr_ready;
  logic [          39:0] wr_addr;
  logic [           4:0] wr_beats;
  logic [         255:0] wr_data;
  logic [          31:0] wr_strb;
  logic                  wr_last;

  rsl_fetch #(
      .MAX_WIDTH   (8192),
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .AXI_DATA_W  (AXI_DATA_W)
  ) u_fetch (
      .clk             (clk),
      .rst             (rst),
      .flush           (flush),
      .gate_en         (fetch_gate_en),
      .active          (fetch_active),
      .idle            (fetch_idle),
      .frame_start     (frame_start),
      .cfg_width       (cfg_width),
      .cfg_height      (cfg_height),
      .cfg_chroma444   (cfg_chroma444),
      .cfg_depth12     (cfg_depth12),
      .cfg_slice_log2  (cfg_slice_log2),
      .cfg_mb_cols     (cfg_mb_cols),
      .cfg_mb_rows     (cfg_mb_rows),
      .cfg_interlaced  (cfg_interlaced),
      .cfg_bottom_first(cfg_bottom_first),
      .cfg_field_rows  (cfg_field_rows),
      .cfg_y_addr      (cfg_y_addr),
      .cfg_cb_addr     (cfg_cb_addr),
      .cfg_cr_addr     (cfg_cr_addr),
      .cfg_y_stride    (cfg_y_stride),
      .cfg_c_stride    (cfg_c_stride),
      .cfg_alpha       (cfg_alpha),
      .cfg_alpha_addr  (cfg_alpha_addr),
      .cfg_alpha_stride(cfg_alpha_stride),
      .read_error      (read_error),
      .m_axi_arvalid   (arvalid),
      .m_axi_arready   (arready),
      .m_axi_araddr    (araddr),
      .m_axi_arlen     (arlen),
      .m_axi_arsize    (arsize),
      .m_axi_arburst   (arburst),
      .m_axi_arid      (arid),
      .m_axi_arcache   (arcache),
      .m_axi_arprot    (arprot),
      .m_axi_rvalid    (rvalid),
      .m_axi_rready    (rready),
      .m_axi_rdata     (rdata),
      .m_axi_rresp     (rresp),
      .m_axi_rlast     (rlast),
      .m_axi_rid       (rid),
      .m_row_valid     (fetch_row_valid),
      .m_row_ready     (fetch_row_ready),
      .m_row_data      (fetch_row_data),
      .m_row_tag       (fetch_row_tag),
      .m_row_place     (fetch_row_place),
      .m_alpha_valid   (fetch_alpha_valid),
      .m_alpha_ready   (fetch_alpha_ready),
      .m_alpha_data    (fetch_alpha_data),
      .m_alpha_tag     (fetch_alpha_tag),
      .m_alpha_place   (fetch_alpha_place)
  );

  rsl_proxy #(
      .AXI_DATA_W(AXI_DATA_W),
      .NUM_LANES (NUM_LANES)
  ) u_proxy (
      .clk                 (clk),
      .rst                 (rst),
      .flush               (flush),
      .gate_en             (proxy_gate_en),
      .active              (proxy_active),
      .idle                (proxy_idle),
      .frame_start         (frame_start),
      .cfg_proxy           (cfg_proxy),
      .cfg_width           (cfg_width),
      .cfg_height          (cfg_height),
      .cfg_chroma444       (cfg_chroma444),
      .cfg_depth12         (cfg_depth12),
      .cfg_interlaced      (cfg_interlaced),
      .cfg_proxy_y_addr    (cfg_proxy_y_addr),
      .cfg_proxy_cb_addr   (cfg_proxy_cb_addr),
      .cfg_proxy_cr_addr   (cfg_proxy_cr_addr),
      .cfg_proxy_alpha_addr(cfg_proxy_alpha_addr),
      .cfg_proxy_y_stride  (cfg_proxy_y_stride),
      .cfg_proxy_c_stride  (cfg_proxy_c_stride),
      .s_row_valid         (stream_row_valid),
      .s_row_ready         (stream_row_ready),
      .s_row_data          (stream_row_data),
      .s_row_tag           (stream_row_tag),
      .s_row_place         (stream_row_place),
      .m_row_valid         (row_valid),
      .m_row_ready         (row_ready),
      .m_row_data          (row_data),
      .m_row_tag           (row_tag),
      .s_alpha_valid       (stream_alpha_valid),
      .s_alpha_ready       (stream_alpha_ready),
      .s_alpha_data        (stream_alpha_data),
      .s_alpha_tag         (stream_alpha_tag),
      .s_alpha_place       (stream_alpha_place),
      .m_alpha_valid       (alpha_valid),
      .m_alpha_ready       (alpha_ready),
      .m_alpha_data        (alpha_data),
      .m_alpha_tag         (alpha_tag),
      .m_wr_valid          (wr_valid),
      .m_wr_ready          (wr_ready),
      .m_wr_addr           (wr_addr),
      .m_wr_beats          (wr_beats),
      .m_wr_data           (wr_data),
      .m_wr_strb           (wr_strb),
      .m_wr_last           (wr_last)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Row beats as a fetch of this lane count sends them
  logic                  lane_row_valid;
  logic                  lane_row_ready;
  logic [ROW_DATA_W-1:0] lane_row_data;
  logic [          31:0] lane_row_tag;
  logic [   PLACE_W-1:0] lane_row_place;
  logic [   PLACE_W-1:0] lane_alpha_place;

  // Gaps between the fetch and rsl_proxy. A beat is offered on a random share of cycles and,
  // once offered, held until rsl_proxy takes it. Every cycle without valid carries random data,
  // tag and place, because the stream promises them only while valid is high.
  int                 offer_percent;
  logic               row_open;
  logic               row_waiting;
  logic               alpha_open;
  logic               alpha_waiting;
  logic [ROW_DATA_W-1:0] row_noise;
  logic [     31:0]   row_tag_noise;
  logic [PLACE_W-1:0] row_place_noise;
  logic [16*12-1:0]   alpha_noise;
  logic [     31:0]   alpha_tag_noise;
  logic [PLACE_W-1:0] alpha_place_noise;

  function automatic logic [ROW_DATA_W-1:0] noise_samples();
    logic [ROW_DATA_W-1:0] bits;
    for (int w = 0; w < ROW_DATA_W / 32; w++) bits[32*w+:32] = $urandom;
    return bits;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      row_waiting   <= 1'b0;
      alpha_waiting <= 1'b0;
    end else begin
      row_waiting   <= stream_row_valid && !stream_row_ready;
      alpha_waiting <= stream_alpha_valid && !stream_alpha_ready;
    end
    row_open          <= $urandom_range(99) < offer_percent;
    alpha_open        <= $urandom_range(99) < offer_percent;
    row_noise         <= noise_samples();
    row_tag_noise     <= $urandom;
    row_place_noise   <= PLACE_W'({$urandom, $urandom});
    alpha_noise       <= noise_samples()[16*12-1:0];
    alpha_tag_noise   <= $urandom;
    alpha_place_noise <= PLACE_W'({$urandom, $urandom});
  end

  assign stream_row_valid   = lane_row_valid && (row_open || row_waiting);
  assign lane_row_ready     = stream_row_ready && (row_open || row_waiting);
  assign stream_row_data    = stream_row_valid ? lane_row_data : row_noise;
  assign stream_row_tag     = stream_row_valid ? lane_row_tag : row_tag_noise;
  assign stream_row_place   = stream_row_valid ? lane_row_place : row_place_noise;
  assign stream_alpha_valid = fetch_alpha_valid && (alpha_open || alpha_waiting);
  assign fetch_alpha_ready  = stream_alpha_ready && (alpha_open || alpha_waiting);
  assign stream_alpha_data  = stream_alpha_valid ? fetch_alpha_data : alpha_noise;
  assign stream_alpha_tag   = stream_alpha_valid ? fetch_alpha_tag : alpha_tag_noise;
  assign stream_alpha_place = stream_alpha_valid ? lane_alpha_place : alpha_place_noise;

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // Clock enables as the power controller makes them
  int fetch_hold;
  int proxy_hold;
  always @(posedge clk) begin
    if (rst) begin
      fetch_hold <= 0;
      proxy_hold <= 0;
    end else begin
      fetch_hold <= fetch_active ? HOLD_CYCLES : (fetch_hold > 0 ? fetch_hold - 1 : 0);
      proxy_hold <= proxy_active ? HOLD_CYCLES : (proxy_hold > 0 ? proxy_hold - 1 : 0);
    end
  end
  assign fetch_gate_en = fetch_active || fetch_hold != 0 || rst || flush;
  assign proxy_gate_en = proxy_active || proxy_hold != 0 || rst || flush;

  // Source picture, alpha as plane 3
  int          pic_width;
  int          pic_height;
  int          planes;
  int          plane_width       [4];
  logic [39:0] plane_base        [4];
  int          plane_stride      [4];

  // AXI read memory
  int          read_latency;
  int          ar_ready_percent;
  int          r_valid_percent;
  logic        clear_counts;
  int          bursts_read;
  int          alpha_bursts_read;
  int          beats_read;
  int          read_errors;
  int          outstanding;

  tb_fetch_mem #(
      .AXI_DATA_W(AXI_DATA_W),
      .SEED      (SEED)
  ) u_rd_mem (
      .clk             (clk),
      .rst             (rst),
      .pic_height      (pic_height),
      .planes          (planes),
      .plane_width     (plane_width),
      .plane_base      (plane_base),
      .plane_stride    (plane_stride),
      .latency         (read_latency),
      .ar_ready_percent(ar_ready_percent),
      .r_valid_percent (r_valid_percent),
      .ar_block        (1'b0),
      .inject_burst    (-1),
      .inject_alpha    (1'b0),
      .inject_beat     (0),
      .inject_resp     (2'b00),
      .clear_counts    (clear_counts),
      .bursts_accepted (bursts_read),
      .alpha_bursts    (alpha_bursts_read),
      .beats_delivered (beats_read),
      .errors          (read_errors),
      .outstanding     (outstanding),
      .arvalid         (arvalid),
      .arready         (arready),
      .araddr          (araddr),
      .arlen           (arlen),
      .arsize          (arsize),
      .arburst         (arburst),
      .arid            (arid),
      .arcache         (arcache),
      .arprot          (arprot),
      .rvalid          (rvalid),
      .rready          (rready),
      .rdata           (rdata),
      .rresp           (rresp),
      .rlast           (rlast),
      .rid             (rid)
  );

  // Proxy picture, alpha as plane 3
  int            proxy_lines;
  int            proxy_planes;
  int            proxy_width        [4];
  logic   [39:0] proxy_base         [4];
  int            proxy_stride       [4];

  // Proxy write memory
  int            write_percent;
  int            write_hold;
  int            bursts_taken;
  int            beats_taken;
  int            bytes_written;
  int            page_splits;
  int            write_errors;
  longint        last_write_cycle;
  longint        bursts_after_flush;

  tb_proxy_wr_mem #(
      .SEED(SEED)
  ) u_wr_mem (
      .clk               (clk),
      .rst               (rst),
      .flush             (flush),
      .planes            (proxy_planes),
      .lines             (proxy_lines),
      .plane_width       (proxy_width),
      .plane_base        (proxy_base),
      .plane_stride      (proxy_stride),
      .ready_percent     (write_percent),
      .hold_cycles       (write_hold),
      .bursts_taken      (bursts_taken),
      .beats_taken       (beats_taken),
      .bytes_written     (bytes_written),
      .page_splits       (page_splits),
      .errors            (write_errors),
      .last_write_cycle  (last_write_cycle),
      .bursts_after_flush(bursts_after_flush),
      .wr_valid          (wr_valid),
      .wr_ready          (wr_ready),
      .wr_addr           (wr_addr),
      .wr_beats          (wr_beats),
      .wr_data           (wr_data),
      .wr_strb           (wr_strb),
      .wr_last           (wr_last)
  );

  // Proxy picture model, from the picture in memory
  function automatic int source_at(int plane, int x, int line, bit depth12);
    int xx = (x < plane_width[plane]) ? x : plane_width[plane] - 1;
    logic [15:0] c;
    c = container_at(plane_base[plane] + 40'(line * plane_stride[plane] + 2 * xx), SEED);
    return depth12 ? int'(c[11:0]) : int'(c[9:0]);
  endfunction

  // Take the two frame lines of a proxy line, each field halved on its own
  function automatic void source_lines(int proxy_line, bit interlaced, output int first,
                                       output int second);
    if (!interlaced) begin
      first  = 2 * proxy_line;
      second = (2 * proxy_line + 1 < pic_height) ? 2 * proxy_line + 1 : pic_height - 1;
    end else begin
      int parity = proxy_line % 2;
      int field_line = proxy_line / 2;
      int field_height = parity ? pic_height / 2 : (pic_height + 1) / 2;
      int next = (2 * field_line + 1 < field_height) ? 2 * field_line + 1 : field_height - 1;
      first  = 2 * (2 * field_line) + parity;
      second = 2 * next + parity;
    end
  endfunction

  function automatic logic [15:0] proxy_at(int plane, int x, int proxy_line, bit interlaced,
                                           bit depth12);
    int first;
    int second;
    int sum;
    source_lines(proxy_line, interlaced, first, second);
    sum = source_at(plane, 2 * x, first, depth12) + source_at(plane, 2 * x + 1, first, depth12) +
        source_at(plane, 2 * x, second, depth12) + source_at(plane, 2 * x + 1, second, depth12);
    return 16'((sum + 2) >> 2);
  endfunction

  // Stream scoreboards: what the fetch hands over must reach the consumer unchanged
  typedef struct {
    logic [ROW_DATA_W-1:0] data;
    logic [31:0]           tag;
  } beat_t;

  beat_t  rows_pending       [$];
  beat_t  alpha_pending      [$];
  int     rows_in;
  int     lane_rows_in;
  int     rows_out;
  int     alpha_in;
  int     alpha_out;
  int     stream_errors;
  int     passthrough_errors;
  int     stall_errors;
  int     idle_errors;
  int     gated_errors;
  int     row_percent;
  int     alpha_percent;
  bit     alpha_on;
  bit     proxy_on;
  bit     frame_live;
  bit     flush_seen;
  longint last_stream_cycle;
  longint last_gate_cycle;

  // Three-lane fetch stand-in. The two-lane fetch's beats are regrouped as a three-lane fetch
  // sends them: each 4:4:4 macroblock line as one triple beat under the luma tag and place,
  // every other beat alone in slot 0 over random upper slots. Tile ends and last columns are
  // placed for 512-sample fetch tiles, the last column as the last x modulo 256.
  typedef struct {
    logic [ROW_DATA_W-1:0] data;
    logic [31:0]           tag;
    logic [PLACE_W-1:0]    place;
  } lane_beat_t;

  lane_beat_t          lane_queue     [$];
  logic       [16*12-1:0] luma_lines  [16];
  logic       [31:0]      luma_tags   [16];
  logic       [PLACE_W-1:0] luma_places[16];
  logic       [16*12-1:0] cb_lines    [16];
  logic       [16*12-1:0] cr_lines    [16];
  int                  luma_count;
  int                  chroma_count;
  int                  lane_errors;
  logic                lane_room;
  logic                pack_valid;
  lane_beat_t          pack_beat;
  longint              triple_offered;
  longint              triple_taken;

  function automatic logic [PLACE_W-1:0] wide_tile_place(logic [PLACE_W-1:0] place, int plane);
    int span = (plane != 0 && plane != 3 && !cfg_chroma444) ? 64 : 32;
    int line = int'(place[PLACE_LINE_LSB+:PLACE_LINE_W]);
    int col = int'(place[PLACE_COL_LSB+:PLACE_COL_W]);
    bit last_tile = (col / span) == ((int'(cfg_mb_cols) - 1) / span);
    bit last_step = (line == 15) && (place[PLACE_HALF] || !(place[PLACE_CHROMA] && cfg_chroma444));
    logic [PLACE_W-1:0] wide = place;
    wide[PLACE_TILE_END] = last_step && (place[PLACE_COL_LAST] || (col % span) == span - 1);
    wide[PLACE_LAST_X_LSB+:PLACE_LAST_X_W] = last_tile ? 8'((plane_width[plane] - 1) % 256) : 8'hff;
    return wide;
  endfunction

  always @(posedge clk) begin
    if (rst || flush) begin
      lane_queue.delete();
      luma_count = 0;
      chroma_count = 0;
      pack_valid <= 1'b0;
      lane_room <= 1'b0;
    end else begin
      bit taken;
      int line;
      int half;
      logic [ROW_DATA_W-1:0] data;
      taken = pack_valid && lane_row_ready;

      // Regroup the fetch's beats
      if (fetch_row_valid && fetch_row_ready) begin
        line = int'(fetch_row_place[PLACE_LINE_LSB+:PLACE_LINE_W]);
        if (!cfg_chroma444) begin
          data = noise_samples();
          data[16*12-1:0] = fetch_row_data;
          lane_queue.push_back('{data, fetch_row_tag,
                                 wide_tile_place(fetch_row_place, fetch_row_place[PLACE_CHROMA])});
        end else if (!fetch_row_place[PLACE_CHROMA]) begin
          luma_lines[line] = fetch_row_data;
          luma_tags[line] = fetch_row_tag;
          luma_places[line] = fetch_row_place;
          luma_count++;
        end else begin
          half = fetch_row_place[PLACE_HALF] ? 1 : 0;
          cb_lines[line][half*8*12+:8*12] = fetch_row_data[0+:8*12];
          cr_lines[line][half*8*12+:8*12] = fetch_row_data[8*12+:8*12];
          chroma_count++;
          if (chroma_count == 32) begin
            if (luma_count != 16) begin
              lane_errors++;
              $display("  stand-in: chroma of a macroblock after %0d luma lines (cycle %0d)",
                       luma_count, cycle);
            end
            for (int l = 0; l < 16; l++) begin
              lane_queue.push_back('{ROW_DATA_W'({cr_lines[l], cb_lines[l], luma_lines[l]}),
                                     luma_tags[l], wide_tile_place(luma_places[l], 0)});
            end
            luma_count = 0;
            chroma_count = 0;
          end
        end
      end

      // Offer the next beat
      if (!pack_valid || taken) begin
        if (lane_queue.size() != 0) begin
          pack_beat  <= lane_queue.pop_front();
          pack_valid <= 1'b1;
        end else begin
          pack_valid <= 1'b0;
        end
      end
      lane_room <= lane_queue.size() < 16;
    end
  end

  // Count the triple beats that rsl_proxy takes against the cycles they are offered to a ready DCT
  always @(posedge clk) begin
    if (!rst && NUM_LANES == 3 && cfg_chroma444 && cfg_proxy && stream_row_valid && row_ready) begin
      triple_offered++;
      if (stream_row_ready) triple_taken++;
    end
  end

  generate
    if (NUM_LANES == 3) begin : g_three_lane_source
      assign lane_row_valid = pack_valid;
      assign fetch_row_ready = lane_room;
      assign lane_row_data = pack_beat.data;
      assign lane_row_tag = pack_beat.tag;
      assign lane_row_place = pack_beat.place;
      assign lane_alpha_place = wide_tile_place(fetch_alpha_place, 3);
    end else begin : g_two_lane_source
      assign lane_row_valid = fetch_row_valid;
      assign fetch_row_ready = lane_row_ready;
      assign lane_row_data = fetch_row_data;
      assign lane_row_tag = fetch_row_tag;
      assign lane_row_place = fetch_row_place;
      assign lane_alpha_place = fetch_alpha_place;
    end
  endgenerate

  task automatic stream_fail(string message);
    stream_errors++;
    if (stream_errors <= 6) $display("  stream: %s (cycle %0d)", message, cycle);
  endtask

  always @(posedge clk) begin
    if (rst) begin
      row_ready   <= 1'b0;
      alpha_ready <= 1'b0;
    end else begin

      // Take beats handed to the proxy first, as a pass-through beat leaves in the same cycle
      if (fetch_row_valid && fetch_row_ready) begin
        rows_in++;
        last_stream_cycle = cycle;
      end
      if (lane_row_valid && lane_row_ready) begin
        rows_pending.push_back('{lane_row_data, lane_row_tag});
        lane_rows_in++;
        last_stream_cycle = cycle;
      end
      if (fetch_alpha_valid && fetch_alpha_ready) begin
        alpha_pending.push_back('{ROW_DATA_W'(fetch_alpha_data), fetch_alpha_tag});
        alpha_in++;
        last_stream_cycle = cycle;
      end

      // Compare what the consumers take
      if (row_valid && row_ready) begin
        if (rows_pending.size() == 0) begin
          stream_fail($sformatf(
                      "row beat %0d with tag %h was never sent by the fetch", rows_out, row_tag));
        end else begin
          beat_t want;
          want = rows_pending.pop_front();
          if (want.data !== row_data || want.tag !== row_tag) begin
            stream_fail($sformatf(
                        "row beat %0d: tag %h data %h, fetch sent tag %h data %h",
                        rows_out,
                        row_tag,
                        row_data,
                        want.tag,
                        want.data
                        ));
          end
        end
        rows_out++;
        last_stream_cycle = cycle;
      end
      if (alpha_valid && alpha_ready) begin
        if (alpha_pending.size() == 0) begin
          stream_fail($sformatf(
                      "alpha line %0d with tag %h was never sent by the fetch", alpha_out, alpha_tag
                      ));
        end else begin
          beat_t want;
          want = alpha_pending.pop_front();
          if (want.data[16*12-1:0] !== alpha_data || want.tag !== alpha_tag) begin
            stream_fail($sformatf(
                        "alpha line %0d: tag %h data %h, fetch sent tag %h data %h",
                        alpha_out,
                        alpha_tag,
                        alpha_data,
                        want.tag,
                        want.data
                        ));
          end
        end
        alpha_out++;
        last_stream_cycle = cycle;
      end

      // Drop what the proxy held at a flush, so any later beat without a source shows
      if (flush) begin
        rows_pending.delete();
        alpha_pending.delete();
      end

      // Random consumer ready; the alpha coder takes at most one line every two clocks
      row_ready <= ($urandom_range(99) < row_percent);
      if (!alpha_on) alpha_ready <= 1'b1;
      else if (alpha_valid && alpha_ready) alpha_ready <= 1'b0;
      else alpha_ready <= ($urandom_range(99) < alpha_percent);
    end
  end

  // With the proxy bit clear both streams pass straight through, and nothing is written
  always @(posedge clk) begin
    if (!rst && !cfg_proxy) begin
      if (row_valid !== stream_row_valid || stream_row_ready !== row_ready ||
          alpha_valid !== stream_alpha_valid || stream_alpha_ready !== alpha_ready ||
          (stream_row_valid && (row_data !== stream_row_data || row_tag !== stream_row_tag)) ||
          (stream_alpha_valid && (alpha_data !== stream_alpha_data ||
                                  alpha_tag !== stream_alpha_tag))) begin
        passthrough_errors++;
        if (passthrough_errors <= 4) begin
          $display(
              "  pass-through differs at cycle %0d: row valid %b/%b ready %b/%b, alpha valid %b/%b ready %b/%b",
              cycle, stream_row_valid, row_valid, stream_row_ready, row_ready, stream_alpha_valid,
              alpha_valid, stream_alpha_ready, alpha_ready);
        end
      end
      if (wr_valid) begin
        passthrough_errors++;
        if (passthrough_errors <= 4)
          $display("  burst offered with the proxy bit clear (cycle %0d)", cycle);
      end
    end
  end

  // An offered beat to a consumer stays until it is taken
  logic  row_held;
  logic  alpha_held;
  beat_t row_was;
  beat_t alpha_was;
  always @(posedge clk) begin
    if (rst) begin
      row_held   <= 1'b0;
      alpha_held <= 1'b0;
    end else begin
      if (!flush && row_held && (!row_valid || row_data !== row_was.data || row_tag !== row_was.tag)) begin
        stall_errors++;
        if (stall_errors <= 4)
          $display("  row beat withdrawn or changed while stalled (cycle %0d)", cycle);
      end
      if (!flush && alpha_held &&
          (!alpha_valid || alpha_data !== alpha_was.data || alpha_tag !== alpha_was.tag)) begin
        stall_errors++;
        if (stall_errors <= 4)
          $display("  alpha line withdrawn or changed while stalled (cycle %0d)", cycle);
      end
      row_held   <= row_valid && !row_ready;
      alpha_held <= alpha_valid && !alpha_ready;
      row_was    <= '{row_data, row_tag};
      alpha_was  <= '{alpha_data, alpha_tag};
    end
  end

  // Idle only once every proxy byte of the frame is written; never idle with a burst offered
  int bytes_expected;
  always @(posedge clk) begin
    if (!rst) begin
      if (proxy_idle && wr_valid) begin
        idle_errors++;
        if (idle_errors <= 4) $display("  proxy idle with a burst offered (cycle %0d)", cycle);
      end
      if (proxy_on && frame_live && !flush_seen && rows_in > 0 && fetch_idle && proxy_idle &&
          lane_queue.size() == 0 && !pack_valid &&
          bytes_written < bytes_expected) begin
        idle_errors++;
        if (idle_errors <= 4) begin
          $display("  proxy idle after the fetch with %0d of %0d bytes written (cycle %0d)",
                   bytes_written, bytes_expected, cycle);
        end
      end
      if (!proxy_on && proxy_active && !flush) begin
        gated_errors++;
        if (gated_errors <= 4)
          $display("  proxy active with the proxy bit clear (cycle %0d)", cycle);
      end
      if (proxy_gate_en && !flush) last_gate_cycle = cycle;
    end
  end

  // Test cases
  int passed;
  int failed;

  typedef struct {
    string       name;
    int          width;
    int          height;
    bit          chroma444;
    bit          depth12;
    int          slice_log2;
    bit          interlaced;
    bit          bottom_first;
    bit          alpha;
    bit          proxy;
    int          latency;
    int          read_percent;
    int          row_percent;
    int          alpha_percent;
    int          write_percent;
    int          write_hold;
    int          offer_percent;
    logic [39:0] proxy_addr;
    int          proxy_pad;
    int          proxy_stride;
  } frame_t;

  function automatic frame_t frame(string name, int width, int height, bit chroma444, bit depth12);
    frame_t f;
    f.name = name;
    f.width = width;
    f.height = height;
    f.chroma444 = chroma444;
    f.depth12 = depth12;
    f.slice_log2 = 0;
    f.interlaced = 1'b0;
    f.bottom_first = 1'b0;
    f.alpha = 1'b0;
    f.proxy = 1'b1;
    f.latency = 60;
    f.read_percent = 90;
    f.row_percent = 80;
    f.alpha_percent = 80;
    f.write_percent = 70;
    f.write_hold = 0;
    f.offer_percent = 75;
    f.proxy_addr = 40'h45_6780_0000;
    f.proxy_pad = 1;
    f.proxy_stride = 0;
    return f;
  endfunction

  function automatic frame_t fields(frame_t f, bit bottom_first);
    f.interlaced   = 1'b1;
    f.bottom_first = bottom_first;
    return f;
  endfunction

  function automatic frame_t with_alpha(frame_t f);
    f.alpha = 1'b1;
    return f;
  endfunction

  function automatic string describe(frame_t f);
    return $sformatf(
        "%0dx%0d %0s%0s %0d-bit%0s%0s",
        f.width,
        f.height,
        !f.interlaced ? "" : (f.bottom_first ? "bottom first " : "top first "),
        f.chroma444 ? "4:4:4" : "4:2:2",
        f.depth12 ? 12 : 10,
        f.alpha ? " alpha" : "",
        f.proxy ? "" : " no proxy"
    );
  endfunction

  task automatic program_frame(frame_t f);
    int c_width = f.chroma444 ? f.width : (f.width + 1) / 2;
    int field_rows[2];
    int first_height;

    // Source planes and fetch geometry
    pic_width = f.width;
    pic_height = f.height;
    planes = f.alpha ? 4 : 3;
    plane_width[0] = f.width;
    plane_width[1] = c_width;
    plane_width[2] = c_width;
    plane_width[3] = f.width;
    for (int p = 0; p < 4; p++) begin
      plane_base[p]   = 40'h12_3400_0000 + PLANE_SPACING * p + 40'(32 * p);
      plane_stride[p] = ((2 * plane_width[p] + 31) / 32 + 1) * 32;
    end
    first_height = !f.interlaced ? f.height : (f.bottom_first ? f.height / 2 : (f.height + 1) / 2);
    field_rows[0] = (first_height + 15) / 16;
    field_rows[1] = f.interlaced ? (f.height - first_height + 15) / 16 : 0;

    // Proxy planes
    proxy_planes = !f.proxy ? 0 : (f.alpha ? 4 : 3);
    proxy_lines = !f.interlaced ? (f.height + 1) / 2 :
        ((f.height + 1) / 2 + 1) / 2 + (f.height / 2 + 1) / 2;
    proxy_width[0] = (f.width + 1) / 2;
    proxy_width[1] = (c_width + 1) / 2;
    proxy_width[2] = proxy_width[1];
    proxy_width[3] = proxy_width[0];
    for (int p = 0; p < 4; p++) begin
      proxy_base[p] = f.proxy_addr + PROXY_SPACING * p;
      proxy_stride[p] = (f.proxy_stride != 0) ? f.proxy_stride :
          ((2 * proxy_width[p] + 31) / 32 + f.proxy_pad) * 32;
    end
    bytes_expected = 0;
    for (int p = 0; p < proxy_planes; p++) bytes_expected += 2 * proxy_width[p] * proxy_lines;

    // Behaviour
    read_latency = f.latency;
    ar_ready_percent = f.read_percent;
    r_valid_percent = f.read_percent;
    row_percent = f.row_percent;
    alpha_percent = f.alpha_percent;
    write_percent = f.write_percent;
    write_hold = f.write_hold;
    offer_percent = f.offer_percent;
    alpha_on = f.alpha;
    proxy_on = f.proxy;

    cfg_width <= 14'(f.width);
    cfg_height <= 13'(f.height);
    cfg_chroma444 <= f.chroma444;
    cfg_depth12 <= f.depth12;
    cfg_slice_log2 <= 2'(f.slice_log2);
    cfg_mb_cols <= 10'((f.width + 15) / 16);
    cfg_mb_rows <= 9'(field_rows[0] + field_rows[1]);
    cfg_interlaced <= f.interlaced;
    cfg_bottom_first <= f.interlaced && f.bottom_first;
    cfg_field_rows <= 9'(field_rows[0]);
    cfg_y_addr <= plane_base[0];
    cfg_cb_addr <= plane_base[1];
    cfg_cr_addr <= plane_base[2];
    cfg_y_stride <= 24'(plane_stride[0]);
    cfg_c_stride <= 24'(plane_stride[1]);
    cfg_alpha <= f.alpha;
    cfg_alpha_addr <= plane_base[3];
    cfg_alpha_stride <= 24'(plane_stride[3]);

    // Proxy fields; with the proxy bit clear they hold values that must be ignored
    cfg_proxy <= f.proxy;
    cfg_proxy_y_addr <= proxy_base[0];
    cfg_proxy_cb_addr <= proxy_base[1];
    cfg_proxy_cr_addr <= proxy_base[2];
    cfg_proxy_alpha_addr <= proxy_base[3];
    cfg_proxy_y_stride <= 24'(proxy_stride[0]);
    cfg_proxy_c_stride <= 24'(proxy_stride[1]);

    rows_pending.delete();
    alpha_pending.delete();
    rows_in = 0;
    lane_rows_in = 0;
    rows_out = 0;
    alpha_in = 0;
    alpha_out = 0;
    stream_errors = 0;
    passthrough_errors = 0;
    stall_errors = 0;
    idle_errors = 0;
    gated_errors = 0;
    flush_seen = 1'b0;
    clear_counts <= 1'b1;
    @(posedge clk);
    clear_counts <= 1'b0;
    u_wr_mem.clear();
  endtask

  function automatic int row_beats_expected(frame_t f);
    int first_height = !f.interlaced ? f.height : (f.bottom_first ? f.height / 2 : (f.height + 1) / 2);
    int rows = (first_height + 15) / 16 + (f.interlaced ? (f.height - first_height + 15) / 16 : 0);
    return ((f.width + 15) / 16) * rows * (f.chroma444 ? 48 : 32);
  endfunction

  function automatic int lane_beats_expected(frame_t f);
    return (NUM_LANES == 3 && f.chroma444) ? row_beats_expected(f) / 3 : row_beats_expected(f);
  endfunction

  function automatic int alpha_lines_expected(frame_t f);
    return f.alpha ? row_beats_expected(f) / (f.chroma444 ? 3 : 2) : 0;
  endfunction

  task automatic pulse_start();
    frame_start <= 1'b1;
    frame_live  <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
  endtask

  task automatic pulse_flush();
    flush <= 1'b1;
    flush_seen = 1'b1;
    @(posedge clk);
    flush <= 1'b0;
  endtask

  // Wait for the fetch and the proxy to go idle with every read and write done
  task automatic wait_done(int limit, output bit timed_out);
    int waited = 0;
    timed_out = 1'b0;
    while (!(fetch_idle && proxy_idle && outstanding == 0 && !rvalid && !wr_valid &&
             rows_pending.size() == 0 && alpha_pending.size() == 0 &&
             lane_queue.size() == 0 && !pack_valid)) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        timed_out = 1'b1;
        return;
      end
    end
    frame_live <= 1'b0;
  endtask

  // Compare every proxy byte with the model, reporting the first difference
  function automatic int picture_errors(frame_t f, output string first);
    int errors = 0;
    first = "";
    for (int p = 0; p < proxy_planes; p++) begin
      for (int y = 0; y < proxy_lines; y++) begin
        for (int x = 0; x < proxy_width[p]; x++) begin
          logic [15:0] want = proxy_at(p, x, y, f.interlaced, f.depth12);
          for (int b = 0; b < 2; b++) begin
            logic [39:0] addr = proxy_base[p] + 40'(y * proxy_stride[p] + 2 * x + b);
            logic [7:0] seen = u_wr_mem.byte_at(addr);
            int count = u_wr_mem.writes_at(addr);
            if (count != 1 || seen !== want[8*b+:8]) begin
              if (errors == 0) begin
                first = $sformatf(
                    "plane %0d x %0d line %0d byte %0d at %h: want %h, seen %h, written %0d times",
                    p,
                    x,
                    y,
                    b,
                    addr,
                    want[8*b+:8],
                    seen,
                    count
                );
              end
              errors++;
            end
          end
        end
      end
    end
    return errors;
  endfunction

  task automatic report(string name, bit ok, string detail);
    if (ok) begin
      passed++;
      $display("PASS %s (%s)", name, detail);
    end else begin
      failed++;
      $display("FAIL %s (%s)", name, detail);
    end
  endtask

  // Check the gate after the frame: it must close within 64 cycles of the last write
  task automatic settle_gate(output bit gate_ok, output longint gate_after);
    repeat (GATE_LIMIT + 8) @(posedge clk);
    gate_after = last_gate_cycle - ((last_write_cycle > last_stream_cycle) ? last_write_cycle :
                                    last_stream_cycle);
    gate_ok = !proxy_active && !proxy_gate_en && gate_after <= GATE_LIMIT;
  endtask

  // Finish a started frame and check the streams, the bursts and the proxy picture
  longint stream_cycles;

  task automatic finish_frame(frame_t f, longint start_cycle, int min_splits, string how);
    bit timed_out;
    bit ok;
    bit gate_ok;
    longint gate_after;
    int pixel_errors;
    int canaries;
    int crossings;
    logic [39:0] canary_addr;
    string first;

    // Give the units a cycle to leave idle after the start
    @(posedge clk);
    wait_done(20000 + row_beats_expected(f) * 40, timed_out);
    for (int waited = 0; waited < 2000 && bytes_written < bytes_expected; waited++) @(posedge clk);
    stream_cycles = last_stream_cycle - start_cycle;
    settle_gate(gate_ok, gate_after);
    pixel_errors = picture_errors(f, first);
    canaries = u_wr_mem.canaries_hit(canary_addr);
    crossings = u_wr_mem.page_crossings();
    ok = !timed_out && stream_errors == 0 && passthrough_errors == 0 && stall_errors == 0 &&
        idle_errors == 0 && gated_errors == 0 && write_errors == 0 && read_errors == 0 &&
        !read_error && rows_in == row_beats_expected(f) && rows_out == lane_rows_in &&
        lane_errors == 0 &&
        alpha_in == alpha_lines_expected(f) && alpha_out == alpha_in && pixel_errors == 0 &&
        canaries == 0 && bytes_written == bytes_expected && page_splits == crossings &&
        crossings >= min_splits && gate_ok;
    report(f.name, ok, $sformatf(
           "%0s, slice %0d%0s, %0d rows, %0d alpha lines, %0d bursts, %0d bytes of %0d, %0d tile lines split at 4 KB of %0d crossing, %0d cycles, gate closed %0d after, timeout %0d",
           describe(
               f
           ),
           1 << f.slice_log2,
           how,
           rows_out,
           alpha_out,
           bursts_taken,
           bytes_written,
           bytes_expected,
           page_splits,
           crossings,
           stream_cycles,
           gate_after,
           timed_out
           ));
    if (pixel_errors != 0) $display("  %0d bytes differ, first %0s", pixel_errors, first);
    if (canaries != 0) $display("  %0d canary bytes changed, first at %h", canaries, canary_addr);
    if (rows_in != row_beats_expected(f) || alpha_in != alpha_lines_expected(f)) begin
      $display("  fetch sent %0d rows and %0d alpha lines, want %0d and %0d", rows_in, alpha_in,
               row_beats_expected(f), alpha_lines_expected(f));
    end
    if (!gate_ok) begin
      $display("  proxy active %b, gate %b, gate open %0d cycles after the last write",
               proxy_active, proxy_gate_en, gate_after);
    end
  endtask

  // Run one frame to the end
  task automatic run_frame(frame_t f, int min_splits = 0);
    longint start_cycle;
    program_frame(f);
    @(posedge clk);
    start_cycle = cycle;
    pulse_start();
    finish_frame(f, start_cycle, min_splits, "");
  endtask

  // Reset in mid-traffic, then a frame started in the first cycle after reset
  task automatic run_reset(frame_t first, frame_t second, int after_bursts);
    longint start_cycle;
    int waited = 0;
    program_frame(first);
    @(posedge clk);
    pulse_start();
    while (bursts_taken < after_bursts && waited < 50000) begin
      @(posedge clk);
      waited++;
    end
    rst <= 1'b1;
    @(posedge clk);
    program_frame(second);
    repeat (2) @(posedge clk);
    rst <= 1'b0;
    frame_start <= 1'b1;
    frame_live <= 1'b1;
    start_cycle = cycle + 1;
    @(posedge clk);
    frame_start <= 1'b0;
    finish_frame(second, start_cycle, 0, $sformatf(
                 ", after reset %0d bursts into %0s", after_bursts, first.name));
  endtask

  // Run a picture unthrottled with the proxy bit clear and then set. The proxy must not slow
  // the streams while its buffers have room.
  task automatic run_stall_free(frame_t f);
    longint clear_cycles;
    string  name = f.name;
    f.read_percent = 100;
    f.row_percent = 100;
    f.alpha_percent = 100;
    f.write_percent = 100;
    f.offer_percent = 100;
    f.latency = 20;
    f.proxy = 1'b0;
    f.name = {name, " without proxy"};
    run_frame(f);
    clear_cycles = stream_cycles;
    f.proxy = 1'b1;
    f.name = {name, " with proxy"};
    run_frame(f);
    report(name, stream_cycles <= clear_cycles + 16, $sformatf(
           "streams took %0d cycles with the proxy, %0d without", stream_cycles, clear_cycles));
  endtask

  // Flush once some proxy bursts and rows are taken, then check that the unit drains and goes
  // idle. A flush drops the burst in progress, and no burst may start after it.
  task automatic run_flush(frame_t f, int after_bursts, int after_rows = 0);
    bit blocked = f.write_percent == 0;
    bit offered;
    bit timed_out;
    bit ok;
    bit gate_ok;
    longint gate_after;
    int waited = 0;
    int canaries;
    int rows_before;
    logic [39:0] canary_addr;
    program_frame(f);
    @(posedge clk);
    pulse_start();

    // Stop early once the rows stall, as they do behind blocked writes
    while ((bursts_taken < after_bursts || rows_out < after_rows) && waited < 50000 &&
           !(blocked && rows_out > 0 && cycle - last_stream_cycle > 2000)) begin
      @(posedge clk);
      waited++;
    end
    rows_before = rows_out;
    offered = wr_valid;
    pulse_flush();
    write_percent = 70;
    write_hold = 0;
    @(posedge clk);
    wait_done(30000, timed_out);
    settle_gate(gate_ok, gate_after);
    canaries = u_wr_mem.canaries_hit(canary_addr);
    ok = waited < 50000 && !timed_out && stream_errors == 0 && stall_errors == 0 &&
        idle_errors == 0 && write_errors == 0 && read_errors == 0 && canaries == 0 &&
        bursts_after_flush == 0 && !proxy_active && gate_ok && (!blocked || (offered &&
        bursts_taken == 0));
    report(f.name, ok, $sformatf(
           "%0s, flush after %0d bursts and %0d rows, burst offered %0b, %0d bursts in all, %0d started after the flush, timeout %0d",
           describe(
               f
           ),
           after_bursts,
           rows_before,
           offered,
           bursts_taken,
           bursts_after_flush,
           timed_out
           ));
    if (canaries != 0) $display("  %0d canary bytes changed, first at %h", canaries, canary_addr);
    if (!ok) begin
      $display("  waited %0d, errors %0d %0d %0d %0d %0d, after %0d, active %b, gate %b", waited,
               stream_errors, stall_errors, idle_errors, write_errors, read_errors,
               bursts_after_flush, proxy_active, gate_ok);
    end
  endtask

  frame_t f;
  bit     short_run;

  initial begin
    rst = 1'b1;
    flush = 1'b0;
    frame_start = 1'b0;
    frame_live = 1'b0;
    clear_counts = 1'b0;
    passed = 0;
    failed = 0;
    void'($urandom(SEED));
    short_run = $test$plusargs("short");
    $display("tb_rsl_proxy: AXI_DATA_W %0d, MAX_SLICE_MB %0d, NUM_LANES %0d, seed %0d", AXI_DATA_W,
             MAX_SLICE_MB, NUM_LANES, SEED);
    f = frame("reset", 32, 32, 0, 0);
    program_frame(f);
    repeat (8) @(posedge clk);
    rst <= 1'b0;
    repeat (4) @(posedge clk);

    // Smallest and odd sizes
    run_frame(frame("smallest 4:2:2", 32, 32, 0, 0));
    if (!short_run) begin
      f = with_alpha(frame("odd 4:2:2 alpha", 33, 33, 0, 1));
      f.slice_log2 = MAX_SLICE_MB >= 2 ? 1 : 0;
      run_frame(f);
      run_frame(frame("odd 4:4:4", 35, 33, 1, 0));
    end
    run_frame(with_alpha(frame("odd 4:4:4 alpha", 35, 33, 1, 1)));

    // Fields in both orders
    if (!short_run) run_frame(fields(frame("fields 4:2:2", 32, 34, 0, 0), 0));
    run_frame(fields(with_alpha(frame("fields 4:4:4 alpha", 33, 34, 1, 1)), 1));
    if (!short_run) begin
      run_frame(fields(frame("odd fields 4:2:2", 35, 33, 0, 1), 1));
      run_frame(fields(with_alpha(frame("odd fields 4:4:4 alpha", 33, 35, 1, 0)), 0));
    end

    // Progressive heights of every remainder mod 4
    if (!short_run) begin
      run_frame(frame("progressive 34 lines", 40, 34, 0, 1));
      run_frame(with_alpha(frame("progressive 35 lines", 34, 35, 1, 0)));
    end

    // More than one tile
    f = with_alpha(frame("two tiles 4:2:2 alpha", 600, 40, 0, 1));
    f.slice_log2 = MAX_SLICE_MB >= 8 ? 3 : 0;
    run_frame(f);
    if (!short_run) begin
      f = fields(frame("two tiles 4:4:4 fields", 600, 40, 1, 0), 1);
      f.slice_log2 = MAX_SLICE_MB >= 4 ? 2 : 0;
      run_frame(f);
    end

    // Proxy lines across 4 KB: 1,000 bytes of luma at a stride of 1,056 from 3 KB into a page
    f = with_alpha(frame("4 KB splits 4:2:2 alpha", 1000, 36, 0, 0));
    f.proxy_addr = 40'h45_6780_0C00;
    f.proxy_stride = 1056;
    run_frame(f, 4);
    if (!short_run) begin
      f = fields(frame("4 KB splits 4:4:4 fields", 700, 34, 1, 1), 0);
      f.proxy_addr = 40'h45_6780_0E40;
      f.proxy_stride = 736;
      run_frame(f, 4);
    end

    // Backpressure on every side
    f = with_alpha(frame("slow writes 4:2:2 alpha", 300, 36, 0, 0));
    f.write_percent = 15;
    f.write_hold = 60;
    run_frame(f);
    if (!short_run) begin
      f = frame("slow consumers 4:4:4", 300, 36, 1, 1);
      f.row_percent = 25;
      f.alpha_percent = 25;
      run_frame(f);
      f = with_alpha(frame("unthrottled 4:2:2 alpha", 300, 36, 0, 1));
      f.row_percent = 100;
      f.alpha_percent = 100;
      f.write_percent = 100;
      f.offer_percent = 100;
      f.latency = 20;
      run_frame(f);
    end

    // Proxy bit clear: streams pass through and nothing is written
    f = with_alpha(frame("no proxy 4:2:2 alpha", 64, 40, 0, 1));
    f.proxy = 1'b0;
    run_frame(f);
    if (!short_run) begin
      f = fields(frame("no proxy fields 4:4:4", 40, 34, 1, 0), 1);
      f.proxy = 1'b0;
      f.row_percent = 40;
      run_frame(f);
    end
    run_frame(with_alpha(frame("proxy after no proxy", 48, 32, 0, 0)));

    // Flush in mid-frame, then a clean frame
    run_flush(with_alpha(frame("flush 4:4:4 alpha", 600, 48, 1, 1)), 40);
    run_frame(fields(frame("frame after flush", 33, 33, 0, 0), 1));
    f = frame("flush with writes held", 300, 40, 0, 0);
    f.write_percent = 10;
    f.write_hold = 40;
    run_flush(f, 10);
    run_frame(with_alpha(frame("frame after second flush", 64, 32, 1, 1)));
    if (!short_run) begin
      f = fields(with_alpha(frame("flush with writes blocked", 300, 40, 1, 0)), 0);
      f.write_percent = 0;
      run_flush(f, 0, 900);
      run_frame(frame("frame after blocked flush", 35, 33, 1, 1));
      f = fields(with_alpha(frame("flush in second field", 300, 40, 0, 1)), 1);
      run_flush(f, 0, row_beats_expected(f) * 3 / 4);
    end

    // Flush at spread points of one picture, each followed by a clean frame
    if (!short_run) begin
      for (int point = 0; point < 4; point++) begin
        f = with_alpha(frame($sformatf("flush sweep %0d", point), 300, 40, point % 2 == 1, 1));
        f.write_percent = 30 + 20 * point;
        run_flush(f, 5 + 13 * point);
        run_frame(frame($sformatf("frame after flush sweep %0d", point), 33, 32, 0, 0));
      end
    end

    // Flush once the fetch has handed over every row
    f = frame("flush while draining", 300, 36, 1, 0);
    f.write_percent = 5;
    run_flush(f, 0, lane_beats_expected(f));
    run_frame(frame("frame after drain flush", 32, 32, 0, 1));

    // Reset in mid-traffic
    f = with_alpha(frame("reset mid-frame", 600, 40, 0, 1));
    run_reset(f, fields(with_alpha(frame("frame after reset", 33, 34, 0, 0)), 1), 30);

    // The proxy holds no stream while its buffers have room
    run_stall_free(with_alpha(frame("stall free 4:2:2", 600, 40, 0, 1)));
    if (!short_run) run_stall_free(frame("stall free 4:4:4", 600, 40, 1, 0));

    if (NUM_LANES == 3) begin
      $display("tb_rsl_proxy: 4:4:4 triple beats taken in %0d of %0d cycles offered to a ready DCT (%0.2f a cycle)",
               triple_taken, triple_offered, real'(triple_taken) / real'(triple_offered));
    end
    $display("tb_rsl_proxy: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rsl_proxy failed");
    $finish;
  end

endmodule
