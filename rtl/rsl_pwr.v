// Rossland-VENC clock-enable control
module rsl_pwr #(
    parameter NUM_REGIONS = 26,
    parameter HOLD_CYCLES = 16
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   flush,
    input  wire [NUM_REGIONS-1:0] active,
    output wire [NUM_REGIONS-1:0] gate_en,

    // Activity counter read
    input  wire [ 4:0] count_sel,
    output wire [31:0] count_value
);

  localparam HOLD_W = $clog2(HOLD_CYCLES + 1);
  localparam SEL_W = $clog2(NUM_REGIONS);
  localparam [HOLD_W-1:0] HOLD_LOAD = HOLD_CYCLES;

  reg  [     HOLD_W-1:0] hold_reg  [0:NUM_REGIONS-1];
  reg  [           31:0] count_reg [0:NUM_REGIONS-1];
  reg  [           31:0] value_reg;
  wire [NUM_REGIONS-1:0] holding;

  // Check the region count against the 32 ACTIVITY registers
  generate
    if (NUM_REGIONS < 1 || NUM_REGIONS > 32) begin : g_bad_regions
      $error("rsl_pwr: NUM_REGIONS must be 1 to 32, one ACTIVITY register each");
    end
  endgenerate

  genvar region;
  generate
    for (region = 0; region < NUM_REGIONS; region = region + 1) begin : g_region

      // Keep the clock for a short while after activity ends
      always @(posedge clk) begin
        if (rst) begin
          hold_reg[region] <= {HOLD_W{1'b0}};
        end else if (active[region]) begin
          hold_reg[region] <= HOLD_LOAD;
        end else if (hold_reg[region] != {HOLD_W{1'b0}}) begin
          hold_reg[region] <= hold_reg[region] - 1'b1;
        end
      end

      assign holding[region] = (hold_reg[region] != {HOLD_W{1'b0}});

      // Reset and flush need clock edges, so they open every gate
      assign gate_en[region] = active[region] || holding[region] || rst || flush;

      // Count enabled cycles
      always @(posedge clk) begin
        if (rst) begin
          count_reg[region] <= 32'd0;
        end else if (gate_en[region]) begin
          count_reg[region] <= count_reg[region] + 32'd1;
        end
      end

    end
  endgenerate

  // Register the selected counter for the register read
  always @(posedge clk) begin
    if (rst) begin
      value_reg <= 32'd0;
    end else if ({27'd0, count_sel} < NUM_REGIONS) begin
      value_reg <= count_reg[count_sel[SEL_W-1:0]];
    end else begin
      value_reg <= 32'd0;
    end
  end

  assign count_value = value_reg;

endmodule
