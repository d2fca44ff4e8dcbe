// Quarter-resolution proxy picture writer

module rsl_proxy #(
    parameter AXI_DATA_W = 256,
    parameter NUM_LANES  = 2,
    parameter ROW_DATA_W = ((NUM_LANES == 3) ? 3 : 1) * 16 * 12
) (
    input  wire clk,
    input  wire rst,
    input  wire flush,
    input  wire gate_en,
    output wire active,
    output wire idle,

    // Frame
    input wire        frame_start,
    input wire        cfg_proxy,
    /* verilator lint_off UNUSEDSIGNAL */
    // The picture size is compared by the bound checker only
    input wire [13:0] cfg_width,
    input wire [12:0] cfg_height,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        cfg_chroma444,
    input wire        cfg_depth12,
    input wire        cfg_interlaced,
    input wire [39:0] cfg_proxy_y_addr,
    input wire [39:0] cfg_proxy_cb_addr,
    input wire [39:0] cfg_proxy_cr_addr,
    input wire [39:0] cfg_proxy_alpha_addr,
    input wire [23:0] cfg_proxy_y_stride,
    input wire [23:0] cfg_proxy_c_stride,

    // Rows from the fetch, on to the DCT
    input  wire                  s_row_valid,
    output wire                  s_row_ready,
    input  wire [ROW_DATA_W-1:0] s_row_data,
    input  wire [          31:0] s_row_tag,
    input  wire [          39:0] s_row_place,
    output wire                  m_row_valid,
    input  wire                  m_row_ready,
    output wire [ROW_DATA_W-1:0] m_row_data,
    output wire [          31:0] m_row_tag,

    // Alpha lines from the fetch, on to the alpha coder
    input  wire             s_alpha_valid,
    output wire             s_alpha_ready,
    input  wire [16*12-1:0] s_alpha_data,
    input  wire [     31:0] s_alpha_tag,
    input  wire [     39:0] s_alpha_place,
    output wire             m_alpha_valid,
    input  wire             m_alpha_ready,
    output wire [16*12-1:0] m_alpha_data,
    output wire [     31:0] m_alpha_tag,

    // Bursts to the write master
    output wire         m_wr_valid,
    input  wire         m_wr_ready,
    output wire [ 39:0] m_wr_addr,
    output wire [  4:0] m_wr_beats,
    output wire [255:0] m_wr_data,
    output wire [ 31:0] m_wr_strb,
    output wire         m_wr_last
);

  `include "rsl_defs.vh"
  `include "rsl_lanes.vh"

  localparam RD_ADDR_W = (AXI_DATA_W == 256) ? 6 : 5;
  localparam PLANE_Y = 0;
  localparam PLANE_CB = 1;
  localparam PLANE_CR = 2;
  localparam PLANE_ALPHA = 3;

  // Reject unsupported builds
  generate
    if (AXI_DATA_W != 256 && AXI_DATA_W != 128) begin : g_bad_bus
      $error("rsl_proxy: AXI_DATA_W must be 128 or 256");
    end
    if (NUM_LANES != 2 && NUM_LANES != 3) begin : g_bad_lanes
      $error("rsl_proxy: NUM_LANES must be 2 or 3");
    end
    if (ROW_DATA_W != ROW_W) begin : g_bad_row
      $error("rsl_proxy: ROW_DATA_W must be ROW_W");
    end
  endgenerate

  wire                 gclk;
  wire                 start;
  wire                 row_room;
  wire                 row_open;
  wire                 alpha_open;
  wire                 row_take;
  wire                 alpha_take;
  wire [          3:0] tile_take;
  wire [          3:0] room;
  wire [          3:0] plane_busy;

  wire                 row_mean_valid;
  wire [     8*12-1:0] row_mean;
  /* verilator lint_off UNUSEDSIGNAL */
  // The planes take the fields they place by, the rest rides along for the checker
  wire [  PLACE_W-1:0] row_mean_place;
  wire [  PLACE_W-1:0] alpha_mean_place;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 alpha_mean_valid;
  wire [     8*12-1:0] alpha_mean;

  wire [          3:0] rec_valid;
  wire [     4*40-1:0] rec_addr;
  wire [      4*3-1:0] rec_lines_last;
  wire [      4*7-1:0] rec_x_last;
  wire [          3:0] drain_done;
  wire [          3:0] rd_en;
  wire [RD_ADDR_W-1:0] rd_addr;
  wire [    4*256-1:0] rd_data;
  wire                 drain_busy;
  wire                 busy;

  wire                 triple;
  wire [  PLACE_W-1:0] row_place;
  wire [  PLACE_W-1:0] alpha_place;
  wire                 chroma_valid;
  wire [     4*12-1:0] cb_means;
  wire [     4*12-1:0] cr_means;
  wire [  PLACE_W-1:0] chroma_place;
  wire                 split_busy;

  // Mark the proxy tile ends of a three-lane fetch tile
  function [PLACE_W-1:0] proxy_tile;
    input [PLACE_W-1:0] place;
    input chroma444;
    reg last_step;
    reg boundary;
    begin
      last_step = (place[PLACE_LINE_LSB+:PLACE_LINE_W] == 4'd15) &&
          (place[PLACE_HALF] || !(place[PLACE_CHROMA] && chroma444));
      boundary = place[PLACE_COL_LAST] || ((place[PLACE_CHROMA] && !chroma444) ?
          (&place[PLACE_COL_LSB+:5]) : (&place[PLACE_COL_LSB+:4]));
      proxy_tile = place;
      proxy_tile[PLACE_TILE_END] = last_step && boundary;
      if (!place[PLACE_COL_LAST]) begin
        proxy_tile[PLACE_LAST_X_LSB+:PLACE_LAST_X_W] = {PLACE_LAST_X_W{1'b1}};
      end
    end
  endfunction

  rsl_clkgate u_gate (
      .clk (clk),
      .en  (gate_en),
      .gclk(gclk)
  );

  // Fork the streams, stalling only for a buffer still draining
  assign row_room = triple ? (room[PLANE_Y] && room[PLANE_CB] && room[PLANE_CR]) :
      (row_place[PLACE_CHROMA] ? (room[PLANE_CB] && room[PLANE_CR]) : room[PLANE_Y]);
  assign row_open = !cfg_proxy || row_room;
  assign alpha_open = !cfg_proxy || room[PLANE_ALPHA];

  assign m_row_valid = s_row_valid && row_open;
  assign s_row_ready = m_row_ready && row_open;
  assign m_row_data = s_row_data;
  assign m_row_tag = s_row_tag;

  assign m_alpha_valid = s_alpha_valid && alpha_open;
  assign s_alpha_ready = m_alpha_ready && alpha_open;
  assign m_alpha_data = s_alpha_data;
  assign m_alpha_tag = s_alpha_tag;

  assign row_take = cfg_proxy && s_row_valid && s_row_ready;
  assign alpha_take = cfg_proxy && s_alpha_valid && s_alpha_ready;

  assign tile_take[PLANE_Y] = row_take && !row_place[PLACE_CHROMA] && row_place[PLACE_TILE_END];
  assign tile_take[PLANE_CB] = row_take && (row_place[PLACE_CHROMA] || triple) &&
      row_place[PLACE_TILE_END];
  assign tile_take[PLANE_CR] = tile_take[PLANE_CB];
  assign tile_take[PLANE_ALPHA] = alpha_take && alpha_place[PLACE_TILE_END];

  assign start = frame_start && cfg_proxy;

  // Place and split the beats by lane count
  generate
    if (NUM_LANES == 3) begin : g_three
      wire               cb_mean_valid;
      wire [   8*12-1:0] cb_mean;
      wire [   8*12-1:0] cr_mean;
      /* verilator lint_off UNUSEDSIGNAL */
      // The luma mean carries the place of a triple beat, and Cb paces Cr
      wire               cr_mean_valid;
      wire [PLACE_W-1:0] cb_mean_place;
      wire [PLACE_W-1:0] cr_mean_place;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [PLACE_W-1:0] split_place;

      reg                split_reg;
      reg  [   4*12-1:0] cb_upper_reg;
      reg  [   4*12-1:0] cr_upper_reg;
      reg  [PLACE_W-1:0] split_place_reg;

      // Every 4:4:4 beat carries the luma, Cb and Cr lines of one macroblock line
      assign triple = cfg_chroma444;

      // Close a proxy tile every 16 macroblocks, half a fetch tile, and every 32 in 4:2:2 chroma.
      // Only the last proxy tile of a picture row keeps the fetch's last column.
      assign row_place = proxy_tile(s_row_place, cfg_chroma444);
      assign alpha_place = proxy_tile(s_alpha_place, 1'b0);

      // Average the Cb and Cr lines of a triple beat
      rsl_proxy_mean u_cb_mean (
          .clk      (gclk),
          .rst      (rst),
          .clear    (flush),
          .s_take   (row_take && triple),
          .s_unscale(!cfg_depth12),
          .s_data   (s_row_data[ROW_LINE_W+:ROW_LINE_W]),
          .s_place  (row_place),
          .m_valid  (cb_mean_valid),
          .m_samples(cb_mean),
          .m_place  (cb_mean_place)
      );

      rsl_proxy_mean u_cr_mean (
          .clk      (gclk),
          .rst      (rst),
          .clear    (flush),
          .s_take   (row_take && triple),
          .s_unscale(!cfg_depth12),
          .s_data   (s_row_data[2*ROW_LINE_W+:ROW_LINE_W]),
          .s_place  (row_place),
          .m_valid  (cr_mean_valid),
          .m_samples(cr_mean),
          .m_place  (cr_mean_place)
      );

      // Hand the chroma planes each line in two halves, as a two-lane 4:4:4 chroma beat.
      // Means come at most every other cycle, so the upper half never meets the next lower one.
      always @(posedge gclk) begin
        if (rst || flush) begin
          split_reg <= 1'b0;
        end else begin
          split_reg <= cb_mean_valid;
        end
      end

      always @(posedge gclk) begin
        if (cb_mean_valid) begin
          cb_upper_reg    <= cb_mean[4*12+:4*12];
          cr_upper_reg    <= cr_mean[4*12+:4*12];
          split_place_reg <= row_mean_place;
        end
      end

      assign split_place = split_reg ? split_place_reg : row_mean_place;

      assign chroma_valid = triple ? (cb_mean_valid || split_reg) :
          (row_mean_valid && row_mean_place[PLACE_CHROMA]);
      assign cb_means = split_reg ? cb_upper_reg : (triple ? cb_mean[0+:4*12] : row_mean[0+:4*12]);
      assign cr_means = split_reg ? cr_upper_reg : (triple ? cr_mean[0+:4*12] : row_mean[4*12+:4*12]);
      assign chroma_place = !triple ? row_mean_place : {
        split_place[PLACE_W-1:PLACE_TILE_END+1],
        split_place[PLACE_TILE_END] && split_reg,
        split_place[PLACE_TILE_END-1:PLACE_HALF+1],
        split_reg,
        1'b1
      };
      assign split_busy = split_reg;

      // Reject a beat layout the planes cannot take
      if (PLACE_CHROMA != 0 || PLACE_HALF != 1) begin : g_bad_place
        $error("rsl_proxy: the chroma and half flags must be the lowest place bits");
      end

    end else begin : g_two
      assign triple = 1'b0;
      assign row_place = s_row_place;
      assign alpha_place = s_alpha_place;
      assign chroma_valid = row_mean_valid && row_mean_place[PLACE_CHROMA];
      assign cb_means = row_mean[0+:4*12];
      assign cr_means = row_mean[4*12+:4*12];
      assign chroma_place = row_mean_place;
      assign split_busy = 1'b0;
    end
  endgenerate

  // Average line pairs
  rsl_proxy_mean u_row_mean (
      .clk      (gclk),
      .rst      (rst),
      .clear    (flush),
      .s_take   (row_take),
      .s_unscale(!cfg_depth12),
      .s_data   (s_row_data[0+:ROW_LINE_W]),
      .s_place  (row_place),
      .m_valid  (row_mean_valid),
      .m_samples(row_mean),
      .m_place  (row_mean_place)
  );

  // Alpha lines arrive at their own scale
  rsl_proxy_mean u_alpha_mean (
      .clk      (gclk),
      .rst      (rst),
      .clear    (flush),
      .s_take   (alpha_take),
      .s_unscale(1'b0),
      .s_data   (s_alpha_data),
      .s_place  (alpha_place),
      .m_valid  (alpha_mean_valid),
      .m_samples(alpha_mean),
      .m_place  (alpha_mean_place)
  );

  // Collect the tiles of each plane
  rsl_proxy_plane #(
      .AXI_DATA_W(AXI_DATA_W),
      .CHROMA    (0)
  ) u_plane_y (
      .clk           (gclk),
      .rst           (rst),
      .clear         (flush),
      .frame_start   (start),
      .cfg_chroma444 (cfg_chroma444),
      .cfg_interlaced(cfg_interlaced),
      .cfg_addr      (cfg_proxy_y_addr),
      .cfg_stride    (cfg_proxy_y_stride),
      .tile_take     (tile_take[PLANE_Y]),
      .room          (room[PLANE_Y]),
      .busy          (plane_busy[PLANE_Y]),
      .s_valid       (row_mean_valid && !row_mean_place[PLACE_CHROMA]),
      .s_samples     (row_mean),
      .s_place       (row_mean_place),
      .rec_valid     (rec_valid[PLANE_Y]),
      .rec_addr      (rec_addr[PLANE_Y*40+:40]),
      .rec_lines_last(rec_lines_last[PLANE_Y*3+:3]),
      .rec_x_last    (rec_x_last[PLANE_Y*7+:7]),
      .drain_done    (drain_done[PLANE_Y]),
      .rd_en         (rd_en[PLANE_Y]),
      .rd_addr       (rd_addr),
      .rd_data       (rd_data[PLANE_Y*256+:256])
  );

  rsl_proxy_plane #(
      .AXI_DATA_W(AXI_DATA_W),
      .CHROMA    (1)
  ) u_plane_cb (
      .clk           (gclk),
      .rst           (rst),
      .clear         (flush),
      .frame_start   (start),
      .cfg_chroma444 (cfg_chroma444),
      .cfg_interlaced(cfg_interlaced),
      .cfg_addr      (cfg_proxy_cb_addr),
      .cfg_stride    (cfg_proxy_c_stride),
      .tile_take     (tile_take[PLANE_CB]),
      .room          (room[PLANE_CB]),
      .busy          (plane_busy[PLANE_CB]),
      .s_valid       (chroma_valid),
      .s_samples     (cb_means),
      .s_place       (chroma_place),
      .rec_valid     (rec_valid[PLANE_CB]),
      .rec_addr      (rec_addr[PLANE_CB*40+:40]),
      .rec_lines_last(rec_lines_last[PLANE_CB*3+:3]),
      .rec_x_last    (rec_x_last[PLANE_CB*7+:7]),
      .drain_done    (drain_done[PLANE_CB]),
      .rd_en         (rd_en[PLANE_CB]),
      .rd_addr       (rd_addr),
      .rd_data       (rd_data[PLANE_CB*256+:256])
  );

  rsl_proxy_plane #(
      .AXI_DATA_W(AXI_DATA_W),
      .CHROMA    (1)
  ) u_plane_cr (
      .clk           (gclk),
      .rst           (rst),
      .clear         (flush),
      .frame_start   (start),
      .cfg_chroma444 (cfg_chroma444),
      .cfg_interlaced(cfg_interlaced),
      .cfg_addr      (cfg_proxy_cr_addr),
      .cfg_stride    (cfg_proxy_c_stride),
      .tile_take     (tile_take[PLANE_CR]),
      .room          (room[PLANE_CR]),
      .busy          (plane_busy[PLANE_CR]),
      .s_valid       (chroma_valid),
      .s_samples     (cr_means),
      .s_place       (chroma_place),
      .rec_valid     (rec_valid[PLANE_CR]),
      .rec_addr      (rec_addr[PLANE_CR*40+:40]),
      .rec_lines_last(rec_lines_last[PLANE_CR*3+:3]),
      .rec_x_last    (rec_x_last[PLANE_CR*7+:7]),
      .drain_done    (drain_done[PLANE_CR]),
      .rd_en         (rd_en[PLANE_CR]),
      .rd_addr       (rd_addr),
      .rd_data       (rd_data[PLANE_CR*256+:256])
  );

  rsl_proxy_plane #(
      .AXI_DATA_W(AXI_DATA_W),
      .CHROMA    (0)
  ) u_plane_alpha (
      .clk           (gclk),
      .rst           (rst),
      .clear         (flush),
      .frame_start   (start),
      .cfg_chroma444 (cfg_chroma444),
      .cfg_interlaced(cfg_interlaced),
      .cfg_addr      (cfg_proxy_alpha_addr),
      .cfg_stride    (cfg_proxy_y_stride),
      .tile_take     (tile_take[PLANE_ALPHA]),
      .room          (room[PLANE_ALPHA]),
      .busy          (plane_busy[PLANE_ALPHA]),
      .s_valid       (alpha_mean_valid),
      .s_samples     (alpha_mean),
      .s_place       (alpha_mean_place),
      .rec_valid     (rec_valid[PLANE_ALPHA]),
      .rec_addr      (rec_addr[PLANE_ALPHA*40+:40]),
      .rec_lines_last(rec_lines_last[PLANE_ALPHA*3+:3]),
      .rec_x_last    (rec_x_last[PLANE_ALPHA*7+:7]),
      .drain_done    (drain_done[PLANE_ALPHA]),
      .rd_en         (rd_en[PLANE_ALPHA]),
      .rd_addr       (rd_addr),
      .rd_data       (rd_data[PLANE_ALPHA*256+:256])
  );

  // Write the full tiles line by line
  rsl_proxy_drain #(
      .AXI_DATA_W(AXI_DATA_W)
  ) u_drain (
      .clk           (gclk),
      .rst           (rst),
      .flush         (flush),
      .cfg_interlaced(cfg_interlaced),
      .cfg_y_stride  (cfg_proxy_y_stride),
      .cfg_c_stride  (cfg_proxy_c_stride),
      .busy          (drain_busy),
      .rec_valid     (rec_valid),
      .rec_addr      (rec_addr),
      .rec_lines_last(rec_lines_last),
      .rec_x_last    (rec_x_last),
      .drain_done    (drain_done),
      .rd_en         (rd_en),
      .rd_addr       (rd_addr),
      .rd_data       (rd_data),
      .m_wr_valid    (m_wr_valid),
      .m_wr_ready    (m_wr_ready),
      .m_wr_addr     (m_wr_addr),
      .m_wr_beats    (m_wr_beats),
      .m_wr_data     (m_wr_data),
      .m_wr_strb     (m_wr_strb),
      .m_wr_last     (m_wr_last)
  );

  // Keep the clock while a beat is offered or anything is held
  assign busy   = row_mean_valid || alpha_mean_valid || split_busy || (|plane_busy) || drain_busy;
  assign active = busy || (cfg_proxy && (s_row_valid || s_alpha_valid || frame_start));
  assign idle   = !busy;

endmodule
