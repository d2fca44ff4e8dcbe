// Tile fetch checkers

module rsl_fetch_chk #(
    parameter int RD_DATA_W = 256,
    parameter int NUM_LANES = 2
) (
    input logic             clk,
    input logic             rst,
    input logic             flush,
    input logic             gate_en,
    input logic             idle,
    input logic             frame_start,
    input logic             read_error,
    input logic             busy_reg,
    input logic             cfg_alpha,
    input logic             cfg_chroma444,
    input logic             m_axi_arvalid,
    input logic             m_axi_arready,
    input logic [     39:0] m_axi_araddr,
    input logic [      7:0] m_axi_arlen,
    input logic             m_axi_rvalid,
    input logic             m_axi_rready,
    input logic             m_axi_rlast,
    input logic [      3:0] m_axi_rid,
    input logic             m_row_valid,
    input logic             m_row_ready,
    input logic [((NUM_LANES == 3) ? 3 : 1)*192-1:0] m_row_data,
    input logic [     31:0] m_row_tag,
    input logic [     39:0] m_row_place,
    input logic             m_alpha_valid,
    input logic             m_alpha_ready,
    input logic [16*12-1:0] m_alpha_data,
    input logic [     31:0] m_alpha_tag,
    input logic [     39:0] m_alpha_place,
    input logic [      3:0] wr_en,
    input logic             fmt_push,
    input logic             y_rd_en,
    input logic             c_rd_en,
    input logic             alpha_rd_en
);

  `include "rsl_defs.vh"

  localparam int BEAT_BYTES = RD_DATA_W / 8;
  localparam int MAX_BURSTS = 16;
  localparam int LINE_W = 16 * SAMPLE_W;
  localparam int PROXY_MBS = (RD_DATA_W >= 256) ? 16 : 8;

  logic r_take;
  logic ar_take;
  int   outstanding;
  int   beats_left  [$];
  int   beat_count;

  assign r_take  = m_axi_rvalid && m_axi_rready;
  assign ar_take = m_axi_arvalid && m_axi_arready;

  // Address held until accepted, flush included
  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  // Bursts of at most 16 beats inside one 4 KB page
  a_ar_len :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> m_axi_arlen < 8'd16);
  a_ar_page :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |->
      int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * BEAT_BYTES <= 4096);
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |->
      int'(m_axi_araddr[11:0]) % BEAT_BYTES == 0);

  // No VALID, and no RREADY, while in reset
  a_reset_quiet :
  assert property (@(posedge clk) rst |->
      !m_axi_arvalid && !m_axi_rready && !m_row_valid && !m_alpha_valid);

  // Beats arrive for issued bursts only, and rlast ends each burst
  always @(posedge clk) begin
    if (rst) begin
      beats_left.delete();
      outstanding = 0;
      beat_count  = 0;
    end else begin
      if (r_take) begin
        a_beat_expected : assert (beats_left.size() != 0);
        a_rid_zero : assert (m_axi_rid == 4'd0);
        if (beats_left.size() != 0) begin
          a_rlast : assert (m_axi_rlast == (beat_count == beats_left[0]));
          if (beat_count == beats_left[0]) begin
            void'(beats_left.pop_front());
            beat_count = 0;
          end else begin
            beat_count++;
          end
        end
      end
      if (ar_take) begin
        beats_left.push_back(int'(m_axi_arlen));
      end
      outstanding = beats_left.size();
      a_outstanding : assert (outstanding <= MAX_BURSTS);
    end
  end

  // Every beat taken is written to a slot exactly once, one cycle later
  a_beat_written :
  assert property (@(posedge clk) disable iff (rst) r_take |=> $onehot(wr_en));
  a_write_from_beat :
  assert property (@(posedge clk) disable iff (rst) (|wr_en) |-> $past(r_take));

  // Idle means nothing issued is left
  a_idle_drained :
  assert property (@(posedge clk) disable iff (rst) idle |-> !m_axi_arvalid && outstanding == 0);
  a_start_quiet :
  assert property (@(posedge clk) disable iff (rst) frame_start |->
      !busy_reg && !m_axi_arvalid && outstanding == 0);

  // Read error holds until flush
  a_error_held :
  assert property (@(posedge clk) disable iff (rst) read_error && !flush |=> read_error);

  // Row stream holds its offer except through a flush
  a_row_hold :
  assert property (@(posedge clk) disable iff (rst || flush) m_row_valid && !m_row_ready |=>
      flush || (m_row_valid && $stable(
      m_row_data
  ) && $stable(
      m_row_tag
  ) && $stable(
      m_row_place
  )));

  // Gated flops move only with the gate open
  a_gate_beat :
  assert property (@(posedge clk) disable iff (rst) r_take || (|wr_en) |-> gate_en);
  a_gate_read :
  assert property (@(posedge clk) disable iff (rst) y_rd_en || c_rd_en || alpha_rd_en || fmt_push
      |-> gate_en);
  a_gate_row :
  assert property (@(posedge clk) disable iff (rst) m_row_valid && m_row_ready |-> gate_en);
  a_gate_alpha :
  assert property (@(posedge clk) disable iff (rst) m_alpha_valid && m_alpha_ready |-> gate_en);

  // Proxy tiles end every 16 macroblocks of a plane (8 on the 128-bit bus), twice as many
  // in 4:2:2 chroma, whatever the fetch tile, and at the end of the row
  logic [PLACE_COL_W-1:0] row_col;
  logic [PLACE_COL_W-1:0] alpha_col;
  int                     row_tile_mbs;

  assign row_col = m_row_place[PLACE_COL_LSB+:PLACE_COL_W];
  assign alpha_col = m_alpha_place[PLACE_COL_LSB+:PLACE_COL_W];
  assign row_tile_mbs = (m_row_place[PLACE_CHROMA] && !cfg_chroma444) ? 2 * PROXY_MBS : PROXY_MBS;

  a_row_tile_end :
  assert property (@(posedge clk) disable iff (rst) m_row_valid && m_row_place[PLACE_TILE_END] |->
      m_row_place[PLACE_LINE_LSB+:PLACE_LINE_W] == 4'd15 && (m_row_place[PLACE_COL_LAST] ||
      (int'(row_col) + 1) % row_tile_mbs == 0));
  a_alpha_tile_end :
  assert property (@(posedge clk) disable iff (rst) m_alpha_valid && m_alpha_place[PLACE_TILE_END]
      |-> m_alpha_place[PLACE_LINE_LSB+:PLACE_LINE_W] == 4'd15 && (m_alpha_place[PLACE_COL_LAST] ||
      (int'(alpha_col) + 1) % PROXY_MBS == 0));

  // On three lanes a 4:4:4 beat carries the luma, Cb and Cr lines under the luma line's tag
  // and place, and every other beat leaves slots 1 and 2 clear
  if (NUM_LANES == 3) begin : g_triple
    a_triple_luma :
    assert property (@(posedge clk) disable iff (rst) m_row_valid && cfg_chroma444 |->
        !m_row_tag[TAG_COMP] && !m_row_place[PLACE_CHROMA] && !m_row_place[PLACE_HALF] &&
        !m_row_tag[TAG_MB_LAST_PAIR]);
    a_single_slot :
    assert property (@(posedge clk) disable iff (rst) m_row_valid && !cfg_chroma444 |->
        m_row_data[LINE_W+:2*LINE_W] == '0);
  end

  // Alpha stream holds its offer except through a flush
  a_alpha_hold :
  assert property (@(posedge clk) disable iff (rst || flush) m_alpha_valid && !m_alpha_ready |=>
      flush || (m_alpha_valid && $stable(
      m_alpha_data
  ) && $stable(
      m_alpha_tag
  ) && $stable(
      m_alpha_place
  )));

  // Nothing of the alpha plane moves in a frame without alpha
  a_alpha_off_read :
  assert property (@(posedge clk) disable iff (rst) wr_en[3] |-> cfg_alpha);
  a_alpha_off_line :
  assert property (@(posedge clk) disable iff (rst) m_alpha_valid |-> cfg_alpha);

  // Alpha tags in scan order: lines 0 to 15, slices numbered on, flags of whole macroblocks
  logic        alpha_take;
  logic        alpha_seen;
  logic        alpha_ended;
  logic [31:0] alpha_last_tag;

  assign alpha_take = m_alpha_valid && m_alpha_ready;

  always @(posedge clk) begin
    if (rst || flush || frame_start) begin
      alpha_seen  = 1'b0;
      alpha_ended = 1'b0;
    end else if (alpha_take) begin
      a_alpha_zero : assert (m_alpha_tag[31:26] == 6'd0);
      a_alpha_group_slice : assert (!m_alpha_tag[6] || m_alpha_tag[5]);
      a_alpha_after_end : assert (!alpha_ended);
      if (!alpha_seen) begin
        a_alpha_first :
        assert (m_alpha_tag[3:0] == 4'd0 && m_alpha_tag[4] && m_alpha_tag[25:8] == 18'd0);
      end else if (alpha_last_tag[3:0] != 4'd15) begin
        a_alpha_line :
        assert (m_alpha_tag[3:0] == alpha_last_tag[3:0] + 4'd1 &&
                m_alpha_tag[25:4] == alpha_last_tag[25:4]);
      end else begin
        a_alpha_macroblock :
        assert (m_alpha_tag[3:0] == 4'd0 && m_alpha_tag[4] == alpha_last_tag[5] &&
                m_alpha_tag[25:8] == alpha_last_tag[25:8] + 18'(alpha_last_tag[5]) &&
                (!alpha_last_tag[7] || m_alpha_tag[7]));
      end
      alpha_seen = 1'b1;
      alpha_ended = m_alpha_tag[3:0] == 4'd15 && m_alpha_tag[6] && m_alpha_tag[7];
      alpha_last_tag = m_alpha_tag;
    end
  end

endmodule

module rsl_fetch_ring_chk (
    input logic       clk,
    input logic       rst,
    input logic       start,
    input logic       tile_alloc,
    input logic       tile_filled,
    input logic       tile_done,
    input logic [1:0] free_count_reg,
    input logic [1:0] full_count_reg,
    input logic       wr_en,
    input logic [1:0] wr_slot,
    input logic       rd_en,
    input logic [1:0] rd_slot_reg
);

  // A slot is never read and written in one cycle
  a_slot_exclusive :
  assert property (@(posedge clk) disable iff (rst) !(wr_en && rd_en && wr_slot == rd_slot_reg));

  // Slot counts stay within the ring
  a_counts :
  assert property (@(posedge clk) disable iff (rst)
      int'(free_count_reg) + int'(full_count_reg) <= 3);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst || start) tile_alloc |-> free_count_reg != 2'd0);
  a_done_full :
  assert property (@(posedge clk) disable iff (rst || start) tile_done |-> full_count_reg != 2'd0);
  a_read_full :
  assert property (@(posedge clk) disable iff (rst || start) rd_en |-> full_count_reg != 2'd0);
  a_fill_slot :
  assert property (@(posedge clk) disable iff (rst || start) tile_filled |->
      int'(free_count_reg) + int'(full_count_reg) < 3);

endmodule

module rsl_fetch_rd_chk #(
    parameter int RD_DATA_W = 256
) (
    input logic                  clk,
    input logic                  rst,
    input logic [           3:0] s_req_ready,
    input logic [       4*4-1:0] s_req_len,
    input logic [       4*2-1:0] s_req_slot,
    input logic [       4*4-1:0] s_req_line,
    input logic [       4*4-1:0] s_req_beat,
    input logic [           3:0] s_req_tile_last,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic [ RD_DATA_W-1:0] m_axi_rdata,
    input logic [           3:0] wr_en,
    input logic [           1:0] wr_slot,
    input logic [           7:0] wr_addr,
    input logic [ RD_DATA_W-1:0] wr_data,
    input logic [           3:0] filled
);

  typedef struct {
    int         comp;
    logic [1:0] slot;
    logic [3:0] line;
    logic [3:0] beat;
    logic [3:0] len;
    logic       tile_last;
  } burst_t;

  logic   r_take;
  burst_t bursts     [$];
  int     beat_index;

  assign r_take = m_axi_rvalid && m_axi_rready;

  // Every beat taken is written once, with its own data, one cycle later
  a_beat_data :
  assert property (@(posedge clk) disable iff (rst) r_take |=> $onehot(
      wr_en
  ) && wr_data == $past(
      m_axi_rdata
  ));
  a_write_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(wr_en));

  // Each beat lands on its burst's line and beat, bursts in issue order
  always @(posedge clk) begin
    if (rst) begin
      bursts.delete();
      beat_index = 0;
    end else begin
      if (wr_en != 4'b0000) begin
        a_burst_known : assert (bursts.size() != 0);
        if (bursts.size() != 0) begin
          a_route :
          assert (wr_en == (4'b0001 << bursts[0].comp) && wr_slot == bursts[0].slot &&
                  wr_addr == {bursts[0].line, bursts[0].beat + 4'(beat_index)});
          a_filled :
          assert (filled == ((beat_index == int'(bursts[0].len) && bursts[0].tile_last) ?
                             (4'b0001 << bursts[0].comp) : 4'b0000));
          if (beat_index == int'(bursts[0].len)) begin
            void'(bursts.pop_front());
            beat_index = 0;
          end else begin
            beat_index++;
          end
        end
      end else begin
        a_filled_idle : assert (filled == 4'b0000);
      end
      for (int comp = 0; comp < 4; comp++) begin
        if (s_req_ready[comp]) begin
          burst_t burst;
          burst.comp = comp;
          burst.slot = s_req_slot[comp*2+:2];
          burst.line = s_req_line[comp*4+:4];
          burst.beat = s_req_beat[comp*4+:4];
          burst.len = s_req_len[comp*4+:4];
          burst.tile_last = s_req_tile_last[comp];
          bursts.push_back(burst);
        end
      end
      a_one_grant : assert ($onehot0(s_req_ready));
    end
  end

endmodule

module rsl_fetch_walk_chk (
    input logic        clk,
    input logic        rst,
    input logic        gate_en,
    input logic        start,
    input logic        running_reg,
    input logic [39:0] cfg_addr,
    input logic [23:0] cfg_stride,
    input logic        cfg_interlaced,
    input logic        cfg_bottom_first,
    input logic [12:0] cfg_first_height,
    input logic [12:0] cfg_second_height,
    input logic [ 8:0] cfg_field_rows,
    input logic        m_req_valid,
    input logic        m_req_ready,
    input logic [39:0] m_req_addr,
    input logic [ 3:0] m_req_line,
    input logic [ 8:0] m_req_row
);

  // The addresses and counters sit behind the gate, so a burst is taken only with it open
  a_walk_gate :
  assert property (@(posedge clk) disable iff (rst) m_req_valid |-> gate_en);

  // Every burst lies on the frame line of its field line: 2y + parity in fields, y otherwise
  always @(posedge clk) begin
    if (!rst && !start && m_req_valid && m_req_ready && cfg_stride != 24'd0) begin
      bit     second;
      int     field_line;
      int     parity;
      longint line;
      second = cfg_interlaced && (m_req_row >= cfg_field_rows);
      field_line = 16 * (int'(m_req_row) - (second ? int'(cfg_field_rows) : 0)) + int'(m_req_line);
      parity = int'(cfg_interlaced && (cfg_bottom_first != second));
      line = longint'(m_req_addr - cfg_addr) / longint'(cfg_stride);
      a_walk_running : assert (running_reg);
      a_walk_field_line : assert (field_line < int'(second ? cfg_second_height : cfg_first_height));
      a_walk_frame_line :
      assert (line == longint'(cfg_interlaced ? 2 * field_line + parity : field_line));
    end
  end

endmodule

bind rsl_fetch rsl_fetch_chk #(
    .RD_DATA_W(RD_DATA_W),
    .NUM_LANES(NUM_LANES)
) u_rsl_fetch_chk (
    .clk          (clk),
    .rst          (rst),
    .flush        (flush),
    .gate_en      (gate_en),
    .idle         (idle),
    .frame_start  (frame_start),
    .read_error   (read_error),
    .busy_reg     (busy_reg),
    .cfg_alpha    (cfg_alpha),
    .cfg_chroma444(cfg_chroma444),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rid    (m_axi_rid),
    .m_row_valid  (m_row_valid),
    .m_row_ready  (m_row_ready),
    .m_row_data   (m_row_data),
    .m_row_tag    (m_row_tag),
    .m_row_place  (m_row_place),
    .m_alpha_valid(m_alpha_valid),
    .m_alpha_ready(m_alpha_ready),
    .m_alpha_data (m_alpha_data),
    .m_alpha_tag  (m_alpha_tag),
    .m_alpha_place(m_alpha_place),
    .wr_en        (wr_en),
    .fmt_push     (fmt_push),
    .y_rd_en      (y_rd_en),
    .c_rd_en      (c_rd_en),
    .alpha_rd_en  (alpha_rd_en)
);

bind rsl_fetch_ring rsl_fetch_ring_chk u_rsl_fetch_ring_chk (
    .clk           (clk),
    .rst           (rst),
    .start         (start),
    .tile_alloc    (tile_alloc),
    .tile_filled   (tile_filled),
    .tile_done     (tile_done),
    .free_count_reg(free_count_reg),
    .full_count_reg(full_count_reg),
    .wr_en         (wr_en),
    .wr_slot       (wr_slot),
    .rd_en         (rd_en),
    .rd_slot_reg   (rd_slot_reg)
);

bind rsl_fetch_rd rsl_fetch_rd_chk #(
    .RD_DATA_W(RD_DATA_W)
) u_rsl_fetch_rd_chk (
    .clk            (clk),
    .rst            (rst),
    .s_req_ready    (s_req_ready),
    .s_req_len      (s_req_len),
    .s_req_slot     (s_req_slot),
    .s_req_line     (s_req_line),
    .s_req_beat     (s_req_beat),
    .s_req_tile_last(s_req_tile_last),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rdata    (m_axi_rdata),
    .wr_en          (wr_en),
    .wr_slot        (wr_slot),
    .wr_addr        (wr_addr),
    .wr_data        (wr_data),
    .filled         (filled)
);

bind rsl_fetch_walk rsl_fetch_walk_chk u_rsl_fetch_walk_chk (
    .clk              (clk),
    .rst              (rst),
    .gate_en          (gate_en),
    .start            (start),
    .running_reg      (running_reg),
    .cfg_addr         (cfg_addr),
    .cfg_stride       (cfg_stride),
    .cfg_interlaced   (cfg_interlaced),
    .cfg_bottom_first (cfg_bottom_first),
    .cfg_first_height (cfg_first_height),
    .cfg_second_height(cfg_second_height),
    .cfg_field_rows   (cfg_field_rows),
    .m_req_valid      (m_req_valid),
    .m_req_ready      (m_req_ready),
    .m_req_addr       (m_req_addr),
    .m_req_line       (m_req_line),
    .m_req_row        (m_req_row)
);
