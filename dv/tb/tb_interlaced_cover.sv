// Interlaced cover points of the top-level tests

module tb_interlaced_cover (
    input logic     clk,
          tb_ctl_if ctl
);

  import tb_pkg::*;

  int unsigned       seen_count;
  int unsigned       seen_changes;
  logic              result;
  logic              done;
  logic              done_fields;
  logic        [3:0] format;
  logic              last_done;
  logic        [1:0] last_mode;

  // Take each published result once
  always_ff @(posedge clk) begin
    seen_count   <= ctl.result_count;
    seen_changes <= ctl.field_changes_in_flight;
  end
  assign result = ctl.result_count != seen_count;
  assign done = result && ctl.result_code == RESULT_OK;
  assign done_fields = done && ctl.result_field_mode != 2'(FIELDS_NONE);
  assign format = ctl.result_format;

  // Remember the result before, for the switch points
  always_ff @(posedge clk) begin
    if (ctl.rst) begin
      last_done <= 1'b0;
      last_mode <= 2'(FIELDS_NONE);
    end else if (result) begin
      last_done <= ctl.result_code == RESULT_OK;
      last_mode <= ctl.result_field_mode;
    end
  end

  // Interlaced frames of both tested formats at every slice width, and both field orders
  c_il_422_10_sw1 :
  cover property (@(posedge clk) done_fields && format == 4'b0000);
  c_il_422_10_sw2 :
  cover property (@(posedge clk) done_fields && format == 4'b0001);
  c_il_422_10_sw4 :
  cover property (@(posedge clk) done_fields && format == 4'b0010);
  c_il_422_10_sw8 :
  cover property (@(posedge clk) done_fields && format == 4'b0011);
  c_il_444_12_sw1 :
  cover property (@(posedge clk) done_fields && format == 4'b1100);
  c_il_444_12_sw2 :
  cover property (@(posedge clk) done_fields && format == 4'b1101);
  c_il_444_12_sw4 :
  cover property (@(posedge clk) done_fields && format == 4'b1110);
  c_il_444_12_sw8 :
  cover property (@(posedge clk) done_fields && format == 4'b1111);
  c_il_top_first :
  cover property (@(posedge clk) done && ctl.result_field_mode == 2'(FIELDS_TOP_FIRST));
  c_il_bottom_first :
  cover property (@(posedge clk) done && ctl.result_field_mode == 2'(FIELDS_BOTTOM_FIRST));

  // The read master moves to the second field with bursts of the first still in flight
  c_il_change_in_flight :
  cover property (@(posedge clk) ctl.field_changes_in_flight != seen_changes);

  // Directed pictures, each coded bit-exact
  c_il_odd_height :
  cover property (@(posedge clk) done_fields && ctl.result_case == CASE_FIELD_ODD);
  c_il_wide_min_target :
  cover property (@(posedge clk) done_fields && ctl.result_case == CASE_FIELD_WIDE);
  c_il_narrow_slice :
  cover property (@(posedge clk) done_fields && ctl.result_case == CASE_FIELD_NARROW);
  c_il_pattern :
  cover property (@(posedge clk) done_fields && ctl.result_case == CASE_FIELD_PATTERN);
  c_il_noise_low :
  cover property (@(posedge clk) done_fields && ctl.result_case == CASE_FIELD_NOISE);
  c_il_alpha :
  cover property (@(posedge clk) done_fields && ctl.result_alpha &&
                  ctl.result_case == CASE_FIELD_ALPHA);

  // Errors and aborts in the second coded field, and a reset in an interlaced frame
  c_il_read_error_second :
  cover property (@(posedge clk) result && ctl.result_code == RESULT_READ_ERROR &&
                  ctl.result_case == CASE_FIELD_READ_ERROR);
  c_il_abort_second :
  cover property (@(posedge clk) result && ctl.result_code == RESULT_ABORTED &&
                  ctl.result_case == CASE_FIELD_ABORT);
  c_il_after_reset :
  cover property (@(posedge clk) done_fields && ctl.result_case == CASE_FIELD_RESET);

  // Scan switched between two frames that follow each other, queued and after gating
  c_il_switch_on :
  cover property (@(posedge clk) done_fields && last_done && last_mode == 2'(FIELDS_NONE) &&
                  ctl.result_case == CASE_FIELD_QUEUE);
  c_il_switch_off :
  cover property (@(posedge clk) done && ctl.result_field_mode == 2'(FIELDS_NONE) && last_done &&
                  last_mode != 2'(FIELDS_NONE) && ctl.result_case == CASE_FIELD_QUEUE);
  c_il_switch_gated :
  cover property (@(posedge clk) done && ctl.result_field_mode == 2'(FIELDS_NONE) && last_done &&
                  last_mode != 2'(FIELDS_NONE) && ctl.result_case == CASE_FIELD_GATED);

  // Bottom-first bit alone, coded progressive
  c_il_order_alone :
  cover property (@(posedge clk) done && ctl.result_field_mode == 2'(FIELDS_NONE) &&
                  ctl.result_case == CASE_FIELD_ORDER_ALONE);

endmodule
