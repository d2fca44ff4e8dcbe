// AXI4 write master checker

module rsl_axi_wr_chk #(
    parameter int AXI_DATA_W = 256
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    s_axil_awvalid,
    input logic                    s_axil_awready,
    input logic [            11:0] s_axil_awaddr,
    input logic                    s_axil_wvalid,
    input logic                    s_axil_wready,
    input logic [            31:0] s_axil_wdata,
    input logic [             3:0] s_axil_wstrb,
    input logic                    s_axil_bvalid,
    input logic                    s_axil_bready,
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic [            39:0] m_axi_awaddr,
    input logic [             7:0] m_axi_awlen,
    input logic [             2:0] m_axi_awsize,
    input logic [             1:0] m_axi_awburst,
    input logic [             3:0] m_axi_awid,
    input logic [             3:0] m_axi_awcache,
    input logic [             2:0] m_axi_awprot,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready,
    input logic [  AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic                    m_axi_wlast
);

  `include "rsl_defs.vh"

  localparam int BYTES = AXI_DATA_W / 8;
  localparam int OFFSET_W = $clog2(BYTES);
  localparam logic [2:0] BEAT_SIZE = 3'(OFFSET_W);
  localparam int MAX_BEATS = 16;
  localparam int PAGE_BYTES = 4096;
  localparam int REGIONS = 64;
  localparam int STAGE_FIRST = 'h100;
  localparam int STAGE_WORDS = 36;

  typedef struct packed {
    logic [39:0] addr;
    logic [7:0]  len;
  } burst_t;

  typedef struct packed {
    logic [BYTES-1:0] strobe;
    logic             last;
  } beat_t;

  // Starts clear so that random initial state before the first edge is not checked
  bit   rst_seen = 1'b0;

  logic aw_done;
  logic w_done;
  assign aw_done = m_axi_awvalid && m_axi_awready;
  assign w_done  = m_axi_wvalid && m_axi_wready;

  // Quiet during reset, from the first reset edge on
  a_aw_reset :
  assert property (@(posedge clk) rst && rst_seen |-> !m_axi_awvalid && !m_axi_wvalid);

  // Address and data held until accepted
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awid, m_axi_awcache,
       m_axi_awprot}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // Burst shape
  a_aw_len :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> int'(m_axi_awlen) < MAX_BEATS);
  a_aw_size :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> m_axi_awsize == BEAT_SIZE);
  a_aw_burst :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> m_axi_awburst == 2'b01);
  a_aw_id :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> m_axi_awid == 4'd0);
  a_aw_cache :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> m_axi_awcache == 4'b0011);
  a_aw_prot :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> m_axi_awprot == 3'b000);
  a_aw_align :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |->
      m_axi_awaddr[OFFSET_W-1:0] == '0);
  a_aw_page :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |->
      int'(m_axi_awaddr[11:0]) + (int'(m_axi_awlen) + 1) * BYTES <= PAGE_BYTES);

  // Writable regions, snooped from descriptors as software submits them
  logic [31:0] stage       [STAGE_WORDS];
  logic [39:0] region_low  [REGIONS];
  logic [40:0] region_high [REGIONS];
  logic        region_used [REGIONS];
  int          region_next;
  logic [11:0] lite_addr   [$];
  logic [35:0] lite_data   [$];
  logic [35:0] lite_beat;
  logic        lite_b_open;

  function automatic longint index_bytes(logic [31:0] size, logic [31:0] format);
    longint width = longint'(size[15:0]);
    longint height = longint'(size[31:16]);
    longint slice_mbs = longint'(format[19:16]);
    longint mb_cols = (width + 15) / 16;
    if (slice_mbs == 0) return 0;
    if (format[25])
      return 4 * ((mb_cols + slice_mbs - 1) / slice_mbs) *
          (((height + 1) / 2 + 15) / 16 + (height / 2 + 15) / 16);
    return 4 * ((mb_cols + slice_mbs - 1) / slice_mbs) * ((height + 15) / 16);
  endfunction

  function automatic bit writable(logic [39:0] addr);
    for (int i = 0; i < REGIONS; i++) begin
      if (region_used[i] && addr >= region_low[i] && {1'b0, addr} < region_high[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [31:0] staged(logic [11:0] addr);
    return stage[(int'(addr)-STAGE_FIRST)/4];
  endfunction

  // An address register pair, bits 31:0 then bits 39:32 in bits 7:0
  function automatic logic [39:0] staged_addr(logic [11:0] addr);
    logic [31:0] high = staged(addr + 12'd4);
    return {high[7:0], staged(addr)};
  endfunction

  function automatic void add_region(logic [39:0] low, longint bytes);
    region_low[region_next] = low;
    region_high[region_next] = {1'b0, low} + 41'(bytes);
    region_used[region_next] = 1'b1;
    region_next = (region_next + 1) % REGIONS;
  endfunction

  // Apply one register write under its strobes, as the register file does
  task automatic stage_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] size = staged(REG_SIZE);
    logic [31:0] format = staged(REG_FORMAT);
    int word = (int'(addr) - STAGE_FIRST) / 4;
    if (strobe == 4'h0) return;
    if (addr == REG_SUBMIT) begin
      if (format[27]) begin
        longint w = longint'(size[15:0]);
        longint h = longint'(size[31:16]);
        longint hp = format[25] ? ((h + 1) / 2 + 1) / 2 + (h / 2 + 1) / 2 : (h + 1) / 2;
        longint wp = (w + 1) / 2;
        longint luma_stride = longint'(staged(REG_PROXY_Y_STRIDE) & 32'h00FFFFFF);
        longint chroma_stride = longint'(staged(REG_PROXY_C_STRIDE) & 32'h00FFFFFF);
        logic [31:0] proxy_size = {16'(hp), 16'(wp)};
        add_region(staged_addr(REG_PROXY_Y_ADDR_LO), hp * luma_stride);
        add_region(staged_addr(REG_PROXY_CB_ADDR_LO), hp * chroma_stride);
        add_region(staged_addr(REG_PROXY_CR_ADDR_LO), hp * chroma_stride);
        add_region(staged_addr(REG_PROXY_ALPHA_ADDR_LO), hp * luma_stride);
        add_region(staged_addr(REG_PROXY_OUT_ADDR_LO), longint'(staged(REG_PROXY_OUT_SIZE)));
        add_region(staged_addr(REG_PROXY_INDEX_ADDR_LO), index_bytes(proxy_size, format));
      end
      add_region(staged_addr(REG_OUT_ADDR_LO), longint'(staged(REG_OUT_SIZE)));
      add_region(staged_addr(REG_INDEX_ADDR_LO), index_bytes(size, format));
    end else if (addr >= 12'(STAGE_FIRST) && word < STAGE_WORDS) begin
      for (int b = 0; b < 4; b++) begin
        if (strobe[b]) stage[word][8*b+:8] = data[8*b+:8];
      end
    end
  endtask

  // Pair write beats with their bursts
  burst_t             bursts[$];
  beat_t              beats [$];
  int unsigned        beat;
  beat_t              next;
  logic        [39:0] base;

  always @(posedge clk) begin
    rst_seen <= rst;
    if (rst) begin
      bursts.delete();
      beats.delete();
      beat = 0;
      region_next = 0;
      lite_addr.delete();
      lite_data.delete();
      lite_b_open = 1'b0;
      for (int i = 0; i < STAGE_WORDS; i++) stage[i] = '0;
      for (int i = 0; i < REGIONS; i++) region_used[i] = 1'b0;
    end else begin
      // Apply a register write once both halves are held and the previous response has been
      // taken, as the slave does with a write that it holds behind a waiting response
      if (s_axil_bvalid && s_axil_bready) lite_b_open = 1'b0;
      if (s_axil_awvalid && s_axil_awready) lite_addr.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) lite_data.push_back({s_axil_wstrb, s_axil_wdata});
      if (lite_addr.size() != 0 && lite_data.size() != 0 && !lite_b_open) begin
        lite_beat = lite_data.pop_front();
        stage_write({lite_addr[0][11:2], 2'b00}, lite_beat[31:0], lite_beat[35:32]);
        void'(lite_addr.pop_front());
        lite_b_open = 1'b1;
      end

      if (aw_done) bursts.push_back({m_axi_awaddr, m_axi_awlen});
      if (w_done) beats.push_back({m_axi_wstrb, m_axi_wlast});
      while (bursts.size() != 0 && beats.size() != 0) begin
        next = beats.pop_front();
        base = {bursts[0].addr[39:OFFSET_W], OFFSET_W'(0)} + 40'(beat * BYTES);
        a_w_last :
        assert (next.last == (beat == int'(bursts[0].len)))
        else
          $error(
              "WLAST %0d on beat %0d of a %0d-beat burst at 0x%010h",
              next.last,
              beat,
              int'(bursts[0].len) + 1,
              bursts[0].addr
          );
        for (int i = 0; i < BYTES; i++) begin
          if (next.strobe[i]) begin
            a_w_inside :
            assert (writable(base + 40'(i)))
            else
              $error(
                  "write to 0x%010h outside every submitted output buffer and index table",
                  base + 40'(i)
              );
          end
        end
        if (beat == int'(bursts[0].len)) begin
          void'(bursts.pop_front());
          beat = 0;
        end else begin
          beat = beat + 1;
        end
      end

      // Beats never run far ahead of their addresses
      a_w_pending :
      assert (beats.size() <= 1024)
      else $error("%0d write beats without a write address", beats.size());
    end
  end

endmodule

bind rsl_venc rsl_axi_wr_chk #(
    .AXI_DATA_W(AXI_DATA_W)
) u_rsl_axi_wr_chk (
    .clk           (clk),
    .rst           (rst),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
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
    .m_axi_wlast   (m_axi_wlast)
);
