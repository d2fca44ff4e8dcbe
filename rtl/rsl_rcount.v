// Rossland-VENC exact bit counter bank
module rsl_rcount #(
    parameter NUM_COUNTERS = 8,
    parameter NUM_LANES = 2
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    flush,
    input  wire [NUM_COUNTERS-1:0] gate_en,
    output wire [NUM_COUNTERS-1:0] active,
    output wire                    idle,

    // Frame
    input wire [511:0] cfg_matrix_y,
    input wire [511:0] cfg_matrix_c,

    // Scale of each counter, one record per slice and round
    input  wire                      s_scale_valid,
    output wire                      s_scale_ready,
    input  wire [NUM_COUNTERS*7-1:0] s_scale_data,

    // Scan-order coefficients
    input  wire                       s_scan_valid,
    output wire                       s_scan_ready,
    input  wire [ 4*NUM_LANES*32-1:0] s_scan_data,
    input  wire [24*NUM_LANES+32-1:0] s_scan_tag,

    // Luma and chroma bytes of each counter, one record per slice and round
    output wire                       m_size_valid,
    input  wire                       m_size_ready,
    output wire [NUM_COUNTERS*32-1:0] m_size_data,
    output wire [               17:0] m_size_slice,
    output wire                       m_size_round,
    output wire                       m_size_frame_last
);

  // Latency 16 cycles from the slice's last beat to its size record

  `include "rsl_defs.vh"
  `include "rsl_lanes.vh"

  localparam SCALES_W = NUM_COUNTERS * SCALE_W;
  localparam SIZES_W = NUM_COUNTERS * SIZE_W;
  localparam RASTER_ALL_W = CORE_PAIRS * SCAN_RASTER_W;
  localparam RECIP_W = 17;
  localparam MAG_W = 19;
  localparam BYTES_W = 16;
  localparam QPRE_STAGES = 3;
  localparam COUNTER_STAGES = 11;
  localparam END_STAGES = QPRE_STAGES + COUNTER_STAGES;
  // Two cycles of margin keep the gates open after the last beat, also when
  // the clock enables come one cycle after active
  localparam DRAIN_CYCLES = END_STAGES + 3;
  localparam DRAIN_W = 5;
  localparam [DRAIN_W-1:0] DRAIN_START = DRAIN_CYCLES;
  localparam RECORD_DEPTH = 2;
  localparam SIZE_DEPTH = 2;
  localparam SIZE_LEVEL_W = 2;
  localparam META_W = SLICE_W + 2 + NUM_COUNTERS;
  localparam SIZE_RECORD_W = SIZES_W + SLICE_W + 2;
  localparam OPERAND_GROUPS = 4;
  localparam OPERAND_ENS_W = NUM_COUNTERS * OPERAND_GROUPS;

  // Seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                     1:0] record_level;
  wire                            meta_ready;
  wire                            meta_valid;
  wire [                     1:0] meta_level;
  wire                            size_s_ready;
  wire [        NUM_COUNTERS-1:0] counter_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // Scale records
  wire                            record_valid;
  wire                            record_ready;
  wire [            SCALES_W-1:0] record_data;

  // Size records and their slice information
  wire                            meta_push;
  wire [              META_W-1:0] meta_data;
  wire                            size_push;
  wire [       SIZE_RECORD_W-1:0] size_record;
  wire [       SIZE_RECORD_W-1:0] size_out;
  wire [        SIZE_LEVEL_W-1:0] size_level;

  // Input stage and weighting
  wire                            accept;
  wire                            qpre_valid;
  wire [    CORE_LANES*MAG_W-1:0] qpre_mag;
  wire [          CORE_LANES-1:0] qpre_neg;
  wire [        NUM_COUNTERS-1:0] counter_valid;
  wire [NUM_COUNTERS*BYTES_W-1:0] counter_luma;
  wire [NUM_COUNTERS*BYTES_W-1:0] counter_chroma;
  wire [        NUM_COUNTERS-1:0] counter_clk;
  wire                            counter_clear;
  wire [NUM_COUNTERS*RECIP_W-1:0] recip;

  reg                             pass_open_reg;
  reg  [            SCALES_W-1:0] pass_scale_reg;
  reg  [        SIZE_LEVEL_W-1:0] inflight_reg;
  reg                             in_valid_reg;
  reg  [   CORE_PAIRS*PAIR_W-1:0] in_data_reg;
  reg  [        RASTER_ALL_W-1:0] in_raster_reg;
  reg                             in_chroma_reg;
  reg                             in_first_reg;
  reg                             in_last_reg;
  reg                             in_slice_first_reg;
  reg                             in_slice_last_reg;
  reg  [             SLICE_W-1:0] in_slice_reg;
  reg                             in_round_reg;
  reg                             in_frame_last_reg;
  reg  [         QPRE_STAGES-1:0] side_valid_reg;
  reg  [          CORE_LANES-1:0] side_dc_reg          [0:QPRE_STAGES-1];
  reg  [         QPRE_STAGES-1:0] side_chroma_reg;
  reg  [         QPRE_STAGES-1:0] side_first_reg;
  reg  [         QPRE_STAGES-1:0] side_last_reg;
  reg  [         QPRE_STAGES-1:0] side_slice_first_reg;
  reg  [         QPRE_STAGES-1:0] side_slice_last_reg;
  reg  [            SCALES_W-1:0] side_scale_reg       [0:QPRE_STAGES-2];
  reg  [NUM_COUNTERS*RECIP_W-1:0] recip_reg;
  reg  [        NUM_COUNTERS-1:0] used_reg;
  // Keep the enable copies as separate flops. Synthesis would otherwise merge a
  // counter's four copies into one flop that loads all 320 isolation gates.
  (* keep *)
  reg  [       OPERAND_ENS_W-1:0] operand_en_reg;
  reg  [          END_STAGES-1:0] end_reg;
  reg  [NUM_COUNTERS*DRAIN_W-1:0] drain_reg;
  reg  [                     1:0] clear_hold_reg;

  // Take a record for every pass
  rsl_fifo #(
      .WIDTH(SCALES_W),
      .DEPTH(RECORD_DEPTH)
  ) u_record (
      .clk    (clk),
      .rst    (rst || flush),
      .s_valid(s_scale_valid && !rst && !flush),
      .s_ready(record_ready),
      .s_data (s_scale_data),
      .m_valid(record_valid),
      .m_ready(accept && !pass_open_reg),
      .m_data (record_data),
      .level  (record_level)
  );

  assign s_scale_ready = record_ready && !rst && !flush;

  // Accept beats while the pass has a record and a size slot is free
  assign s_scan_ready = !rst && !flush && (pass_open_reg || record_valid) &&
      ({1'b0, inflight_reg} + {1'b0, size_level} < SIZE_DEPTH);
  assign accept = s_scan_valid && s_scan_ready;

  always @(posedge clk) begin
    if (rst || flush) begin
      pass_open_reg <= 1'b0;
      in_valid_reg  <= 1'b0;
      inflight_reg  <= {SIZE_LEVEL_W{1'b0}};
    end else begin
      in_valid_reg <= accept;
      if (accept) begin
        pass_open_reg <= !s_scan_tag[CORE_SCAN_SLICE_LAST];
      end
      case ({
        accept && s_scan_tag[CORE_SCAN_SLICE_LAST], size_push
      })
        2'b10:   inflight_reg <= inflight_reg + 1'b1;
        2'b01:   inflight_reg <= inflight_reg - 1'b1;
        default: inflight_reg <= inflight_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      in_data_reg        <= s_scan_data;
      in_raster_reg      <= s_scan_tag[SCAN_RASTER_LSB+:RASTER_ALL_W];
      in_chroma_reg      <= s_scan_tag[CORE_SCAN_COMP];
      in_first_reg       <= s_scan_tag[CORE_SCAN_COMP_FIRST];
      in_last_reg        <= s_scan_tag[CORE_SCAN_COMP_LAST];
      in_slice_first_reg <= !pass_open_reg;
      in_slice_last_reg  <= s_scan_tag[CORE_SCAN_SLICE_LAST];
      in_slice_reg       <= s_scan_tag[CORE_SCAN_SLICE_LSB+:SLICE_W];
      in_round_reg       <= s_scan_tag[CORE_SCAN_ROUND];
      in_frame_last_reg  <= s_scan_tag[CORE_SCAN_FRAME_LAST];
    end
    if (accept && !pass_open_reg) begin
      pass_scale_reg <= record_data;
    end
  end

  // Weight the beat once for every counter
  rsl_qpre #(
      .NUM_LANES(NUM_LANES)
  ) u_qpre (
      .clk         (clk),
      .rst         (rst),
      .flush       (flush),
      .ce          (1'b1),
      .cfg_matrix_y(cfg_matrix_y),
      .cfg_matrix_c(cfg_matrix_c),
      .s_valid     (in_valid_reg),
      .s_data      (in_data_reg),
      .s_raster    (in_raster_reg),
      .s_chroma    (in_chroma_reg),
      .m_valid     (qpre_valid),
      .m_mag       (qpre_mag),
      .m_neg       (qpre_neg)
  );

  // Carry the beat flags and the pass scales alongside
  wire [CORE_LANES-1:0] lane_pad;
  reg  [CORE_LANES-1:0] in_dc;
  always @(*) begin : dc_lanes
    integer lane;
    for (lane = 0; lane < CORE_LANES; lane = lane + 1) begin
      in_dc[lane] = ~|in_raster_reg[SCAN_RASTER_W*(lane/2)+:SCAN_RASTER_W] && !lane_pad[lane];
    end
  end

  // Carry the padding of a last beat on three lanes. The reader leaves the raster
  // indices of padded lanes undefined, so a padded lane must not pass for a DC one.
  wire [CORE_SCAN_PAD_W-1:0] side_pad;
  genvar glane;
  generate
    if (NUM_LANES == 3) begin : g_pad
      reg [CORE_SCAN_PAD_W-1:0] in_pad_reg;
      reg [CORE_SCAN_PAD_W-1:0] side_pad_reg[0:QPRE_STAGES-1];

      always @(posedge clk) begin : pad_stages
        integer stage;
        if (accept) begin
          in_pad_reg <= s_scan_tag[CORE_SCAN_PAD_LSB+:CORE_SCAN_PAD_W];
        end
        if (in_valid_reg) begin
          side_pad_reg[0] <= in_pad_reg;
        end
        for (stage = 1; stage < QPRE_STAGES; stage = stage + 1) begin
          if (side_valid_reg[stage-1]) begin
            side_pad_reg[stage] <= side_pad_reg[stage-1];
          end
        end
      end

      for (glane = 0; glane < CORE_LANES; glane = glane + 1) begin : g_lane_pad
        assign lane_pad[glane] = (glane >= CORE_LANES - 2 * CORE_PAD_GROUP * in_pad_reg);
      end
      assign side_pad = side_pad_reg[QPRE_STAGES-1];
    end else begin : g_no_pad
      assign lane_pad = {CORE_LANES{1'b0}};
      assign side_pad = {CORE_SCAN_PAD_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (rst || flush) begin
      side_valid_reg <= {QPRE_STAGES{1'b0}};
    end else begin
      side_valid_reg <= {side_valid_reg[QPRE_STAGES-2:0], in_valid_reg};
    end
  end

  always @(posedge clk) begin : side_stages
    integer stage;
    if (in_valid_reg) begin
      side_dc_reg[0]          <= in_dc;
      side_chroma_reg[0]      <= in_chroma_reg;
      side_first_reg[0]       <= in_first_reg;
      side_last_reg[0]        <= in_last_reg;
      side_slice_first_reg[0] <= in_slice_first_reg;
      side_slice_last_reg[0]  <= in_slice_last_reg;
    end
    if (in_valid_reg && in_slice_first_reg) begin
      side_scale_reg[0] <= pass_scale_reg;
    end
    for (stage = 1; stage < QPRE_STAGES; stage = stage + 1) begin
      if (side_valid_reg[stage-1]) begin
        side_dc_reg[stage]          <= side_dc_reg[stage-1];
        side_chroma_reg[stage]      <= side_chroma_reg[stage-1];
        side_first_reg[stage]       <= side_first_reg[stage-1];
        side_last_reg[stage]        <= side_last_reg[stage-1];
        side_slice_first_reg[stage] <= side_slice_first_reg[stage-1];
        side_slice_last_reg[stage]  <= side_slice_last_reg[stage-1];
      end
    end
    for (stage = 1; stage < QPRE_STAGES - 1; stage = stage + 1) begin
      if (side_valid_reg[stage-1] && side_slice_first_reg[stage-1]) begin
        side_scale_reg[stage] <= side_scale_reg[stage-1];
      end
    end
  end

  // Look up each counter's scale reciprocal as its pass reaches the multipliers
  genvar gcounter;
  generate
    for (gcounter = 0; gcounter < NUM_COUNTERS; gcounter = gcounter + 1) begin : g_recip
      rsl_rs_rom u_rs_rom (
          .scale(side_scale_reg[QPRE_STAGES-2][SCALE_W*gcounter+:SCALE_W]),
          .recip(recip[RECIP_W*gcounter+:RECIP_W])
      );
    end
  endgenerate

  wire pass_start;
  assign pass_start = side_valid_reg[QPRE_STAGES-2] && side_slice_first_reg[QPRE_STAGES-2];

  // Keep the reciprocal of a counter that the pass leaves out, so its multipliers stay still
  always @(posedge clk) begin : pass_recip
    integer counter;
    for (counter = 0; counter < NUM_COUNTERS; counter = counter + 1) begin
      if (pass_start) begin
        used_reg[counter] <= |side_scale_reg[QPRE_STAGES-2][SCALE_W*counter+:SCALE_W];
      end
      if (pass_start && |side_scale_reg[QPRE_STAGES-2][SCALE_W*counter+:SCALE_W]) begin
        recip_reg[RECIP_W*counter+:RECIP_W] <= recip[RECIP_W*counter+:RECIP_W];
      end
    end
  end

  // Enable each counter's magnitudes, one copy for every group of four lanes so that
  // each copy drives 80 gates
  always @(posedge clk) begin : pass_operands
    integer counter;
    if (rst || flush) begin
      operand_en_reg <= {OPERAND_ENS_W{1'b0}};
    end else if (pass_start) begin
      for (counter = 0; counter < NUM_COUNTERS; counter = counter + 1) begin
        operand_en_reg[OPERAND_GROUPS*counter+:OPERAND_GROUPS] <= {OPERAND_GROUPS{
          |side_scale_reg[QPRE_STAGES-2][SCALE_W*counter+:SCALE_W]
        }};
      end
    end
  end

  // Open each counter's clock gate from a beat of its pass until that beat drains. A
  // counter that waits inside a pass keeps its state with the gate closed.
  reg [NUM_COUNTERS*DRAIN_W-1:0] drain_next;
  reg [NUM_COUNTERS-1:0] active_next;
  reg pass_used;
  always @(*) begin : gate_drain
    integer counter;
    for (counter = 0; counter < NUM_COUNTERS; counter = counter + 1) begin
      pass_used = |pass_scale_reg[SCALE_W*counter+:SCALE_W];
      if (in_valid_reg && pass_used) begin
        drain_next[DRAIN_W*counter+:DRAIN_W] = DRAIN_START;
      end else if (|drain_reg[DRAIN_W*counter+:DRAIN_W]) begin
        drain_next[DRAIN_W*counter+:DRAIN_W] = drain_reg[DRAIN_W*counter+:DRAIN_W] - 1'b1;
      end else begin
        drain_next[DRAIN_W*counter+:DRAIN_W] = {DRAIN_W{1'b0}};
      end
      active_next[counter] = |drain_reg[DRAIN_W*counter+:DRAIN_W] || counter_clear;
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      drain_reg <= {NUM_COUNTERS * DRAIN_W{1'b0}};
    end else begin
      drain_reg <= drain_next;
    end
  end

  // Stretch reset and flush so that a gate opened one cycle late still sees them
  always @(posedge clk) begin
    clear_hold_reg <= {clear_hold_reg[0], rst || flush};
  end

  assign counter_clear = rst || flush || |clear_hold_reg;
  assign active = active_next;

  // Count at every scale of the pass
  generate
    for (gcounter = 0; gcounter < NUM_COUNTERS; gcounter = gcounter + 1) begin : g_counter
      rsl_clkgate u_gate (
          .clk (clk),
          .en  (gate_en[gcounter]),
          .gclk(counter_clk[gcounter])
      );

      rsl_rcount_counter #(
          .NUM_LANES(NUM_LANES)
      ) u_counter (
          .clk           (counter_clk[gcounter]),
          .rst           (counter_clear),
          .flush         (1'b0),
          .s_valid       (counter_valid[gcounter]),
          .s_operand_en  (operand_en_reg[OPERAND_GROUPS*gcounter+:OPERAND_GROUPS]),
          .s_mag         (qpre_mag),
          .s_neg         (qpre_neg),
          .s_recip       (recip_reg[RECIP_W*gcounter+:RECIP_W]),
          .s_dc          (side_dc_reg[QPRE_STAGES-1]),
          .s_chroma      (side_chroma_reg[QPRE_STAGES-1]),
          .s_first       (side_first_reg[QPRE_STAGES-1]),
          .s_last        (side_last_reg[QPRE_STAGES-1]),
          .s_slice_last  (side_slice_last_reg[QPRE_STAGES-1]),
          .s_pad         (side_pad),
          .m_valid       (counter_done[gcounter]),
          .m_luma_bytes  (counter_luma[BYTES_W*gcounter+:BYTES_W]),
          .m_chroma_bytes(counter_chroma[BYTES_W*gcounter+:BYTES_W])
      );

      assign counter_valid[gcounter] = qpre_valid && used_reg[gcounter];
    end
  endgenerate

  // Keep each pass's slice information until its counts arrive
  reg [NUM_COUNTERS-1:0] pass_used_flags;
  always @(*) begin : used_flags
    integer counter;
    for (counter = 0; counter < NUM_COUNTERS; counter = counter + 1) begin
      pass_used_flags[counter] = |pass_scale_reg[SCALE_W*counter+:SCALE_W];
    end
  end

  assign meta_push = in_valid_reg && in_slice_last_reg;

  rsl_fifo #(
      .WIDTH(META_W),
      .DEPTH(SIZE_DEPTH)
  ) u_meta (
      .clk    (clk),
      .rst    (rst || flush),
      .s_valid(meta_push),
      .s_ready(meta_ready),
      .s_data ({in_slice_reg, in_round_reg, in_frame_last_reg, pass_used_flags}),
      .m_valid(meta_valid),
      .m_ready(size_push),
      .m_data (meta_data),
      .level  (meta_level)
  );

  always @(posedge clk) begin
    if (rst || flush) begin
      end_reg <= {END_STAGES{1'b0}};
    end else begin
      end_reg <= {end_reg[END_STAGES-2:0], meta_push};
    end
  end

  assign size_push = end_reg[END_STAGES-1];

  // Assemble the size record, zero for unused counters
  reg [SIZES_W-1:0] sizes;
  always @(*) begin : size_fields
    integer counter;
    for (counter = 0; counter < NUM_COUNTERS; counter = counter + 1) begin
      if (meta_data[counter]) begin
        sizes[SIZE_W*counter+:SIZE_W] = {
          counter_chroma[BYTES_W*counter+:BYTES_W], counter_luma[BYTES_W*counter+:BYTES_W]
        };
      end else begin
        sizes[SIZE_W*counter+:SIZE_W] = {SIZE_W{1'b0}};
      end
    end
  end

  assign size_record = {meta_data[META_W-1:NUM_COUNTERS], sizes};

  rsl_fifo #(
      .WIDTH(SIZE_RECORD_W),
      .DEPTH(SIZE_DEPTH)
  ) u_size (
      .clk    (clk),
      .rst    (rst || flush),
      .s_valid(size_push),
      .s_ready(size_s_ready),
      .s_data (size_record),
      .m_valid(m_size_valid),
      .m_ready(m_size_ready),
      .m_data (size_out),
      .level  (size_level)
  );

  assign m_size_data = size_out[SIZES_W-1:0];
  assign m_size_frame_last = size_out[SIZES_W];
  assign m_size_round = size_out[SIZES_W+1];
  assign m_size_slice = size_out[SIZES_W+2+:SLICE_W];

  assign idle = !pass_open_reg && !record_valid && inflight_reg == {SIZE_LEVEL_W{1'b0}} &&
      !m_size_valid;

endmodule
