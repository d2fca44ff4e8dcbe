// Alpha coder checker

module rsl_alpha_chk #(
    parameter int MAX_SLICE_MB = 8
) (
    input logic clk,
    input logic rst,
    input logic flush,
    input logic coder_gate_en,
    input logic buffer_gate_en,
    input logic coder_active,
    input logic buffer_active,
    input logic idle,
    input logic frame_start,
    input logic cfg_alpha,

    // Ports
    input logic         s_line_valid,
    input logic         s_line_ready,
    input logic [191:0] s_line_data,
    input logic [ 31:0] s_line_tag,
    input logic         m_size_valid,
    input logic         m_size_ready,
    input logic [ 13:0] m_size_bytes,
    input logic [ 17:0] m_size_slice,
    input logic         m_word_valid,
    input logic         m_word_ready,
    input logic [255:0] m_word_data,
    input logic [  5:0] m_word_bytes,
    input logic         m_word_last,
    input logic [ 17:0] m_word_slice,

    // Coder
    input logic         take,
    input logic         claim,
    input logic         group_start,
    input logic [  1:0] claim_buffer,
    input logic [  3:0] flight,
    input logic         chunk_valid,
    input logic [255:0] chunk,
    input logic [  8:0] chunk_length,
    input logic         chunk_last,
    input logic         drain,
    input logic         line_loaded,
    input logic [191:0] line_data,
    input logic         word_valid,
    input logic         word_last,
    input logic [ 17:0] word_slice,
    input logic [ 13:0] slice_bytes,
    input logic         size_push,
    input logic [  7:0] size_level,

    // Buffers
    input logic [  7:0] owner,
    input logic [  3:0] ram_we,
    input logic [  3:0] ram_ce,
    input logic         issue,
    input logic [  1:0] rd_buffer,
    input logic         read1_valid,
    input logic [  1:0] read1_buffer,
    input logic [255:0] read_word,
    input logic         record_push,
    input logic [  7:0] record_level,
    input logic         out_push,
    input logic [  2:0] out_level,
    input logic         release_buffer,
    input logic [  1:0] release_index,
    input logic         out_pop,
    input logic         out_last,
    input logic         out_group_last
);

  localparam int RECORD_DEPTH = 4 * MAX_SLICE_MB;
  localparam int SIZE_DEPTH = 4 * MAX_SLICE_MB;
  localparam int OUT_DEPTH = 4;
  localparam int CHUNK_MAX = 225;
  localparam int FLIGHT_MAX = 11;
  localparam int SLICE_BYTES_MAX = 1024 * MAX_SLICE_MB;
  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] FILL = 2'd1;
  localparam logic [1:0] FULL = 2'd2;
  localparam logic [1:0] READ = 2'd3;

  typedef struct {
    logic [17:0] slice;
    logic [13:0] bytes;
  } size_t;

  logic         clear;
  size_t        sized           [$];
  logic         in_slice;
  logic  [17:0] word_slice_seen;
  int           word_bytes_seen;
  logic         have_word_slice;
  logic  [17:0] last_word_slice;
  logic         have_size_slice;
  logic  [17:0] last_size_slice;

  assign clear = rst || flush;

  // Nothing taken or offered in reset
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !s_line_ready && !m_size_valid && !m_word_valid);

  // Producer holds its offer
  a_line_hold :
  assert property (@(posedge clk) disable iff (clear) s_line_valid && !s_line_ready |=>
      s_line_valid && $stable(
      s_line_data
  ) && $stable(
      s_line_tag
  ));

  // Unit holds its offers
  a_size_hold :
  assert property (@(posedge clk) disable iff (clear) m_size_valid && !m_size_ready |=>
      m_size_valid && $stable(
      m_size_bytes
  ) && $stable(
      m_size_slice
  ));
  a_word_hold :
  assert property (@(posedge clk) disable iff (clear) m_word_valid && !m_word_ready |=>
      m_word_valid && $stable(
      m_word_data
  ) && $stable(
      m_word_bytes
  ) && $stable(
      m_word_last
  ) && $stable(
      m_word_slice
  ));

  // Only the last word of a slice is short, and sizes stay within the bound
  a_word_bytes :
  assert property (@(posedge clk) disable iff (clear) m_word_valid |->
      m_word_bytes != 0 && m_word_bytes <= 32 && (m_word_last || m_word_bytes == 32));
  a_size_bytes :
  assert property (@(posedge clk) disable iff (clear) m_size_valid |->
      m_size_bytes != 0 && int'(m_size_bytes) <= SLICE_BYTES_MAX);

  // Gates are open whenever a region is active, and through reset and flush
  a_coder_gate :
  assert property (@(posedge clk) coder_active |-> coder_gate_en);
  a_buffer_gate :
  assert property (@(posedge clk) buffer_active |-> buffer_gate_en);
  a_gate_reset :
  assert property (@(posedge clk) clear |-> coder_gate_en && buffer_gate_en);
  a_take_gated :
  assert property (@(posedge clk) take |-> coder_gate_en && coder_active);
  a_claim_gated :
  assert property (@(posedge clk) claim |-> buffer_gate_en && buffer_active);

  // A frame with alpha starts only on an idle unit, because it restarts the group numbering
  a_start_idle :
  assert property (@(posedge clk) disable iff (clear) frame_start && cfg_alpha |-> idle);

  // Frames without alpha see no line and leave both regions quiet
  a_no_alpha_line :
  assert property (@(posedge clk) disable iff (clear) !cfg_alpha |-> !s_line_valid);
  a_no_alpha_quiet :
  assert property (@(posedge clk) disable iff (clear) !cfg_alpha && idle && !frame_start |->
      !coder_active && !buffer_active);

  // Queues never overflow
  a_flight :
  assert property (@(posedge clk) disable iff (rst) int'(flight) <= FLIGHT_MAX);
  a_size_room :
  assert property (@(posedge clk) disable iff (rst) size_push |-> int'(size_level) < SIZE_DEPTH);
  a_record_room :
  assert property (@(posedge clk) disable iff (rst) record_push |->
      int'(record_level) < RECORD_DEPTH);
  a_out_room :
  assert property (@(posedge clk) disable iff (rst) out_push |-> int'(out_level) < OUT_DEPTH);

  // A half line codes at most 225 bits, so the word stage takes every chunk: the first
  // chunk of a slice beside a drained word neither fills a word nor ends the slice
  a_chunk_bound :
  assert property (@(posedge clk) disable iff (clear) chunk_valid |-> int'(chunk_length) <= CHUNK_MAX);
  a_drain_chunk :
  assert property (@(posedge clk) disable iff (clear) chunk_valid && drain |-> !chunk_last);

  // A size is recorded only for a slice whose last word is written
  a_size_complete :
  assert property (@(posedge clk) disable iff (clear) size_push |-> word_valid && word_last);
  a_record_complete :
  assert property (@(posedge clk) disable iff (clear) record_push |-> word_valid && word_last);

  // A group starts only in a free buffer
  a_claim_free :
  assert property (@(posedge clk) disable iff (clear) claim |-> owner[2*claim_buffer+:2] == FREE);

  for (genvar buffer = 0; buffer < 4; buffer++) begin : g_buffer
    // Written only while owned by the fill, read only while owned by the reader, never both
    a_write_owner :
    assert property (@(posedge clk) disable iff (clear) ram_we[buffer] |->
        owner[2*buffer+:2] == FILL);
    a_read_owner :
    assert property (@(posedge clk) disable iff (clear) issue && rd_buffer == buffer |->
        owner[2*buffer+:2] == READ && !ram_we[buffer]);
    a_port_quiet :
    assert property (@(posedge clk) disable iff (clear) ram_ce[buffer] |->
        ram_we[buffer] || (issue && rd_buffer == buffer));

    // Ownership steps once around: free, fill, full, read, free
    a_owner_step :
    assert property (@(posedge clk) disable iff (clear) !$past(
        clear
    ) && owner[2*buffer+:2] != $past(
        owner[2*buffer+:2]
    ) |-> owner[2*buffer+:2] == $past(
        owner[2*buffer+:2]
    ) + 2'd1);

    // Released once, when the last word of its group is taken
    a_release_read :
    assert property (@(posedge clk) disable iff (clear) release_buffer && release_index == buffer |->
        owner[2*buffer+:2] == READ && out_pop && out_last && out_group_last);
    a_free_release :
    assert property (@(posedge clk) disable iff (clear) owner[2*buffer+:2] == READ ##1
        owner[2*buffer+:2] == FREE |-> $past(
        release_buffer
    ) && $past(
        release_index
    ) == buffer);
  end

  // Returned words come from a buffer owned by the reader
  a_read_returns :
  assert property (@(posedge clk) disable iff (clear) read1_valid |->
      owner[2*read1_buffer+:2] == READ);

  // Idle only with nothing in flight and every buffer free
  a_idle_free :
  assert property (@(posedge clk) disable iff (rst) idle |->
      owner == 8'h00 && !m_word_valid && !m_size_valid && flight == 0 && !chunk_valid &&
      !word_valid && !drain);
  a_flush_idle :
  assert property (@(posedge clk) disable iff (rst) flush |=> idle);

  // Operands are still while no line or chunk passes
  a_line_held :
  assert property (@(posedge clk) disable iff (rst) !take |=> $stable(line_data));
  a_line_loaded :
  assert property (@(posedge clk) disable iff (clear) take |=> line_loaded);
  a_chunk_held :
  assert property (@(posedge clk) disable iff (clear) !$past(
      clear
  ) && $changed(
      chunk
  ) |-> chunk_valid);
  a_read_isolated :
  assert property (@(posedge clk) !read1_valid |-> read_word == '0);

  // Sizes leave in slice order
  always @(posedge clk) begin
    if (clear || (frame_start && cfg_alpha)) begin
      have_size_slice <= 1'b0;
    end else if (m_size_valid && m_size_ready) begin
      if (have_size_slice) begin
        a_size_order : assert (m_size_slice == last_size_slice + 18'd1);
      end
      have_size_slice <= 1'b1;
      last_size_slice <= m_size_slice;
    end
  end

  // Words of one slice stay together, slices leave in order, and each slice's words add up
  // to its size record
  always @(posedge clk) begin
    if (clear || (frame_start && cfg_alpha)) begin
      in_slice <= 1'b0;
      word_bytes_seen <= 0;
      have_word_slice <= 1'b0;
      if (clear) begin
        sized.delete();
      end
    end else begin
      if (size_push) begin
        sized.push_back('{slice: word_slice, bytes: slice_bytes});
      end
      if (m_word_valid && m_word_ready) begin
        if (in_slice) begin
          a_slice_whole : assert (m_word_slice == word_slice_seen);
        end else if (have_word_slice) begin
          a_slice_order : assert (m_word_slice == last_word_slice + 18'd1);
        end
        in_slice <= !m_word_last;
        word_slice_seen <= m_word_slice;
        if (m_word_last) begin
          a_slice_sized : assert (sized.size() != 0);
          if (sized.size() != 0) begin
            a_slice_bytes :
            assert (sized[0].slice == m_word_slice &&
                    int'(sized[0].bytes) == word_bytes_seen + int'(m_word_bytes));
            void'(sized.pop_front());
          end
          word_bytes_seen <= 0;
          have_word_slice <= 1'b1;
          last_word_slice <= m_word_slice;
        end else begin
          word_bytes_seen <= word_bytes_seen + int'(m_word_bytes);
        end
      end
    end
  end

  // Cases the tests must reach
  c_all_owned :
  cover property (@(posedge clk) disable iff (clear) owner[1:0] != FREE && owner[3:2] != FREE &&
      owner[5:4] != FREE && owner[7:6] != FREE);
  c_wait_buffer :
  cover property (@(posedge clk) disable iff (clear) s_line_valid && group_start &&
      owner[2*claim_buffer+:2] != FREE);
  c_word_stall :
  cover property (@(posedge clk) disable iff (clear) m_word_valid && !m_word_ready);
  c_read_write :
  cover property (@(posedge clk) disable iff (clear) issue && word_valid);

endmodule

bind rsl_alpha rsl_alpha_chk #(
    .MAX_SLICE_MB(MAX_SLICE_MB)
) u_rsl_alpha_chk (
    .clk(clk),
    .rst(rst),
    .flush(flush),
    .coder_gate_en(coder_gate_en),
    .buffer_gate_en(buffer_gate_en),
    .coder_active(coder_active),
    .buffer_active(buffer_active),
    .idle(idle),
    .frame_start(frame_start),
    .cfg_alpha(cfg_alpha),
    .s_line_valid(s_line_valid),
    .s_line_ready(s_line_ready),
    .s_line_data(s_line_data),
    .s_line_tag(s_line_tag),
    .m_size_valid(m_size_valid),
    .m_size_ready(m_size_ready),
    .m_size_bytes(m_size_bytes),
    .m_size_slice(m_size_slice),
    .m_word_valid(m_word_valid),
    .m_word_ready(m_word_ready),
    .m_word_data(m_word_data),
    .m_word_bytes(m_word_bytes),
    .m_word_last(m_word_last),
    .m_word_slice(m_word_slice),
    .take(take),
    .claim(claim),
    .group_start(group_start_reg),
    .claim_buffer(fill_buffer_reg),
    .flight(flight_reg),
    .chunk_valid(pack_valid),
    .chunk(pack_chunk),
    .chunk_length(pack_length),
    .chunk_last(pack_side[SIDE_LAST]),
    .drain(u_word.drain_reg),
    .line_loaded(u_token.line_valid_reg),
    .line_data(u_token.line_reg),
    .word_valid(word_valid),
    .word_last(word_last),
    .word_slice(word_slice),
    .slice_bytes(slice_bytes),
    .size_push(size_push),
    .size_level(8'(size_level)),
    .owner({u_buf.state_reg[3], u_buf.state_reg[2], u_buf.state_reg[1], u_buf.state_reg[0]}),
    .ram_we(u_buf.ram_we),
    .ram_ce(u_buf.ram_ce),
    .issue(u_buf.issue),
    .rd_buffer(u_buf.rd_buffer_reg),
    .read1_valid(u_buf.read1_valid_reg),
    .read1_buffer(u_buf.read1_buffer_reg),
    .read_word(u_buf.read_word),
    .record_push(u_buf.record_push),
    .record_level(8'(u_buf.record_level)),
    .out_push(u_buf.read2_valid_reg),
    .out_level(u_buf.out_level),
    .release_buffer(u_buf.release_buffer),
    .release_index(u_buf.release_buffer_reg),
    .out_pop(u_buf.out_pop),
    .out_last(u_buf.out_last),
    .out_group_last(u_buf.out_group_last)
);
