// Alpha cover points of the long top-level tests

module tb_alpha_long_cover (
    input logic     clk,
          tb_ctl_if ctl
);

  import tb_pkg::*;

  int unsigned seen_count;

  always_ff @(posedge clk) begin
    seen_count <= ctl.result_count;
  end

  // Kept out of tb_alpha_cover.sv because make coverage merges only the short runs, which
  // have no 8K frame
  c_alpha_large_frame :
  cover property (@(posedge clk) ctl.result_count != seen_count && ctl.result_code == RESULT_OK &&
                  ctl.result_alpha && ctl.result_case == CASE_ALPHA_LARGE);

endmodule
