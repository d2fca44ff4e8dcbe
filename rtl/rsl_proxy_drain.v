// Proxy tile drain to the write master

module rsl_proxy_drain #(
    parameter AXI_DATA_W = 256
) (
    input  wire        clk,
    input  wire        rst,
    input  wire        flush,
    input  wire        cfg_interlaced,
    input  wire [23:0] cfg_y_stride,
    input  wire [23:0] cfg_c_stride,
    output wire        busy,

    // Full tiles of the four planes: luma, Cb, Cr, alpha
    input  wire [                              3:0] rec_valid,
    input  wire [                         4*40-1:0] rec_addr,
    input  wire [                          4*3-1:0] rec_lines_last,
    input  wire [                          4*7-1:0] rec_x_last,
    output wire [                              3:0] drain_done,
    output wire [                              3:0] rd_en,
    output wire [((AXI_DATA_W == 256) ? 6 : 5)-1:0] rd_addr,
    input  wire [                        4*256-1:0] rd_data,

    // Bursts to the write master
    output wire         m_wr_valid,
    input  wire         m_wr_ready,
    output wire [ 39:0] m_wr_addr,
    output wire [  4:0] m_wr_beats,
    output wire [255:0] m_wr_data,
    output wire [ 31:0] m_wr_strb,
    output wire         m_wr_last
);

  localparam WORD_BITS = (AXI_DATA_W == 256) ? 3 : 2;
  localparam BEAT_W = 256;
  localparam STRB_W = BEAT_W / 8;
  localparam OUT_DEPTH = 4;
  localparam OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam [OUT_LEVEL_W:0] OUT_ROOM = OUT_DEPTH;
  localparam OUT_W = 40 + 5 + 1 + STRB_W + BEAT_W;
  localparam PITCH_W = 25;
  localparam [7:0] PAGE_BEATS = 8'd128;

  reg                    busy_reg;
  reg  [            1:0] plane_reg;
  reg  [            1:0] next_plane_reg;
  reg  [            2:0] line_reg;
  reg  [            2:0] lines_last_reg;
  reg  [            2:0] beat_reg;
  reg  [            2:0] beats_last_reg;
  reg  [            3:0] tail_reg;
  reg  [           39:0] line_addr_reg;
  reg  [    PITCH_W-1:0] pitch_reg;

  reg                    op_valid_reg;
  reg  [            1:0] op_plane_reg;
  reg  [           39:0] op_addr_reg;
  reg  [            4:0] op_beats_reg;
  reg  [     STRB_W-1:0] op_strb_reg;
  reg                    op_last_reg;

  wire                   credit;
  wire                   issue;
  wire                   tile_last;
  wire                   pick;
  wire [            1:0] pick_plane;
  wire [            3:0] rotated;
  wire [            1:0] rotated_first;
  wire [           39:0] pick_addr;
  wire [            6:0] pick_x_last;
  wire [           23:0] pick_stride;
  wire                   line_end;
  wire [            7:0] page_left;
  wire                   split;
  wire                   second_part;
  wire [            3:0] line_beats;
  wire [            3:0] burst_beats;
  wire [           39:0] burst_addr;
  wire                   burst_last;
  wire [     STRB_W-1:0] tail_strb;
  wire [     STRB_W-1:0] beat_strb;
  wire [     BEAT_W-1:0] beat_data;
  wire [     BEAT_W-1:0] byte_mask;
  wire                   out_valid;
  wire [      OUT_W-1:0] out_data;
  wire [OUT_LEVEL_W-1:0] out_level;
  /* verilator lint_off UNUSEDSIGNAL */
  // Credit at issue keeps room for every beat in flight
  wire                   out_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Rotate the offers so the plane after the last one taken comes first
  function [3:0] rotate;
    input [3:0] offers;
    input [1:0] first;
    begin
      case (first)
        2'd0: rotate = offers;
        2'd1: rotate = {offers[0], offers[3:1]};
        2'd2: rotate = {offers[1:0], offers[3:2]};
        default: rotate = {offers[2:0], offers[3]};
      endcase
    end
  endfunction

  // Take full tiles in turn across the planes
  assign rotated = rotate(rec_valid, next_plane_reg);
  assign rotated_first = rotated[0] ? 2'd0 : (rotated[1] ? 2'd1 : (rotated[2] ? 2'd2 : 2'd3));
  assign pick_plane = next_plane_reg + rotated_first;

  assign pick = !busy_reg && !flush && (|rotated);
  assign pick_addr = rec_addr[pick_plane*40+:40];
  assign pick_x_last = rec_x_last[pick_plane*7+:7];
  assign pick_stride = (pick_plane == 2'd0 || pick_plane == 2'd3) ? cfg_y_stride : cfg_c_stride;

  // Issue one beat a cycle while the output queue has room
  assign credit = ({1'b0, out_level} + {{OUT_LEVEL_W{1'b0}}, op_valid_reg}) < OUT_ROOM;

  assign issue = busy_reg && credit && !flush;
  assign line_end = (beat_reg == beats_last_reg);
  assign tile_last = line_end && (line_reg == lines_last_reg);

  // Split a line where it crosses 4 KB
  assign page_left = PAGE_BEATS - {1'b0, line_addr_reg[11:5]};
  assign split = ({5'd0, beats_last_reg} >= page_left);
  assign second_part = split && ({5'd0, beat_reg} >= page_left);
  assign line_beats = {1'b0, beats_last_reg} + 4'd1;
  assign burst_beats = !split ? line_beats : (second_part ? line_beats - page_left[3:0] :
      page_left[3:0]);
  assign burst_addr = second_part ? {line_addr_reg[39:12] + 28'd1, 12'd0} : line_addr_reg;
  assign burst_last = line_end || (split && ({5'd0, beat_reg} == page_left - 8'd1));

  // Strobe only the samples of the line on its last beat
  genvar sample;
  generate
    for (sample = 0; sample < 16; sample = sample + 1) begin : g_tail
      localparam [3:0] SAMPLE_INDEX = sample;
      if (sample == 0) begin : g_first
        assign tail_strb[1:0] = 2'b11;
      end else begin : g_rest
        assign tail_strb[2*sample+:2] = {2{SAMPLE_INDEX <= tail_reg}};
      end
    end
  endgenerate

  assign beat_strb = line_end ? tail_strb : {STRB_W{1'b1}};

  // Walk the lines and beats of one tile
  always @(posedge clk) begin
    if (rst) begin
      busy_reg       <= 1'b0;
      plane_reg      <= 2'd0;
      next_plane_reg <= 2'd0;
      line_reg       <= 3'd0;
      lines_last_reg <= 3'd0;
      beat_reg       <= 3'd0;
      beats_last_reg <= 3'd0;
      tail_reg       <= 4'd0;
      line_addr_reg  <= 40'd0;
      pitch_reg      <= {PITCH_W{1'b0}};
    end else if (flush) begin
      busy_reg <= 1'b0;
    end else begin
      if (pick) begin
        busy_reg       <= 1'b1;
        plane_reg      <= pick_plane;
        next_plane_reg <= pick_plane + 2'd1;
        line_reg       <= 3'd0;
        lines_last_reg <= rec_lines_last[pick_plane*3+:3];
        beat_reg       <= 3'd0;
        beats_last_reg <= pick_x_last[6:4];
        tail_reg       <= pick_x_last[3:0];
        line_addr_reg  <= pick_addr;
        pitch_reg      <= cfg_interlaced ? {pick_stride, 1'b0} : {1'b0, pick_stride};
      end else if (issue) begin
        if (line_end) begin
          beat_reg      <= 3'd0;
          line_reg      <= line_reg + 3'd1;
          line_addr_reg <= line_addr_reg + {{(40 - PITCH_W) {1'b0}}, pitch_reg};
          if (tile_last) begin
            busy_reg <= 1'b0;
          end
        end else begin
          beat_reg <= beat_reg + 3'd1;
        end
      end
    end
  end

  // Free the tile after its last read
  assign drain_done = (issue && tile_last) ? (4'b0001 << plane_reg) : 4'b0000;

  assign rd_en = issue ? (4'b0001 << plane_reg) : 4'b0000;
  assign rd_addr = {line_reg, beat_reg[WORD_BITS-1:0]};

  // Follow each read across the RAM latency
  always @(posedge clk) begin
    if (rst || flush) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      op_plane_reg <= plane_reg;
      op_addr_reg  <= burst_addr;
      op_beats_reg <= {1'b0, burst_beats};
      op_strb_reg  <= beat_strb;
      op_last_reg  <= burst_last;
    end
  end

  // Clear the bytes outside the strobe so nothing unwritten leaves the block
  generate
    for (sample = 0; sample < STRB_W; sample = sample + 1) begin : g_mask
      assign byte_mask[8*sample+:8] = {8{op_strb_reg[sample]}};
    end
  endgenerate

  assign beat_data = rd_data[op_plane_reg*BEAT_W+:BEAT_W] & byte_mask;

  // Queue beats for the write master. A flush drops them with the bursts they belong to,
  // because the write master drops its partly held bursts in the same cycle.
  rsl_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst    (rst || flush),
      .s_valid(op_valid_reg),
      .s_ready(out_ready),
      .s_data ({op_addr_reg, op_beats_reg, op_last_reg, op_strb_reg, beat_data}),
      .m_valid(out_valid),
      .m_ready(m_wr_ready),
      .m_data (out_data),
      .level  (out_level)
  );

  assign m_wr_valid = out_valid && !rst && !flush;
  assign {m_wr_addr, m_wr_beats, m_wr_last, m_wr_strb, m_wr_data} = out_data;

  assign busy = busy_reg || op_valid_reg || out_valid;

endmodule
