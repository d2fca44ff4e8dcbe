// Rossland-VENC pack write master
module rsl_pack_wr #(
    parameter AXI_DATA_W   = 256,
    parameter BURST_LEN    = 16,
    parameter HALF_DEPTH   = 16,
    parameter PROXY_BURSTS = 4
) (
    input wire clk,
    input wire rst,
    input wire flush,

    // Frame
    input wire        frame_start,
    input wire [39:0] cfg_data_addr,

    // Slice data beats, consecutive from cfg_data_addr
    input  wire         s_beat_valid,
    output wire         s_beat_ready,
    input  wire [255:0] s_beat_data,
    input  wire         s_beat_partial,
    input  wire [ 31:0] s_beat_strb,
    input  wire         data_final,

    // Single-beat writes
    input  wire         s_single_valid,
    output wire         s_single_ready,
    input  wire [ 39:0] s_single_addr,
    input  wire [255:0] s_single_data,
    input  wire [ 31:0] s_single_strb,

    // Proxy picture bursts
    input  wire         s_proxy_valid,
    output wire         s_proxy_ready,
    input  wire [ 39:0] s_proxy_addr,
    input  wire [  4:0] s_proxy_beats,
    input  wire [255:0] s_proxy_data,
    input  wire [ 31:0] s_proxy_strb,
    input  wire         s_proxy_last,

    output wire quiet,
    output wire write_error,

    // AXI4 write master
    output wire                    m_axi_awvalid,
    input  wire                    m_axi_awready,
    output wire [            39:0] m_axi_awaddr,
    output wire [             7:0] m_axi_awlen,
    output wire [             2:0] m_axi_awsize,
    output wire [             1:0] m_axi_awburst,
    output wire [             3:0] m_axi_awid,
    output wire [             3:0] m_axi_awcache,
    output wire [             2:0] m_axi_awprot,
    output wire                    m_axi_wvalid,
    input  wire                    m_axi_wready,
    output wire [  AXI_DATA_W-1:0] m_axi_wdata,
    output wire [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                    m_axi_wlast,
    input  wire                    m_axi_bvalid,
    output wire                    m_axi_bready,
    input  wire [             1:0] m_axi_bresp,
    input  wire [             3:0] m_axi_bid
);

  localparam BEAT_W = 256;
  localparam STRB_W = 32;
  localparam RATIO = BEAT_W / AXI_DATA_W;
  localparam AXI_STRB_W = AXI_DATA_W / 8;
  localparam MAX_BEATS = BURST_LEN / RATIO;
  localparam COUNT_W = 6;
  localparam LEN_W = 5;
  localparam ORDER_W = 2 + STRB_W + LEN_W;
  localparam SINGLE_W = 40 + BEAT_W + STRB_W;
  localparam PROXY_BURST_W = 40 + LEN_W + STRB_W;
  localparam integer SPLIT_OFFSET = MAX_BEATS * 32;
  localparam [11:0] SPLIT_BYTES = SPLIT_OFFSET[11:0];
  localparam WSINGLE_W = BEAT_W + STRB_W;
  localparam OUTSTANDING_W = 10;
  localparam [2:0] AXI_SIZE = (AXI_DATA_W == 256) ? 3'd5 : 3'd4;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] CACHE_MODIFIABLE = 4'b0011;

  // Flush state: everything not yet announced on AW is dropped
  reg                      flush_reg;
  wire                     store_rst;

  // Data beat store, two banks of sixteen so no array exceeds 4,096 bits
  reg                      push_bank_reg;
  reg                      pop_bank_reg;
  wire [              1:0] bank_s_ready;
  wire [              1:0] bank_m_valid;
  wire [       BEAT_W-1:0] bank_m_data         [0:1];
  wire [              4:0] bank_level          [0:1];
  wire                     beat_push;
  wire                     beat_pop;
  reg  [      COUNT_W-1:0] push_count_reg;
  reg  [      COUNT_W-1:0] pop_count_reg;
  reg                      partial_valid_reg;
  reg  [      COUNT_W-1:0] partial_index_reg;
  reg  [       STRB_W-1:0] partial_strb_reg;
  reg                      final_reg;
  reg  [      COUNT_W-1:0] avail_reg;
  reg  [      COUNT_W-1:0] avail_next;
  reg  [             39:0] data_addr_reg;

  // Single writes waiting for AW, and their data waiting for W
  wire                     single_m_valid;
  wire [     SINGLE_W-1:0] single_m_data;
  wire                     single_pop;
  wire [              1:0] single_level;
  wire                     wsingle_s_ready;
  wire                     wsingle_m_valid;
  wire [    WSINGLE_W-1:0] wsingle_m_data;
  wire [              2:0] wsingle_level;
  wire                     wsingle_pop;

  // Proxy beat store, two banks of sixteen, and the bursts whose last beat is held
  reg                      proxy_push_bank_reg;
  reg                      proxy_pop_bank_reg;
  wire [              1:0] proxy_bank_s_ready;
  wire [              1:0] proxy_bank_m_valid;
  wire [       BEAT_W-1:0] proxy_bank_m_data   [0:1];
  wire [              4:0] proxy_bank_level    [0:1];
  wire                     proxy_push;
  wire                     proxy_pop;
  wire                     proxy_burst_s_ready;
  wire                     proxy_burst_valid;
  wire [PROXY_BURST_W-1:0] proxy_burst_data;
  wire [              2:0] proxy_burst_level;
  wire                     proxy_burst_pop;
  wire [             39:0] proxy_burst_addr;
  wire [        LEN_W-1:0] proxy_burst_beats;
  wire [       STRB_W-1:0] proxy_burst_strb;
  reg                      proxy_second_reg;
  wire                     proxy_split;
  wire                     proxy_final_part;
  wire [             39:0] proxy_aw_addr;
  wire [        LEN_W-1:0] proxy_aw_beats;
  wire [       STRB_W-1:0] proxy_aw_strb;

  // Arbitration between the bitstream and the proxy
  reg                      proxy_turn_reg;
  wire                     single_eligible;
  wire                     burst_eligible;
  wire                     stream_eligible;
  wire                     proxy_pick;
  wire                     load_proxy;

  // AW stage
  reg                      aw_valid_reg;
  reg  [             39:0] aw_addr_reg;
  reg  [        LEN_W-1:0] aw_beats_reg;
  reg                      aw_single_reg;
  reg                      aw_proxy_reg;
  reg  [    WSINGLE_W-1:0] aw_payload_reg;
  wire                     aw_accept;
  wire                     aw_free;
  wire [              7:0] to_boundary;
  wire [        LEN_W-1:0] boundary_beats;
  wire [        LEN_W-1:0] burst_limit;
  wire                     burst_full_ready;
  wire                     burst_tail_ready;
  wire                     order_room;
  wire                     load_single;
  wire                     load_burst;
  wire [        LEN_W-1:0] burst_beats;

  // Order of accepted bursts for W
  wire                     order_s_ready;
  wire                     order_m_valid;
  wire [      ORDER_W-1:0] order_m_data;
  wire [              3:0] order_level;
  wire                     order_pop;
  wire                     order_single;
  wire                     order_proxy;
  wire [       STRB_W-1:0] order_strb;
  wire [        LEN_W-1:0] order_beats;

  // W stage
  reg                      w_valid_reg;
  reg  [   AXI_DATA_W-1:0] w_data_reg;
  reg  [   AXI_STRB_W-1:0] w_strb_reg;
  reg                      w_last_reg;
  reg  [        LEN_W-1:0] w_beat_reg;
  reg                      w_half_reg;
  wire                     w_load;
  wire                     w_beat_end;
  wire                     w_final_beat;
  wire                     w_burst_end;
  wire [       BEAT_W-1:0] w_beat_data;
  wire [       STRB_W-1:0] w_beat_strb;
  wire                     w_is_partial;

  // B accounting
  reg  [OUTSTANDING_W-1:0] outstanding_reg;
  reg                      write_error_reg;

  assign store_rst = rst || flush;

  // Track flush for the W stage
  always @(posedge clk) begin
    if (rst) begin
      flush_reg <= 1'b0;
    end else begin
      flush_reg <= flush;
    end
  end

  // Push and pop the two beat banks alternately
  assign s_beat_ready = bank_s_ready[push_bank_reg] && !flush;
  assign beat_push    = s_beat_valid && s_beat_ready;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      rsl_fifo #(
          .WIDTH(BEAT_W),
          .DEPTH(HALF_DEPTH)
      ) u_beats (
          .clk    (clk),
          .rst    (store_rst),
          .s_valid(beat_push && (push_bank_reg == bank)),
          .s_ready(bank_s_ready[bank]),
          .s_data (s_beat_data),
          .m_valid(bank_m_valid[bank]),
          .m_ready(beat_pop && (pop_bank_reg == bank)),
          .m_data (bank_m_data[bank]),
          .level  (bank_level[bank])
      );
    end
  endgenerate

  // Take proxy beats into the two banks alternately, and each burst once its last beat is in
  assign s_proxy_ready = proxy_bank_s_ready[proxy_push_bank_reg] && proxy_burst_s_ready && !flush;
  assign proxy_push = s_proxy_valid && s_proxy_ready;

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_proxy_bank
      rsl_fifo #(
          .WIDTH(BEAT_W),
          .DEPTH(HALF_DEPTH)
      ) u_proxy_beats (
          .clk    (clk),
          .rst    (store_rst),
          .s_valid(proxy_push && (proxy_push_bank_reg == bank)),
          .s_ready(proxy_bank_s_ready[bank]),
          .s_data (s_proxy_data),
          .m_valid(proxy_bank_m_valid[bank]),
          .m_ready(proxy_pop && (proxy_pop_bank_reg == bank)),
          .m_data (proxy_bank_m_data[bank]),
          .level  (proxy_bank_level[bank])
      );
    end
  endgenerate

  rsl_fifo #(
      .WIDTH(PROXY_BURST_W),
      .DEPTH(PROXY_BURSTS)
  ) u_proxy_burst (
      .clk    (clk),
      .rst    (store_rst),
      .s_valid(proxy_push && s_proxy_last),
      .s_ready(proxy_burst_s_ready),
      .s_data ({s_proxy_addr, s_proxy_beats, s_proxy_strb}),
      .m_valid(proxy_burst_valid),
      .m_ready(proxy_burst_pop),
      .m_data (proxy_burst_data),
      .level  (proxy_burst_level)
  );

  always @(posedge clk) begin
    if (store_rst) begin
      proxy_push_bank_reg <= 1'b0;
      proxy_pop_bank_reg  <= 1'b0;
    end else begin
      if (proxy_push) begin
        proxy_push_bank_reg <= ~proxy_push_bank_reg;
      end
      if (proxy_pop) begin
        proxy_pop_bank_reg <= ~proxy_pop_bank_reg;
      end
    end
  end

  // Cut a proxy burst longer than an AXI burst in two
  // The second part starts inside the burst's own 4 KB page, so only the page offset is added.
  assign proxy_burst_addr = proxy_burst_data[PROXY_BURST_W-1-:40];
  assign proxy_burst_beats = proxy_burst_data[STRB_W+:LEN_W];
  assign proxy_burst_strb = proxy_burst_data[STRB_W-1:0];
  assign proxy_split = proxy_burst_beats > MAX_BEATS[LEN_W-1:0];
  assign proxy_final_part = !proxy_split || proxy_second_reg;
  assign proxy_aw_addr = proxy_second_reg ?
      {proxy_burst_addr[39:12], proxy_burst_addr[11:0] + SPLIT_BYTES} : proxy_burst_addr;
  assign proxy_aw_beats = proxy_second_reg ? proxy_burst_beats - MAX_BEATS[LEN_W-1:0] :
      proxy_split ? MAX_BEATS[LEN_W-1:0] : proxy_burst_beats;
  assign proxy_aw_strb = proxy_final_part ? proxy_burst_strb : {STRB_W{1'b1}};
  assign proxy_burst_pop = load_proxy && proxy_final_part;

  always @(posedge clk) begin
    if (store_rst) begin
      proxy_second_reg <= 1'b0;
    end else if (load_proxy) begin
      proxy_second_reg <= !proxy_final_part;
    end
  end

  // Remember the partial last beat by its position in the stream
  always @(posedge clk) begin
    if (store_rst || frame_start) begin
      push_bank_reg     <= 1'b0;
      pop_bank_reg      <= 1'b0;
      push_count_reg    <= {COUNT_W{1'b0}};
      pop_count_reg     <= {COUNT_W{1'b0}};
      partial_valid_reg <= 1'b0;
      partial_index_reg <= {COUNT_W{1'b0}};
      partial_strb_reg  <= {STRB_W{1'b0}};
      final_reg         <= 1'b0;
    end else begin
      if (beat_push) begin
        push_bank_reg  <= ~push_bank_reg;
        push_count_reg <= push_count_reg + 1'b1;
        if (s_beat_partial) begin
          partial_valid_reg <= 1'b1;
          partial_index_reg <= push_count_reg;
          partial_strb_reg  <= s_beat_strb;
        end
      end
      if (beat_pop) begin
        pop_bank_reg  <= ~pop_bank_reg;
        pop_count_reg <= pop_count_reg + 1'b1;
      end
      if (data_final) begin
        final_reg <= 1'b1;
      end
    end
  end

  // Size the next data burst: 16 beats, cut at 4 KB, shorter only at the end
  assign to_boundary = 8'd128 - {1'b0, data_addr_reg[11:5]};
  assign boundary_beats   = (to_boundary > MAX_BEATS[7:0]) ? MAX_BEATS[LEN_W-1:0] : to_boundary[LEN_W-1:0];
  assign burst_limit = boundary_beats;
  assign burst_full_ready = avail_reg >= {1'b0, burst_limit};
  assign burst_tail_ready = final_reg && (avail_reg != {COUNT_W{1'b0}});
  assign burst_beats = burst_full_ready ? burst_limit : avail_reg[LEN_W-1:0];

  // Load the AW stage, single writes first; the held AW still needs its order entry
  assign order_room = (order_level + {3'd0, aw_valid_reg}) < 4'd8;
  assign aw_accept = aw_valid_reg && m_axi_awready;
  assign aw_free = !aw_valid_reg || aw_accept;
  assign single_eligible = single_m_valid &&
      (wsingle_level + (aw_valid_reg && aw_single_reg && !aw_accept ? 3'd1 : 3'd0) < 3'd3);
  assign burst_eligible = burst_full_ready || burst_tail_ready;
  assign stream_eligible = single_eligible || burst_eligible;

  // Alternate with the proxy when both wait, so no bitstream burst waits behind two proxy bursts
  assign proxy_pick = proxy_burst_valid && (proxy_turn_reg || !stream_eligible);
  assign load_proxy = aw_free && !flush && order_room && proxy_pick;
  assign load_single = aw_free && !flush && single_eligible && order_room && !proxy_pick;
  assign load_burst  = aw_free && !flush && !load_single && order_room && burst_eligible &&
      !proxy_pick;
  assign single_pop = load_single;

  always @(posedge clk) begin
    if (rst) begin
      proxy_turn_reg <= 1'b0;
    end else if (load_proxy) begin
      proxy_turn_reg <= 1'b0;
    end else if (load_single || load_burst) begin
      proxy_turn_reg <= 1'b1;
    end
  end

  always @(*) begin
    avail_next = avail_reg;
    if (beat_push) begin
      avail_next = avail_next + 1'b1;
    end
    if (load_burst) begin
      avail_next = avail_next - {1'b0, burst_beats};
    end
  end

  always @(posedge clk) begin
    if (store_rst || frame_start) begin
      avail_reg <= {COUNT_W{1'b0}};
    end else begin
      avail_reg <= avail_next;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      data_addr_reg <= 40'd0;
    end else if (frame_start) begin
      data_addr_reg <= cfg_data_addr;
    end else if (load_burst) begin
      data_addr_reg <= data_addr_reg + {30'd0, burst_beats, 5'd0};
    end
  end

  // Hold AW until it is accepted, also through a flush
  always @(posedge clk) begin
    if (rst) begin
      aw_valid_reg   <= 1'b0;
      aw_addr_reg    <= 40'd0;
      aw_beats_reg   <= {LEN_W{1'b0}};
      aw_single_reg  <= 1'b0;
      aw_proxy_reg   <= 1'b0;
      aw_payload_reg <= {WSINGLE_W{1'b0}};
    end else if (aw_free) begin
      aw_valid_reg <= load_single || load_burst || load_proxy;
      if (load_single) begin
        aw_addr_reg    <= single_m_data[SINGLE_W-1-:40];
        aw_beats_reg   <= 5'd1;
        aw_single_reg  <= 1'b1;
        aw_proxy_reg   <= 1'b0;
        aw_payload_reg <= single_m_data[WSINGLE_W-1:0];
      end else if (load_burst) begin
        aw_addr_reg   <= data_addr_reg;
        aw_beats_reg  <= burst_beats;
        aw_single_reg <= 1'b0;
        aw_proxy_reg  <= 1'b0;
      end else if (load_proxy) begin
        aw_addr_reg                <= proxy_aw_addr;
        aw_beats_reg               <= proxy_aw_beats;
        aw_single_reg              <= 1'b0;
        aw_proxy_reg               <= 1'b1;
        aw_payload_reg[STRB_W-1:0] <= proxy_aw_strb;
      end
    end
  end

  rsl_fifo #(
      .WIDTH(SINGLE_W),
      .DEPTH(2)
  ) u_single (
      .clk    (clk),
      .rst    (store_rst),
      .s_valid(s_single_valid && !flush),
      .s_ready(s_single_ready),
      .s_data ({s_single_addr, s_single_data, s_single_strb}),
      .m_valid(single_m_valid),
      .m_ready(single_pop),
      .m_data (single_m_data),
      .level  (single_level)
  );

  rsl_fifo #(
      .WIDTH(WSINGLE_W),
      .DEPTH(4)
  ) u_wsingle (
      .clk    (clk),
      .rst    (store_rst),
      .s_valid(aw_accept && aw_single_reg),
      .s_ready(wsingle_s_ready),
      .s_data (aw_payload_reg),
      .m_valid(wsingle_m_valid),
      .m_ready(wsingle_pop),
      .m_data (wsingle_m_data),
      .level  (wsingle_level)
  );

  rsl_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(8)
  ) u_order (
      .clk    (clk),
      .rst    (rst),
      .s_valid(aw_accept),
      .s_ready(order_s_ready),
      .s_data ({aw_proxy_reg, aw_single_reg, aw_payload_reg[STRB_W-1:0], aw_beats_reg}),
      .m_valid(order_m_valid),
      .m_ready(order_pop),
      .m_data (order_m_data),
      .level  (order_level)
  );

  assign order_proxy = order_m_data[ORDER_W-1];
  assign order_single = order_m_data[ORDER_W-2];
  assign order_strb = order_m_data[LEN_W+:STRB_W];
  assign order_beats = order_m_data[LEN_W-1:0];

  // Build W beats in AW order; beats of a flushed frame carry no strobes
  assign w_load = order_m_valid && (!w_valid_reg || m_axi_wready);
  assign w_beat_end = (RATIO == 1) || w_half_reg;
  assign w_final_beat = (w_beat_reg + 1'b1 == order_beats);
  assign w_burst_end = w_beat_end && w_final_beat;
  assign order_pop = w_load && w_burst_end;
  assign wsingle_pop = w_load && w_beat_end && order_single && !flush_reg && wsingle_m_valid;
  assign beat_pop     = w_load && w_beat_end && !order_single && !order_proxy && !flush_reg &&
      bank_m_valid[pop_bank_reg];
  assign proxy_pop = w_load && w_beat_end && order_proxy && !flush_reg &&
      proxy_bank_m_valid[proxy_pop_bank_reg];
  assign w_is_partial = partial_valid_reg && (pop_count_reg == partial_index_reg);
  assign w_beat_data  = order_proxy ? proxy_bank_m_data[proxy_pop_bank_reg] :
      order_single ? wsingle_m_data[WSINGLE_W-1-:BEAT_W] : bank_m_data[pop_bank_reg];
  assign w_beat_strb  = flush_reg ? {STRB_W{1'b0}} :
      order_single ? wsingle_m_data[STRB_W-1:0] :
      order_proxy ? (w_final_beat ? order_strb : {STRB_W{1'b1}}) :
      w_is_partial ? partial_strb_reg : {STRB_W{1'b1}};

  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg <= 1'b0;
      w_data_reg  <= {AXI_DATA_W{1'b0}};
      w_strb_reg  <= {AXI_STRB_W{1'b0}};
      w_last_reg  <= 1'b0;
      w_beat_reg  <= {LEN_W{1'b0}};
      w_half_reg  <= 1'b0;
    end else begin
      if (w_load) begin
        w_valid_reg <= 1'b1;
        w_data_reg  <= flush_reg ? {AXI_DATA_W{1'b0}} :
            w_beat_data[(RATIO == 1 ? 0 : w_half_reg * AXI_DATA_W)+:AXI_DATA_W];
        w_strb_reg <= w_beat_strb[(RATIO==1?0 : w_half_reg*AXI_STRB_W)+:AXI_STRB_W];
        w_last_reg <= w_burst_end;
        if (w_beat_end) begin
          w_beat_reg <= w_burst_end ? {LEN_W{1'b0}} : w_beat_reg + 1'b1;
        end
        if (RATIO != 1) begin
          w_half_reg <= ~w_half_reg;
        end
      end else if (m_axi_wready) begin
        w_valid_reg <= 1'b0;
      end
    end
  end

  // Count bursts until their B arrives
  always @(posedge clk) begin
    if (rst) begin
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
      write_error_reg <= 1'b0;
    end else begin
      outstanding_reg <= outstanding_reg + {{(OUTSTANDING_W - 1) {1'b0}}, aw_accept} -
          {{(OUTSTANDING_W - 1) {1'b0}}, m_axi_bvalid};
      write_error_reg <= m_axi_bvalid && m_axi_bresp[1];
    end
  end

  assign quiet = !aw_valid_reg && !order_m_valid && !w_valid_reg && !single_m_valid &&
      !bank_m_valid[0] && !bank_m_valid[1] && (avail_reg == {COUNT_W{1'b0}}) &&
      !proxy_bank_m_valid[0] && !proxy_bank_m_valid[1] && !proxy_burst_valid &&
      (outstanding_reg == {OUTSTANDING_W{1'b0}});
  assign write_error = write_error_reg;

  // AXI outputs, each VALID low while reset is high, also in its first cycle
  assign m_axi_awvalid = aw_valid_reg && !rst;
  assign m_axi_awaddr = aw_addr_reg;
  assign m_axi_awlen   = (RATIO == 1) ? {3'd0, aw_beats_reg} - 8'd1 : {2'd0, aw_beats_reg, 1'b0} - 8'd1;
  assign m_axi_awsize = AXI_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awid = 4'd0;
  assign m_axi_awcache = CACHE_MODIFIABLE;
  assign m_axi_awprot = 3'd0;
  assign m_axi_wvalid = w_valid_reg && !rst;
  assign m_axi_wdata = w_data_reg;
  assign m_axi_wstrb = w_strb_reg;
  assign m_axi_wlast = w_last_reg;
  assign m_axi_bready = 1'b1;

endmodule
