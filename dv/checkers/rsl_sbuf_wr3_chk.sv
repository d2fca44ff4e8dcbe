// Slice buffer fill checker, three lanes

module rsl_sbuf_wr3_chk (
    input logic        clk,
    input logic        rst,
    input logic        flush,
    input logic        restart,
    input logic [ 3:0] granted,
    input logic        cfg_chroma444,
    input logic [ 1:0] coef_buf,
    input logic [ 1:0] luma_buf,
    input logic        coef_accept,
    input logic        coef_half,
    input logic        skid_valid,
    input logic        skid_pair,
    input logic        luma_issue,
    input logic        luma_clash,
    input logic [ 1:0] wr_valid,
    input logic [ 3:0] wr_buf,
    input logic [31:0] wr_ce,
    input logic [ 3:0] coef_done,
    input logic [ 3:0] luma_done,
    input logic        release_valid
);

  logic clear;
  assign clear = rst || flush;

  // A frame start puts both streams back at buffer 0
  a_start_buffer :
  assert property (@(posedge clk) disable iff (clear) restart |=> coef_buf == 2'd0 &&
      luma_buf == 2'd0);

  // A luma column enters its pipeline only into a fill buffer and never beside a Cb/Cr column
  // bound for the same half of the same buffer. Neither stream enters a buffer whose group it
  // has finished while the other stream is still writing it.
  a_luma_granted :
  assert property (@(posedge clk) disable iff (clear) luma_issue |-> granted[luma_buf]);
  a_luma_apart :
  assert property (@(posedge clk) disable iff (clear) luma_issue && coef_accept &&
      coef_buf == luma_buf |-> coef_half != skid_pair);
  a_coef_lap :
  assert property (@(posedge clk) disable iff (clear) coef_accept |-> !coef_done[coef_buf]);
  a_luma_lap :
  assert property (@(posedge clk) disable iff (clear) luma_issue |-> !luma_done[luma_buf]);
  a_luma_only_444 :
  assert property (@(posedge clk) disable iff (clear) skid_valid |-> cfg_chroma444);

  // Each stream writes the eight RAMs of one half, and the two never share a RAM
  for (genvar port = 0; port < 2; port++) begin : g_port
    a_half :
    assert property (@(posedge clk) disable iff (clear) wr_valid[port] |->
        wr_ce[16*port+:16] == 16'h00ff || wr_ce[16*port+:16] == 16'hff00);
    a_idle_ce :
    assert property (@(posedge clk) disable iff (clear) !wr_valid[port] |->
        wr_ce[16*port+:16] == 16'h0000);
  end
  a_apart :
  assert property (@(posedge clk) disable iff (clear) wr_valid == 2'b11 &&
      wr_buf[1:0] == wr_buf[3:2] |-> (wr_ce[15:0] & wr_ce[31:16]) == 16'h0000);

  // A buffer that both streams have finished is released at once
  a_done_apart :
  assert property (@(posedge clk) disable iff (clear) (coef_done & luma_done) == 4'b0000);
  a_done_single :
  assert property (@(posedge clk) disable iff (clear) !cfg_chroma444 |-> coef_done == 4'b0000);

  // Sixteen pairs written in one cycle, and a luma column held back by a Cb/Cr column
  c_write_peak :
  cover property (@(posedge clk) disable iff (clear) wr_valid == 2'b11);
  c_luma_wait :
  cover property (@(posedge clk) disable iff (clear) skid_valid && luma_clash);
  c_release :
  cover property (@(posedge clk) disable iff (clear) release_valid && cfg_chroma444);

endmodule

bind rsl_sbuf_wr3 rsl_sbuf_wr3_chk u_rsl_sbuf_wr3_chk (
    .clk          (clk),
    .rst          (rst),
    .flush        (flush),
    .restart      (restart),
    .granted      (granted),
    .cfg_chroma444(cfg_chroma444),
    .coef_buf     (coef_buf_reg),
    .luma_buf     (luma_buf_reg),
    .coef_accept  (coef_accept),
    .coef_half    (s_coef_tag[1]),
    .skid_valid   (skid_valid),
    .skid_pair    (skid_pair),
    .luma_issue   (luma_issue),
    .luma_clash   (luma_clash),
    .wr_valid     (wr_valid),
    .wr_buf       (wr_buf),
    .wr_ce        (wr_ce),
    .coef_done    (coef_done_reg),
    .luma_done    (luma_done_reg),
    .release_valid(release_valid)
);
