// Rossland-VENC top level
module rsl_venc #(
    parameter MAX_SLICE_MB = 8,
    parameter NUM_COUNTERS = 8,
    parameter AXI_DATA_W = 256,
    parameter MAX_WIDTH = 8192,
    parameter NUM_LANES = 2,
    // Read master width, 512 bits on three lanes
    parameter RD_DATA_W = (NUM_LANES == 3) ? 512 : AXI_DATA_W
) (
    input wire clk,
    input wire rst,

    // AXI4-Lite slave
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // AXI4 read master
    output wire                 m_axi_arvalid,
    input  wire                 m_axi_arready,
    output wire [         39:0] m_axi_araddr,
    output wire [          7:0] m_axi_arlen,
    output wire [          2:0] m_axi_arsize,
    output wire [          1:0] m_axi_arburst,
    output wire [          3:0] m_axi_arid,
    output wire [          3:0] m_axi_arcache,
    output wire [          2:0] m_axi_arprot,
    input  wire                 m_axi_rvalid,
    output wire                 m_axi_rready,
    input  wire [RD_DATA_W-1:0] m_axi_rdata,
    input  wire [          1:0] m_axi_rresp,
    input  wire                 m_axi_rlast,
    input  wire [          3:0] m_axi_rid,

    // AXI4 write master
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
    input  wire [             3:0] m_axi_bid,

    output wire irq
);

  // Reject unsupported builds
  generate
    if (NUM_LANES != 2 && NUM_LANES != 3) begin : g_bad_lanes
      $error("rsl_venc: NUM_LANES must be 2 or 3");
    end
    if (NUM_LANES == 3 && AXI_DATA_W != 256) begin : g_bad_lane_bus
      $error("rsl_venc: NUM_LANES = 3 needs AXI_DATA_W = 256");
    end
    if (RD_DATA_W != ((NUM_LANES == 3) ? 512 : AXI_DATA_W)) begin : g_bad_read_bus
      $error("rsl_venc: RD_DATA_W follows NUM_LANES and AXI_DATA_W and cannot be set alone");
    end
  endgenerate

  // The third DCT lane's region comes after every other, so no index moves
  localparam NUM_REGIONS = 10 + 2 * NUM_COUNTERS + ((NUM_LANES == 3) ? 1 : 0);
  localparam REGION_FETCH = 0;
  localparam REGION_DCT = 1;
  localparam REGION_SBUF = 3;
  localparam REGION_COARSE = 4;
  localparam REGION_FINE = 4 + NUM_COUNTERS;
  localparam REGION_QUANT = 4 + 2 * NUM_COUNTERS;
  localparam REGION_ENT = 5 + 2 * NUM_COUNTERS;
  localparam REGION_PACK = 6 + 2 * NUM_COUNTERS;
  localparam REGION_ALPHA = 7 + 2 * NUM_COUNTERS;
  localparam REGION_ALPHA_BUF = 8 + 2 * NUM_COUNTERS;
  localparam REGION_PROXY = 9 + 2 * NUM_COUNTERS;
  localparam REGION_LANE2 = 10 + 2 * NUM_COUNTERS;

  // Lane-count widths of the row, scan and level beats
  localparam ROW_DATA_W = ((NUM_LANES == 3) ? 3 : 1) * 16 * 12;
  localparam SCAN_DATA_W = 4 * NUM_LANES * 32;
  localparam SCAN_TAG_W = 24 * NUM_LANES + 32;
  localparam LEVEL_DATA_W = 8 * NUM_LANES * 15;

  // Active descriptor
  wire                       frame_start;
  wire [               13:0] cfg_width;
  wire [               12:0] cfg_height;
  wire                       cfg_chroma444;
  wire                       cfg_depth12;
  wire [                1:0] cfg_slice_log2;
  wire [                9:0] cfg_mb_cols;
  wire [                8:0] cfg_mb_rows;
  wire [               17:0] cfg_num_slices;
  wire [               31:0] cfg_data_offset;
  wire [               39:0] cfg_y_addr;
  wire [               39:0] cfg_cb_addr;
  wire [               39:0] cfg_cr_addr;
  wire [               23:0] cfg_y_stride;
  wire [               23:0] cfg_c_stride;
  wire [               39:0] cfg_out_addr;
  wire [               31:0] cfg_out_size;
  wire [               39:0] cfg_index_addr;
  wire [               31:0] cfg_target;
  wire [              511:0] cfg_matrix_y;
  wire [              511:0] cfg_matrix_c;
  wire                       cfg_alpha;
  wire [               39:0] cfg_alpha_addr;
  wire [               23:0] cfg_alpha_stride;
  wire                       cfg_interlaced;
  wire                       cfg_bottom_first;
  wire [                8:0] cfg_field_rows;
  wire [               17:0] cfg_first_slices;
  wire                       cfg_proxy;
  wire                       cfg_proxy_frame;
  wire [               39:0] cfg_proxy_y_addr;
  wire [               39:0] cfg_proxy_cb_addr;
  wire [               39:0] cfg_proxy_cr_addr;
  wire [               39:0] cfg_proxy_alpha_addr;
  wire [               23:0] cfg_proxy_y_stride;
  wire [               23:0] cfg_proxy_c_stride;

  // Frame control
  wire                       flush;
  wire                       frame_done;
  wire [               31:0] frame_bytes;
  wire                       read_error;
  wire                       write_error;
  wire                       overflow;
  wire                       units_idle;
  wire                       fetch_idle;
  wire                       sbuf_idle;
  wire                       coarse_idle;
  wire                       fine_idle;
  wire                       qsearch_idle;
  wire                       quant_idle;
  wire                       ent_idle;
  wire                       pack_idle;
  wire                       alpha_idle;
  wire                       proxy_idle;

  // Power control
  wire [    NUM_REGIONS-1:0] region_active;
  wire [    NUM_REGIONS-1:0] gate_en;
  wire [                4:0] count_sel;
  wire [               31:0] count_value;

  // Fetch to proxy
  wire                       fetch_row_valid;
  wire                       fetch_row_ready;
  wire [     ROW_DATA_W-1:0] fetch_row_data;
  wire [               31:0] fetch_row_tag;
  wire [               39:0] fetch_row_place;
  wire                       fetch_alpha_valid;
  wire                       fetch_alpha_ready;
  wire [          16*12-1:0] fetch_alpha_data;
  wire [               31:0] fetch_alpha_tag;
  wire [               39:0] fetch_alpha_place;

  // Proxy picture bursts to the write master
  wire                       proxy_wr_valid;
  wire                       proxy_wr_ready;
  wire [               39:0] proxy_wr_addr;
  wire [                4:0] proxy_wr_beats;
  wire [              255:0] proxy_wr_data;
  wire [               31:0] proxy_wr_strb;
  wire                       proxy_wr_last;

  // Proxy to DCT
  wire                       row_valid;
  wire                       row_ready;
  wire [     ROW_DATA_W-1:0] row_data;
  wire [               31:0] row_tag;

  // Proxy to alpha coder
  wire                       alpha_valid;
  wire                       alpha_ready;
  wire [          16*12-1:0] alpha_data;
  wire [               31:0] alpha_tag;

  // Alpha coder to search and pack
  wire                       asize_valid;
  wire                       asize_ready;
  wire [               13:0] asize_bytes;
  wire [               17:0] asize_slice;
  wire                       aword_valid;
  wire                       aword_ready;
  wire [              255:0] aword_data;
  wire [                5:0] aword_bytes;
  wire                       aword_last;
  wire [               17:0] aword_slice;

  // DCT to sbuf
  wire                       coef_valid;
  wire                       coef_ready;
  wire [           8*32-1:0] coef_data;
  wire [                2:0] coef_col;
  wire [               31:0] coef_tag;

  // Luma pairs of the three-lane DCT
  wire                       luma_valid;
  wire                       luma_ready;
  wire [           8*32-1:0] luma_data;
  wire [                2:0] luma_col;
  wire [               31:0] luma_tag;

  // sbuf readers
  wire                       coarse_valid;
  wire                       coarse_ready;
  wire [    SCAN_DATA_W-1:0] coarse_data;
  wire [     SCAN_TAG_W-1:0] coarse_tag;
  wire                       fine_valid;
  wire                       fine_ready;
  wire [    SCAN_DATA_W-1:0] fine_data;
  wire [     SCAN_TAG_W-1:0] fine_tag;
  wire                       code_valid;
  wire                       code_ready;
  wire [    SCAN_DATA_W-1:0] code_data;
  wire [     SCAN_TAG_W-1:0] code_tag;

  // Counter banks and search
  wire                       cscale_valid;
  wire                       cscale_ready;
  wire [ NUM_COUNTERS*7-1:0] cscale_data;
  wire                       csize_valid;
  wire                       csize_ready;
  wire [NUM_COUNTERS*32-1:0] csize_data;
  wire [               17:0] csize_slice;
  wire                       csize_round;
  wire                       csize_frame_last;
  wire                       fscale_valid;
  wire                       fscale_ready;
  wire [ NUM_COUNTERS*7-1:0] fscale_data;
  wire                       fsize_valid;
  wire                       fsize_ready;
  wire [NUM_COUNTERS*32-1:0] fsize_data;
  wire [               17:0] fsize_slice;
  wire                       fsize_round;
  wire                       fsize_frame_last;
  wire                       qscale_valid;
  wire                       qscale_ready;
  wire [                6:0] qscale_data;
  wire [               17:0] qscale_slice;
  wire                       info_valid;
  wire                       info_ready;
  wire [               95:0] info_data;

  // Quantizer to coder to pack
  wire                       level_valid;
  wire                       level_ready;
  wire [   LEVEL_DATA_W-1:0] level_data;
  wire [     SCAN_TAG_W-1:0] level_tag;
  wire                       word_valid;
  wire                       word_ready;
  wire [              255:0] word_data;
  wire [                5:0] word_bytes;
  wire                       word_last;
  wire [               17:0] word_slice;

  // Gather the DCT lanes' regions
  wire [      NUM_LANES-1:0] dct_gate_en;
  wire [      NUM_LANES-1:0] dct_active;
  generate
    if (NUM_LANES == 3) begin : g_dct_regions3
      assign dct_gate_en = {gate_en[REGION_LANE2], gate_en[REGION_DCT+:2]};
      assign region_active[REGION_DCT+:2] = dct_active[1:0];
      assign region_active[REGION_LANE2] = dct_active[2];
    end else begin : g_dct_regions2
      assign dct_gate_en = gate_en[REGION_DCT+:2];
      assign region_active[REGION_DCT+:2] = dct_active;
    end
  endgenerate

  // Every unit idle
  assign units_idle = fetch_idle & ~|dct_active & sbuf_idle & coarse_idle &
      fine_idle & qsearch_idle & quant_idle & ent_idle & pack_idle & alpha_idle & proxy_idle;

  rsl_csr #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .NUM_LANES(NUM_LANES),
      .RD_DATA_W(RD_DATA_W)
  ) u_csr (
      .clk                 (clk),
      .rst                 (rst),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .irq                 (irq),
      .frame_start         (frame_start),
      .cfg_width           (cfg_width),
      .cfg_height          (cfg_height),
      .cfg_chroma444       (cfg_chroma444),
      .cfg_depth12         (cfg_depth12),
      .cfg_slice_log2      (cfg_slice_log2),
      .cfg_mb_cols         (cfg_mb_cols),
      .cfg_mb_rows         (cfg_mb_rows),
      .cfg_num_slices      (cfg_num_slices),
      .cfg_data_offset     (cfg_data_offset),
      .cfg_y_addr          (cfg_y_addr),
      .cfg_cb_addr         (cfg_cb_addr),
      .cfg_cr_addr         (cfg_cr_addr),
      .cfg_y_stride        (cfg_y_stride),
      .cfg_c_stride        (cfg_c_stride),
      .cfg_out_addr        (cfg_out_addr),
      .cfg_out_size        (cfg_out_size),
      .cfg_index_addr      (cfg_index_addr),
      .cfg_target          (cfg_target),
      .cfg_matrix_y        (cfg_matrix_y),
      .cfg_matrix_c        (cfg_matrix_c),
      .cfg_alpha           (cfg_alpha),
      .cfg_alpha_addr      (cfg_alpha_addr),
      .cfg_alpha_stride    (cfg_alpha_stride),
      .cfg_interlaced      (cfg_interlaced),
      .cfg_bottom_first    (cfg_bottom_first),
      .cfg_field_rows      (cfg_field_rows),
      .cfg_first_slices    (cfg_first_slices),
      .cfg_proxy           (cfg_proxy),
      .cfg_proxy_frame     (cfg_proxy_frame),
      .cfg_proxy_y_addr    (cfg_proxy_y_addr),
      .cfg_proxy_cb_addr   (cfg_proxy_cb_addr),
      .cfg_proxy_cr_addr   (cfg_proxy_cr_addr),
      .cfg_proxy_alpha_addr(cfg_proxy_alpha_addr),
      .cfg_proxy_y_stride  (cfg_proxy_y_stride),
      .cfg_proxy_c_stride  (cfg_proxy_c_stride),
      .units_idle          (units_idle),
      .frame_done          (frame_done),
      .frame_bytes         (frame_bytes),
      .read_error          (read_error),
      .write_error         (write_error),
      .overflow            (overflow),
      .flush               (flush),
      .count_sel           (count_sel),
      .count_value         (count_value)
  );

  rsl_fetch #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .AXI_DATA_W(AXI_DATA_W),
      .NUM_LANES(NUM_LANES),
      .RD_DATA_W(RD_DATA_W)
  ) u_fetch (
      .clk             (clk),
      .rst             (rst),
      .flush           (flush),
      .gate_en         (gate_en[REGION_FETCH]),
      .active          (region_active[REGION_FETCH]),
      .idle            (fetch_idle),
      .frame_start     (frame_start),
      .cfg_width       (cfg_width),
      .cfg_height      (cfg_height),
      .cfg_chroma444   (cfg_chroma444),
      .cfg_depth12     (cfg_depth12),
      .cfg_slice_log2  (cfg_slice_log2),
      .cfg_mb_cols     (cfg_mb_cols),
      .cfg_mb_rows     (cfg_mb_rows),
      .cfg_y_addr      (cfg_y_addr),
      .cfg_cb_addr     (cfg_cb_addr),
      .cfg_cr_addr     (cfg_cr_addr),
      .cfg_y_stride    (cfg_y_stride),
      .cfg_c_stride    (cfg_c_stride),
      .cfg_alpha       (cfg_alpha),
      .cfg_alpha_addr  (cfg_alpha_addr),
      .cfg_alpha_stride(cfg_alpha_stride),
      .cfg_interlaced  (cfg_interlaced),
      .cfg_bottom_first(cfg_bottom_first),
      .cfg_field_rows  (cfg_field_rows),
      .read_error      (read_error),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arid      (m_axi_arid),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rid       (m_axi_rid),
      .m_row_valid     (fetch_row_valid),
      .m_row_ready     (fetch_row_ready),
      .m_row_data      (fetch_row_data),
      .m_row_tag       (fetch_row_tag),
      .m_row_place     (fetch_row_place),
      .m_alpha_valid   (fetch_alpha_valid),
      .m_alpha_ready   (fetch_alpha_ready),
      .m_alpha_data    (fetch_alpha_data),
      .m_alpha_tag     (fetch_alpha_tag),
      .m_alpha_place   (fetch_alpha_place)
  );

  rsl_proxy #(
      .AXI_DATA_W(AXI_DATA_W),
      .NUM_LANES (NUM_LANES)
  ) u_proxy (
      .clk                 (clk),
      .rst                 (rst),
      .flush               (flush),
      .gate_en             (gate_en[REGION_PROXY]),
      .active              (region_active[REGION_PROXY]),
      .idle                (proxy_idle),
      .frame_start         (frame_start),
      .cfg_proxy           (cfg_proxy),
      .cfg_width           (cfg_width),
      .cfg_height          (cfg_height),
      .cfg_chroma444       (cfg_chroma444),
      .cfg_depth12         (cfg_depth12),
      .cfg_interlaced      (cfg_interlaced),
      .cfg_proxy_y_addr    (cfg_proxy_y_addr),
      .cfg_proxy_cb_addr   (cfg_proxy_cb_addr),
      .cfg_proxy_cr_addr   (cfg_proxy_cr_addr),
      .cfg_proxy_alpha_addr(cfg_proxy_alpha_addr),
      .cfg_proxy_y_stride  (cfg_proxy_y_stride),
      .cfg_proxy_c_stride  (cfg_proxy_c_stride),
      .s_row_valid         (fetch_row_valid),
      .s_row_ready         (fetch_row_ready),
      .s_row_data          (fetch_row_data),
      .s_row_tag           (fetch_row_tag),
      .s_row_place         (fetch_row_place),
      .m_row_valid         (row_valid),
      .m_row_ready         (row_ready),
      .m_row_data          (row_data),
      .m_row_tag           (row_tag),
      .s_alpha_valid       (fetch_alpha_valid),
      .s_alpha_ready       (fetch_alpha_ready),
      .s_alpha_data        (fetch_alpha_data),
      .s_alpha_tag         (fetch_alpha_tag),
      .s_alpha_place       (fetch_alpha_place),
      .m_alpha_valid       (alpha_valid),
      .m_alpha_ready       (alpha_ready),
      .m_alpha_data        (alpha_data),
      .m_alpha_tag         (alpha_tag),
      .m_wr_valid          (proxy_wr_valid),
      .m_wr_ready          (proxy_wr_ready),
      .m_wr_addr           (proxy_wr_addr),
      .m_wr_beats          (proxy_wr_beats),
      .m_wr_data           (proxy_wr_data),
      .m_wr_strb           (proxy_wr_strb),
      .m_wr_last           (proxy_wr_last)
  );

  rsl_alpha #(
      .MAX_SLICE_MB(MAX_SLICE_MB)
  ) u_alpha (
      .clk           (clk),
      .rst           (rst),
      .flush         (flush),
      .coder_gate_en (gate_en[REGION_ALPHA]),
      .buffer_gate_en(gate_en[REGION_ALPHA_BUF]),
      .coder_active  (region_active[REGION_ALPHA]),
      .buffer_active (region_active[REGION_ALPHA_BUF]),
      .idle          (alpha_idle),
      .frame_start   (frame_start),
      .cfg_alpha     (cfg_alpha),
      .cfg_depth12   (cfg_depth12),
      .s_line_valid  (alpha_valid),
      .s_line_ready  (alpha_ready),
      .s_line_data   (alpha_data),
      .s_line_tag    (alpha_tag),
      .m_size_valid  (asize_valid),
      .m_size_ready  (asize_ready),
      .m_size_bytes  (asize_bytes),
      .m_size_slice  (asize_slice),
      .m_word_valid  (aword_valid),
      .m_word_ready  (aword_ready),
      .m_word_data   (aword_data),
      .m_word_bytes  (aword_bytes),
      .m_word_last   (aword_last),
      .m_word_slice  (aword_slice)
  );

  rsl_dct #(
      .TAG_W    (32),
      .NUM_LANES(NUM_LANES)
  ) u_dct (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .cfg_chroma444(cfg_chroma444),
      .gate_en      (dct_gate_en),
      .active       (dct_active),
      .s_row_valid  (row_valid),
      .s_row_ready  (row_ready),
      .s_row_data   (row_data),
      .s_row_tag    (row_tag),
      .m_coef_valid (coef_valid),
      .m_coef_ready (coef_ready),
      .m_coef_data  (coef_data),
      .m_coef_col   (coef_col),
      .m_coef_tag   (coef_tag),
      .m_luma_valid (luma_valid),
      .m_luma_ready (luma_ready),
      .m_luma_data  (luma_data),
      .m_luma_col   (luma_col),
      .m_luma_tag   (luma_tag)
  );

  rsl_sbuf #(
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .NUM_COUNTERS(NUM_COUNTERS),
      .NUM_LANES(NUM_LANES)
  ) u_sbuf (
      .clk           (clk),
      .rst           (rst),
      .flush         (flush),
      .gate_en       (gate_en[REGION_SBUF]),
      .active        (region_active[REGION_SBUF]),
      .idle          (sbuf_idle),
      .frame_start   (frame_start),
      .cfg_chroma444 (cfg_chroma444),
      .cfg_slice_log2(cfg_slice_log2),
      .cfg_interlaced(cfg_interlaced),
      .s_coef_valid  (coef_valid),
      .s_coef_ready  (coef_ready),
      .s_coef_data   (coef_data),
      .s_coef_col    (coef_col),
      .s_coef_tag    (coef_tag),
      .s_luma_valid  (luma_valid),
      .s_luma_ready  (luma_ready),
      .s_luma_data   (luma_data),
      .s_luma_col    (luma_col),
      .s_luma_tag    (luma_tag),
      .m_coarse_valid(coarse_valid),
      .m_coarse_ready(coarse_ready),
      .m_coarse_data (coarse_data),
      .m_coarse_tag  (coarse_tag),
      .m_fine_valid  (fine_valid),
      .m_fine_ready  (fine_ready),
      .m_fine_data   (fine_data),
      .m_fine_tag    (fine_tag),
      .m_code_valid  (code_valid),
      .m_code_ready  (code_ready),
      .m_code_data   (code_data),
      .m_code_tag    (code_tag)
  );

  rsl_rcount #(
      .NUM_COUNTERS(NUM_COUNTERS),
      .NUM_LANES(NUM_LANES)
  ) u_coarse (
      .clk              (clk),
      .rst              (rst),
      .flush            (flush),
      .gate_en          (gate_en[REGION_COARSE+:NUM_COUNTERS]),
      .active           (region_active[REGION_COARSE+:NUM_COUNTERS]),
      .idle             (coarse_idle),
      .cfg_matrix_y     (cfg_matrix_y),
      .cfg_matrix_c     (cfg_matrix_c),
      .s_scale_valid    (cscale_valid),
      .s_scale_ready    (cscale_ready),
      .s_scale_data     (cscale_data),
      .s_scan_valid     (coarse_valid),
      .s_scan_ready     (coarse_ready),
      .s_scan_data      (coarse_data),
      .s_scan_tag       (coarse_tag),
      .m_size_valid     (csize_valid),
      .m_size_ready     (csize_ready),
      .m_size_data      (csize_data),
      .m_size_slice     (csize_slice),
      .m_size_round     (csize_round),
      .m_size_frame_last(csize_frame_last)
  );

  rsl_rcount #(
      .NUM_COUNTERS(NUM_COUNTERS),
      .NUM_LANES(NUM_LANES)
  ) u_fine (
      .clk              (clk),
      .rst              (rst),
      .flush            (flush),
      .gate_en          (gate_en[REGION_FINE+:NUM_COUNTERS]),
      .active           (region_active[REGION_FINE+:NUM_COUNTERS]),
      .idle             (fine_idle),
      .cfg_matrix_y     (cfg_matrix_y),
      .cfg_matrix_c     (cfg_matrix_c),
      .s_scale_valid    (fscale_valid),
      .s_scale_ready    (fscale_ready),
      .s_scale_data     (fscale_data),
      .s_scan_valid     (fine_valid),
      .s_scan_ready     (fine_ready),
      .s_scan_data      (fine_data),
      .s_scan_tag       (fine_tag),
      .m_size_valid     (fsize_valid),
      .m_size_ready     (fsize_ready),
      .m_size_data      (fsize_data),
      .m_size_slice     (fsize_slice),
      .m_size_round     (fsize_round),
      .m_size_frame_last(fsize_frame_last)
  );

  rsl_qsearch #(
      .NUM_COUNTERS(NUM_COUNTERS)
  ) u_qsearch (
      .clk               (clk),
      .rst               (rst),
      .flush             (flush),
      .idle              (qsearch_idle),
      .frame_start       (frame_start),
      .cfg_target        (cfg_target),
      .cfg_data_offset   (cfg_data_offset),
      .cfg_num_slices    (cfg_num_slices),
      .cfg_alpha         (cfg_alpha),
      .m_cscale_valid    (cscale_valid),
      .m_cscale_ready    (cscale_ready),
      .m_cscale_data     (cscale_data),
      .s_csize_valid     (csize_valid),
      .s_csize_ready     (csize_ready),
      .s_csize_data      (csize_data),
      .s_csize_slice     (csize_slice),
      .s_csize_round     (csize_round),
      .s_csize_frame_last(csize_frame_last),
      .m_fscale_valid    (fscale_valid),
      .m_fscale_ready    (fscale_ready),
      .m_fscale_data     (fscale_data),
      .s_fsize_valid     (fsize_valid),
      .s_fsize_ready     (fsize_ready),
      .s_fsize_data      (fsize_data),
      .s_fsize_slice     (fsize_slice),
      .s_fsize_round     (fsize_round),
      .s_fsize_frame_last(fsize_frame_last),
      .s_asize_valid     (asize_valid),
      .s_asize_ready     (asize_ready),
      .s_asize_bytes     (asize_bytes),
      .s_asize_slice     (asize_slice),
      .m_qscale_valid    (qscale_valid),
      .m_qscale_ready    (qscale_ready),
      .m_qscale_data     (qscale_data),
      .m_qscale_slice    (qscale_slice),
      .m_info_valid      (info_valid),
      .m_info_ready      (info_ready),
      .m_info_data       (info_data)
  );

  rsl_quant #(
      .NUM_LANES(NUM_LANES)
  ) u_quant (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .gate_en      (gate_en[REGION_QUANT]),
      .active       (region_active[REGION_QUANT]),
      .idle         (quant_idle),
      .cfg_matrix_y (cfg_matrix_y),
      .cfg_matrix_c (cfg_matrix_c),
      .s_scale_valid(qscale_valid),
      .s_scale_ready(qscale_ready),
      .s_scale_data (qscale_data),
      .s_scale_slice(qscale_slice),
      .s_scan_valid (code_valid),
      .s_scan_ready (code_ready),
      .s_scan_data  (code_data),
      .s_scan_tag   (code_tag),
      .m_level_valid(level_valid),
      .m_level_ready(level_ready),
      .m_level_data (level_data),
      .m_level_tag  (level_tag)
  );

  rsl_ent #(
      .NUM_LANES(NUM_LANES)
  ) u_ent (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .gate_en      (gate_en[REGION_ENT]),
      .active       (region_active[REGION_ENT]),
      .idle         (ent_idle),
      .s_level_valid(level_valid),
      .s_level_ready(level_ready),
      .s_level_data (level_data),
      .s_level_tag  (level_tag),
      .m_word_valid (word_valid),
      .m_word_ready (word_ready),
      .m_word_data  (word_data),
      .m_word_bytes (word_bytes),
      .m_word_last  (word_last),
      .m_word_slice (word_slice)
  );

  rsl_pack #(
      .AXI_DATA_W(AXI_DATA_W)
  ) u_pack (
      .clk             (clk),
      .rst             (rst),
      .flush           (flush),
      .gate_en         (gate_en[REGION_PACK]),
      .active          (region_active[REGION_PACK]),
      .idle            (pack_idle),
      .frame_start     (frame_start),
      .cfg_width       (cfg_width),
      .cfg_height      (cfg_height),
      .cfg_chroma444   (cfg_chroma444),
      .cfg_depth12     (cfg_depth12),
      .cfg_slice_log2  (cfg_slice_log2),
      .cfg_num_slices  (cfg_num_slices),
      .cfg_data_offset (cfg_data_offset),
      .cfg_out_addr    (cfg_out_addr),
      .cfg_out_size    (cfg_out_size),
      .cfg_index_addr  (cfg_index_addr),
      .cfg_matrix_y    (cfg_matrix_y),
      .cfg_matrix_c    (cfg_matrix_c),
      .cfg_alpha       (cfg_alpha),
      .cfg_interlaced  (cfg_interlaced),
      .cfg_bottom_first(cfg_bottom_first),
      .cfg_first_slices(cfg_first_slices),
      .cfg_proxy_frame (cfg_proxy_frame),
      .frame_done      (frame_done),
      .frame_bytes     (frame_bytes),
      .write_error     (write_error),
      .overflow        (overflow),
      .s_info_valid    (info_valid),
      .s_info_ready    (info_ready),
      .s_info_data     (info_data),
      .s_word_valid    (word_valid),
      .s_word_ready    (word_ready),
      .s_word_data     (word_data),
      .s_word_bytes    (word_bytes),
      .s_word_last     (word_last),
      .s_word_slice    (word_slice),
      .s_alpha_valid   (aword_valid),
      .s_alpha_ready   (aword_ready),
      .s_alpha_data    (aword_data),
      .s_alpha_bytes   (aword_bytes),
      .s_alpha_last    (aword_last),
      .s_alpha_slice   (aword_slice),
      .s_proxy_valid   (proxy_wr_valid),
      .s_proxy_ready   (proxy_wr_ready),
      .s_proxy_addr    (proxy_wr_addr),
      .s_proxy_beats   (proxy_wr_beats),
      .s_proxy_data    (proxy_wr_data),
      .s_proxy_strb    (proxy_wr_strb),
      .s_proxy_last    (proxy_wr_last),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bid       (m_axi_bid)
  );

  rsl_pwr #(
      .NUM_REGIONS(NUM_REGIONS)
  ) u_pwr (
      .clk        (clk),
      .rst        (rst),
      .flush      (flush),
      .active     (region_active),
      .gate_en    (gate_en),
      .count_sel  (count_sel),
      .count_value(count_value)
  );

endmodule
