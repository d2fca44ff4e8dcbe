// DCT checker

module rsl_dct_chk #(
    parameter int TAG_W = 32,
    parameter int OUT_DEPTH = 5,
    parameter int NUM_LANES = 2,
    parameter int ROW_DATA_W = 16 * 12
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  flush,
    input logic                  cfg_chroma444,
    input logic [ NUM_LANES-1:0] gate_en,
    input logic [ NUM_LANES-1:0] active,
    input logic                  s_row_valid,
    input logic                  s_row_ready,
    input logic [ROW_DATA_W-1:0] s_row_data,
    input logic [     TAG_W-1:0] s_row_tag,
    input logic                  m_coef_valid,
    input logic                  m_coef_ready,
    input logic [      8*32-1:0] m_coef_data,
    input logic [           2:0] m_coef_col,
    input logic [     TAG_W-1:0] m_coef_tag,
    input logic                  m_luma_valid,
    input logic                  m_luma_ready,
    input logic [      8*32-1:0] m_luma_data,
    input logic [           2:0] m_luma_col,
    input logic [     TAG_W-1:0] m_luma_tag,
    input logic                  row_hold,
    input logic                  row3_valid,
    input logic                  land,
    input logic                  land_bank,
    input logic                  issue,
    input logic                  read_bank,
    input logic [           1:0] full,
    input logic                  col1_valid,
    input logic                  col2_valid,
    input logic                  col3_valid,
    input logic [           2:0] out_level,
    input logic                  out_room,
    input logic                  luma_room,
    input logic                  tag_push,
    input logic                  tag_ready,
    input logic                  tag_valid,
    input logic [ NUM_LANES-1:0] lane_row_valid,
    input logic [ NUM_LANES-1:0] lane_land,
    input logic [ NUM_LANES-1:0] lane_read
);

  logic clear;
  logic planar;
  assign clear  = rst || flush;
  assign planar = (NUM_LANES == 3) && cfg_chroma444;

  // Row producer holds its offer
  a_row_hold :
  assert property (@(posedge clk) disable iff (clear) s_row_valid && !s_row_ready |=>
      s_row_valid && $stable(
      s_row_data
  ) && $stable(
      s_row_tag
  ));

  // Coefficient beat held until taken
  a_coef_hold :
  assert property (@(posedge clk) disable iff (clear) m_coef_valid && !m_coef_ready |=>
      m_coef_valid && $stable(
      m_coef_data
  ) && $stable(
      m_coef_col
  ) && $stable(
      m_coef_tag
  ));

  // Luma beat held until taken
  a_luma_hold :
  assert property (@(posedge clk) disable iff (clear) m_luma_valid && !m_luma_ready |=>
      m_luma_valid && $stable(
      m_luma_data
  ) && $stable(
      m_luma_col
  ) && $stable(
      m_luma_tag
  ));

  // Nothing accepted or offered while clearing
  a_clear_ready :
  assert property (@(posedge clk) clear |-> !s_row_ready && !m_coef_valid && !m_luma_valid);

  // Input refused only while the transpose cannot take the landing row. In
  // 4:4:4 on three lanes the line feed decides instead.
  a_ready_rule :
  assert property (@(posedge clk) disable iff (clear) !planar && !s_row_ready |-> row_hold);
  a_hold_rule :
  assert property (@(posedge clk) disable iff (clear) row_hold |-> row3_valid && full[land_bank]);

  // Banks are written only when free and read only when complete
  a_land_free :
  assert property (@(posedge clk) disable iff (clear) land |-> !full[land_bank]);
  a_issue_full :
  assert property (@(posedge clk) disable iff (clear) issue |-> full[read_bank]);

  // Credits cover every column in flight, so the output FIFO never overflows
  a_credit :
  assert property (@(posedge clk) disable iff (clear)
      int'(out_level) + int'(col1_valid) + int'(col2_valid) + int'(col3_valid) <= OUT_DEPTH);
  a_out_room :
  assert property (@(posedge clk) disable iff (clear) col3_valid |-> out_room);

  // A tag waits for every block pair in the unit
  a_tag_room :
  assert property (@(posedge clk) disable iff (clear) tag_push |-> tag_ready);
  a_tag_present :
  assert property (@(posedge clk) disable iff (clear) m_coef_valid |-> tag_valid);

  // Beats leave in column order
  a_col_step :
  assert property (@(posedge clk) disable iff (clear) m_coef_valid && m_coef_ready |=>
      !m_coef_valid || m_coef_col == $past(
      m_coef_col
  ) + 3'd1);
  a_luma_col_step :
  assert property (@(posedge clk) disable iff (clear) m_luma_valid && m_luma_ready |=>
      !m_luma_valid || m_luma_col == $past(
      m_luma_col
  ) + 3'd1);

  // Every beat of a luma pair carries the pair's tag
  a_luma_tag_pair :
  assert property (@(posedge clk) disable iff (clear)
      m_luma_valid && m_luma_ready && m_luma_col != 3'd7 |=> !m_luma_valid || $stable(
      m_luma_tag
  ));

  // Luma pairs leave on their own stream only in 4:4:4 on three lanes
  a_luma_planar :
  assert property (@(posedge clk) disable iff (clear) !planar |-> !m_luma_valid);

  // Power control opens the gate of every lane that asks
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_gate
    a_gate_open :
    assert property (@(posedge clk) disable iff (rst) active[lane] |-> gate_en[lane]);
  end

  // The third lane takes no row, lands nothing and reads nothing in 4:2:2, and
  // its region never asks for its clock
  if (NUM_LANES == 3) begin : g_third
    a_third_idle :
    assert property (@(posedge clk) !cfg_chroma444 |->
        !lane_row_valid[2] && !lane_land[2] && !lane_read[2] && !active[2]);

    // The chroma format changes only while the unit holds nothing. A reset clears the
    // unit at the edge that also resets the format, so the cycle after it is left out.
    a_format_idle :
    assert property (@(posedge clk) disable iff (rst) !$past(
        rst
    ) && $changed(
        cfg_chroma444
    ) |-> $past(
        !active[0]
    ));
  end

  // A block waiting with room in both output FIFOs is read at once
  a_progress :
  assert property (@(posedge clk) disable iff (clear) full[read_bank] && luma_room &&
      int'(out_level) + int'(col1_valid) + int'(col2_valid) + int'(col3_valid) < OUT_DEPTH |->
      issue);

  // Coverage of the stall and full cases
  c_row_hold :
  cover property (@(posedge clk) disable iff (clear) row_hold);
  c_both_full :
  cover property (@(posedge clk) disable iff (clear) full == 2'b11);
  c_credit_stop :
  cover property (@(posedge clk) disable iff (clear) full[read_bank] && !issue);
  c_luma_stop :
  cover property (@(posedge clk) disable iff (clear) full[read_bank] && !luma_room);
  c_luma_stall :
  cover property (@(posedge clk) disable iff (clear) m_luma_valid && !m_luma_ready && m_coef_valid &&
      m_coef_ready);

endmodule

bind rsl_dct rsl_dct_chk #(
    .TAG_W     (TAG_W),
    .OUT_DEPTH (OUT_DEPTH),
    .NUM_LANES (NUM_LANES),
    .ROW_DATA_W(ROW_DATA_W)
) u_rsl_dct_chk (
    .clk           (clk),
    .rst           (rst),
    .flush         (flush),
    .cfg_chroma444 (cfg_chroma444),
    .gate_en       (gate_en),
    .active        (active),
    .s_row_valid   (s_row_valid),
    .s_row_ready   (s_row_ready),
    .s_row_data    (s_row_data),
    .s_row_tag     (s_row_tag),
    .m_coef_valid  (m_coef_valid),
    .m_coef_ready  (m_coef_ready),
    .m_coef_data   (m_coef_data),
    .m_coef_col    (m_coef_col),
    .m_coef_tag    (m_coef_tag),
    .m_luma_valid  (m_luma_valid),
    .m_luma_ready  (m_luma_ready),
    .m_luma_data   (m_luma_data),
    .m_luma_col    (m_luma_col),
    .m_luma_tag    (m_luma_tag),
    .row_hold      (row_hold),
    .row3_valid    (row3_valid_reg),
    .land          (land),
    .land_bank     (land_bank_reg),
    .issue         (issue),
    .read_bank     (read_bank_reg),
    .full          (full_reg),
    .col1_valid    (col1_valid_reg),
    .col2_valid    (col2_valid_reg),
    .col3_valid    (col3_valid_reg),
    .out_level     (out_level),
    .out_room      (out_room),
    .luma_room     (luma_room),
    .tag_push      (tag_push),
    .tag_ready     (tag_ready),
    .tag_valid     (tag_valid),
    .lane_row_valid(lane_row_valid),
    .lane_land     (lane_land),
    .lane_read     (lane_read)
);

// DCT lane isolation checker

module rsl_dct_lane_chk (
    input logic            clk,
    input logic            gate_en,
    input logic            row_hold,
    input logic            row_valid,
    input logic            read_en,
    input logic [8*18-1:0] row_sums,
    input logic [8*16-1:0] coefs
);

  // Three pipeline stages, plus the cycle that $stable looks back on
  localparam int SETTLE = 4;

  int row_quiet = 0;
  int col_quiet = 0;

  // Count enabled edges that clock zeros into each pass
  always_ff @(posedge clk) begin
    if (row_valid) begin
      row_quiet <= 0;
    end else if (gate_en && !row_hold && row_quiet < SETTLE) begin
      row_quiet <= row_quiet + 1;
    end
    if (read_en) begin
      col_quiet <= 0;
    end else if (gate_en && col_quiet < SETTLE) begin
      col_quiet <= col_quiet + 1;
    end
  end

  // Both passes settle once their operands are isolated
  a_row_quiet :
  assert property (@(posedge clk) row_quiet == SETTLE |-> $stable(row_sums));
  a_col_quiet :
  assert property (@(posedge clk) col_quiet == SETTLE |-> $stable(coefs));

endmodule

bind rsl_dct_lane rsl_dct_lane_chk u_rsl_dct_lane_chk (
    .clk      (clk),
    .gate_en  (gate_en),
    .row_hold (row_hold),
    .row_valid(row_valid),
    .read_en  (read_en),
    .row_sums (row_sums),
    .coefs    (coefs)
);

// DCT line feed checker

module rsl_dct_feed_chk (
    input logic        clk,
    input logic        clear,
    input logic        s_valid,
    input logic        s_ready,
    input logic [31:0] s_tag,
    input logic        m_valid,
    input logic        m_take,
    input logic [ 2:0] write_line,
    input logic        left_free,
    input logic        right_free,
    input logic        chroma_tag_push,
    input logic        luma_tag_push
);

  `include "rsl_defs.vh"

  logic        accept;
  logic [31:0] group_tag;

  assign accept = s_valid && s_ready;

  always_ff @(posedge clk) begin
    if (accept && write_line == 3'd0) begin
      group_tag <= s_tag;
    end
  end

  // Producer holds its offer
  a_s_hold :
  assert property (@(posedge clk) disable iff (clear) s_valid && !s_ready |=> s_valid && $stable(
      s_tag
  ));

  // The lanes take only a line half that is present
  a_take_valid :
  assert property (@(posedge clk) disable iff (clear) m_take |-> m_valid);

  // Every line of a group comes under its luma pair's tag
  a_luma_tag :
  assert property (@(posedge clk) disable iff (clear) accept |->
      !s_tag[TAG_COMP] && !s_tag[TAG_PAIR_LSB+1] && !s_tag[TAG_MB_LAST_PAIR]);
  a_group_tag :
  assert property (@(posedge clk) disable iff (clear) accept && write_line != 3'd0 |->
      s_tag == group_tag);

  // Two chroma tags and one luma tag per group
  a_tag_pushes :
  assert property (@(posedge clk) disable iff (clear)
      (chroma_tag_push == (accept && write_line <= 3'd1)) &&
      (luma_tag_push == (accept && write_line == 3'd0)));

  // Coverage of a refused line and of a slot refilled as it empties
  c_refused :
  cover property (@(posedge clk) disable iff (clear) s_valid && !s_ready);
  c_left_refill :
  cover property (@(posedge clk) disable iff (clear) accept && left_free);
  c_right_refill :
  cover property (@(posedge clk) disable iff (clear) accept && right_free);

endmodule

bind rsl_dct_feed rsl_dct_feed_chk u_rsl_dct_feed_chk (
    .clk            (clk),
    .clear          (clear),
    .s_valid        (s_valid),
    .s_ready        (s_ready),
    .s_tag          (s_tag),
    .m_valid        (m_valid),
    .m_take         (m_take),
    .write_line     (write_line_reg),
    .left_free      (left_free),
    .right_free     (right_free),
    .chroma_tag_push(chroma_tag_push),
    .luma_tag_push  (luma_tag_push)
);

// DCT luma pair checker

module rsl_dct_luma_chk (
    input logic clk,
    input logic clear,
    input logic col_valid,
    input logic col_right,
    input logic out_room,
    input logic tag_push,
    input logic tag_ready,
    input logic tag_valid,
    input logic m_valid
);

  // Credits keep room for every right column in flight
  a_out_room :
  assert property (@(posedge clk) disable iff (clear) col_valid && col_right |-> out_room);

  // A tag waits for every line group in the unit
  a_tag_room :
  assert property (@(posedge clk) disable iff (clear) tag_push |-> tag_ready);
  a_tag_present :
  assert property (@(posedge clk) disable iff (clear) m_valid |-> tag_valid);

endmodule

bind rsl_dct_luma rsl_dct_luma_chk u_rsl_dct_luma_chk (
    .clk      (clk),
    .clear    (clear),
    .col_valid(col_valid),
    .col_right(col_right),
    .out_room (out_room),
    .tag_push (tag_push),
    .tag_ready(tag_ready),
    .tag_valid(tag_valid),
    .m_valid  (m_valid)
);
