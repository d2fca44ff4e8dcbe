// Rossland-VENC clock-enable control
module rsl_pwr #(
    parameter NUM_REGIONS = 23
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    flush,
    input  wire [NUM_REGIONS-1:0]  active,
    output wire [NUM_REGIONS-1:0]  gate_en,

    // Activity counter read
    input  wire [4:0]              count_sel,
    output wire [31:0]             count_value
);

  // Placeholder until the unit body lands
  assign gate_en = {NUM_REGIONS{1'b1}};
  assign count_value = 32'd0;

endmodule
