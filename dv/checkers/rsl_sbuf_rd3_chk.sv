// Slice buffer reader checker, three lanes

module rsl_sbuf_rd3_chk #(
    parameter int CAPACITY = 6,
    parameter int LEVEL_W  = 3,
    parameter int TAG_W    = 104,
    parameter int PAD_LSB  = 102
) (
    input logic               clk,
    input logic               rst,
    input logic               flush,
    input logic               restart,
    input logic [        1:0] read_buf,
    input logic               take_load,
    input logic               take_granted,
    input logic               record_ready,
    input logic               finish_valid,
    input logic [        1:0] finish_buf,
    input logic               release_valid,
    input logic [        1:0] release_buf,
    input logic               scan_valid,
    input logic               issue,
    input logic               scan_fresh,
    input logic [        1:0] scan_phase,
    input logic [        1:0] scan_quads,
    input logic [        2:0] inflight,
    input logic [LEVEL_W-1:0] fifo_level,
    input logic               fifo_valid,
    input logic               out_valid,
    input logic               push,
    input logic               req_valid,
    input logic [       15:0] req_ce,
    input logic [       23:0] req_select,
    input logic [  16*32-1:0] bank_words,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  12*32-1:0] m_data,
    input logic [  TAG_W-1:0] m_tag
);

  localparam int COMP_LAST = TAG_W - 32 + 22;

  logic clear;
  logic [1:0] pad;
  assign clear = rst || flush;
  assign pad   = m_tag[PAD_LSB+:2];

  // A frame start puts the reader back at buffer 0
  a_start_buffer :
  assert property (@(posedge clk) disable iff (clear) restart |=> read_buf == 2'd0);

  // A buffer is taken only when granted, with room for its record
  a_take :
  assert property (@(posedge clk) disable iff (clear) take_load |-> take_granted && record_ready);

  // The last word issued from a buffer releases it in the next cycle, which the next stage
  // counts on when it takes the buffer early
  a_finish_release :
  assert property (@(posedge clk) disable iff (clear) finish_valid |=>
      release_valid && release_buf == $past(
      finish_buf
  ));

  // Reads stay within the FIFO space
  a_credit :
  assert property (@(posedge clk) disable iff (clear) int'(fifo_level) + int'(inflight) <=
      CAPACITY);
  a_issue_scan :
  assert property (@(posedge clk) disable iff (clear) issue |-> scan_valid);
  a_push_room :
  assert property (@(posedge clk) disable iff (clear) push |-> int'(fifo_level) < CAPACITY);

  // A word takes one to three quads, and reads a row exactly when the held row runs out
  a_quads :
  assert property (@(posedge clk) disable iff (clear) scan_valid |-> scan_quads != 2'd0);
  a_fresh :
  assert property (@(posedge clk) disable iff (clear) scan_valid |->
      scan_fresh == (scan_quads > scan_phase));

  // The buffer outputs are isolated from the word between reads
  a_words_isolated :
  assert property (@(posedge clk) !push |-> bank_words == '0);

  // A row read enables all sixteen RAMs and takes each bank of a half for one pair
  always_comb begin
    logic [7:0] selected;
    selected = '0;
    for (int pair = 0; pair < 8; pair++) selected[req_select[3*pair+:3]] = 1'b1;
    if (!clear && req_valid && req_ce != '0) begin
      a_select_distinct : assert (selected == 8'hff && req_ce == 16'hffff);
    end
  end

  // Padding fills only the top of the last word of a component, and it reads as zero
  a_pad_last :
  assert property (@(posedge clk) disable iff (clear) m_valid && pad != 2'd0 |->
      m_tag[COMP_LAST] && pad != 2'd3);
  a_pad_zero :
  assert property (@(posedge clk) disable iff (clear) m_valid && pad == 2'd2 |->
      m_data[12*32-1:4*32] == '0 && m_tag[71:24] == '0);
  a_pad_zero_one :
  assert property (@(posedge clk) disable iff (clear) m_valid && pad == 2'd1 |->
      m_data[12*32-1:8*32] == '0 && m_tag[71:48] == '0);

  // Every stored word has its tag
  a_tag_ready :
  assert property (@(posedge clk) disable iff (clear) fifo_valid |-> out_valid);

  // A padded word of each kind, and a word taken from the held row alone
  c_padded_word :
  cover property (@(posedge clk) disable iff (clear) m_valid && m_ready && pad != 2'd0);
  c_pad_two :
  cover property (@(posedge clk) disable iff (clear) m_valid && m_ready && pad == 2'd2);
  c_pad_one :
  cover property (@(posedge clk) disable iff (clear) m_valid && m_ready && pad == 2'd1);
  c_held_only :
  cover property (@(posedge clk) disable iff (clear) issue && !scan_fresh);

endmodule

bind rsl_sbuf_rd3 rsl_sbuf_rd3_chk #(
    .CAPACITY(CAPACITY),
    .LEVEL_W (FIFO_LEVEL_W),
    .TAG_W   (CORE_SCAN_TAG_W),
    .PAD_LSB (CORE_SCAN_PAD_LSB)
) u_rsl_sbuf_rd3_chk (
    .clk          (clk),
    .rst          (rst),
    .flush        (flush),
    .restart      (restart),
    .read_buf     (read_buf_reg),
    .take_load    (take_load),
    .take_granted (take_granted),
    .record_ready (record_ready),
    .finish_valid (finish_valid),
    .finish_buf   (finish_buf),
    .release_valid(release_valid),
    .release_buf  (release_buf),
    .scan_valid   (scan_valid),
    .issue        (issue),
    .scan_fresh   (scan_fresh),
    .scan_phase   (scan_phase),
    .scan_quads   (scan_quads),
    .inflight     (inflight),
    .fifo_level   (fifo_level),
    .fifo_valid   (fifo_valid),
    .out_valid    (out_valid),
    .push         (bank_valid_reg),
    .req_valid    (req_valid_reg),
    .req_ce       (req_ce),
    .req_select   (req_select_reg),
    .bank_words   (bank_words),
    .m_valid      (m_valid),
    .m_ready      (m_ready),
    .m_data       (m_data),
    .m_tag        (m_tag)
);
