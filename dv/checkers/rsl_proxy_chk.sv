// Proxy picture writer checkers

module rsl_proxy_chk (
    input logic             clk,
    input logic             rst,
    input logic             flush,
    input logic             gate_en,
    input logic             idle,
    input logic             frame_start,
    input logic             cfg_proxy,
    input logic [     13:0] cfg_width,
    input logic [     12:0] cfg_height,
    input logic             cfg_chroma444,
    input logic             cfg_interlaced,
    input logic [     39:0] cfg_proxy_y_addr,
    input logic [     39:0] cfg_proxy_cb_addr,
    input logic [     39:0] cfg_proxy_cr_addr,
    input logic [     39:0] cfg_proxy_alpha_addr,
    input logic [     23:0] cfg_proxy_y_stride,
    input logic [     23:0] cfg_proxy_c_stride,
    input logic             s_row_valid,
    input logic             s_row_ready,
    input logic [     39:0] s_row_place,
    input logic             m_row_valid,
    input logic             m_row_ready,
    input logic             s_alpha_valid,
    input logic             s_alpha_ready,
    input logic [     39:0] s_alpha_place,
    input logic             m_alpha_valid,
    input logic             m_alpha_ready,
    input logic             m_wr_valid,
    input logic             m_wr_ready,
    input logic [     39:0] m_wr_addr,
    input logic [      4:0] m_wr_beats,
    input logic [    255:0] m_wr_data,
    input logic [     31:0] m_wr_strb,
    input logic             m_wr_last,
    input logic             row_take,
    input logic             alpha_take
);

  localparam int BEAT_BYTES = 32;
  localparam int PAGE_BYTES = 4096;
  localparam int MAX_BEATS = 8;

  logic wr_take;
  assign wr_take = m_wr_valid && m_wr_ready;

  // Without the proxy bit both streams pass straight through
  a_row_identity :
  assert property (@(posedge clk) disable iff (rst) !cfg_proxy |->
      m_row_valid == s_row_valid && s_row_ready == m_row_ready);
  a_alpha_identity :
  assert property (@(posedge clk) disable iff (rst) !cfg_proxy |->
      m_alpha_valid == s_alpha_valid && s_alpha_ready == m_alpha_ready);
  a_take_proxy_only :
  assert property (@(posedge clk) disable iff (rst) row_take || alpha_take |-> cfg_proxy);

  // An offer to the DCT or the alpha coder is never withdrawn while the fetch holds its own
  a_row_held :
  assert property (@(posedge clk) disable iff (rst || flush) m_row_valid && !m_row_ready |=>
      flush || !s_row_valid || m_row_valid);
  a_alpha_held :
  assert property (@(posedge clk) disable iff (rst || flush) m_alpha_valid && !m_alpha_ready |=>
      flush || !s_alpha_valid || m_alpha_valid);

  // Burst beats hold until taken or flushed
  a_wr_hold :
  assert property (@(posedge clk) disable iff (rst || flush) m_wr_valid && !m_wr_ready |=>
      m_wr_valid && $stable(
      m_wr_addr
  ) && $stable(
      m_wr_beats
  ) && $stable(
      m_wr_data
  ) && $stable(
      m_wr_strb
  ) && $stable(
      m_wr_last
  ));

  a_wr_reset_quiet :
  assert property (@(posedge clk) rst || flush |-> !m_wr_valid);

  // Gated flops move only with the gate open
  a_gate_take :
  assert property (@(posedge clk) disable iff (rst) row_take || alpha_take || wr_take |-> gate_en);

  // Idle between frames, and busy while a burst is offered
  a_start_idle :
  assert property (@(posedge clk) disable iff (rst) frame_start |-> idle);
  a_offer_busy :
  assert property (@(posedge clk) disable iff (rst) m_wr_valid |-> !idle);

  // Proxy plane geometry of the frame
  function automatic int proxy_width(int plane);
    int luma = (int'(cfg_width) + 1) / 2;
    if (plane == 1 || plane == 2) return cfg_chroma444 ? luma : (luma + 1) / 2;
    return luma;
  endfunction

  function automatic int field_lines(int parity);
    int top = (int'(cfg_height) + 1) / 2;
    int bottom = int'(cfg_height) / 2;
    return ((parity == 0 ? top : bottom) + 1) / 2;
  endfunction

  function automatic bit line_inside(int line);
    if (!cfg_interlaced) return line < (int'(cfg_height) + 1) / 2;
    return (line / 2) < field_lines(line % 2);
  endfunction

  function automatic logic [39:0] plane_base(int plane);
    case (plane)
      0: return cfg_proxy_y_addr;
      1: return cfg_proxy_cb_addr;
      2: return cfg_proxy_cr_addr;
      default: return cfg_proxy_alpha_addr;
    endcase
  endfunction

  function automatic longint plane_stride(int plane);
    return longint'((plane == 1 || plane == 2) ? cfg_proxy_c_stride : cfg_proxy_y_stride);
  endfunction

  // The bytes of a burst lie on one line of one proxy plane
  function automatic bit on_a_line(logic [39:0] addr, int bytes);
    for (int plane = 0; plane < 4; plane++) begin
      longint stride = plane_stride(plane);
      if (stride != 0 && addr >= plane_base(plane)) begin
        longint offset = longint'(addr - plane_base(plane));
        longint line = offset / stride;
        longint column = offset % stride;
        if (column + bytes <= 2 * proxy_width(plane) && line_inside(int'(line))) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Bursts: whole beats inside one 4 KB page, last on the final beat, strobe only on the last.
  // A flush drops the rest of a burst, and the write master drops the beats it holds.
  int          beat_index;
  logic [39:0] burst_addr;
  int          burst_beats;

  always @(posedge clk) begin
    if (rst || flush) begin
      beat_index = 0;
    end else if (wr_take) begin
      if (beat_index == 0) begin
        burst_addr  = m_wr_addr;
        burst_beats = int'(m_wr_beats);
        a_burst_beats : assert (burst_beats >= 1 && burst_beats <= MAX_BEATS);
        a_burst_aligned : assert (m_wr_addr[4:0] == 5'd0);
        a_burst_page :
        assert (int'(m_wr_addr[11:0]) + burst_beats * BEAT_BYTES <= PAGE_BYTES);
      end else begin
        a_burst_steady : assert (m_wr_addr == burst_addr && int'(m_wr_beats) == burst_beats);
      end
      a_burst_last : assert (m_wr_last == (beat_index == burst_beats - 1));
      if (!m_wr_last) begin
        a_strb_full : assert (m_wr_strb == '1);
        beat_index++;
      end else begin
        int bytes;
        a_strb_some : assert (m_wr_strb != '0);
        a_strb_low : assert ((m_wr_strb & (m_wr_strb + 32'd1)) == '0);
        a_strb_samples : assert ($countones(m_wr_strb) % 2 == 0);
        bytes = (burst_beats - 1) * BEAT_BYTES + $countones(m_wr_strb);
        a_burst_inside_line : assert (on_a_line(burst_addr, bytes));
        beat_index = 0;
      end
    end
  end

  // Line pairs reach the means back to back: an odd line follows the even line of its place
  logic [39:0] row_last_place;
  logic [39:0] alpha_last_place;
  logic        row_even_seen;
  logic        alpha_even_seen;

  always @(posedge clk) begin
    if (rst || flush || frame_start) begin
      row_even_seen   = 1'b0;
      alpha_even_seen = 1'b0;
    end else begin
      if (row_take) begin
        if (s_row_place[2]) begin
          a_row_pair :
          assert (row_even_seen && s_row_place[5:3] == row_last_place[5:3] &&
                  s_row_place[16:6] == row_last_place[16:6] && s_row_place[1:0] == row_last_place[1:0]);
        end
        row_even_seen  = !s_row_place[2];
        row_last_place = s_row_place;
      end
      if (alpha_take) begin
        if (s_alpha_place[2]) begin
          a_alpha_pair :
          assert (alpha_even_seen && s_alpha_place[16:3] == alpha_last_place[16:3]);
        end
        alpha_even_seen  = !s_alpha_place[2];
        alpha_last_place = s_alpha_place;
      end
    end
  end

endmodule

module rsl_proxy_plane_chk (
    input logic       clk,
    input logic       rst,
    input logic       clear,
    input logic       s_valid,
    input logic       tile_done,
    input logic       drain_done,
    input logic       fill_sel_reg,
    input logic       drain_sel_reg,
    input logic [1:0] full_reg,
    input logic [1:0] write_en,
    input logic [1:0] read_en
);

  // A buffer is never written and read in one cycle
  a_buffer_exclusive :
  assert property (@(posedge clk) disable iff (rst) (write_en & read_en) == 2'b00);

  // Means land only in a buffer that has been drained
  a_fill_free :
  assert property (@(posedge clk) disable iff (rst || clear) s_valid |-> !full_reg[fill_sel_reg]);
  a_tile_free :
  assert property (@(posedge clk) disable iff (rst || clear) tile_done |->
      !full_reg[fill_sel_reg]);

  // Only a full buffer is freed
  a_drain_full :
  assert property (@(posedge clk) disable iff (rst || clear) drain_done |->
      full_reg[drain_sel_reg]);

endmodule

bind rsl_proxy rsl_proxy_chk u_rsl_proxy_chk (
    .clk                 (clk),
    .rst                 (rst),
    .flush               (flush),
    .gate_en             (gate_en),
    .idle                (idle),
    .frame_start         (frame_start),
    .cfg_proxy           (cfg_proxy),
    .cfg_width           (cfg_width),
    .cfg_height          (cfg_height),
    .cfg_chroma444       (cfg_chroma444),
    .cfg_interlaced      (cfg_interlaced),
    .cfg_proxy_y_addr    (cfg_proxy_y_addr),
    .cfg_proxy_cb_addr   (cfg_proxy_cb_addr),
    .cfg_proxy_cr_addr   (cfg_proxy_cr_addr),
    .cfg_proxy_alpha_addr(cfg_proxy_alpha_addr),
    .cfg_proxy_y_stride  (cfg_proxy_y_stride),
    .cfg_proxy_c_stride  (cfg_proxy_c_stride),
    .s_row_valid         (s_row_valid),
    .s_row_ready         (s_row_ready),
    .s_row_place         (s_row_place),
    .m_row_valid         (m_row_valid),
    .m_row_ready         (m_row_ready),
    .s_alpha_valid       (s_alpha_valid),
    .s_alpha_ready       (s_alpha_ready),
    .s_alpha_place       (s_alpha_place),
    .m_alpha_valid       (m_alpha_valid),
    .m_alpha_ready       (m_alpha_ready),
    .m_wr_valid          (m_wr_valid),
    .m_wr_ready          (m_wr_ready),
    .m_wr_addr           (m_wr_addr),
    .m_wr_beats          (m_wr_beats),
    .m_wr_data           (m_wr_data),
    .m_wr_strb           (m_wr_strb),
    .m_wr_last           (m_wr_last),
    .row_take            (row_take),
    .alpha_take          (alpha_take)
);

bind rsl_proxy_plane rsl_proxy_plane_chk u_rsl_proxy_plane_chk (
    .clk          (clk),
    .rst          (rst),
    .clear        (clear),
    .s_valid      (s_valid),
    .tile_done    (tile_done),
    .drain_done   (drain_done),
    .fill_sel_reg (fill_sel_reg),
    .drain_sel_reg(drain_sel_reg),
    .full_reg     (full_reg),
    .write_en     (write_en),
    .read_en      (read_en)
);
