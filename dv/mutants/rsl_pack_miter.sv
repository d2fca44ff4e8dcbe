// Packer against a mutant copy
// Shared files: formal/common/rsl_clkgate.sv

// The open clock gate steps both copies on every edge. A closed gate drops the
// same edges from both copies, so the proof covers gating as well.

module rsl_pack_miter (
    input wire         clk,
    input wire         rst,
    input wire         flush,
    input wire         gate_en,
    input wire         frame_start,
    input wire [ 13:0] cfg_width,
    input wire [ 12:0] cfg_height,
    input wire         cfg_chroma444,
    input wire         cfg_depth12,
    input wire [  1:0] cfg_slice_log2,
    input wire [ 17:0] cfg_num_slices,
    input wire [ 31:0] cfg_data_offset,
    input wire [ 39:0] cfg_out_addr,
    input wire [ 31:0] cfg_out_size,
    input wire [ 39:0] cfg_index_addr,
    input wire [511:0] cfg_matrix_y,
    input wire [511:0] cfg_matrix_c,
    input wire         cfg_alpha,
    input wire         s_info_valid,
    input wire [ 95:0] s_info_data,
    input wire         s_word_valid,
    input wire [255:0] s_word_data,
    input wire [  5:0] s_word_bytes,
    input wire         s_word_last,
    input wire [ 17:0] s_word_slice,
    input wire         s_alpha_valid,
    input wire [255:0] s_alpha_data,
    input wire [  5:0] s_alpha_bytes,
    input wire         s_alpha_last,
    input wire [ 17:0] s_alpha_slice,
    input wire         m_axi_awready,
    input wire         m_axi_wready,
    input wire         m_axi_bvalid,
    input wire [  1:0] m_axi_bresp,
    input wire [  3:0] m_axi_bid
);

  wire [ 31:0] gold_flags;
  wire [ 31:0] gold_frame_bytes;
  wire [ 39:0] gold_awaddr;
  wire [  7:0] gold_awlen;
  wire [  2:0] gold_awsize;
  wire [  1:0] gold_awburst;
  wire [  3:0] gold_awid;
  wire [  3:0] gold_awcache;
  wire [  2:0] gold_awprot;
  wire [255:0] gold_wdata;
  wire [ 31:0] gold_wstrb;
  wire [ 31:0] mutant_flags;
  wire [ 31:0] mutant_frame_bytes;
  wire [ 39:0] mutant_awaddr;
  wire [  7:0] mutant_awlen;
  wire [  2:0] mutant_awsize;
  wire [  1:0] mutant_awburst;
  wire [  3:0] mutant_awid;
  wire [  3:0] mutant_awcache;
  wire [  2:0] mutant_awprot;
  wire [255:0] mutant_wdata;
  wire [ 31:0] mutant_wstrb;
  reg          started = 1'b0;

  assign gold_flags[31:12]   = 20'd0;
  assign mutant_flags[31:12] = 20'd0;

  rsl_pack u_gold (
      .clk            (clk),
      .rst            (rst),
      .flush          (flush),
      .gate_en        (gate_en),
      .active         (gold_flags[0]),
      .idle           (gold_flags[1]),
      .frame_start    (frame_start),
      .cfg_width      (cfg_width),
      .cfg_height     (cfg_height),
      .cfg_chroma444  (cfg_chroma444),
      .cfg_depth12    (cfg_depth12),
      .cfg_slice_log2 (cfg_slice_log2),
      .cfg_num_slices (cfg_num_slices),
      .cfg_data_offset(cfg_data_offset),
      .cfg_out_addr   (cfg_out_addr),
      .cfg_out_size   (cfg_out_size),
      .cfg_index_addr (cfg_index_addr),
      .cfg_matrix_y   (cfg_matrix_y),
      .cfg_matrix_c   (cfg_matrix_c),
      .cfg_alpha      (cfg_alpha),
      .frame_done     (gold_flags[2]),
      .frame_bytes    (gold_frame_bytes),
      .write_error    (gold_flags[3]),
      .overflow       (gold_flags[4]),
      .s_info_valid   (s_info_valid),
      .s_info_ready   (gold_flags[5]),
      .s_info_data    (s_info_data),
      .s_word_valid   (s_word_valid),
      .s_word_ready   (gold_flags[6]),
      .s_word_data    (s_word_data),
      .s_word_bytes   (s_word_bytes),
      .s_word_last    (s_word_last),
      .s_word_slice   (s_word_slice),
      .s_alpha_valid  (s_alpha_valid),
      .s_alpha_ready  (gold_flags[7]),
      .s_alpha_data   (s_alpha_data),
      .s_alpha_bytes  (s_alpha_bytes),
      .s_alpha_last   (s_alpha_last),
      .s_alpha_slice  (s_alpha_slice),
      .m_axi_awvalid  (gold_flags[8]),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awaddr   (gold_awaddr),
      .m_axi_awlen    (gold_awlen),
      .m_axi_awsize   (gold_awsize),
      .m_axi_awburst  (gold_awburst),
      .m_axi_awid     (gold_awid),
      .m_axi_awcache  (gold_awcache),
      .m_axi_awprot   (gold_awprot),
      .m_axi_wvalid   (gold_flags[9]),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (gold_wdata),
      .m_axi_wstrb    (gold_wstrb),
      .m_axi_wlast    (gold_flags[10]),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (gold_flags[11]),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bid      (m_axi_bid)
  );

  rsl_pack_mutant u_mutant (
      .clk            (clk),
      .rst            (rst),
      .flush          (flush),
      .gate_en        (gate_en),
      .active         (mutant_flags[0]),
      .idle           (mutant_flags[1]),
      .frame_start    (frame_start),
      .cfg_width      (cfg_width),
      .cfg_height     (cfg_height),
      .cfg_chroma444  (cfg_chroma444),
      .cfg_depth12    (cfg_depth12),
      .cfg_slice_log2 (cfg_slice_log2),
      .cfg_num_slices (cfg_num_slices),
      .cfg_data_offset(cfg_data_offset),
      .cfg_out_addr   (cfg_out_addr),
      .cfg_out_size   (cfg_out_size),
      .cfg_index_addr (cfg_index_addr),
      .cfg_matrix_y   (cfg_matrix_y),
      .cfg_matrix_c   (cfg_matrix_c),
      .cfg_alpha      (cfg_alpha),
      .frame_done     (mutant_flags[2]),
      .frame_bytes    (mutant_frame_bytes),
      .write_error    (mutant_flags[3]),
      .overflow       (mutant_flags[4]),
      .s_info_valid   (s_info_valid),
      .s_info_ready   (mutant_flags[5]),
      .s_info_data    (s_info_data),
      .s_word_valid   (s_word_valid),
      .s_word_ready   (mutant_flags[6]),
      .s_word_data    (s_word_data),
      .s_word_bytes   (s_word_bytes),
      .s_word_last    (s_word_last),
      .s_word_slice   (s_word_slice),
      .s_alpha_valid  (s_alpha_valid),
      .s_alpha_ready  (mutant_flags[7]),
      .s_alpha_data   (s_alpha_data),
      .s_alpha_bytes  (s_alpha_bytes),
      .s_alpha_last   (s_alpha_last),
      .s_alpha_slice  (s_alpha_slice),
      .m_axi_awvalid  (mutant_flags[8]),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awaddr   (mutant_awaddr),
      .m_axi_awlen    (mutant_awlen),
      .m_axi_awsize   (mutant_awsize),
      .m_axi_awburst  (mutant_awburst),
      .m_axi_awid     (mutant_awid),
      .m_axi_awcache  (mutant_awcache),
      .m_axi_awprot   (mutant_awprot),
      .m_axi_wvalid   (mutant_flags[9]),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (mutant_wdata),
      .m_axi_wstrb    (mutant_wstrb),
      .m_axi_wlast    (mutant_flags[10]),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (mutant_flags[11]),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bid      (m_axi_bid)
  );

  // Start both copies from reset
  initial assume (rst);

  always @(posedge clk) begin
    if (rst) started <= 1'b1;
  end

  // Compare every output in every cycle, as every register of the packer is reset
  always @(*) begin
    if (started) begin
      assert (gold_flags == mutant_flags);
      assert (gold_frame_bytes == mutant_frame_bytes);
      assert (gold_awaddr == mutant_awaddr);
      assert (gold_awlen == mutant_awlen);
      assert (gold_awsize == mutant_awsize);
      assert (gold_awburst == mutant_awburst);
      assert (gold_awid == mutant_awid);
      assert (gold_awcache == mutant_awcache);
      assert (gold_awprot == mutant_awprot);
      assert (gold_wdata == mutant_wdata);
      assert (gold_wstrb == mutant_wstrb);
    end
  end

