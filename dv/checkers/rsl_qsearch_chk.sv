// Scale search checker

module rsl_qsearch_chk #(
    parameter int NUM_COUNTERS = 8
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       flush,
    input logic                       frame_clear,
    input logic                       m_cscale_valid,
    input logic                       m_cscale_ready,
    input logic [ NUM_COUNTERS*7-1:0] m_cscale_data,
    input logic                       s_csize_valid,
    input logic                       s_csize_ready,
    input logic [NUM_COUNTERS*32-1:0] s_csize_data,
    input logic [               17:0] s_csize_slice,
    input logic                       s_csize_round,
    input logic                       m_fscale_valid,
    input logic                       m_fscale_ready,
    input logic [ NUM_COUNTERS*7-1:0] m_fscale_data,
    input logic                       s_fsize_valid,
    input logic                       s_fsize_ready,
    input logic [NUM_COUNTERS*32-1:0] s_fsize_data,
    input logic [               17:0] s_fsize_slice,
    input logic                       s_fsize_round,
    input logic                       m_qscale_valid,
    input logic                       m_qscale_ready,
    input logic [                6:0] m_qscale_data,
    input logic [               17:0] m_qscale_slice,
    input logic                       m_info_valid,
    input logic                       m_info_ready,
    input logic [               95:0] m_info_data,
    input logic                       decide,
    input logic [              127:0] fine_bytes_reg,
    input logic [               15:0] context_coarse,
    input logic [                6:0] context_top,
    input logic [               17:0] context_slice,
    input logic [                6:0] chosen_scale,
    input logic [               95:0] info,
    input logic                       coarse_push,
    input logic                       coarse_s_ready,
    input logic                       s_asize_valid,
    input logic                       s_asize_ready,
    input logic [               13:0] s_asize_bytes,
    input logic [               17:0] s_asize_slice,
    input logic                       frame_active,
    input logic                       start,
    input logic                       alpha_frame,
    input logic                       alpha_held,
    input logic                       alpha_pop,
    input logic                       bracket,
    input logic [               14:0] alpha_extra,
    input logic [               17:0] issue_slice,
    input logic [               39:0] budget,
    input logic [               39:0] fit_budget,
    input logic [               15:0] chosen_bytes,
    input logic [               14:0] context_extra
);

  localparam int ROUNDS = 8 / NUM_COUNTERS;
  localparam int INFO_SCALE_LSB = 18;
  localparam int INFO_BYTES_LSB = 57;
  localparam int INFO_OVERRUN = 74;
  localparam int INFO_ALPHA_LSB = 75;

  int coarse_expected;
  int fine_expected;
  int alpha_expected;
  logic [17:0] held_slice;

  // Every stream holds its offer
  a_cscale_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      m_cscale_valid && !m_cscale_ready |=> m_cscale_valid && $stable(
      m_cscale_data
  ));
  a_fscale_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      m_fscale_valid && !m_fscale_ready |=> m_fscale_valid && $stable(
      m_fscale_data
  ));
  a_qscale_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      m_qscale_valid && !m_qscale_ready |=> m_qscale_valid && $stable(
      m_qscale_data
  ) && $stable(
      m_qscale_slice
  ));
  a_info_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      m_info_valid && !m_info_ready |=> m_info_valid && $stable(
      m_info_data
  ));
  a_csize_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      s_csize_valid && !s_csize_ready |=> s_csize_valid && $stable(
      s_csize_data
  ));
  a_fsize_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      s_fsize_valid && !s_fsize_ready |=> s_fsize_valid && $stable(
      s_fsize_data
  ));

  a_asize_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      s_asize_valid && !s_asize_ready |=> s_asize_valid && $stable(
      s_asize_bytes
  ) && $stable(
      s_asize_slice
  ));

  // Alpha sizes come only in frames with alpha, one per slice and never zero
  a_asize_alpha_frame :
  assert property (@(posedge clk) disable iff (rst || flush)
      frame_active && !start && !alpha_frame |-> !s_asize_valid);
  a_asize_nonzero :
  assert property (@(posedge clk) disable iff (rst || flush)
      s_asize_valid && s_asize_ready |-> s_asize_bytes != 14'd0);
  a_alpha_pop_held :
  assert property (@(posedge clk) disable iff (rst || flush) alpha_pop |-> alpha_held);

  // The budget that the counts are compared with is the slice budget less
  // the alpha bytes and the header growth, or the budget itself without alpha
  a_fit_budget :
  assert property (@(posedge clk) disable iff (rst || flush)
      bracket |-> fit_budget == budget - {25'd0, alpha_extra});
  a_extra_off :
  assert property (@(posedge clk) disable iff (rst || flush)
      bracket && !alpha_frame |-> alpha_extra == 15'd0);

  // The slice size in the record holds the alpha bytes and the longer header
  a_info_bytes :
  assert property (@(posedge clk) disable iff (rst || flush)
      decide |-> info[INFO_BYTES_LSB+:16] == chosen_bytes + {1'b0, context_extra});
  a_info_alpha :
  assert property (@(posedge clk) disable iff (rst || flush)
      decide |-> (context_extra == 15'd0 ? info[INFO_ALPHA_LSB+:14] == 14'd0 :
                  {1'b0, info[INFO_ALPHA_LSB+:14]} + 15'd2 == context_extra));

  // The fine count at the bracket top is the coarse count there
  a_fine_matches_coarse :
  assert property (@(posedge clk) disable iff (rst || flush)
      decide |-> fine_bytes_reg[127:112] == context_coarse);

  // The chosen scale lies in the bracket, and only an unfitting 64 overruns
  a_chosen_in_bracket :
  assert property (@(posedge clk) disable iff (rst || flush)
      decide |-> chosen_scale <= context_top && chosen_scale + 7'd7 >= context_top);
  a_overrun_at_top :
  assert property (@(posedge clk) disable iff (rst || flush)
      decide && info[INFO_OVERRUN] |-> context_top == 7'd64 && chosen_scale == 7'd64);
  a_info_scale :
  assert property (@(posedge clk) disable iff (rst || flush)
      decide |-> info[INFO_SCALE_LSB+:7] == chosen_scale);

  // Coarse queue never overflows
  a_coarse_room :
  assert property (@(posedge clk) disable iff (rst || flush) coarse_push |-> coarse_s_ready);

  // Size records come in slice and round order, fine ones for the slice decided next
  always @(posedge clk) begin
    if (rst || frame_clear) begin
      coarse_expected <= 0;
      fine_expected   <= 0;
      alpha_expected  <= 0;
    end else begin
      if (s_asize_valid && s_asize_ready) begin
        a_alpha_order : assert (int'(s_asize_slice) == alpha_expected);
        alpha_expected <= alpha_expected + 1;
        held_slice <= s_asize_slice;
      end
      if (alpha_pop) begin
        a_alpha_slice : assert (held_slice == issue_slice);
      end
      if (s_csize_valid && s_csize_ready) begin
        a_coarse_order :
        assert (int'(s_csize_slice) == coarse_expected / ROUNDS &&
                int'(s_csize_round) == coarse_expected % ROUNDS);
        coarse_expected <= coarse_expected + 1;
      end
      if (s_fsize_valid && s_fsize_ready) begin
        a_fine_order :
        assert (int'(s_fsize_slice) == fine_expected / ROUNDS &&
                int'(s_fsize_round) == fine_expected % ROUNDS &&
                s_fsize_slice == context_slice);
        fine_expected <= fine_expected + 1;
      end
    end
  end

endmodule

bind rsl_qsearch rsl_qsearch_chk #(
    .NUM_COUNTERS(NUM_COUNTERS)
) u_rsl_qsearch_chk (
    .clk           (clk),
    .rst           (rst),
    .flush         (flush),
    .frame_clear   (frame_clear),
    .m_cscale_valid(m_cscale_valid),
    .m_cscale_ready(m_cscale_ready),
    .m_cscale_data (m_cscale_data),
    .s_csize_valid (s_csize_valid),
    .s_csize_ready (s_csize_ready),
    .s_csize_data  (s_csize_data),
    .s_csize_slice (csize_slice),
    .s_csize_round (csize_round),
    .m_fscale_valid(m_fscale_valid),
    .m_fscale_ready(m_fscale_ready),
    .m_fscale_data (m_fscale_data),
    .s_fsize_valid (s_fsize_valid),
    .s_fsize_ready (s_fsize_ready),
    .s_fsize_data  (s_fsize_data),
    .s_fsize_slice (fsize_slice),
    .s_fsize_round (fsize_round),
    .m_qscale_valid(m_qscale_valid),
    .m_qscale_ready(m_qscale_ready),
    .m_qscale_data (m_qscale_data),
    .m_qscale_slice(m_qscale_slice),
    .m_info_valid  (m_info_valid),
    .m_info_ready  (m_info_ready),
    .m_info_data   (m_info_data),
    .decide        (decide),
    .fine_bytes_reg(fine_bytes_reg),
    .context_coarse(context_coarse),
    .context_top   (context_top),
    .context_slice (context_slice),
    .chosen_scale  (chosen_scale),
    .info          (info),
    .coarse_push   (coarse_push),
    .coarse_s_ready(coarse_s_ready),
    .s_asize_valid (s_asize_valid),
    .s_asize_ready (s_asize_ready),
    .s_asize_bytes (s_asize_bytes),
    .s_asize_slice (asize_slice),
    .frame_active  (frame_active_reg),
    .start         (start_reg),
    .alpha_frame   (alpha_frame_reg),
    .alpha_held    (alpha_held_reg),
    .alpha_pop     (alpha_pop),
    .bracket       (coarse_pop),
    .alpha_extra   (alpha_extra_reg),
    .issue_slice   (issue_slice_reg),
    .budget        (budget_reg),
    .fit_budget    (fit_budget_reg),
    .chosen_bytes  (chosen_bytes),
    .context_extra (context_extra)
);
