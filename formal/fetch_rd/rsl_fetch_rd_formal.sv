// Fetch burst tracking formal wrapper

module rsl_fetch_rd_formal #(
    parameter int RD_DATA_W   = 8,
    parameter int OUTSTANDING = 4
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  issue_en,
    input logic [           3:0] s_req_valid,
    input logic [      4*40-1:0] s_req_addr,
    input logic [       4*4-1:0] s_req_len,
    input logic [       4*2-1:0] s_req_slot,
    input logic [       4*4-1:0] s_req_line,
    input logic [       4*4-1:0] s_req_beat,
    input logic [           3:0] s_req_tile_last,
    input logic [       4*9-1:0] s_req_row,
    input logic [      4*10-1:0] s_req_mb,
    input logic                  m_axi_arready,
    input logic                  m_axi_rvalid,
    input logic [ RD_DATA_W-1:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
    input logic                  pick
);

  localparam int SLOT_W = $clog2(OUTSTANDING);
  localparam int COUNT_W = 10;
  localparam int ENTRY_W = 17;

  logic [           3:0] s_req_ready;
  logic                  m_axi_arvalid;
  logic [          39:0] m_axi_araddr;
  logic [           7:0] m_axi_arlen;
  logic                  m_axi_rready;
  logic [           3:0] wr_en;
  logic [           1:0] wr_slot;
  logic [           7:0] wr_addr;
  logic [ RD_DATA_W-1:0] wr_data;
  logic [           3:0] filled;
  logic                  error_beat;
  logic                  busy;

  logic                  started_reg = 1'b0;
  logic                  load;
  logic [           1:0] load_comp;
  logic [   ENTRY_W-1:0] load_entry;
  logic                  ar_take;
  logic                  r_take;
  logic                  beat_write;
  logic [   COUNT_W-1:0] owed_reg;
  logic [   COUNT_W-1:0] slave_owed_reg;
  logic [ RD_DATA_W-1:0] r_data_reg;
  logic                  tracking_reg;
  logic [   ENTRY_W-1:0] tracked_reg;
  logic [   COUNT_W-1:0] ahead_reg;
  logic [           3:0] index_reg;
  logic [           4:0] position_reg;
  logic                  tracked_beat;
  logic [           1:0] tracked_comp;
  logic [           1:0] tracked_slot;
  logic [           3:0] tracked_line;
  logic [           3:0] tracked_first;
  logic [           3:0] tracked_len;
  logic                  tracked_tile_last;
  logic                  ar_stalled_reg;
  logic [          39:0] ar_addr_reg;
  logic [           7:0] ar_len_reg;

  rsl_fetch_rd #(
      .RD_DATA_W(RD_DATA_W)
  ) u_dut (
      .clk            (clk),
      .gclk           (clk),
      .rst            (rst),
      .issue_en       (issue_en),
      .s_req_valid    (s_req_valid),
      .s_req_ready    (s_req_ready),
      .s_req_addr     (s_req_addr),
      .s_req_len      (s_req_len),
      .s_req_slot     (s_req_slot),
      .s_req_line     (s_req_line),
      .s_req_beat     (s_req_beat),
      .s_req_tile_last(s_req_tile_last),
      .s_req_row      (s_req_row),
      .s_req_mb       (s_req_mb),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .wr_en          (wr_en),
      .wr_slot        (wr_slot),
      .wr_addr        (wr_addr),
      .wr_data        (wr_data),
      .filled         (filled),
      .error_beat     (error_beat),
      .busy           (busy)
  );

  assign load = |s_req_ready;
  assign load_comp = {s_req_ready[3] || s_req_ready[2], s_req_ready[3] || s_req_ready[1]};
  assign load_entry = {
    load_comp,
    s_req_slot[load_comp*2+:2],
    s_req_line[load_comp*4+:4],
    s_req_beat[load_comp*4+:4],
    s_req_len[load_comp*4+:4],
    s_req_tile_last[load_comp]
  };
  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign beat_write = |wr_en;

  assign {tracked_comp, tracked_slot, tracked_line, tracked_first, tracked_len, tracked_tile_last} =
      tracked_reg;

  // Start in reset
  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // The read slave returns beats of accepted bursts only
  always_comb begin
    if (!started_reg) begin
      assume (rst);
    end
    if (m_axi_rvalid) begin
      assume (slave_owed_reg != '0);
    end
    if (32'(u_dut.burst_level) >= OUTSTANDING) begin
      assume (!issue_en);
    end
  end

  // Count beats owed by the slave and beats still to be written
  always_ff @(posedge clk) begin
    if (rst) begin
      owed_reg       <= '0;
      slave_owed_reg <= '0;
    end else begin
      owed_reg <= owed_reg + (load ? COUNT_W'(s_req_len[load_comp*4+:4]) + 1'b1 : '0) -
          COUNT_W'(beat_write);
      slave_owed_reg <= slave_owed_reg + (ar_take ? COUNT_W'(m_axi_arlen) + 1'b1 : '0) -
          COUNT_W'(r_take);
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_data_reg <= m_axi_rdata;
    end
  end

  // Follow one burst picked at its issue, and each of its beats in turn
  assign tracked_beat = tracking_reg && beat_write && ahead_reg == '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracking_reg <= 1'b0;
    end else if (tracking_reg) begin
      if (tracked_beat) begin
        tracking_reg <= (index_reg != tracked_len);
        index_reg    <= index_reg + 4'd1;
      end else if (beat_write) begin
        ahead_reg <= ahead_reg - 1'b1;
      end
      if (u_dut.burst_end && position_reg != '0) begin
        position_reg <= position_reg - 5'd1;
      end
    end else if (load && pick) begin
      tracking_reg <= 1'b1;
      tracked_reg  <= load_entry;
      ahead_reg    <= owed_reg - COUNT_W'(beat_write);
      index_reg    <= 4'd0;
      position_reg <= 5'(u_dut.burst_level) - 5'(u_dut.burst_end);
    end
  end

  // Remember a stalled address
  always_ff @(posedge clk) begin
    ar_stalled_reg <= !rst && m_axi_arvalid && !m_axi_arready;
    ar_addr_reg    <= m_axi_araddr;
    ar_len_reg     <= m_axi_arlen;
  end

  // No ARVALID and no RREADY while in reset, its first cycle included
  a_reset_quiet :
  assert property (@(posedge clk) !rst || (!m_axi_arvalid && !m_axi_rready));

  // Every beat taken is written once, with its own data, one cycle later
  a_beat_kept :
  assert property (@(posedge clk) rst || !u_dut.beat_valid_reg || beat_write);
  a_beat_data :
  assert property (@(posedge clk) rst || !beat_write || wr_data == r_data_reg);
  a_write_one :
  assert property (@(posedge clk) rst || wr_en == 4'b0000 || wr_en == 4'b0001 ||
      wr_en == 4'b0010 || wr_en == 4'b0100 || wr_en == 4'b1000);

  // One plane granted at a time, and only a plane that asks
  a_grant_one :
  assert property (@(posedge clk) rst || s_req_ready == 4'b0000 || s_req_ready == 4'b0001 ||
      s_req_ready == 4'b0010 || s_req_ready == 4'b0100 || s_req_ready == 4'b1000);
  a_grant_asked :
  assert property (@(posedge clk) rst || (s_req_ready & ~s_req_valid) == 4'b0000);

  // The grant goes to the tile needed first, the lower plane on a tie
  logic order_ok;

  always_comb begin
    logic [18:0] granted_key;
    logic [18:0] other_key;
    order_ok = 1'b1;
    for (int plane = 0; plane < 4; plane++) begin
      granted_key = {s_req_row[plane*9+:9], s_req_mb[plane*10+:10]};
      for (int other = 0; other < 4; other++) begin
        other_key = {s_req_row[other*9+:9], s_req_mb[other*10+:10]};
        if (s_req_ready[plane] && s_req_valid[other] && other != plane) begin
          order_ok = order_ok && (granted_key < other_key ||
                                  (granted_key == other_key && plane < other));
        end
      end
    end
  end

  a_grant_order :
  assert property (@(posedge clk) rst || order_ok);

  // Each beat of the tracked burst lands on its own line and beat, in order
  a_tracked_route :
  assert property (@(posedge clk) rst || !tracked_beat ||
      (wr_en == (4'b0001 << tracked_comp) && wr_slot == tracked_slot &&
       wr_addr == {tracked_line, tracked_first + index_reg}));
  a_tracked_end :
  assert property (@(posedge clk) rst || !tracked_beat || u_dut.burst_end == (index_reg == tracked_len));
  a_tracked_filled :
  assert property (@(posedge clk) rst || !tracked_beat ||
      filled == ((index_reg == tracked_len && tracked_tile_last) ? (4'b0001 << tracked_comp) : 4'b0000));

  // Address held until accepted, at most one burst per tracker entry
  a_ar_hold :
  assert property (@(posedge clk) rst || !ar_stalled_reg ||
      (m_axi_arvalid && m_axi_araddr == ar_addr_reg && m_axi_arlen == ar_len_reg));
  a_outstanding :
  assert property (@(posedge clk) rst || !started_reg || 32'(u_dut.burst_level) <= OUTSTANDING);
  a_idle :
  assert property (@(posedge clk) rst || !started_reg || busy || (owed_reg == '0 && !m_axi_arvalid));

  // Reach a full tracker and the last beat of a tracked burst
  c_full :
  cover property (@(posedge clk) !rst && 32'(u_dut.burst_level) == OUTSTANDING);
  c_tracked_last :
  cover property (@(posedge clk) !rst && tracked_beat && index_reg == tracked_len && tracked_len != '0 &&
      position_reg == '0);

  // Lemmas on the tracker so that induction closes
  logic [OUTSTANDING-1:0][COUNT_W-1:0] preceding;
  logic [OUTSTANDING-1:0][ENTRY_W-1:0] entry;
  logic [    COUNT_W-1:0]              total;

  always_comb begin
    logic [COUNT_W-1:0] sum;
    sum = '0;
    for (int slot = 0; slot < OUTSTANDING; slot++) begin
      entry[slot] = u_dut.u_bursts.mem[4'(u_dut.u_bursts.rd_ptr_reg+slot)];
      preceding[slot] = sum;
      if (slot < 32'(u_dut.burst_level)) begin
        sum = sum + COUNT_W'(entry[slot][4:1]) + 1'b1;
      end
    end
    total = sum;
  end

  l_owed :
  assert property (@(posedge clk) rst || !started_reg ||
      owed_reg == slave_owed_reg + (m_axi_arvalid ? COUNT_W'(m_axi_arlen) + 1'b1 : '0) +
      COUNT_W'(u_dut.beat_valid_reg));
  l_owed_entries :
  assert property (@(posedge clk) rst || !started_reg ||
      owed_reg + COUNT_W'(u_dut.beat_count_reg) == total);
  l_beat_count :
  assert property (@(posedge clk) rst || !started_reg ||
      (u_dut.head_valid ? u_dut.beat_count_reg <= entry[0][4:1] : u_dut.beat_count_reg == '0));
  l_ar_entry :
  assert property (@(posedge clk) rst || !started_reg || !m_axi_arvalid ||
      (u_dut.head_valid && m_axi_arlen[3:0] ==
       entry[SLOT_W'(u_dut.burst_level - 1'b1)][4:1]));
  l_rready :
  assert property (@(posedge clk) rst || !started_reg || !u_dut.beat_valid_reg || u_dut.head_valid);
  l_bound :
  assert property (@(posedge clk) rst || !started_reg ||
      (32'(owed_reg) <= OUTSTANDING * 16 && slave_owed_reg <= owed_reg));
  l_tracked_position :
  assert property (@(posedge clk) rst || !tracking_reg ||
      (32'(position_reg) < 32'(u_dut.burst_level) && entry[SLOT_W'(position_reg)] == tracked_reg));
  l_tracked_ahead :
  assert property (@(posedge clk) rst || !tracking_reg ||
      (position_reg == '0 ? (ahead_reg == '0 && index_reg == u_dut.beat_count_reg) :
       (index_reg == '0 && ahead_reg + COUNT_W'(u_dut.beat_count_reg) == preceding[SLOT_W'(position_reg)])));

endmodule
