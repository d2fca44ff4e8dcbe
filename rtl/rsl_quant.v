// Rossland-VENC final quantizer
module rsl_quant #(
    parameter NUM_LANES = 2,
    // Coefficient pairs and scan tag, CORE_PAIRS * PAIR_W and CORE_SCAN_TAG_W of rsl_lanes.vh
    parameter SCAN_DATA_W = 4 * NUM_LANES * 32,
    parameter SCAN_TAG_BITS = 24 * NUM_LANES + 32,
    // Levels, CORE_LANES * LEVEL_W
    parameter LEVEL_DATA_W = 8 * NUM_LANES * 15
) (
    input  wire clk,
    input  wire rst,
    input  wire flush,
    input  wire gate_en,
    output wire active,
    output wire idle,

    // Frame
    input wire [511:0] cfg_matrix_y,
    input wire [511:0] cfg_matrix_c,

    // Chosen scale, one record per slice
    input  wire        s_scale_valid,
    output wire        s_scale_ready,
    input  wire [ 6:0] s_scale_data,
    // The slice index is compared with the beat's tag by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [17:0] s_scale_slice,
    /* verilator lint_on UNUSEDSIGNAL */

    // Scan-order coefficients from the coding reader
    input  wire                     s_scan_valid,
    output wire                     s_scan_ready,
    input  wire [  SCAN_DATA_W-1:0] s_scan_data,
    input  wire [SCAN_TAG_BITS-1:0] s_scan_tag,

    // Levels in scan order, level i at bits [15*i +: 15]
    output wire                     m_level_valid,
    input  wire                     m_level_ready,
    output wire [ LEVEL_DATA_W-1:0] m_level_data,
    output wire [SCAN_TAG_BITS-1:0] m_level_tag
);

  `include "rsl_defs.vh"
  `include "rsl_lanes.vh"

  localparam RECIP_W = 17;
  localparam MAG_W = 19;
  localparam PRE_STAGES = 3;
  localparam MUL_STAGES = 2;
  localparam TAG_STAGES = PRE_STAGES + MUL_STAGES;
  localparam RASTER_ALL_W = CORE_PAIRS * SCAN_RASTER_W;
  localparam OUT_W = CORE_LANES * LEVEL_W + CORE_SCAN_TAG_W;
  localparam OUT_DEPTH = 2;
  localparam OUT_LEVEL_W = 2;
  localparam CE_COPIES = 3;
  localparam CE_FRONT = 0;
  localparam CE_PRE = 1;
  localparam CE_MUL = 2;
  localparam FLIGHT_W = 4;
  localparam [OUT_LEVEL_W-1:0] OUT_FULL = 2'd2;
  localparam [FLIGHT_W-1:0] FLIGHT_ZERO = 4'd0;
  localparam [FLIGHT_W-1:0] FLIGHT_ONE = 4'd1;

  integer i;

  // Check the header widths
  generate
    if (SCAN_DATA_W != CORE_PAIRS * PAIR_W || SCAN_TAG_BITS != CORE_SCAN_TAG_W
        || LEVEL_DATA_W != CORE_LANES * LEVEL_W) begin : g_bad_width
      $error("rsl_quant: SCAN_DATA_W, SCAN_TAG_BITS and LEVEL_DATA_W must follow NUM_LANES");
    end
  endgenerate

  wire                          gclk;
  wire                          take;
  wire                          slice_first;
  wire [           SCALE_W-1:0] beat_scale;
  wire [           RECIP_W-1:0] beat_recip;
  wire [ CORE_PAIRS*PAIR_W-1:0] scan_data;
  wire [      RASTER_ALL_W-1:0] scan_raster;
  wire                          scan_chroma;
  wire                          pre_valid;
  wire [  CORE_LANES*MAG_W-1:0] pre_mag;
  wire [        CORE_LANES-1:0] pre_neg;
  wire                          mul_valid;
  wire [CORE_LANES*LEVEL_W-1:0] mul_level;
  wire                          push;
  wire                          out_room;
  wire                          pop;
  wire                          out_valid;
  wire [             OUT_W-1:0] out_data;
  wire [       OUT_LEVEL_W-1:0] out_level;

  reg  [           SCALE_W-1:0] scale_reg;
  reg  [           RECIP_W-1:0] recip_reg       [0:PRE_STAGES-1];
  reg  [   CORE_SCAN_TAG_W-1:0] tag_reg         [0:TAG_STAGES-1];
  reg  [        TAG_STAGES-1:0] stage_valid_reg;
  reg  [         CE_COPIES-1:0] ce_reg;
  reg                           ce_next;
  reg  [          FLIGHT_W-1:0] flight_reg;
  reg  [          FLIGHT_W-1:0] flight_next;
  reg  [       OUT_LEVEL_W-1:0] out_level_next;

  rsl_clkgate u_gate (
      .clk (clk),
      .en  (gate_en),
      .gclk(gclk)
  );

  // Take a beat only with its slice's scale in hand
  assign slice_first   = s_scan_tag[CORE_SCAN_SLICE_FIRST];
  assign s_scan_ready  = ce_reg[CE_FRONT] && gate_en && (!slice_first || s_scale_valid);
  assign s_scale_ready = s_scan_valid && slice_first && ce_reg[CE_FRONT] && gate_en;
  assign take          = s_scan_valid && s_scan_ready;
  assign beat_scale    = slice_first ? s_scale_data : scale_reg;

  always @(posedge gclk) begin
    if (take && slice_first) begin
      scale_reg <= s_scale_data;
    end
  end

  rsl_rs_rom u_rs_rom (
      .scale(beat_scale),
      .recip(beat_recip)
  );

  // Zero the weighting inputs while no beat is offered. The coding port shows a stale entry once
  // its read-ahead queue runs empty, and its tag moves on to the next group before the data.
  assign scan_data   = s_scan_data & {CORE_PAIRS * PAIR_W{s_scan_valid}};
  assign scan_raster = s_scan_tag[0+:RASTER_ALL_W] & {RASTER_ALL_W{s_scan_valid}};
  assign scan_chroma = s_scan_tag[CORE_SCAN_COMP] && s_scan_valid;

  // Weight each coefficient by its matrix entry
  rsl_qpre u_qpre (
      .clk         (gclk),
      .rst         (rst),
      .flush       (flush),
      .ce          (ce_reg[CE_PRE]),
      .cfg_matrix_y(cfg_matrix_y),
      .cfg_matrix_c(cfg_matrix_c),
      .s_valid     (take),
      .s_data      (scan_data[0+:PAIRS*PAIR_W]),
      .s_raster    (scan_raster[0+:PAIRS*SCAN_RASTER_W]),
      .s_chroma    (scan_chroma),
      .m_valid     (pre_valid),
      .m_mag       (pre_mag[0+:LANES*MAG_W]),
      .m_neg       (pre_neg[0+:LANES])
  );

  // Weight pairs 8 to 11 in a second 8-pair weighting unit, its top four pairs held at zero.
  // Synthesis removes the logic of the unused top lanes.
  generate
    if (NUM_LANES == 3) begin : g_qpre_high
      localparam HIGH_PAIRS = CORE_PAIRS - PAIRS;
      localparam HIGH_LANES = CORE_LANES - LANES;

      // The top lanes weight the zeroed pairs
      /* verilator lint_off UNUSEDSIGNAL */
      wire                   high_valid;
      wire [LANES*MAG_W-1:0] high_mag;
      wire [      LANES-1:0] high_neg;
      /* verilator lint_on UNUSEDSIGNAL */

      rsl_qpre u_qpre_high (
          .clk(gclk),
          .rst(rst),
          .flush(flush),
          .ce(ce_reg[CE_PRE]),
          .cfg_matrix_y(cfg_matrix_y),
          .cfg_matrix_c(cfg_matrix_c),
          .s_valid(take),
          .s_data({
            {(PAIRS - HIGH_PAIRS) * PAIR_W{1'b0}}, scan_data[PAIRS*PAIR_W+:HIGH_PAIRS*PAIR_W]
          }),
          .s_raster({
            {(PAIRS - HIGH_PAIRS) * SCAN_RASTER_W{1'b0}},
            scan_raster[PAIRS*SCAN_RASTER_W+:HIGH_PAIRS*SCAN_RASTER_W]
          }),
          .s_chroma(scan_chroma),
          .m_valid(high_valid),
          .m_mag(high_mag),
          .m_neg(high_neg)
      );

      assign pre_mag[LANES*MAG_W+:HIGH_LANES*MAG_W] = high_mag[0+:HIGH_LANES*MAG_W];
      assign pre_neg[LANES+:HIGH_LANES] = high_neg[0+:HIGH_LANES];
    end
  endgenerate

  // Track beats beside the lanes
  always @(posedge gclk) begin
    if (rst || flush) begin
      stage_valid_reg <= {TAG_STAGES{1'b0}};
    end else if (ce_reg[CE_FRONT]) begin
      stage_valid_reg <= {stage_valid_reg[TAG_STAGES-2:0], take};
    end
  end

  // Carry each beat's reciprocal and tag beside the lanes
  // A stage loads only with a beat, so the scale multipliers keep their reciprocal operand while
  // the scale record or the tag moves between beats.
  always @(posedge gclk) begin
    if (ce_reg[CE_FRONT]) begin
      if (take) begin
        recip_reg[0] <= beat_recip;
        tag_reg[0]   <= s_scan_tag;
      end
      for (i = 1; i < PRE_STAGES; i = i + 1) begin
        if (stage_valid_reg[i-1]) begin
          recip_reg[i] <= recip_reg[i-1];
        end
      end
      for (i = 1; i < TAG_STAGES; i = i + 1) begin
        if (stage_valid_reg[i-1]) begin
          tag_reg[i] <= tag_reg[i-1];
        end
      end
    end
  end

  // Apply the slice's scale
  rsl_qmul #(
      .NUM_LANES(NUM_LANES)
  ) u_qmul (
      .clk    (gclk),
      .rst    (rst),
      .flush  (flush),
      .ce     (ce_reg[CE_MUL]),
      .s_valid(pre_valid),
      .s_mag  (pre_mag),
      .s_neg  (pre_neg),
      .s_recip(recip_reg[PRE_STAGES-1]),
      .m_valid(mul_valid),
      .m_level(mul_level)
  );

  // Hold finished beats while the coder is busy
  assign push = ce_reg[CE_MUL] && mul_valid;
  assign pop  = out_valid && m_level_ready;

  rsl_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (gclk),
      .rst    (rst || flush),
      .s_valid(push),
      .s_ready(out_room),
      .s_data ({tag_reg[TAG_STAGES-1], mul_level}),
      .m_valid(out_valid),
      .m_ready(m_level_ready),
      .m_data (out_data),
      .level  (out_level)
  );

  // Stall the lanes one cycle ahead of a full output FIFO
  always @(*) begin
    out_level_next = out_level;
    if (push && !pop) begin
      out_level_next = out_level + 2'd1;
    end else if (pop && !push) begin
      out_level_next = out_level - 2'd1;
    end
    ce_next     = (out_level_next != OUT_FULL);

    flight_next = flight_reg;
    if (take && !(push && out_room)) begin
      flight_next = flight_reg + FLIGHT_ONE;
    end else if (push && out_room && !take) begin
      flight_next = flight_reg - FLIGHT_ONE;
    end
  end

  always @(posedge gclk) begin
    if (rst || flush) begin
      ce_reg     <= {CE_COPIES{1'b1}};
      flight_reg <= FLIGHT_ZERO;
    end else begin
      ce_reg     <= {CE_COPIES{ce_next}};
      flight_reg <= flight_next;
    end
  end

  assign m_level_valid = out_valid;
  assign m_level_data  = out_data[0+:CORE_LANES*LEVEL_W];
  assign m_level_tag   = out_data[CORE_LANES*LEVEL_W+:CORE_SCAN_TAG_W];
  assign idle          = (flight_reg == FLIGHT_ZERO) && !out_valid;
  assign active        = !idle || s_scan_valid;

endmodule
