// Alpha cover points of the top-level tests

module tb_alpha_cover (
    input logic     clk,
          tb_ctl_if ctl
);

  import tb_pkg::*;

  int unsigned       seen_count;
  logic              result;
  logic              done;
  logic              done_alpha;
  logic        [3:0] format;
  logic              last_done;
  logic              last_alpha;

  // Take each published result once
  always_ff @(posedge clk) begin
    seen_count <= ctl.result_count;
  end
  assign result = ctl.result_count != seen_count;
  assign done = result && ctl.result_code == RESULT_OK;
  assign done_alpha = done && ctl.result_alpha;
  assign format = ctl.result_format;

  // Remember the result before, for the alpha switch points
  always_ff @(posedge clk) begin
    if (ctl.rst) begin
      last_done  <= 1'b0;
      last_alpha <= 1'b0;
    end else if (result) begin
      last_done  <= ctl.result_code == RESULT_OK;
      last_alpha <= ctl.result_alpha;
    end
  end

  // Alpha frames of both tested formats at every slice width, written out one by one
  // because the simulator merges the points of a generate loop into one
  c_alpha_422_10_sw1 : cover property (@(posedge clk) done_alpha && format == 4'b0000);
  c_alpha_422_10_sw2 : cover property (@(posedge clk) done_alpha && format == 4'b0001);
  c_alpha_422_10_sw4 : cover property (@(posedge clk) done_alpha && format == 4'b0010);
  c_alpha_422_10_sw8 : cover property (@(posedge clk) done_alpha && format == 4'b0011);
  c_alpha_444_12_sw1 : cover property (@(posedge clk) done_alpha && format == 4'b1100);
  c_alpha_444_12_sw2 : cover property (@(posedge clk) done_alpha && format == 4'b1101);
  c_alpha_444_12_sw4 : cover property (@(posedge clk) done_alpha && format == 4'b1110);
  c_alpha_444_12_sw8 : cover property (@(posedge clk) done_alpha && format == 4'b1111);

  // Directed pictures, each coded bit-exact
  c_alpha_opaque :
  cover property (@(posedge clk) done_alpha && ctl.result_case == CASE_ALPHA_OPAQUE);
  c_alpha_transparent :
  cover property (@(posedge clk) done_alpha && ctl.result_case == CASE_ALPHA_TRANSPARENT);
  c_alpha_matte :
  cover property (@(posedge clk) done_alpha && ctl.result_case == CASE_ALPHA_MATTE);
  c_alpha_longest :
  cover property (@(posedge clk) done_alpha && ctl.result_case == CASE_ALPHA_LONGEST);
  c_alpha_steps :
  cover property (@(posedge clk) done_alpha && ctl.result_case == CASE_ALPHA_STEPS);
  c_alpha_overrun :
  cover property (@(posedge clk) done_alpha && ctl.result_case == CASE_ALPHA_OVERRUN);
  c_alpha_narrow_slice :
  cover property (@(posedge clk) done_alpha && ctl.result_case == CASE_ALPHA_NARROW);

  // Errors and aborts that meet the alpha plane
  c_alpha_read_error :
  cover property (@(posedge clk) result && ctl.result_code == RESULT_READ_ERROR &&
                  ctl.result_case == CASE_ALPHA_READ_ERROR);
  c_alpha_abort :
  cover property (@(posedge clk) result && ctl.result_code == RESULT_ABORTED &&
                  ctl.result_case == CASE_ALPHA_ABORT);
  c_alpha_after_reset :
  cover property (@(posedge clk) done_alpha && ctl.result_case == CASE_ALPHA_RESET);
  c_alpha_invalid :
  cover property (@(posedge clk) result && ctl.result_code == RESULT_INVALID && ctl.result_alpha &&
                  ctl.result_case == CASE_ALPHA_INVALID);

  // Alpha frame whose two clock regions were read around it
  c_alpha_regions :
  cover property (@(posedge clk) done_alpha && ctl.result_case == CASE_ALPHA_REGIONS);

  // Alpha switched between two frames that follow each other
  c_alpha_switch_on :
  cover property (@(posedge clk) done_alpha && last_done && !last_alpha &&
                  ctl.result_case == CASE_ALPHA_QUEUE);
  c_alpha_switch_off :
  cover property (@(posedge clk) done && !ctl.result_alpha && last_done && last_alpha &&
                  ctl.result_case == CASE_ALPHA_QUEUE);

  // Alpha off with the alpha fields zero or holding garbage
  c_alpha_off_stride_zero :
  cover property (@(posedge clk) done && !ctl.result_alpha &&
                  ctl.result_case == CASE_ALPHA_STRIDE_ZERO);
  c_alpha_off_ignored :
  cover property (@(posedge clk) done && !ctl.result_alpha &&
                  ctl.result_case == CASE_ALPHA_IGNORED);

endmodule
