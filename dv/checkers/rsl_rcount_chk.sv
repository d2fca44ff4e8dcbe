// Counter bank checker

module rsl_rcount_chk #(
    parameter int NUM_COUNTERS = 8,
    parameter int NUM_LANES = 2,
    parameter int PAIRS = 4 * NUM_LANES,
    parameter int TAG_W = 6 * PAIRS + 32
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       flush,
    input logic [   NUM_COUNTERS-1:0] gate_en,
    input logic [   NUM_COUNTERS-1:0] active,
    input logic                       idle,
    input logic                       s_scale_valid,
    input logic                       s_scale_ready,
    input logic [ NUM_COUNTERS*7-1:0] s_scale_data,
    input logic                       s_scan_valid,
    input logic                       s_scan_ready,
    input logic [       PAIRS*32-1:0] s_scan_data,
    input logic [          TAG_W-1:0] s_scan_tag,
    input logic                       m_size_valid,
    input logic                       m_size_ready,
    input logic [NUM_COUNTERS*32-1:0] m_size_data,
    input logic [               17:0] m_size_slice,
    input logic                       m_size_round,
    input logic                       m_size_frame_last,
    input logic                       pass_open_reg,
    input logic [   NUM_COUNTERS-1:0] counter_valid,
    input logic [   NUM_COUNTERS-1:0] counter_done,
    input logic [   NUM_COUNTERS-1:0] used_reg,
    input logic [ NUM_COUNTERS*4-1:0] operand_en_reg,
    input logic                       size_push,
    input logic                       size_s_ready,
    input logic                       meta_push,
    input logic                       meta_ready,
    input logic                       meta_valid,
    input logic [   NUM_COUNTERS-1:0] meta_used
);

  localparam int RASTER_W = 6 * PAIRS;
  localparam int SCAN_SLICE_LSB = RASTER_W + 0;
  localparam int SCAN_COMP = RASTER_W + 18;
  localparam int SCAN_SLICE_FIRST = RASTER_W + 19;
  localparam int SCAN_SLICE_LAST = RASTER_W + 20;
  localparam int SCAN_COMP_FIRST = RASTER_W + 21;
  localparam int SCAN_FIELD = RASTER_W + 29;
  localparam int SCAN_PAD_LSB = RASTER_W + 30;
  // Every counter closes 19 cycles after the last beat is taken
  localparam int WORK_CYCLES = 24;

  logic accept;

  assign accept = s_scan_valid && s_scan_ready;

  // Producers hold their offers
  a_scale_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      s_scale_valid && !s_scale_ready |=> s_scale_valid && $stable(
      s_scale_data
  ));
  a_scan_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      s_scan_valid && !s_scan_ready |=> s_scan_valid && $stable(
      s_scan_data
  ) && $stable(
      s_scan_tag
  ));

  // The bank holds its offer
  a_size_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      m_size_valid && !m_size_ready |=> m_size_valid && $stable(
      m_size_data
  ) && $stable(
      m_size_slice
  ) && $stable(
      m_size_round
  ) && $stable(
      m_size_frame_last
  ));

  // Nothing is taken during reset
  a_reset_scale :
  assert property (@(posedge clk) rst |-> !s_scale_ready);
  a_reset_scan :
  assert property (@(posedge clk) rst |-> !s_scan_ready);

  // Passes start on a slice's first luma beat
  a_pass_start :
  assert property (@(posedge clk) disable iff (rst || flush) accept && !pass_open_reg |->
      s_scan_tag[SCAN_SLICE_FIRST] && s_scan_tag[SCAN_COMP_FIRST] && !s_scan_tag[SCAN_COMP]);
  a_pass_inside :
  assert property (@(posedge clk) disable iff (rst || flush)
      accept && pass_open_reg |-> !s_scan_tag[SCAN_SLICE_FIRST]);

  // Every beat of a pass has the scan of its first beat, and the DC pairs (raster index 0) of a
  // component come before its first AC pair in either scan
  logic pass_field;
  logic component_ac;
  logic [1:0] dc_order;

  // Padded pairs at the top of a three-lane word carry no raster index
  function automatic logic [1:0] dc_before_ac(input logic [RASTER_W-1:0] raster, input int pairs,
                                              input logic ac_before);
    logic ac;
    logic late;
    ac   = ac_before;
    late = 1'b0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (pair < pairs) begin
        if (raster[6*pair+:6] == 6'd0) late = late || ac;
        else ac = 1'b1;
      end
    end
    return {late, ac};
  endfunction

  int data_pairs;
  assign data_pairs = (NUM_LANES == 3) ? PAIRS - 4 * int'(s_scan_tag[SCAN_PAD_LSB+:2]) : PAIRS;
  assign dc_order = dc_before_ac(s_scan_tag[RASTER_W-1:0], data_pairs,
                                 component_ac && !s_scan_tag[SCAN_COMP_FIRST]);

  always @(posedge clk) begin
    if (rst || flush) begin
      component_ac <= 1'b0;
    end else if (accept) begin
      if (!pass_open_reg) begin
        pass_field <= s_scan_tag[SCAN_FIELD];
      end else begin
        a_pass_scan :
        assert (s_scan_tag[SCAN_FIELD] == pass_field)
        else $error("beat of slice %0d changes the scan inside its pass", s_scan_tag[SCAN_SLICE_LSB+:18]);
      end
      a_dc_first :
      assert (!dc_order[1])
      else $error("raster index 0 after an AC pair in slice %0d", s_scan_tag[SCAN_SLICE_LSB+:18]);
      component_ac <= dc_order[0];
    end
  end

  // Size and slice records never overflow their queues
  a_size_room :
  assert property (@(posedge clk) disable iff (rst || flush) size_push |-> size_s_ready);
  a_meta_room :
  assert property (@(posedge clk) disable iff (rst || flush) meta_push |-> meta_ready);
  a_meta_present :
  assert property (@(posedge clk) disable iff (rst || flush) size_push |-> meta_valid);

  // Every used counter finishes with the bank's record
  a_done_aligned :
  assert property (@(posedge clk) disable iff (rst || flush)
      size_push |-> counter_done == meta_used);
  a_done_expected :
  assert property (@(posedge clk) disable iff (rst || flush) |counter_done |-> size_push);

  // Gated counters are clocked whenever they hold or take a beat
  genvar counter;
  generate
    for (counter = 0; counter < NUM_COUNTERS; counter++) begin : g_gate
      a_gate_input :
      assert property (@(posedge clk) disable iff (rst || flush)
          counter_valid[counter] |-> gate_en[counter]);
      a_gate_done :
      assert property (@(posedge clk) disable iff (rst || flush)
          counter_done[counter] |-> gate_en[counter]);
      a_unused_quiet :
      assert property (@(posedge clk) disable iff (rst || flush)
          counter_valid[counter] |-> used_reg[counter]);

      // Operands reach the multipliers of used counters only
      a_operands_open :
      assert property (@(posedge clk) disable iff (rst || flush)
          counter_valid[counter] |-> &operand_en_reg[4*counter+:4]);
      a_operands_zeroed :
      assert property (@(posedge clk) disable iff (rst || flush)
          !used_reg[counter] |-> operand_en_reg[4*counter+:4] == '0);
    end
  endgenerate

  // Counters report activity only while a beat is on its way through them
  a_active_work :
  assert property (@(posedge clk) disable iff (rst || flush)
      (!accept) [* WORK_CYCLES] |-> active == '0);

  // Idle only with no pass in flight
  a_idle :
  assert property (@(posedge clk) disable iff (rst || flush)
      idle |-> !pass_open_reg && !m_size_valid && !meta_valid);

endmodule

bind rsl_rcount rsl_rcount_chk #(
    .NUM_COUNTERS(NUM_COUNTERS),
    .NUM_LANES(NUM_LANES)
) u_rsl_rcount_chk (
    .clk              (clk),
    .rst              (rst),
    .flush            (flush),
    .gate_en          (gate_en),
    .active           (active),
    .idle             (idle),
    .s_scale_valid    (s_scale_valid),
    .s_scale_ready    (s_scale_ready),
    .s_scale_data     (s_scale_data),
    .s_scan_valid     (s_scan_valid),
    .s_scan_ready     (s_scan_ready),
    .s_scan_data      (s_scan_data),
    .s_scan_tag       (s_scan_tag),
    .m_size_valid     (m_size_valid),
    .m_size_ready     (m_size_ready),
    .m_size_data      (m_size_data),
    .m_size_slice     (m_size_slice),
    .m_size_round     (m_size_round),
    .m_size_frame_last(m_size_frame_last),
    .pass_open_reg    (pass_open_reg),
    .counter_valid    (counter_valid),
    .counter_done     (counter_done),
    .used_reg         (used_reg),
    .operand_en_reg   (operand_en_reg),
    .size_push        (size_push),
    .size_s_ready     (size_s_ready),
    .meta_push        (meta_push),
    .meta_ready       (meta_ready),
    .meta_valid       (meta_valid),
    .meta_used        (meta_data[NUM_COUNTERS-1:0])
);
