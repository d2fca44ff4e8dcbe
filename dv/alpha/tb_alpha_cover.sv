// Alpha coder cover points

module rsl_cover_alpha (
    input logic        clk,
    input logic        rst,
    input logic        flush,
    input logic        coder_gate_en,
    input logic        buffer_gate_en,
    input logic        idle,
    input logic        frame_start,
    input logic        cfg_alpha,
    input logic        cfg_depth12,
    input logic        s_line_valid,
    input logic        s_line_ready,
    input logic [31:0] s_line_tag,
    input logic        m_size_valid,
    input logic        m_size_ready,
    input logic [13:0] m_size_bytes,
    input logic        m_word_valid,
    input logic        m_word_ready,
    input logic [ 5:0] m_word_bytes,
    input logic        m_word_last
);

  `include "rsl_defs.vh"

  logic       line_taken;
  logic       word_taken;
  logic       slice_end;
  logic       slice_open;
  logic       words_open;
  logic [3:0] slice_mbs;
  logic [7:0] line_wait;
  logic       flush_before;
  logic       size_before;
  logic       word_before;
  logic       reset_before;
  logic       idle_before;
  logic       start_after_reset;

  assign line_taken = s_line_valid && s_line_ready;
  assign word_taken = m_word_valid && m_word_ready;
  assign slice_end = line_taken && s_line_tag[ALPHA_TAG_SLICE_LAST] &&
      s_line_tag[ALPHA_TAG_LINE_W-1:0] == 4'd15;

  // Keep the last cycle's controls
  always_ff @(posedge clk) begin
    flush_before <= flush;
    size_before <= m_size_valid;
    word_before <= m_word_valid;
    reset_before <= rst;
    idle_before <= idle;
    start_after_reset <= frame_start && reset_before;
  end

  // Track slices, word streams and waits at the ports
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      slice_open <= 1'b0;
      words_open <= 1'b0;
      slice_mbs  <= '0;
      line_wait  <= '0;
    end else begin
      if (line_taken && s_line_tag[ALPHA_TAG_SLICE_FIRST] && s_line_tag[3:0] == 4'd0) begin
        slice_open <= 1'b1;
        slice_mbs  <= 4'd1;
      end else if (line_taken && s_line_tag[3:0] == 4'd0) begin
        slice_mbs <= slice_mbs + 4'd1;
      end
      if (slice_end) slice_open <= 1'b0;
      if (word_taken) words_open <= !m_word_last;
      if (s_line_valid && !s_line_ready) begin
        if (line_wait != 8'hff) line_wait <= line_wait + 8'd1;
      end else begin
        line_wait <= '0;
      end
    end
  end

  // Frames
  c_frame_depth10 :
  cover property (@(posedge clk) disable iff (rst) frame_start && cfg_alpha && !cfg_depth12);
  c_frame_depth12 :
  cover property (@(posedge clk) disable iff (rst) frame_start && cfg_alpha && cfg_depth12);
  c_frame_no_alpha :
  cover property (@(posedge clk) disable iff (rst) frame_start && !cfg_alpha);
  c_frame_last_line :
  cover property (@(posedge clk) disable iff (rst)
      line_taken && s_line_tag[ALPHA_TAG_FRAME_LAST] && s_line_tag[ALPHA_TAG_GROUP_LAST] &&
      s_line_tag[3:0] == 4'd15);

  // Slice widths, each point on its own
  c_slice_mbs_1 :
  cover property (@(posedge clk) disable iff (rst) slice_end && slice_mbs == 4'd1);
  c_slice_mbs_2 :
  cover property (@(posedge clk) disable iff (rst) slice_end && slice_mbs == 4'd2);
  c_slice_mbs_4 :
  cover property (@(posedge clk) disable iff (rst) slice_end && slice_mbs == 4'd4);
  c_slice_mbs_8 :
  cover property (@(posedge clk) disable iff (rst) slice_end && slice_mbs == 4'd8);
  c_slice_narrow :
  cover property (@(posedge clk) disable iff (rst)
      slice_end && (slice_mbs == 4'd3 || slice_mbs == 4'd5 || slice_mbs == 4'd6 ||
      slice_mbs == 4'd7));

  // Backpressure and waits
  c_line_wait :
  cover property (@(posedge clk) disable iff (rst) s_line_valid && !s_line_ready);
  c_line_wait_long :
  cover property (@(posedge clk) disable iff (rst) line_wait == 8'hff);
  c_size_wait :
  cover property (@(posedge clk) disable iff (rst) m_size_valid && !m_size_ready);
  c_word_wait :
  cover property (@(posedge clk) disable iff (rst) m_word_valid && !m_word_ready);

  // Word shapes
  c_word_full_last :
  cover property (@(posedge clk) disable iff (rst)
      word_taken && m_word_last && m_word_bytes == 6'd32);
  c_word_partial_last :
  cover property (@(posedge clk) disable iff (rst)
      word_taken && m_word_last && m_word_bytes < 6'd32);
  c_word_single :
  cover property (@(posedge clk) disable iff (rst) word_taken && m_word_last && !words_open);
  c_size_large :
  cover property (@(posedge clk) disable iff (rst) m_size_valid && m_size_bytes > 14'd2048);

  // Flush and reset points
  c_flush_mid_slice :
  cover property (@(posedge clk) disable iff (rst) flush && slice_open);
  c_flush_mid_words :
  cover property (@(posedge clk) disable iff (rst) flush && words_open);
  c_flush_size_valid :
  cover property (@(posedge clk) disable iff (rst) flush && !flush_before && size_before);
  c_flush_word_valid :
  cover property (@(posedge clk) disable iff (rst)
      flush && !flush_before && word_before && !words_open);
  c_flush_fill_waits :
  cover property (@(posedge clk) disable iff (rst) flush && line_wait >= 8'd100);
  c_reset_busy :
  cover property (@(posedge clk) rst && !reset_before && !idle_before);
  c_line_after_reset :
  cover property (@(posedge clk) disable iff (rst) line_taken && start_after_reset);

  // Gates
  c_gates_closed :
  cover property (@(posedge clk) disable iff (rst) !coder_gate_en && !buffer_gate_en);
  c_coder_gated_in_slice :
  cover property (@(posedge clk) disable iff (rst) !coder_gate_en && slice_open);
  c_words_coder_gated :
  cover property (@(posedge clk) disable iff (rst) !coder_gate_en && word_taken);

endmodule

bind rsl_alpha rsl_cover_alpha u_rsl_cover_alpha (.*);
