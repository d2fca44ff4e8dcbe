// Counter netlist selector

module rsl_netlist_counter #(
    parameter NUM_LANES = 2,
    parameter NETLIST   = 0
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      flush,
    input  wire                      s_valid,
    input  wire [               3:0] s_operand_en,
    input  wire [8*NUM_LANES*19-1:0] s_mag,
    input  wire [   8*NUM_LANES-1:0] s_neg,
    input  wire [              16:0] s_recip,
    input  wire [   8*NUM_LANES-1:0] s_dc,
    input  wire                      s_chroma,
    input  wire                      s_first,
    input  wire                      s_last,
    input  wire                      s_slice_last,
    input  wire [               1:0] s_pad,
    output wire                      m_valid,
    output wire [              15:0] m_luma_bytes,
    output wire [              15:0] m_chroma_bytes
);

  generate
    if (NETLIST) begin : g_netlist
      nl_rsl_rcount_counter u_counter (
          .clk           (clk),
          .rst           (rst),
          .flush         (flush),
          .s_valid       (s_valid),
          .s_operand_en  (s_operand_en),
          .s_mag         (s_mag),
          .s_neg         (s_neg),
          .s_recip       (s_recip),
          .s_dc          (s_dc),
          .s_chroma      (s_chroma),
          .s_first       (s_first),
          .s_last        (s_last),
          .s_slice_last  (s_slice_last),
          .s_pad         (s_pad),
          .m_valid       (m_valid),
          .m_luma_bytes  (m_luma_bytes),
          .m_chroma_bytes(m_chroma_bytes)
      );
    end else begin : g_rtl
      rsl_rcount_counter #(
          .NUM_LANES(NUM_LANES)
      ) u_counter (
          .clk           (clk),
          .rst           (rst),
          .flush         (flush),
          .s_valid       (s_valid),
          .s_operand_en  (s_operand_en),
          .s_mag         (s_mag),
          .s_neg         (s_neg),
          .s_recip       (s_recip),
          .s_dc          (s_dc),
          .s_chroma      (s_chroma),
          .s_first       (s_first),
          .s_last        (s_last),
          .s_slice_last  (s_slice_last),
          .s_pad         (s_pad),
          .m_valid       (m_valid),
          .m_luma_bytes  (m_luma_bytes),
          .m_chroma_bytes(m_chroma_bytes)
      );
    end
  endgenerate

endmodule
