// Proxy cover points of the top-level tests

module tb_proxy_cover (
    input logic     clk,
          tb_ctl_if ctl
);

  import tb_pkg::*;

  int unsigned       seen_count;
  int unsigned       seen_passes;
  int unsigned       seen_splits;
  int unsigned       seen_partial;
  int unsigned       seen_aw_stalls;
  int unsigned       seen_w_stalls;
  int unsigned       seen_errors;
  logic              result;
  logic              proxy;
  logic              done;
  logic        [2:0] bits;
  logic        [3:0] code;
  logic        [3:0] format;
  logic              last_done;
  logic              last_proxy;

  // Take each published result and each traffic event once
  always_ff @(posedge clk) begin
    seen_count     <= ctl.result_count;
    seen_passes    <= ctl.proxy_passes;
    seen_splits    <= ctl.proxy_splits;
    seen_partial   <= ctl.proxy_partial_beats;
    seen_aw_stalls <= ctl.proxy_aw_stalls;
    seen_w_stalls  <= ctl.proxy_w_stalls;
    seen_errors    <= ctl.proxy_errors;
  end
  assign result = ctl.result_count != seen_count;
  assign proxy = result && ctl.result_proxy && ctl.result_code != 4'hF;
  assign code = ctl.result_code;
  assign bits = ctl.result_proxy_bits;
  assign done = proxy && code == RESULT_OK && bits == 3'b011;
  assign format = ctl.result_format;

  // Remember the result before, for the switch points
  always_ff @(posedge clk) begin
    if (ctl.rst) begin
      last_done  <= 1'b0;
      last_proxy <= 1'b0;
    end else if (result) begin
      last_done  <= ctl.result_code == RESULT_OK;
      last_proxy <= ctl.result_proxy;
    end
  end

  // Result word of a proxy descriptor: code with bits 6:4 in every row of the outcome table
  c_proxy_both_complete :
  cover property (@(posedge clk) done);
  c_proxy_main_read_error :
  cover property (@(posedge clk) proxy && code == RESULT_READ_ERROR && bits == 3'b000);
  c_proxy_main_write_error :
  cover property (@(posedge clk) proxy && code == RESULT_WRITE_ERROR && bits == 3'b000);
  c_proxy_main_overflow :
  cover property (@(posedge clk) proxy && code == RESULT_OVERFLOW && bits == 3'b000);
  c_proxy_main_aborted :
  cover property (@(posedge clk) proxy && code == RESULT_ABORTED && bits == 3'b000);
  c_proxy_pass_read_error :
  cover property (@(posedge clk) proxy && code == RESULT_READ_ERROR && bits == 3'b101);
  c_proxy_pass_write_error :
  cover property (@(posedge clk) proxy && code == RESULT_WRITE_ERROR && bits == 3'b101);
  c_proxy_pass_overflow :
  cover property (@(posedge clk) proxy && code == RESULT_OVERFLOW && bits == 3'b101);
  c_proxy_pass_aborted :
  cover property (@(posedge clk) proxy && code == RESULT_ABORTED && bits == 3'b101);
  c_proxy_invalid :
  cover property (@(posedge clk) proxy && code == RESULT_INVALID && bits == 3'b000);

  // Both frames in both tested formats at every slice width
  c_proxy_422_10_sw1 :
  cover property (@(posedge clk) done && format == 4'b0000);
  c_proxy_422_10_sw2 :
  cover property (@(posedge clk) done && format == 4'b0001);
  c_proxy_422_10_sw4 :
  cover property (@(posedge clk) done && format == 4'b0010);
  c_proxy_422_10_sw8 :
  cover property (@(posedge clk) done && format == 4'b0011);
  c_proxy_444_12_sw1 :
  cover property (@(posedge clk) done && format == 4'b1100);
  c_proxy_444_12_sw2 :
  cover property (@(posedge clk) done && format == 4'b1101);
  c_proxy_444_12_sw4 :
  cover property (@(posedge clk) done && format == 4'b1110);
  c_proxy_444_12_sw8 :
  cover property (@(posedge clk) done && format == 4'b1111);
  c_proxy_interlaced :
  cover property (@(posedge clk) done && ctl.result_field_mode != 2'(FIELDS_NONE));
  c_proxy_alpha :
  cover property (@(posedge clk) done && ctl.result_alpha);

  // Traffic of the proxy at the ports
  c_proxy_pass_starts :
  cover property (@(posedge clk) ctl.proxy_passes != seen_passes);
  c_proxy_pass_error_response :
  cover property (@(posedge clk) ctl.proxy_errors != seen_errors);
  c_proxy_burst_split_4k :
  cover property (@(posedge clk) ctl.proxy_splits != seen_splits);
  c_proxy_partial_last_beat :
  cover property (@(posedge clk) ctl.proxy_partial_beats != seen_partial);
  c_proxy_aw_backpressure :
  cover property (@(posedge clk) ctl.proxy_aw_stalls != seen_aw_stalls);
  c_proxy_w_backpressure :
  cover property (@(posedge clk) ctl.proxy_w_stalls != seen_w_stalls);

  // Directed cases, each checked against the model
  c_proxy_smallest :
  cover property (@(posedge clk) done && ctl.result_case == CASE_PROXY_SMALL);
  c_proxy_narrow_slice :
  cover property (@(posedge clk) done && ctl.result_case == CASE_PROXY_NARROW);
  c_proxy_fields_34 :
  cover property (@(posedge clk) done && ctl.result_case == CASE_PROXY_FIELDS);
  c_proxy_with_alpha :
  cover property (@(posedge clk) done && ctl.result_case == CASE_PROXY_ALPHA);
  c_proxy_checker_backpressure :
  cover property (@(posedge clk) done && ctl.result_case == CASE_PROXY_CHECKER);
  c_proxy_after_reset :
  cover property (@(posedge clk) done && ctl.result_case == CASE_PROXY_RESET);
  c_proxy_abort_between :
  cover property (@(posedge clk) proxy && code == RESULT_ABORTED && bits == 3'b101 &&
                  ctl.result_case == CASE_PROXY_ABORT_BETWEEN);
  c_proxy_stop_between :
  cover property (@(posedge clk) proxy && code == RESULT_ABORTED && bits == 3'b101 &&
                  ctl.result_case == CASE_PROXY_STOP_BETWEEN);
  c_proxy_stop_in_pass :
  cover property (@(posedge clk) proxy && code == RESULT_ABORTED && bits == 3'b101 &&
                  ctl.result_case == CASE_PROXY_STOP_PASS);
  c_proxy_bit_clear_ignored :
  cover property (@(posedge clk) result && !ctl.result_proxy && ctl.result_code == RESULT_OK &&
                  ctl.result_case == CASE_PROXY_IGNORED);
  c_proxy_bit_clear_zero :
  cover property (@(posedge clk) result && !ctl.result_proxy && ctl.result_code == RESULT_OK &&
                  ctl.result_case == CASE_PROXY_ZERO);

  // Proxy switched between queued descriptors that follow each other
  c_proxy_switch_on :
  cover property (@(posedge clk) done && last_done && !last_proxy &&
                  ctl.result_case == CASE_PROXY_QUEUE);
  c_proxy_switch_off :
  cover property (@(posedge clk) result && !ctl.result_proxy && ctl.result_code == RESULT_OK &&
                  last_done && last_proxy && ctl.result_case == CASE_PROXY_QUEUE);

endmodule
