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
  logic [39:0] stage_out_addr;
  logic [31:0] stage_out_size;
  logic [39:0] stage_index_addr;
  logic [31:0] stage_size;
  logic [31:0] stage_format;
  logic [39:0] stage_proxy[16];
  logic [39:0] region_low       [REGIONS];
  logic [40:0] region_high      [REGIONS];
  logic        region_used      [REGIONS];
  int          region_next;
  logic        lite_aw_held;
  logic [11:0] lite_addr;
  logic        lite_w_held;
  logic [31:0] lite_data;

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

  task automatic stage_write(logic [11:0] addr, logic [31:0] data);
    case (addr)
      REG_OUT_ADDR_LO: stage_out_addr[31:0] = data;
      REG_OUT_ADDR_HI: stage_out_addr[39:32] = data[7:0];
      REG_OUT_SIZE: stage_out_size = data;
      REG_INDEX_ADDR_LO: stage_index_addr[31:0] = data;
      REG_INDEX_ADDR_HI: stage_index_addr[39:32] = data[7:0];
      REG_SIZE: stage_size = data;
      REG_FORMAT: stage_format = data;
      REG_PROXY_Y_ADDR_LO: stage_proxy[0][31:0] = data;
      REG_PROXY_Y_ADDR_HI: stage_proxy[0][39:32] = data[7:0];
      REG_PROXY_CB_ADDR_LO: stage_proxy[1][31:0] = data;
      REG_PROXY_CB_ADDR_HI: stage_proxy[1][39:32] = data[7:0];
      REG_PROXY_CR_ADDR_LO: stage_proxy[2][31:0] = data;
      REG_PROXY_CR_ADDR_HI: stage_proxy[2][39:32] = data[7:0];
      REG_PROXY_ALPHA_ADDR_LO: stage_proxy[3][31:0] = data;
      REG_PROXY_ALPHA_ADDR_HI: stage_proxy[3][39:32] = data[7:0];
      REG_PROXY_Y_STRIDE: stage_proxy[4] = 40'(data[23:0]);
      REG_PROXY_C_STRIDE: stage_proxy[5] = 40'(data[23:0]);
      REG_PROXY_OUT_ADDR_LO: stage_proxy[6][31:0] = data;
      REG_PROXY_OUT_ADDR_HI: stage_proxy[6][39:32] = data[7:0];
      REG_PROXY_OUT_SIZE: stage_proxy[7] = 40'(data);
      REG_PROXY_INDEX_ADDR_LO: stage_proxy[8][31:0] = data;
      REG_PROXY_INDEX_ADDR_HI: stage_proxy[8][39:32] = data[7:0];
      REG_SUBMIT: begin
        if (stage_format[27]) begin
          longint w = longint'(stage_size[15:0]);
          longint h = longint'(stage_size[31:16]);
          longint hp = stage_format[25] ? ((h + 1) / 2 + 1) / 2 + (h / 2 + 1) / 2 : (h + 1) / 2;
          longint wp = (w + 1) / 2;
          logic [31:0] psize = {16'(hp), 16'(wp)};
          for (int p = 0; p < 4; p++) begin
            region_low[region_next] = stage_proxy[p];
            region_high[region_next] = {1'b0, stage_proxy[p]} +
                41'(hp * longint'((p == 1 || p == 2) ? stage_proxy[5] : stage_proxy[4]));
            region_used[region_next] = 1'b1;
            region_next = (region_next + 1) % REGIONS;
          end
          region_low[region_next] = stage_proxy[6];
          region_high[region_next] = {1'b0, stage_proxy[6]} + 41'(stage_proxy[7]);
          region_used[region_next] = 1'b1;
          region_next = (region_next + 1) % REGIONS;
          region_low[region_next] = stage_proxy[8];
          region_high[region_next] = {1'b0, stage_proxy[8]} + 41'(index_bytes(psize, stage_format));
          region_used[region_next] = 1'b1;
          region_next = (region_next + 1) % REGIONS;
        end
        region_low[region_next] = stage_out_addr;
        region_high[region_next] = {1'b0, stage_out_addr} + 41'(stage_out_size);
        region_used[region_next] = 1'b1;
        region_low[(region_next+1)%REGIONS] = stage_index_addr;
        region_high[(region_next+1)%REGIONS] = {1'b0, stage_index_addr} +
            41'(index_bytes(stage_size, stage_format));
        region_used[(region_next+1)%REGIONS] = 1'b1;
        region_next = (region_next + 2) % REGIONS;
      end
      default: ;
    endcase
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
      lite_aw_held = 1'b0;
      lite_w_held = 1'b0;
      stage_out_addr = '0;
      stage_out_size = '0;
      stage_index_addr = '0;
      stage_size = '0;
      stage_format = '0;
      for (int i = 0; i < REGIONS; i++) region_used[i] = 1'b0;
    end else begin
      // AXI4-Lite writes complete when both halves have arrived
      if (s_axil_awvalid && s_axil_awready) begin
        lite_aw_held = 1'b1;
        lite_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        lite_w_held = 1'b1;
        lite_data   = s_axil_wdata;
      end
      if (lite_aw_held && lite_w_held) begin
        stage_write({lite_addr[11:2], 2'b00}, lite_data);
        lite_aw_held = 1'b0;
        lite_w_held  = 1'b0;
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
