// Read bursts and beat routing

module rsl_fetch_rd #(
    parameter RD_DATA_W = 256
) (
    input wire clk,
    input wire gclk,
    input wire rst,
    input wire issue_en,

    // Walker requests, luma in slot 0, Cb in 1, Cr in 2, alpha in 3
    input  wire [     3:0] s_req_valid,
    output wire [     3:0] s_req_ready,
    input  wire [4*40-1:0] s_req_addr,
    input  wire [ 4*4-1:0] s_req_len,
    input  wire [ 4*2-1:0] s_req_slot,
    input  wire [ 4*4-1:0] s_req_line,
    input  wire [ 4*4-1:0] s_req_beat,
    input  wire [     3:0] s_req_tile_last,
    input  wire [ 4*9-1:0] s_req_row,
    input  wire [4*10-1:0] s_req_mb,

    // AXI4 read master
    output wire                 m_axi_arvalid,
    input  wire                 m_axi_arready,
    output wire [         39:0] m_axi_araddr,
    output wire [          7:0] m_axi_arlen,
    input  wire                 m_axi_rvalid,
    output wire                 m_axi_rready,
    input  wire [RD_DATA_W-1:0] m_axi_rdata,
    input  wire [          1:0] m_axi_rresp,

    // Ring writes
    output wire [          3:0] wr_en,
    output wire [          1:0] wr_slot,
    output wire [          7:0] wr_addr,
    output wire [RD_DATA_W-1:0] wr_data,
    output wire [          3:0] filled,
    output wire                 error_beat,
    output wire                 busy
);

  localparam PLANES = 4;
  localparam ENTRY_W = 2 + 2 + 4 + 4 + 4 + 1;
  localparam BURSTS = 16;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;

  reg                         arvalid_reg;
  reg  [                39:0] araddr_reg;
  reg  [                 3:0] arlen_reg;
  reg                         rready_reg;
  reg                         beat_valid_reg;
  reg                         beat_error_reg;
  reg  [       RD_DATA_W-1:0] beat_data_reg;
  reg  [                 3:0] beat_count_reg;
  reg  [                 3:0] beat_count_next;

  wire [          PLANES-1:0] grant;
  wire                        load;
  wire [                 1:0] grant_comp;
  wire [         ENTRY_W-1:0] entry_in;
  wire                        entry_room;
  wire                        head_valid;
  wire [         ENTRY_W-1:0] head;
  wire [                 1:0] head_comp;
  wire [                 1:0] head_slot;
  wire [                 3:0] head_line;
  wire [                 3:0] head_beat;
  wire [                 3:0] head_len;
  wire                        head_tile_last;
  wire                        beat_write;
  wire                        burst_end;
  wire [$clog2(BURSTS+1)-1:0] burst_level;

  // Compare when two tiles are needed
  function needed_first;
    input [8:0] row_a;
    input [9:0] mb_a;
    input [8:0] row_b;
    input [9:0] mb_b;
    begin
      needed_first = (row_a < row_b) || ((row_a == row_b) && (mb_a < mb_b));
    end
  endfunction

  // Serve the tile needed first, the lower plane on a tie
  genvar plane;
  genvar other;
  generate
    for (plane = 0; plane < PLANES; plane = plane + 1) begin : g_grant
      wire [PLANES-1:0] beaten;

      for (other = 0; other < PLANES; other = other + 1) begin : g_other
        if (other < plane) begin : g_lower
          assign beaten[other] = s_req_valid[other] && !needed_first(
              s_req_row[plane*9+:9],
              s_req_mb[plane*10+:10],
              s_req_row[other*9+:9],
              s_req_mb[other*10+:10]
          );
        end else if (other > plane) begin : g_higher
          assign beaten[other] = s_req_valid[other] && needed_first(
              s_req_row[other*9+:9],
              s_req_mb[other*10+:10],
              s_req_row[plane*9+:9],
              s_req_mb[plane*10+:10]
          );
        end else begin : g_self
          assign beaten[other] = 1'b0;
        end
      end

      assign grant[plane] = s_req_valid[plane] && !(|beaten);
    end
  endgenerate

  assign grant_comp = {grant[3] || grant[2], grant[3] || grant[1]};

  assign load = issue_en && (|s_req_valid) && (!arvalid_reg || m_axi_arready) && entry_room;
  assign s_req_ready = load ? grant : 4'b0000;

  // Hold the address until accepted, low in reset
  always @(posedge clk) begin
    if (rst) begin
      arvalid_reg <= 1'b0;
      araddr_reg  <= 40'd0;
      arlen_reg   <= 4'd0;
    end else if (load) begin
      arvalid_reg <= 1'b1;
      araddr_reg  <= s_req_addr[grant_comp*40+:40];
      arlen_reg   <= s_req_len[grant_comp*4+:4];
    end else if (m_axi_arready) begin
      arvalid_reg <= 1'b0;
    end
  end

  assign m_axi_arvalid = arvalid_reg && !rst;
  assign m_axi_araddr = araddr_reg;
  assign m_axi_arlen = {4'd0, arlen_reg};

  // Queue the bursts in flight in issue order
  assign entry_in = {
    grant_comp,
    s_req_slot[grant_comp*2+:2],
    s_req_line[grant_comp*4+:4],
    s_req_beat[grant_comp*4+:4],
    s_req_len[grant_comp*4+:4],
    s_req_tile_last[grant_comp]
  };

  rsl_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(BURSTS)
  ) u_bursts (
      .clk    (clk),
      .rst    (rst),
      .s_valid(load),
      .s_ready(entry_room),
      .s_data (entry_in),
      .m_valid(head_valid),
      .m_ready(burst_end),
      .m_data (head),
      .level  (burst_level)
  );

  assign {head_comp, head_slot, head_line, head_beat, head_len, head_tile_last} = head;

  // Take every beat, also while draining
  always @(posedge clk) begin
    if (rst) begin
      rready_reg     <= 1'b0;
      beat_valid_reg <= 1'b0;
      beat_error_reg <= 1'b0;
    end else begin
      rready_reg <= 1'b1;
      beat_valid_reg <= m_axi_rvalid && m_axi_rready;
      beat_error_reg <= m_axi_rvalid && m_axi_rready &&
          ((m_axi_rresp == RESP_SLVERR) || (m_axi_rresp == RESP_DECERR));
    end
  end

  always @(posedge gclk) begin
    if (m_axi_rvalid && m_axi_rready) begin
      beat_data_reg <= m_axi_rdata;
    end
  end

  assign m_axi_rready = rready_reg && !rst;

  // Route each beat to its slot line
  assign beat_write = beat_valid_reg && head_valid;
  assign burst_end = beat_write && (beat_count_reg == head_len);

  always @(*) begin
    beat_count_next = beat_count_reg;
    if (burst_end) begin
      beat_count_next = 4'd0;
    end else if (beat_write) begin
      beat_count_next = beat_count_reg + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      beat_count_reg <= 4'd0;
    end else begin
      beat_count_reg <= beat_count_next;
    end
  end

  assign wr_en = beat_write ? (4'b0001 << head_comp) : 4'b0000;
  assign wr_slot = head_slot;
  assign wr_addr = {head_line, head_beat + beat_count_reg};
  assign wr_data = beat_data_reg;
  assign filled = (burst_end && head_tile_last) ? (4'b0001 << head_comp) : 4'b0000;
  assign error_beat = beat_error_reg;
  assign busy = arvalid_reg || beat_valid_reg || (burst_level != 0);

endmodule
