// Rossland-VENC tile fetch
module rsl_fetch #(
    parameter MAX_WIDTH = 8192,
    parameter MAX_SLICE_MB = 8,
    parameter AXI_DATA_W = 256,
    parameter NUM_LANES = 2,
    // Read master width, 512 bits on three lanes
    parameter RD_DATA_W = (NUM_LANES == 3) ? 512 : AXI_DATA_W
) (
    input  wire clk,
    input  wire rst,
    input  wire flush,
    input  wire gate_en,
    output wire active,
    output wire idle,

    // Frame
    input  wire        frame_start,
    input  wire [13:0] cfg_width,
    input  wire [12:0] cfg_height,
    input  wire        cfg_chroma444,
    input  wire        cfg_depth12,
    input  wire [ 1:0] cfg_slice_log2,
    input  wire [ 9:0] cfg_mb_cols,
    input  wire [ 8:0] cfg_mb_rows,
    input  wire        cfg_interlaced,
    input  wire        cfg_bottom_first,
    input  wire [ 8:0] cfg_field_rows,
    input  wire [39:0] cfg_y_addr,
    input  wire [39:0] cfg_cb_addr,
    input  wire [39:0] cfg_cr_addr,
    input  wire [23:0] cfg_y_stride,
    input  wire [23:0] cfg_c_stride,
    input  wire        cfg_alpha,
    input  wire [39:0] cfg_alpha_addr,
    input  wire [23:0] cfg_alpha_stride,
    output wire        read_error,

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
    /* verilator lint_off UNUSEDSIGNAL */
    // One ID and a fixed burst length per entry, so the beat count ends each burst
    input  wire                 m_axi_rlast,
    input  wire [          3:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */

    // Rows to the DCT
    output wire                                      m_row_valid,
    input  wire                                      m_row_ready,
    output wire [((NUM_LANES == 3) ? 3 : 1)*192-1:0] m_row_data,
    output wire [                              31:0] m_row_tag,
    output wire [                              39:0] m_row_place,

    // Alpha lines to the alpha coder
    output wire             m_alpha_valid,
    input  wire             m_alpha_ready,
    output wire [16*12-1:0] m_alpha_data,
    output wire [     31:0] m_alpha_tag,
    output wire [     39:0] m_alpha_place
);

  `include "rsl_defs.vh"
  `include "rsl_lanes.vh"

  localparam SAMPLE_SHIFT = (RD_DATA_W == 512) ? 5 : ((RD_DATA_W == 256) ? 4 : 3);
  localparam READ_SHIFT = (SAMPLE_SHIFT > 4) ? 4 : SAMPLE_SHIFT;
  localparam RING_W = 16 << READ_SHIFT;
  localparam RING_ADDR_W = 8 + SAMPLE_SHIFT - READ_SHIFT;
  localparam TILE_SAMPLES = 16 << SAMPLE_SHIFT;
  localparam [6:0] TILE_MBS = TILE_SAMPLES / 16;
  localparam [6:0] TILE_MBS_422 = TILE_SAMPLES / 8;
  localparam OUT_DEPTH = 4;
  localparam OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam [OUT_LEVEL_W-1:0] OUT_ROOM = OUT_DEPTH;
  localparam OUT_W = ROW_W + TAG_W + PLACE_W;

  localparam [2:0] ARSIZE_BEAT = SAMPLE_SHIFT + 1;
  localparam [1:0] ARBURST_INCR = 2'b01;
  localparam [3:0] ARCACHE_MODIFIABLE = 4'b0011;

  // Reject unsupported builds
  generate
    if (AXI_DATA_W != 256 && AXI_DATA_W != 128) begin : g_bad_bus
      $error("rsl_fetch: AXI_DATA_W must be 128 or 256");
    end
    if (NUM_LANES != 2 && NUM_LANES != 3) begin : g_bad_lanes
      $error("rsl_fetch: NUM_LANES must be 2 or 3");
    end
    if (NUM_LANES == 3 && AXI_DATA_W != 256) begin : g_bad_lane_bus
      $error("rsl_fetch: NUM_LANES = 3 needs AXI_DATA_W = 256");
    end
    if (RD_DATA_W != ((NUM_LANES == 3) ? 512 : AXI_DATA_W)) begin : g_bad_read_bus
      $error("rsl_fetch: RD_DATA_W follows NUM_LANES and AXI_DATA_W and cannot be set alone");
    end
    if (MAX_WIDTH < 16 || MAX_WIDTH > 8192) begin : g_bad_width
      $error("rsl_fetch: MAX_WIDTH must be 16 to 8192");
    end
    if (MAX_SLICE_MB != 1 && MAX_SLICE_MB != 2 && MAX_SLICE_MB != 4 && MAX_SLICE_MB != 8)
    begin : g_bad_slice
      $error("rsl_fetch: MAX_SLICE_MB must be 1, 2, 4 or 8");
    end
  endgenerate

  reg                    busy_reg;
  reg                    error_reg;
  reg                    clear_hold_reg;

  wire                   gclk;
  wire                   start;
  wire                   alpha_start;
  wire                   clear;
  wire [           13:0] c_width;
  wire [            6:0] c_tile_mbs;
  wire [           12:0] top_height;
  wire [           12:0] bottom_height;
  wire [           12:0] first_height;
  wire [           12:0] second_height;

  wire [            3:0] walk_running;
  wire [            3:0] slot_free;
  wire [            3:0] tile_alloc;
  wire [            3:0] tile_ready;
  wire [            3:0] tile_filled;
  wire [            3:0] req_valid;
  wire [            3:0] req_ready;
  wire [       4*40-1:0] req_addr;
  wire [        4*4-1:0] req_len;
  wire [        4*2-1:0] req_slot;
  wire [        4*4-1:0] req_line;
  wire [        4*4-1:0] req_beat;
  wire [            3:0] req_tile_last;
  wire [        4*9-1:0] req_row;
  wire [       4*10-1:0] req_mb;

  wire                   issue_en;
  wire [            3:0] wr_en;
  wire [            1:0] wr_slot;
  wire [            7:0] wr_addr;
  wire [  RD_DATA_W-1:0] wr_data;
  wire [            3:0] filled;
  wire                   error_beat;
  wire                   rd_busy;

  wire                   issue_ok;
  wire                   seq_running;
  wire                   frame_done;
  wire                   y_done;
  wire                   c_done;
  wire                   y_rd_en;
  wire [RING_ADDR_W-1:0] y_rd_addr;
  wire                   c_rd_en;
  wire [RING_ADDR_W-1:0] c_rd_addr;
  wire [     RING_W-1:0] y_data;
  wire [     RING_W-1:0] cb_data;
  wire [     RING_W-1:0] cr_data;
  wire                   alpha_running;
  wire                   alpha_frame_done;
  wire                   alpha_busy;
  wire                   alpha_done;
  wire                   alpha_rd_en;
  wire [RING_ADDR_W-1:0] alpha_rd_addr;
  wire [     RING_W-1:0] alpha_data;
  wire                   frame_end;

  wire                   op_valid;
  wire                   op_luma;
  wire [            1:0] op_half;
  wire [           15:0] op_mask;
  wire [ READ_SHIFT-1:0] op_rep;
  wire                   op_left;
  wire                   op_push;
  wire [           31:0] op_tag;
  wire [           39:0] op_place;
  wire [            1:0] fmt_pending;
  wire                   fmt_busy;
  wire                   fmt_push;
  wire [      ROW_W-1:0] fmt_data;
  wire [           31:0] fmt_tag;
  wire [           39:0] fmt_place;

  wire                   out_valid;
  wire [      OUT_W-1:0] out_data;
  wire [OUT_LEVEL_W-1:0] out_level;
  /* verilator lint_off UNUSEDSIGNAL */
  // Credit at issue keeps room for every beat in flight
  wire                   out_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  rsl_clkgate u_gate (
      .clk (clk),
      .en  (gate_en),
      .gclk(gclk)
  );

  // Track the frame until both sequencers are through
  assign start = frame_start && !flush;
  assign alpha_start = start && cfg_alpha;
  assign clear = flush || clear_hold_reg;
  assign frame_end = (frame_done || !seq_running) && (alpha_frame_done || !alpha_running);

  always @(posedge clk) begin
    if (rst) begin
      busy_reg  <= 1'b0;
      error_reg <= 1'b0;
    end else if (flush) begin
      busy_reg  <= 1'b0;
      error_reg <= 1'b0;
    end else begin
      if (start) begin
        busy_reg <= 1'b1;
      end else if (frame_end) begin
        busy_reg <= 1'b0;
      end
      if (error_beat && busy_reg) begin
        error_reg <= 1'b1;
      end
    end
  end

  // The output queue runs on the gated clock, so keep clearing it until an
  // edge has passed with the clear asserted.
  always @(posedge clk) begin
    if (rst) begin
      clear_hold_reg <= 1'b1;
    end else begin
      clear_hold_reg <= clear && !gate_en;
    end
  end

  assign read_error = error_reg;
  assign active = busy_reg || (|walk_running) || seq_running || rd_busy || fmt_busy || out_valid ||
      alpha_running || alpha_busy || clear_hold_reg;
  assign idle = !active;

  // Derive the chroma plane shape
  assign c_width = cfg_chroma444 ? cfg_width : ((cfg_width + 14'd1) >> 1);
  assign c_tile_mbs = cfg_chroma444 ? TILE_MBS : TILE_MBS_422;

  // Split the lines into fields in coded order
  assign top_height = {1'b0, cfg_height[12:1]} + {12'd0, cfg_height[0]};
  assign bottom_height = {1'b0, cfg_height[12:1]};
  assign first_height = !cfg_interlaced ? cfg_height : (cfg_bottom_first ? bottom_height :
      top_height);
  assign second_height = cfg_bottom_first ? top_height : bottom_height;

  // Walk the four planes
  rsl_fetch_walk #(
      .RD_DATA_W(RD_DATA_W)
  ) u_walk_y (
      .clk              (clk),
      .gclk             (gclk),
      .rst              (rst),
      .gate_en          (gate_en),
      .start            (start),
      .stop             (flush),
      .cfg_addr         (cfg_y_addr),
      .cfg_stride       (cfg_y_stride),
      .cfg_width        (cfg_width),
      .cfg_interlaced   (cfg_interlaced),
      .cfg_bottom_first (cfg_bottom_first),
      .cfg_first_height (first_height),
      .cfg_second_height(second_height),
      .cfg_mb_rows      (cfg_mb_rows),
      .cfg_field_rows   (cfg_field_rows),
      .cfg_tile_mbs     (TILE_MBS),
      .slot_free        (slot_free[0]),
      .tile_alloc       (tile_alloc[0]),
      .running          (walk_running[0]),
      .m_req_valid      (req_valid[0]),
      .m_req_ready      (req_ready[0]),
      .m_req_addr       (req_addr[0+:40]),
      .m_req_len        (req_len[0+:4]),
      .m_req_slot       (req_slot[0+:2]),
      .m_req_line       (req_line[0+:4]),
      .m_req_beat       (req_beat[0+:4]),
      .m_req_tile_last  (req_tile_last[0]),
      .m_req_row        (req_row[0+:9]),
      .m_req_mb         (req_mb[0+:10])
  );

  rsl_fetch_walk #(
      .RD_DATA_W(RD_DATA_W)
  ) u_walk_cb (
      .clk              (clk),
      .gclk             (gclk),
      .rst              (rst),
      .gate_en          (gate_en),
      .start            (start),
      .stop             (flush),
      .cfg_addr         (cfg_cb_addr),
      .cfg_stride       (cfg_c_stride),
      .cfg_width        (c_width),
      .cfg_interlaced   (cfg_interlaced),
      .cfg_bottom_first (cfg_bottom_first),
      .cfg_first_height (first_height),
      .cfg_second_height(second_height),
      .cfg_mb_rows      (cfg_mb_rows),
      .cfg_field_rows   (cfg_field_rows),
      .cfg_tile_mbs     (c_tile_mbs),
      .slot_free        (slot_free[1]),
      .tile_alloc       (tile_alloc[1]),
      .running          (walk_running[1]),
      .m_req_valid      (req_valid[1]),
      .m_req_ready      (req_ready[1]),
      .m_req_addr       (req_addr[40+:40]),
      .m_req_len        (req_len[4+:4]),
      .m_req_slot       (req_slot[2+:2]),
      .m_req_line       (req_line[4+:4]),
      .m_req_beat       (req_beat[4+:4]),
      .m_req_tile_last  (req_tile_last[1]),
      .m_req_row        (req_row[9+:9]),
      .m_req_mb         (req_mb[10+:10])
  );

  rsl_fetch_walk #(
      .RD_DATA_W(RD_DATA_W)
  ) u_walk_cr (
      .clk              (clk),
      .gclk             (gclk),
      .rst              (rst),
      .gate_en          (gate_en),
      .start            (start),
      .stop             (flush),
      .cfg_addr         (cfg_cr_addr),
      .cfg_stride       (cfg_c_stride),
      .cfg_width        (c_width),
      .cfg_interlaced   (cfg_interlaced),
      .cfg_bottom_first (cfg_bottom_first),
      .cfg_first_height (first_height),
      .cfg_second_height(second_height),
      .cfg_mb_rows      (cfg_mb_rows),
      .cfg_field_rows   (cfg_field_rows),
      .cfg_tile_mbs     (c_tile_mbs),
      .slot_free        (slot_free[2]),
      .tile_alloc       (tile_alloc[2]),
      .running          (walk_running[2]),
      .m_req_valid      (req_valid[2]),
      .m_req_ready      (req_ready[2]),
      .m_req_addr       (req_addr[80+:40]),
      .m_req_len        (req_len[8+:4]),
      .m_req_slot       (req_slot[4+:2]),
      .m_req_line       (req_line[8+:4]),
      .m_req_beat       (req_beat[8+:4]),
      .m_req_tile_last  (req_tile_last[2]),
      .m_req_row        (req_row[18+:9]),
      .m_req_mb         (req_mb[20+:10])
  );

  rsl_fetch_walk #(
      .RD_DATA_W(RD_DATA_W)
  ) u_walk_alpha (
      .clk              (clk),
      .gclk             (gclk),
      .rst              (rst),
      .gate_en          (gate_en),
      .start            (alpha_start),
      .stop             (flush),
      .cfg_addr         (cfg_alpha_addr),
      .cfg_stride       (cfg_alpha_stride),
      .cfg_width        (cfg_width),
      .cfg_interlaced   (cfg_interlaced),
      .cfg_bottom_first (cfg_bottom_first),
      .cfg_first_height (first_height),
      .cfg_second_height(second_height),
      .cfg_mb_rows      (cfg_mb_rows),
      .cfg_field_rows   (cfg_field_rows),
      .cfg_tile_mbs     (TILE_MBS),
      .slot_free        (slot_free[3]),
      .tile_alloc       (tile_alloc[3]),
      .running          (walk_running[3]),
      .m_req_valid      (req_valid[3]),
      .m_req_ready      (req_ready[3]),
      .m_req_addr       (req_addr[120+:40]),
      .m_req_len        (req_len[12+:4]),
      .m_req_slot       (req_slot[6+:2]),
      .m_req_line       (req_line[12+:4]),
      .m_req_beat       (req_beat[12+:4]),
      .m_req_tile_last  (req_tile_last[3]),
      .m_req_row        (req_row[27+:9]),
      .m_req_mb         (req_mb[30+:10])
  );

  // Issue bursts and route beats
  assign issue_en = busy_reg && !error_reg && !error_beat && !flush;

  rsl_fetch_rd #(
      .RD_DATA_W(RD_DATA_W)
  ) u_rd (
      .clk            (clk),
      .gclk           (gclk),
      .rst            (rst),
      .issue_en       (issue_en),
      .s_req_valid    (req_valid),
      .s_req_ready    (req_ready),
      .s_req_addr     (req_addr),
      .s_req_len      (req_len),
      .s_req_slot     (req_slot),
      .s_req_line     (req_line),
      .s_req_beat     (req_beat),
      .s_req_tile_last(req_tile_last),
      .s_req_row      (req_row),
      .s_req_mb       (req_mb),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .wr_en          (wr_en),
      .wr_slot        (wr_slot),
      .wr_addr        (wr_addr),
      .wr_data        (wr_data),
      .filled         (filled),
      .error_beat     (error_beat),
      .busy           (rd_busy)
  );

  assign m_axi_arsize  = ARSIZE_BEAT;
  assign m_axi_arburst = ARBURST_INCR;
  assign m_axi_arid    = 4'd0;
  assign m_axi_arcache = ARCACHE_MODIFIABLE;
  assign m_axi_arprot  = 3'd0;

  // A tile counts only when it arrived whole and clean in a running frame
  assign tile_filled = (busy_reg && !error_reg && !error_beat) ? filled : 4'b0000;

  // Store tiles in the rings
  rsl_fetch_ring #(
      .RD_DATA_W(RD_DATA_W)
  ) u_ring_y (
      .clk        (clk),
      .gclk       (gclk),
      .rst        (rst),
      .start      (start),
      .tile_alloc (tile_alloc[0]),
      .tile_filled(tile_filled[0]),
      .tile_done  (y_done),
      .slot_free  (slot_free[0]),
      .tile_ready (tile_ready[0]),
      .wr_en      (wr_en[0]),
      .wr_slot    (wr_slot),
      .wr_addr    (wr_addr),
      .wr_data    (wr_data),
      .rd_en      (y_rd_en),
      .rd_addr    (y_rd_addr),
      .rd_data    (y_data)
  );

  rsl_fetch_ring #(
      .RD_DATA_W(RD_DATA_W)
  ) u_ring_cb (
      .clk        (clk),
      .gclk       (gclk),
      .rst        (rst),
      .start      (start),
      .tile_alloc (tile_alloc[1]),
      .tile_filled(tile_filled[1]),
      .tile_done  (c_done),
      .slot_free  (slot_free[1]),
      .tile_ready (tile_ready[1]),
      .wr_en      (wr_en[1]),
      .wr_slot    (wr_slot),
      .wr_addr    (wr_addr),
      .wr_data    (wr_data),
      .rd_en      (c_rd_en),
      .rd_addr    (c_rd_addr),
      .rd_data    (cb_data)
  );

  rsl_fetch_ring #(
      .RD_DATA_W(RD_DATA_W)
  ) u_ring_cr (
      .clk        (clk),
      .gclk       (gclk),
      .rst        (rst),
      .start      (start),
      .tile_alloc (tile_alloc[2]),
      .tile_filled(tile_filled[2]),
      .tile_done  (c_done),
      .slot_free  (slot_free[2]),
      .tile_ready (tile_ready[2]),
      .wr_en      (wr_en[2]),
      .wr_slot    (wr_slot),
      .wr_addr    (wr_addr),
      .wr_data    (wr_data),
      .rd_en      (c_rd_en),
      .rd_addr    (c_rd_addr),
      .rd_data    (cr_data)
  );

  rsl_fetch_ring #(
      .RD_DATA_W(RD_DATA_W)
  ) u_ring_alpha (
      .clk        (clk),
      .gclk       (gclk),
      .rst        (rst),
      .start      (start),
      .tile_alloc (tile_alloc[3]),
      .tile_filled(tile_filled[3]),
      .tile_done  (alpha_done),
      .slot_free  (slot_free[3]),
      .tile_ready (tile_ready[3]),
      .wr_en      (wr_en[3]),
      .wr_slot    (wr_slot),
      .wr_addr    (wr_addr),
      .wr_data    (wr_data),
      .rd_en      (alpha_rd_en),
      .rd_addr    (alpha_rd_addr),
      .rd_data    (alpha_data)
  );

  // Read the rings in macroblock order
  assign issue_ok = gate_en && !clear &&
      ((out_level + {{(OUT_LEVEL_W - 2) {1'b0}}, fmt_pending}) < OUT_ROOM);

  rsl_fetch_seq #(
      .RD_DATA_W   (RD_DATA_W),
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .NUM_LANES   (NUM_LANES)
  ) u_seq (
      .clk              (clk),
      .rst              (rst),
      .start            (start),
      .stop             (flush),
      .cfg_chroma444    (cfg_chroma444),
      .cfg_slice_log2   (cfg_slice_log2),
      .cfg_mb_cols      (cfg_mb_cols),
      .cfg_mb_rows      (cfg_mb_rows),
      .cfg_interlaced   (cfg_interlaced),
      .cfg_bottom_first (cfg_bottom_first),
      .cfg_field_rows   (cfg_field_rows),
      .cfg_first_height (first_height),
      .cfg_second_height(second_height),
      .cfg_y_width      (cfg_width),
      .cfg_c_width      (c_width),
      .issue_ok         (issue_ok),
      .running          (seq_running),
      .frame_done       (frame_done),
      .y_ready          (tile_ready[0]),
      .c_ready          (tile_ready[1] && tile_ready[2]),
      .y_done           (y_done),
      .c_done           (c_done),
      .y_rd_en          (y_rd_en),
      .y_rd_addr        (y_rd_addr),
      .c_rd_en          (c_rd_en),
      .c_rd_addr        (c_rd_addr),
      .m_op_valid       (op_valid),
      .m_op_luma        (op_luma),
      .m_op_half        (op_half),
      .m_op_mask        (op_mask),
      .m_op_rep         (op_rep),
      .m_op_left        (op_left),
      .m_op_push        (op_push),
      .m_op_tag         (op_tag),
      .m_op_place       (op_place)
  );

  rsl_fetch_fmt #(
      .RD_DATA_W(RD_DATA_W),
      .NUM_LANES(NUM_LANES)
  ) u_fmt (
      .clk          (clk),
      .gclk         (gclk),
      .rst          (rst),
      .clear        (clear),
      .cfg_depth12  (cfg_depth12),
      .cfg_chroma444(cfg_chroma444),
      .s_op_valid   (op_valid),
      .s_op_luma    (op_luma),
      .s_op_half    (op_half),
      .s_op_mask    (op_mask),
      .s_op_rep     (op_rep),
      .s_op_left    (op_left),
      .s_op_push    (op_push),
      .s_op_tag     (op_tag),
      .s_op_place   (op_place),
      .y_data       (y_data),
      .cb_data      (cb_data),
      .cr_data      (cr_data),
      .pending      (fmt_pending),
      .busy         (fmt_busy),
      .m_push       (fmt_push),
      .m_data       (fmt_data),
      .m_tag        (fmt_tag),
      .m_place      (fmt_place)
  );

  // Queue beats for the DCT
  rsl_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (gclk),
      .rst    (rst || clear),
      .s_valid(fmt_push),
      .s_ready(out_ready),
      .s_data ({fmt_place, fmt_tag, fmt_data}),
      .m_valid(out_valid),
      .m_ready(m_row_ready),
      .m_data (out_data),
      .level  (out_level)
  );

  assign m_row_valid = out_valid && !clear && !rst;
  assign m_row_data  = out_data[0+:ROW_W];
  assign m_row_tag   = out_data[ROW_W+:TAG_W];
  assign m_row_place = out_data[ROW_W+TAG_W+:PLACE_W];

  // Read the alpha ring in macroblock order, on its own stream
  rsl_fetch_alpha #(
      .RD_DATA_W   (RD_DATA_W),
      .MAX_SLICE_MB(MAX_SLICE_MB)
  ) u_alpha (
      .clk              (clk),
      .gclk             (gclk),
      .rst              (rst),
      .start            (alpha_start),
      .stop             (flush),
      .clear            (clear),
      .gate_en          (gate_en),
      .cfg_depth12      (cfg_depth12),
      .cfg_slice_log2   (cfg_slice_log2),
      .cfg_mb_cols      (cfg_mb_cols),
      .cfg_mb_rows      (cfg_mb_rows),
      .cfg_interlaced   (cfg_interlaced),
      .cfg_bottom_first (cfg_bottom_first),
      .cfg_field_rows   (cfg_field_rows),
      .cfg_first_height (first_height),
      .cfg_second_height(second_height),
      .cfg_width        (cfg_width),
      .running          (alpha_running),
      .frame_done       (alpha_frame_done),
      .busy             (alpha_busy),
      .tile_ready       (tile_ready[3]),
      .tile_done        (alpha_done),
      .rd_en            (alpha_rd_en),
      .rd_addr          (alpha_rd_addr),
      .rd_data          (alpha_data),
      .m_valid          (m_alpha_valid),
      .m_ready          (m_alpha_ready),
      .m_data           (m_alpha_data),
      .m_tag            (m_alpha_tag),
      .m_place          (m_alpha_place)
  );

endmodule