endmodule

// Write master cut out of both copies. Its inputs are shown on the AXI outputs, the
// data and strobe of a single write or of a data beat as m_axi_bid[0] selects, and
// its own outputs are taken from AXI inputs, so both copies see the same arbitrary
// ready, quiet and error sequences. Equal inputs in every cycle then mean that one
// shared write master, the real one, would behave the same under either copy.
module rsl_pack_wr #(
    parameter AXI_DATA_W = 256
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    flush,
    input  wire                    frame_start,
    input  wire [            39:0] cfg_data_addr,
    input  wire                    s_beat_valid,
    output wire                    s_beat_ready,
    input  wire [           255:0] s_beat_data,
    input  wire                    s_beat_partial,
    input  wire [            31:0] s_beat_strb,
    input  wire                    data_final,
    input  wire                    s_single_valid,
    output wire                    s_single_ready,
    input  wire [            39:0] s_single_addr,
    input  wire [           255:0] s_single_data,
    input  wire [            31:0] s_single_strb,
    output wire                    quiet,
    output wire                    write_error,
    output wire                    m_axi_awvalid,
    input  wire                    m_axi_awready,
    output wire [            39:0] m_axi_awaddr,
    output wire [             7:0] m_axi_awlen,
    output wire [             2:0] m_axi_awsize,
    output wire [             1:0] m_axi_awburst,
    output wire [             3:0] m_axi_awid,
    output wire [             3:0] m_axi_awcache,
    output wire [             2:0] m_axi_awprot,
    output wire                    m_axi_wvalid,
    input  wire                    m_axi_wready,
    output wire [  AXI_DATA_W-1:0] m_axi_wdata,
    output wire [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                    m_axi_wlast,
    input  wire                    m_axi_bvalid,
    output wire                    m_axi_bready,
    input  wire [             1:0] m_axi_bresp,
    input  wire [             3:0] m_axi_bid
);

  // Take the outputs from the AXI inputs
  assign s_beat_ready   = m_axi_wready;
  assign s_single_ready = m_axi_awready;
  assign quiet          = m_axi_bvalid;
  assign write_error    = m_axi_bresp[0];

  // Show the inputs on the AXI outputs
  assign m_axi_awvalid  = s_single_valid;
  assign m_axi_awaddr   = m_axi_bid[0] ? s_single_addr : cfg_data_addr;
  assign m_axi_awlen    = {4'd0, rst, flush, frame_start, data_final};
  assign m_axi_awsize   = 3'd0;
  assign m_axi_awburst  = 2'd0;
  assign m_axi_awid     = 4'd0;
  assign m_axi_awcache  = 4'd0;
  assign m_axi_awprot   = 3'd0;
  assign m_axi_wvalid   = s_beat_valid;
  assign m_axi_wdata    = m_axi_bid[0] ? s_single_data : s_beat_data;
  assign m_axi_wstrb    = m_axi_bid[0] ? s_single_strb : s_beat_strb;
  assign m_axi_wlast    = s_beat_partial;
  assign m_axi_bready   = data_final;

endmodule
