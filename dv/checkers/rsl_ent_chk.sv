// Entropy coder checker

module rsl_ent_chk #(
    parameter int NUM_LANES = 2,
    parameter int LANES = 8 * NUM_LANES,
    parameter int TAG_W = 3 * LANES + 32,
    parameter int CHUNK_W = 32 * LANES
) (
    input logic         clk,
    input logic         rst,
    input logic         flush,
    input logic         gate_en,
    input logic         idle,
    input logic         s_level_valid,
    input logic         s_level_ready,
    input logic [LANES*15-1:0] s_level_data,
    input logic [   TAG_W-1:0] s_level_tag,
    input logic         m_word_valid,
    input logic         m_word_ready,
    input logic [255:0] m_word_data,
    input logic [  5:0] m_word_bytes,
    input logic         m_word_last,
    input logic [ 17:0] m_word_slice,
    input logic [  3:0] flight,
    input logic         push,
    input logic [  1:0] chunk_level,
    input logic [  9:0] fill,
    input logic         drain,
    input logic [LANES*15-1:0] token_level,
    input logic [   LANES-1:0] token_dc,
    input logic [         1:0] token_pad,
    input logic         token_first,
    input logic         token_last,
    input logic         chunk_valid,
    input logic [CHUNK_W-1:0] word_chunk,
    input logic [  9:0] word_length
);

  localparam int FLIGHT_MAX = 10;
  localparam int CHUNK_DEPTH = 2;
  localparam int RES_BITS = CHUNK_W;
  localparam int TAG_PAD_LSB = 3 * LANES + 30;
  localparam int TAG_COMP_LAST = 3 * LANES + 22;

  logic        in_slice;
  logic [17:0] slice_seen;

  // Tokenizer and word shifter inputs are isolated while they carry nothing
  a_token_isolated :
  assert property (@(posedge clk) !s_level_valid |->
      token_level == '0 && token_dc == '0 && !token_first && !token_last);
  a_chunk_isolated :
  assert property (@(posedge clk) !chunk_valid |-> word_chunk == '0 && word_length == '0);

  // Producer holds its offer
  a_level_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      s_level_valid && !s_level_ready |=> s_level_valid && $stable(
      s_level_data
  ) && $stable(
      s_level_tag
  ));

  // Coder holds its word
  a_word_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      m_word_valid && !m_word_ready |=> m_word_valid && $stable(
      m_word_data
  ) && $stable(
      m_word_bytes
  ) && $stable(
      m_word_last
  ) && $stable(
      m_word_slice
  ));

  // Only the last word of a slice is short
  a_word_bytes :
  assert property (@(posedge clk) disable iff (rst)
      m_word_valid |-> m_word_bytes != 0 && m_word_bytes <= 32 && (m_word_last || m_word_bytes == 32));

  // Clock runs whenever work is held, and through reset and flush
  a_gate_busy :
  assert property (@(posedge clk) disable iff (rst) !idle |-> gate_en);
  a_gate_reset :
  assert property (@(posedge clk) (rst || flush) |-> gate_en);

  // Chunks fit their width
  a_chunk_length :
  assert property (@(posedge clk) disable iff (rst) chunk_valid |-> int'(word_length) <= CHUNK_W);

  // Padding only on the last beat of a component, at most two groups and none on two lanes
  generate
    if (NUM_LANES == 3) begin : g_pad
      a_pad_last :
      assert property (@(posedge clk) disable iff (rst || flush)
          s_level_valid && s_level_tag[TAG_PAD_LSB+:2] != 2'd0 |-> s_level_tag[TAG_COMP_LAST] && s_level_tag[TAG_PAD_LSB+:2] <= 2'd2);
    end else begin : g_no_pad
      a_pad_none :
      assert property (@(posedge clk) disable iff (rst || flush) s_level_valid |-> s_level_tag[TAG_PAD_LSB+:2] == 2'd0);
    end
  endgenerate

  // Pipeline occupancy stays in range
  a_flight :
  assert property (@(posedge clk) disable iff (rst) int'(flight) <= FLIGHT_MAX);
  a_chunk_room :
  assert property (@(posedge clk) disable iff (rst) push |-> int'(chunk_level) < CHUNK_DEPTH);
  a_fill :
  assert property (@(posedge clk) disable iff (rst) int'(fill) < RES_BITS);
  a_drain :
  assert property (@(posedge clk) disable iff (rst) drain |-> fill != 0 && fill[2:0] == 3'd0);

  // Nothing survives a flush
  a_flush_idle :
  assert property (@(posedge clk) disable iff (rst) flush |=> idle && !m_word_valid);
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (rst) idle |-> !m_word_valid);

  // Words of one slice stay together
  always @(posedge clk) begin
    if (rst || flush) begin
      in_slice <= 1'b0;
    end else if (m_word_valid && m_word_ready) begin
      if (in_slice) begin
        a_slice_whole : assert (m_word_slice == slice_seen);
      end
      in_slice   <= !m_word_last;
      slice_seen <= m_word_slice;
    end
  end

endmodule

bind rsl_ent rsl_ent_chk #(
    .NUM_LANES(NUM_LANES)
) u_rsl_ent_chk (
    .clk          (clk),
    .rst          (rst),
    .flush        (flush),
    .gate_en      (gate_en),
    .idle         (idle),
    .s_level_valid(s_level_valid),
    .s_level_ready(s_level_ready),
    .s_level_data (s_level_data),
    .s_level_tag  (s_level_tag),
    .m_word_valid (m_word_valid),
    .m_word_ready (m_word_ready),
    .m_word_data  (m_word_data),
    .m_word_bytes (m_word_bytes),
    .m_word_last  (m_word_last),
    .m_word_slice (m_word_slice),
    .flight       (flight_reg),
    .push         (push),
    .chunk_level  (fifo_level),
    .fill         (u_word.fill_reg),
    .drain        (u_word.drain_reg),
    .token_level  (level_data),
    .token_dc     (level_dc),
    .token_pad    (level_pad),
    .token_first  (level_first),
    .token_last   (level_last),
    .chunk_valid  (fifo_valid),
    .word_chunk   (word_chunk),
    .word_length  (word_length)
);
