// Slice buffer fill of the three-lane build

module rsl_sbuf_wr3 #(
    parameter MAX_SLICE_MB = 8
) (
    input  wire       clk,
    input  wire       gclk,
    input  wire       rst,
    input  wire       flush,
    input  wire       restart,
    input  wire       gate_en,
    input  wire [3:0] granted,
    input  wire       cfg_chroma444,
    input  wire [1:0] cfg_slice_log2,
    input  wire       cfg_interlaced,
    output wire       idle,

    // Block-pair columns from the DCT, Cb/Cr pairs in 4:4:4
    input  wire            s_coef_valid,
    output wire            s_coef_ready,
    input  wire [8*32-1:0] s_coef_data,
    input  wire [     2:0] s_coef_col,
    input  wire [    31:0] s_coef_tag,

    // Luma block-pair columns in 4:4:4
    input  wire            s_luma_valid,
    output wire            s_luma_ready,
    input  wire [8*32-1:0] s_luma_data,
    input  wire [     2:0] s_luma_col,
    /* verilator lint_off UNUSEDSIGNAL */
    // The group record comes from the Cb/Cr stream, so only the place of a pair is read here
    input  wire [    31:0] s_luma_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    // Group record
    output wire        record_write,
    output wire [ 1:0] record_buf,
    output wire        record_chroma444,
    output wire [ 1:0] record_slice_log2,
    output wire [ 3:0] record_group_mbs,
    output wire [17:0] record_first_slice,
    output wire        record_frame_last,
    output wire        record_field,

    // Half-buffer writes of the Cb/Cr stream (index 0) and the luma stream (index 1)
    output wire [                            1:0] wr_valid,
    output wire [                            3:0] wr_buf,
    output wire [                       2*16-1:0] wr_ce,
    output wire [2*8*$clog2(24*MAX_SLICE_MB)-1:0] wr_addr,
    output wire [                     2*8*32-1:0] wr_data,
    output wire                                   release_valid,
    output wire [                            1:0] release_buf
);

  `include "rsl_defs.vh"

  localparam RAM_ADDR_W = $clog2(24 * MAX_SLICE_MB);
  localparam BUFFERS = 4;
  localparam [2:0] LAST_COL = 3'd7;

  // Luma skid entries: data, column, pair, macroblock, group size and group end
  localparam SKID_DEPTH = 8;
  localparam SKID_W = 8 * 32 + 3 + 1 + 3 + 4 + 1;
  localparam SKID_LAST = 0;
  localparam SKID_GROUP_MBS_LSB = 1;
  localparam SKID_MB_LSB = 5;
  localparam SKID_PAIR = 8;
  localparam SKID_COL_LSB = 9;
  localparam SKID_DATA_LSB = 12;

  integer               buffer;
  integer               hit_buffer;

  // Cb/Cr stream, or both components in 4:2:2
  reg     [        1:0] coef_buf_reg;
  reg                   coef_started_reg;
  wire                  coef_accept;
  wire                  coef_group_last;

  // Luma stream
  reg     [        1:0] luma_buf_reg;
  reg                   luma_started_reg;
  wire                  luma_push;
  wire                  luma_group_last;
  wire    [ SKID_W-1:0] skid_in;
  wire                  skid_ready;
  wire                  skid_valid;
  wire    [ SKID_W-1:0] skid_out;
  /* verilator lint_off UNUSEDSIGNAL */
  // The skid's own ready gives its room, so its level is unused
  wire    [        3:0] skid_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  skid_last;
  wire                  skid_pair;
  wire                  luma_clash;
  wire                  luma_issue;

  // Write pipelines
  wire    [        1:0] lane_last;
  wire    [        1:0] lane_half;
  wire    [        1:0] lane_busy;
  wire                  coef_end;
  wire                  luma_end;
  wire                  coef_release;
  wire                  luma_release;
  reg     [BUFFERS-1:0] coef_done_reg;
  reg     [BUFFERS-1:0] luma_done_reg;
  reg     [BUFFERS-1:0] coef_hit;
  reg     [BUFFERS-1:0] luma_hit;

  // Accept a Cb/Cr beat while this stream owns its fill buffer
  // A stream that has finished its part of a group stays out of that buffer until the other
  // stream finishes too, or it could come round the ring and overwrite the group.
  assign s_coef_ready = !rst && !flush && !restart && gate_en && granted[coef_buf_reg] &&
      !coef_done_reg[coef_buf_reg];
  assign coef_accept = s_coef_valid && s_coef_ready;
  assign coef_group_last = s_coef_tag[TAG_MB_LAST_PAIR] && s_coef_tag[TAG_GROUP_LAST_MB] &&
      (s_coef_col == LAST_COL);

  // Record the group geometry with the first Cb/Cr beat
  assign record_write = coef_accept && !coef_started_reg;
  assign record_buf = coef_buf_reg;
  assign record_chroma444 = cfg_chroma444;
  assign record_slice_log2 = cfg_slice_log2;
  assign record_group_mbs = s_coef_tag[TAG_GROUP_MBS_LSB+:TAG_GROUP_MBS_W];
  assign record_first_slice = s_coef_tag[TAG_FIRST_SLICE_LSB+:SLICE_W];
  assign record_frame_last = s_coef_tag[TAG_FRAME_LAST_GROUP];
  assign record_field = cfg_interlaced;

  // Track the group of each stream, from buffer 0 in every frame
  always @(posedge clk) begin
    if (rst || flush || restart) begin
      coef_buf_reg <= 2'd0;
      coef_started_reg <= 1'b0;
      luma_buf_reg <= 2'd0;
      luma_started_reg <= 1'b0;
    end else begin
      if (coef_accept) begin
        coef_buf_reg <= coef_group_last ? coef_buf_reg + 2'd1 : coef_buf_reg;
        coef_started_reg <= !coef_group_last;
      end
      if (luma_issue) begin
        luma_buf_reg <= skid_last ? luma_buf_reg + 2'd1 : luma_buf_reg;
        luma_started_reg <= !skid_last;
      end
    end
  end

  // Hold luma columns in a skid until their half of the buffer is free
  // The luma stream of 4:4:4 arrives every other cycle and the Cb/Cr stream every cycle. A
  // luma column waits while the Cb/Cr column of the same cycle writes the same half of the
  // same buffer. At that rate the skid never holds more than 7 columns.
  assign luma_group_last = s_luma_tag[TAG_GROUP_LAST_MB] && s_luma_tag[TAG_PAIR_LSB] &&
      (s_luma_col == LAST_COL);
  assign skid_in = {
    s_luma_data,
    s_luma_col,
    s_luma_tag[TAG_PAIR_LSB],
    s_luma_tag[TAG_MB_LSB+:TAG_MB_W],
    s_luma_tag[TAG_GROUP_MBS_LSB+:TAG_GROUP_MBS_W],
    luma_group_last
  };
  assign s_luma_ready = !rst && !flush && !restart && gate_en && cfg_chroma444 && skid_ready;
  assign luma_push = s_luma_valid && s_luma_ready;

  rsl_fifo #(
      .WIDTH(SKID_W),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk    (gclk),
      .rst    (rst || flush),
      .s_valid(luma_push),
      .s_ready(skid_ready),
      .s_data (skid_in),
      .m_valid(skid_valid),
      .m_ready(luma_issue),
      .m_data (skid_out),
      .level  (skid_level)
  );

  assign skid_last = skid_out[SKID_LAST];
  assign skid_pair = skid_out[SKID_PAIR];
  assign luma_clash = coef_accept && (s_coef_tag[TAG_PAIR_LSB] == skid_pair) &&
      (coef_buf_reg == luma_buf_reg);
  assign luma_issue = skid_valid && !rst && !flush && gate_en && granted[luma_buf_reg] &&
      !luma_done_reg[luma_buf_reg] &&
      !luma_clash;

  rsl_sbuf_lane #(
      .MAX_SLICE_MB(MAX_SLICE_MB)
  ) u_coef_lane (
      .clk             (clk),
      .gclk            (gclk),
      .rst             (rst),
      .flush           (flush),
      .issue           (coef_accept),
      .issue_last      (coef_group_last),
      .issue_buf       (coef_buf_reg),
      .issue_data      (s_coef_data),
      .issue_col       (s_coef_col),
      .issue_comp      (s_coef_tag[TAG_COMP]),
      .issue_pair      (s_coef_tag[TAG_PAIR_LSB+:TAG_PAIR_W]),
      .issue_mb        (s_coef_tag[TAG_MB_LSB+:TAG_MB_W]),
      .issue_group_mbs (s_coef_tag[TAG_GROUP_MBS_LSB+:TAG_GROUP_MBS_W]),
      .issue_chroma444 (cfg_chroma444),
      .issue_slice_log2(cfg_slice_log2),
      .issue_field     (cfg_interlaced),
      .wr_valid        (wr_valid[0]),
      .wr_last         (lane_last[0]),
      .wr_buf          (wr_buf[1:0]),
      .wr_half         (lane_half[0]),
      .wr_addr         (wr_addr[0+:8*RAM_ADDR_W]),
      .wr_data         (wr_data[0+:8*32]),
      .busy            (lane_busy[0])
  );

  rsl_sbuf_lane #(
      .MAX_SLICE_MB(MAX_SLICE_MB)
  ) u_luma_lane (
      .clk             (clk),
      .gclk            (gclk),
      .rst             (rst),
      .flush           (flush),
      .issue           (luma_issue),
      .issue_last      (skid_last),
      .issue_buf       (luma_buf_reg),
      .issue_data      (skid_out[SKID_DATA_LSB+:8*32]),
      .issue_col       (skid_out[SKID_COL_LSB+:3]),
      .issue_comp      (1'b0),
      .issue_pair      ({1'b0, skid_pair}),
      .issue_mb        (skid_out[SKID_MB_LSB+:3]),
      .issue_group_mbs (skid_out[SKID_GROUP_MBS_LSB+:4]),
      .issue_chroma444 (cfg_chroma444),
      .issue_slice_log2(cfg_slice_log2),
      .issue_field     (cfg_interlaced),
      .wr_valid        (wr_valid[1]),
      .wr_last         (lane_last[1]),
      .wr_buf          (wr_buf[3:2]),
      .wr_half         (lane_half[1]),
      .wr_addr         (wr_addr[8*RAM_ADDR_W+:8*RAM_ADDR_W]),
      .wr_data         (wr_data[8*32+:8*32]),
      .busy            (lane_busy[1])
  );

  // Release a buffer once both streams have written the last column of its group
  assign coef_end = wr_valid[0] && lane_last[0];
  assign luma_end = wr_valid[1] && lane_last[1];
  assign coef_release = coef_end && (!cfg_chroma444 || luma_done_reg[wr_buf[1:0]] ||
      (luma_end && (wr_buf[3:2] == wr_buf[1:0])));
  assign luma_release = luma_end && coef_done_reg[wr_buf[3:2]];

  always @(*) begin
    for (hit_buffer = 0; hit_buffer < BUFFERS; hit_buffer = hit_buffer + 1) begin
      coef_hit[hit_buffer] = coef_end && (wr_buf[1:0] == hit_buffer[1:0]);
      luma_hit[hit_buffer] = luma_end && (wr_buf[3:2] == hit_buffer[1:0]);
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      coef_done_reg <= {BUFFERS{1'b0}};
      luma_done_reg <= {BUFFERS{1'b0}};
    end else begin
      for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin
        if ((coef_hit[buffer] && coef_release) || (luma_hit[buffer] && luma_release)) begin
          coef_done_reg[buffer] <= 1'b0;
          luma_done_reg[buffer] <= 1'b0;
        end else begin
          if (coef_hit[buffer]) begin
            coef_done_reg[buffer] <= 1'b1;
          end
          if (luma_hit[buffer]) begin
            luma_done_reg[buffer] <= 1'b1;
          end
        end
      end
    end
  end

  // Enable the eight RAMs of the half that each stream writes
  assign wr_ce = {
    {8{wr_valid[1] && lane_half[1]}},
    {8{wr_valid[1] && !lane_half[1]}},
    {8{wr_valid[0] && lane_half[0]}},
    {8{wr_valid[0] && !lane_half[0]}}
  };

  assign release_valid = coef_release || luma_release;
  assign release_buf = coef_release ? wr_buf[1:0] : wr_buf[3:2];
  assign idle = !coef_started_reg && !luma_started_reg && !skid_valid && !(|lane_busy) &&
      !(|coef_done_reg) && !(|luma_done_reg);

endmodule
