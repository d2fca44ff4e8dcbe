// Final quantizer checker

module rsl_quant_chk #(
    parameter int NUM_LANES = 2,
    parameter int PAIRS = 4 * NUM_LANES,
    parameter int TAG_W = 6 * PAIRS + 32
) (
    input logic         clk,
    input logic         rst,
    input logic         flush,
    input logic         gate_en,
    input logic         idle,
    input logic         s_scale_valid,
    input logic         s_scale_ready,
    input logic [  6:0] s_scale_data,
    input logic [ 17:0] s_scale_slice,
    input logic         s_scan_valid,
    input logic         s_scan_ready,
    input logic [PAIRS*32-1:0] s_scan_data,
    input logic [   TAG_W-1:0] s_scan_tag,
    input logic         m_level_valid,
    input logic         m_level_ready,
    input logic [PAIRS*30-1:0] m_level_data,
    input logic [   TAG_W-1:0] m_level_tag,
    input logic [  3:0] flight,
    input logic [PAIRS*32-1:0] qpre_data,
    input logic [ PAIRS*6-1:0] qpre_raster,
    input logic         qpre_chroma,
    input logic         recip_load,
    input logic [ 16:0] recip_last
);

  localparam int RASTER_W = 6 * PAIRS;
  localparam int SCAN_SLICE_LSB = RASTER_W + 0;
  localparam int SCAN_SLICE_FIRST = RASTER_W + 19;
  localparam int SCAN_COMP_FIRST = RASTER_W + 21;
  localparam int SCAN_COMP_LAST = RASTER_W + 22;
  localparam int SCAN_FIELD = RASTER_W + 29;
  localparam int SCAN_PAD_LSB = RASTER_W + 30;
  localparam int FLIGHT_MAX = 5;

  // Producers hold their offers
  a_scan_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      s_scan_valid && !s_scan_ready |=> s_scan_valid && $stable(
      s_scan_data
  ) && $stable(
      s_scan_tag
  ));
  a_scale_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      s_scale_valid && !s_scale_ready |=> s_scale_valid && $stable(
      s_scale_data
  ) && $stable(
      s_scale_slice
  ));

  // Quantizer holds its beat
  a_level_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      m_level_valid && !m_level_ready |=> m_level_valid && $stable(
      m_level_data
  ) && $stable(
      m_level_tag
  ));

  // A scale record goes with the first beat of its own slice
  a_scale_with_first :
  assert property (@(posedge clk) disable iff (rst)
      s_scale_valid && s_scale_ready |-> s_scan_valid && s_scan_ready && s_scan_tag[SCAN_SLICE_FIRST]);
  a_scale_slice :
  assert property (@(posedge clk) disable iff (rst)
      s_scale_valid && s_scale_ready |-> s_scale_slice == s_scan_tag[SCAN_SLICE_LSB+:18]);
  a_scale_in_range :
  assert property (@(posedge clk) disable iff (rst)
      s_scale_valid && s_scale_ready |-> s_scale_data >= 7'd1 && s_scale_data <= 7'd64);
  a_first_has_scale :
  assert property (@(posedge clk) disable iff (rst)
      s_scan_valid && s_scan_ready && s_scan_tag[SCAN_SLICE_FIRST] |-> s_scale_valid && s_scale_ready);

  // Every beat of a slice has the scan of its first beat, and the DC pairs (raster index 0) of a
  // component come before its first AC pair in either scan
  logic take;
  logic slice_field;
  logic component_ac;
  logic [1:0] dc_order;

  function automatic logic [1:0] dc_before_ac(input logic [RASTER_W-1:0] raster,
                                              input logic ac_before, input int pairs);
    logic ac;
    logic late;
    ac   = ac_before;
    late = 1'b0;
    for (int pair = 0; pair < pairs; pair++) begin
      if (raster[6*pair+:6] == 6'd0) late = late || ac;
      else ac = 1'b1;
    end
    return {late, ac};
  endfunction

  assign take = s_scan_valid && s_scan_ready;
  // Skip the padded pairs, whose raster indices are undefined
  assign dc_order = dc_before_ac(s_scan_tag[RASTER_W-1:0],
                                 component_ac && !s_scan_tag[SCAN_COMP_FIRST],
                                 PAIRS - 4 * int'(s_scan_tag[SCAN_PAD_LSB+:2]));

  always @(posedge clk) begin
    if (rst || flush) begin
      component_ac <= 1'b0;
    end else if (take) begin
      if (s_scan_tag[SCAN_SLICE_FIRST]) begin
        slice_field <= s_scan_tag[SCAN_FIELD];
      end else begin
        a_slice_scan :
        assert (s_scan_tag[SCAN_FIELD] == slice_field)
        else $error("beat of slice %0d changes the scan inside the slice", s_scan_tag[SCAN_SLICE_LSB+:18]);
      end
      a_dc_first :
      assert (!dc_order[1])
      else $error("raster index 0 after an AC pair in slice %0d", s_scan_tag[SCAN_SLICE_LSB+:18]);
      component_ac <= dc_order[0];
    end
  end

  // Padding only on the last beat of a component, at most two groups and none on two lanes
  generate
    if (NUM_LANES == 3) begin : g_pad
      a_pad_last :
      assert property (@(posedge clk) disable iff (rst || flush)
          s_scan_valid && s_scan_tag[SCAN_PAD_LSB+:2] != 2'd0 |-> s_scan_tag[SCAN_COMP_LAST] && s_scan_tag[SCAN_PAD_LSB+:2] <= 2'd2);
      a_pad_out_last :
      assert property (@(posedge clk) disable iff (rst || flush)
          m_level_valid && m_level_tag[SCAN_PAD_LSB+:2] != 2'd0 |-> m_level_tag[SCAN_COMP_LAST] && m_level_tag[SCAN_PAD_LSB+:2] <= 2'd2);
    end else begin : g_no_pad
      a_pad_none :
      assert property (@(posedge clk) disable iff (rst || flush) s_scan_valid |-> s_scan_tag[SCAN_PAD_LSB+:2] == 2'd0);
      a_pad_out_none :
      assert property (@(posedge clk) disable iff (rst || flush) m_level_valid |-> m_level_tag[SCAN_PAD_LSB+:2] == 2'd0);
    end
  endgenerate

  // Clock runs whenever work is held, and through reset and flush
  a_gate_busy :
  assert property (@(posedge clk) disable iff (rst) !idle |-> gate_en);
  a_gate_reset :
  assert property (@(posedge clk) (rst || flush) |-> gate_en);

  // Weighting inputs are isolated while no beat is offered
  a_qpre_isolated :
  assert property (@(posedge clk) !s_scan_valid |->
      qpre_data == '0 && qpre_raster == '0 && !qpre_chroma);

  // The multipliers' reciprocal moves only with a beat
  a_recip_held :
  assert property (@(posedge clk) disable iff (rst) !recip_load |=> $stable(recip_last));

  // Occupancy and flush
  a_flight :
  assert property (@(posedge clk) disable iff (rst) int'(flight) <= FLIGHT_MAX);
  a_flush_idle :
  assert property (@(posedge clk) disable iff (rst) flush |=> idle && !m_level_valid);

endmodule

bind rsl_quant rsl_quant_chk #(
    .NUM_LANES(NUM_LANES)
) u_rsl_quant_chk (
    .clk          (clk),
    .rst          (rst),
    .flush        (flush),
    .gate_en      (gate_en),
    .idle         (idle),
    .s_scale_valid(s_scale_valid),
    .s_scale_ready(s_scale_ready),
    .s_scale_data (s_scale_data),
    .s_scale_slice(s_scale_slice),
    .s_scan_valid (s_scan_valid),
    .s_scan_ready (s_scan_ready),
    .s_scan_data  (s_scan_data),
    .s_scan_tag   (s_scan_tag),
    .m_level_valid(m_level_valid),
    .m_level_ready(m_level_ready),
    .m_level_data (m_level_data),
    .m_level_tag  (m_level_tag),
    .flight       (flight_reg),
    .qpre_data    (scan_data),
    .qpre_raster  (scan_raster),
    .qpre_chroma  (scan_chroma),
    .recip_load   (ce_reg[CE_FRONT] && stage_valid_reg[PRE_STAGES-2]),
    .recip_last   (recip_reg[PRE_STAGES-1])
);
