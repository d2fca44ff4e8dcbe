// Rossland-VENC exact bit counter bank
module rsl_rcount #(
    parameter NUM_COUNTERS = 8
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        flush,
    input  wire [NUM_COUNTERS-1:0]     gate_en,
    output wire [NUM_COUNTERS-1:0]     active,
    output wire                        idle,

    // Frame
    input  wire [511:0]                cfg_matrix_y,
    input  wire [511:0]                cfg_matrix_c,

    // Scale of each counter, one record per slice and round
    input  wire                        s_scale_valid,
    output wire                        s_scale_ready,
    input  wire [NUM_COUNTERS*7-1:0]   s_scale_data,

    // Scan-order coefficients
    input  wire                        s_scan_valid,
    output wire                        s_scan_ready,
    input  wire [8*32-1:0]             s_scan_data,
    input  wire [79:0]                 s_scan_tag,

    // Luma and chroma bytes of each counter, one record per slice and round
    output wire                        m_size_valid,
    input  wire                        m_size_ready,
    output wire [NUM_COUNTERS*32-1:0]  m_size_data,
    output wire [17:0]                 m_size_slice,
    output wire                        m_size_round,
    output wire                        m_size_frame_last
);

  // Placeholder until the unit body lands
  assign active = {NUM_COUNTERS{1'b0}};
  assign idle = 1'b1;
  assign s_scale_ready = 1'b1;
  assign s_scan_ready = 1'b1;
  assign m_size_valid = 1'b0;
  assign m_size_data = {NUM_COUNTERS * 32{1'b0}};
  assign m_size_slice = 18'd0;
  assign m_size_round = 1'b0;
  assign m_size_frame_last = 1'b0;

endmodule
