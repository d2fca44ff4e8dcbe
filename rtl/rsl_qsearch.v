// Rossland-VENC scale search and rate control
module rsl_qsearch #(
    parameter NUM_COUNTERS = 8
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        flush,
    output wire                        idle,

    // Frame
    input  wire                        frame_start,
    input  wire [31:0]                 cfg_target,
    input  wire [31:0]                 cfg_data_offset,
    input  wire [17:0]                 cfg_num_slices,

    // Coarse bank
    output wire                        m_cscale_valid,
    input  wire                        m_cscale_ready,
    output wire [NUM_COUNTERS*7-1:0]   m_cscale_data,
    input  wire                        s_csize_valid,
    output wire                        s_csize_ready,
    input  wire [NUM_COUNTERS*32-1:0]  s_csize_data,
    input  wire [17:0]                 s_csize_slice,
    input  wire                        s_csize_round,
    input  wire                        s_csize_frame_last,

    // Fine bank
    output wire                        m_fscale_valid,
    input  wire                        m_fscale_ready,
    output wire [NUM_COUNTERS*7-1:0]   m_fscale_data,
    input  wire                        s_fsize_valid,
    output wire                        s_fsize_ready,
    input  wire [NUM_COUNTERS*32-1:0]  s_fsize_data,
    input  wire [17:0]                 s_fsize_slice,
    input  wire                        s_fsize_round,
    input  wire                        s_fsize_frame_last,

    // Chosen scale to the quantizer
    output wire                        m_qscale_valid,
    input  wire                        m_qscale_ready,
    output wire [6:0]                  m_qscale_data,
    output wire [17:0]                 m_qscale_slice,

    // Slice information to the pack
    output wire                        m_info_valid,
    input  wire                        m_info_ready,
    output wire [79:0]                 m_info_data
);

  // Placeholder until the unit body lands
  assign idle = 1'b1;
  assign m_cscale_valid = 1'b0;
  assign m_cscale_data = {NUM_COUNTERS * 7{1'b0}};
  assign s_csize_ready = 1'b1;
  assign m_fscale_valid = 1'b0;
  assign m_fscale_data = {NUM_COUNTERS * 7{1'b0}};
  assign s_fsize_ready = 1'b1;
  assign m_qscale_valid = 1'b0;
  assign m_qscale_data = 7'd0;
  assign m_qscale_slice = 18'd0;
  assign m_info_valid = 1'b0;
  assign m_info_data = 80'd0;

endmodule
