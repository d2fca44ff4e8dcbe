// Slice buffer reader checker

module rsl_sbuf_rd_chk #(
    parameter int CAPACITY = 6,
    parameter int LEVEL_W  = 3
) (
    input logic               clk,
    input logic               rst,
    input logic               flush,
    input logic               restart,
    input logic [        1:0] read_buf,
    input logic               take_load,
    input logic               take_granted,
    input logic               record_ready,
    input logic               scan_valid,
    input logic               issue,
    input logic [        2:0] inflight,
    input logic [LEVEL_W-1:0] fifo_level,
    input logic               fifo_valid,
    input logic               out_valid,
    input logic               push,
    input logic               req_valid,
    input logic [       11:0] req_ce,
    input logic [    8*4-1:0] req_select,
    input logic [  12*32-1:0] bank_words,
    input logic [    8*4-1:0] bank_select
);

  logic clear;
  assign clear = rst || flush;

  // A frame start puts the reader back at buffer 0
  a_start_buffer :
  assert property (@(posedge clk) disable iff (clear) restart |=> read_buf == 2'd0);

  // A buffer is taken only when granted, with room for its record
  a_take :
  assert property (@(posedge clk) disable iff (clear) take_load |-> take_granted && record_ready);

  // Reads stay within the FIFO space
  a_credit :
  assert property (@(posedge clk) disable iff (clear) int'(fifo_level) + int'(inflight) <=
      CAPACITY);
  a_issue_scan :
  assert property (@(posedge clk) disable iff (clear) issue |-> scan_valid);
  a_push_room :
  assert property (@(posedge clk) disable iff (clear) push |-> int'(fifo_level) < CAPACITY);

  // The pair select is isolated from the buffer outputs between beats
  a_words_isolated :
  assert property (@(posedge clk) !push |-> bank_words == '0);

  // Every request reads each enabled RAM for exactly one pair of the beat
  always_comb begin
    logic [11:0] selected;
    selected = '0;
    for (int pair = 0; pair < 8; pair++) begin
      if (req_select[pair*4+:4] < 4'd12) selected[req_select[pair*4+:4]] = 1'b1;
    end
    if (!clear && req_valid) begin
      a_select_distinct : assert (selected == req_ce && $countones(req_ce) == 8);
    end
  end

  // Every pair select names one of the twelve words, before the first beat too
  for (genvar pair = 0; pair < 8; pair++) begin : g_select
    a_select_range :
    assert property (@(posedge clk) disable iff (rst) bank_select[pair*4+:4] < 4'd12);
  end

  // Every stored beat has its tag
  a_tag_ready :
  assert property (@(posedge clk) disable iff (clear) fifo_valid |-> out_valid);

endmodule

bind rsl_sbuf_rd rsl_sbuf_rd_chk #(
    .CAPACITY(CAPACITY),
    .LEVEL_W (FIFO_LEVEL_W)
) u_rsl_sbuf_rd_chk (
    .clk         (clk),
    .rst         (rst),
    .flush       (flush),
    .restart     (restart),
    .read_buf    (read_buf_reg),
    .take_load   (take_load),
    .take_granted(take_granted),
    .record_ready(record_ready),
    .scan_valid  (scan_valid),
    .issue       (issue),
    .inflight    (inflight),
    .fifo_level  (fifo_level),
    .fifo_valid  (fifo_valid),
    .out_valid   (out_valid),
    .push        (bank_valid_reg),
    .req_valid   (req_valid_reg),
    .req_ce      (req_ce_reg),
    .req_select  (req_select_reg),
    .bank_words  (bank_words),
    .bank_select (bank_select_reg)
);
