// Rossland-VENC output packer
module rsl_pack #(
    parameter AXI_DATA_W = 256
) (
    input  wire clk,
    input  wire rst,
    input  wire flush,
    input  wire gate_en,
    output wire active,
    output wire idle,

    // Frame
    input  wire         frame_start,
    input  wire [ 13:0] cfg_width,
    input  wire [ 12:0] cfg_height,
    input  wire         cfg_chroma444,
    input  wire         cfg_depth12,
    input  wire [  1:0] cfg_slice_log2,
    input  wire [ 17:0] cfg_num_slices,
    input  wire [ 31:0] cfg_data_offset,
    input  wire [ 39:0] cfg_out_addr,
    input  wire [ 31:0] cfg_out_size,
    input  wire [ 39:0] cfg_index_addr,
    input  wire [511:0] cfg_matrix_y,
    input  wire [511:0] cfg_matrix_c,
    input  wire         cfg_alpha,
    input  wire         cfg_interlaced,
    input  wire         cfg_bottom_first,
    input  wire [ 17:0] cfg_first_slices,
    input  wire         cfg_proxy_frame,
    output wire         frame_done,
    output wire [ 31:0] frame_bytes,
    output wire         write_error,
    output wire         overflow,

    // Slice information from the search
    input  wire        s_info_valid,
    output wire        s_info_ready,
    input  wire [95:0] s_info_data,

    // Slice data from the coder
    input  wire         s_word_valid,
    output wire         s_word_ready,
    input  wire [255:0] s_word_data,
    input  wire [  5:0] s_word_bytes,
    input  wire         s_word_last,
    input  wire [ 17:0] s_word_slice,

    // Alpha data from the alpha coder
    input  wire         s_alpha_valid,
    output wire         s_alpha_ready,
    input  wire [255:0] s_alpha_data,
    input  wire [  5:0] s_alpha_bytes,
    input  wire         s_alpha_last,
    input  wire [ 17:0] s_alpha_slice,

    // Proxy picture bursts from rsl_proxy
    input  wire         s_proxy_valid,
    output wire         s_proxy_ready,
    input  wire [ 39:0] s_proxy_addr,
    input  wire [  4:0] s_proxy_beats,
    input  wire [255:0] s_proxy_data,
    input  wire [ 31:0] s_proxy_strb,
    input  wire         s_proxy_last,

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
    input  wire [             3:0] m_axi_bid
);

  `include "rsl_defs.vh"

  localparam BEAT_W = 256;
  localparam STRB_W = 32;
  localparam HDR_BEATS = 5;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_INFO = 4'd1;
  localparam [3:0] ST_TABLE = 4'd2;
  localparam [3:0] ST_INDEX = 4'd3;
  localparam [3:0] ST_SLICE_HDR = 4'd4;
  localparam [3:0] ST_DATA = 4'd5;
  localparam [3:0] ST_FINAL = 4'd6;
  localparam [3:0] ST_INDEX_LAST = 4'd7;
  localparam [3:0] ST_PAD = 4'd8;
  localparam [3:0] ST_DRAIN = 4'd9;
  localparam [3:0] ST_FRAME_HDR = 4'd10;
  localparam [3:0] ST_HDR_DRAIN = 4'd11;
  localparam [3:0] ST_HALT = 4'd12;
  localparam [3:0] ST_ALPHA = 4'd13;

  wire                     gclk;

  reg  [              3:0] state_reg;
  reg  [              3:0] state_next;

  // Current slice
  reg  [             17:0] slice_reg;
  reg  [              6:0] scale_reg;
  reg  [             15:0] luma_bytes_reg;
  reg  [             15:0] slice_bytes_reg;
  reg                      frame_last_reg;
  reg  [             15:0] data_count_reg;

  // Alpha of the frame and slice
  reg                      alpha_reg;
  reg  [ALPHA_BYTES_W-1:0] alpha_bytes_reg;

  // Frame position
  reg  [             31:0] offset_reg;
  reg  [             18:0] table_pos_reg;
  reg  [             39:0] index_addr_reg;
  reg  [              2:0] index_lane_reg;
  reg  [       BEAT_W-1:0] index_beat_reg;
  reg  [              2:0] hdr_beat_reg;
  reg                      done_reg;
  reg                      overflow_reg;

  // Byte assembler
  reg  [       BEAT_W-1:0] window_reg;
  reg  [              4:0] fill_reg;
  wire                     header_sel;
  wire                     data_sel;
  wire                     alpha_sel;
  wire [              5:0] header_bytes;
  wire                     chunk_valid;
  wire [       BEAT_W-1:0] chunk_data;
  wire [              5:0] chunk_bytes;
  wire                     chunk_take;
  wire [       BEAT_W-1:0] chunk_masked;
  wire [     2*BEAT_W-1:0] merged;
  wire [              5:0] merged_fill;
  wire                     merged_full;

  // Writer interface
  wire                     beat_valid;
  wire                     beat_ready;
  wire [       BEAT_W-1:0] beat_data;
  wire                     beat_partial;
  wire [       STRB_W-1:0] beat_strb;
  wire                     data_final;
  reg                      single_valid;
  wire                     single_ready;
  reg  [             39:0] single_addr;
  reg  [       BEAT_W-1:0] single_data;
  reg  [       STRB_W-1:0] single_strb;
  wire                     writer_quiet;

  // Slice arithmetic
  wire [             31:0] info_end;
  wire                     info_overflow;
  wire [             31:0] index_value;
  wire [              4:0] table_lane;
  wire [             39:0] table_addr;
  wire [             39:0] pad_addr;
  wire [       STRB_W-1:0] pad_strb;
  wire [       STRB_W-1:0] index_strb;
  wire [       STRB_W-1:0] fill_strb;
  wire [             47:0] slice_header;
  wire [       BEAT_W-1:0] hdr_beat0;
  wire [       BEAT_W-1:0] hdr_beat_data;
  wire [              7:0] depth_value;
  wire [              7:0] version_value;
  wire [              7:0] field_mode;
  wire                     info_take;
  wire                     word_take;
  wire                     alpha_take;
  wire                     single_take;

  rsl_clkgate u_gate (
      .clk (clk),
      .en  (gate_en),
      .gclk(gclk)
  );

  assign info_end = cfg_data_offset + offset_reg + {16'd0, s_info_data[INFO_BYTES_LSB+:16]};
  assign info_overflow = info_end > cfg_out_size;
  assign index_value = cfg_data_offset + offset_reg;
  assign table_lane = table_pos_reg[4:0];
  assign table_addr = cfg_out_addr + FRAME_HDR_BYTES + {21'd0, table_pos_reg[18:5], 5'd0};
  assign pad_addr = table_addr;
  assign pad_strb = {STRB_W{1'b1}} << table_lane;
  assign index_strb = {STRB_W{1'b1}} >> (6'd32 - {1'b0, index_lane_reg, 2'b00});
  assign fill_strb = {STRB_W{1'b1}} >> (6'd32 - {1'b0, fill_reg});
  assign slice_header = {
    alpha_bytes_reg[7:0],
    {(16 - ALPHA_BYTES_W) {1'b0}},
    alpha_bytes_reg[ALPHA_BYTES_W-1:8],
    luma_bytes_reg[7:0],
    luma_bytes_reg[15:8],
    8'd0,
    1'b0,
    scale_reg
  };
  assign header_bytes = alpha_reg ? 6'd6 : 6'd4;
  assign depth_value = cfg_depth12 ? 8'd12 : 8'd10;
  assign version_value = cfg_interlaced ? FORMAT_VERSION_FIELDS : FORMAT_VERSION;
  assign field_mode = !cfg_interlaced ? FIELD_MODE_PROGRESSIVE :
      cfg_bottom_first ? FIELD_MODE_BOTTOM_FIRST : FIELD_MODE_TOP_FIRST;

  // Frame header fields, big-endian, byte i at bits [8i +: 8]
  assign hdr_beat0 = {
    cfg_first_slices[7:0],
    cfg_first_slices[15:8],
    6'd0,
    cfg_first_slices[17:16],
    8'd0,
    8'd0,
    7'd0,
    cfg_proxy_frame,
    field_mode,
    7'd0,
    alpha_reg,
    cfg_data_offset[7:0],
    cfg_data_offset[15:8],
    cfg_data_offset[23:16],
    cfg_data_offset[31:24],
    frame_bytes[7:0],
    frame_bytes[15:8],
    frame_bytes[23:16],
    frame_bytes[31:24],
    cfg_num_slices[7:0],
    cfg_num_slices[15:8],
    6'd0,
    cfg_num_slices[17:16],
    8'd0,
    cfg_height[7:0],
    3'd0,
    cfg_height[12:8],
    cfg_width[7:0],
    2'd0,
    cfg_width[13:8],
    6'd0,
    cfg_slice_log2,
    depth_value,
    7'd0,
    cfg_chroma444,
    version_value,
    FRAME_MAGIC[7:0],
    FRAME_MAGIC[15:8],
    FRAME_MAGIC[23:16],
    FRAME_MAGIC[31:24]
  };

  assign hdr_beat_data = (hdr_beat_reg == 3'd0) ? hdr_beat0 :
      (hdr_beat_reg == 3'd1) ? cfg_matrix_y[255:0] :
      (hdr_beat_reg == 3'd2) ? cfg_matrix_y[511:256] :
      (hdr_beat_reg == 3'd3) ? cfg_matrix_c[255:0] : cfg_matrix_c[511:256];

  // Select the next byte chunk: the slice header, the coder's words, then the alpha words
  assign header_sel = (state_reg == ST_SLICE_HDR);
  assign data_sel = (state_reg == ST_DATA);
  assign alpha_sel = (state_reg == ST_ALPHA);
  assign chunk_valid = header_sel || (data_sel && s_word_valid) || (alpha_sel && s_alpha_valid);
  assign chunk_data = ({BEAT_W{header_sel}} & {208'd0, slice_header}) |
      ({BEAT_W{data_sel}} & s_word_data) | ({BEAT_W{alpha_sel}} & s_alpha_data);
  // A chunk of no bytes while none is offered keeps the merge shifter still
  assign chunk_bytes = ({6{header_sel}} & header_bytes) |
      ({6{data_sel && s_word_valid}} & s_word_bytes) | ({6{alpha_sel && s_alpha_valid}} & s_alpha_bytes);
  assign chunk_take = chunk_valid && beat_ready;
  assign chunk_masked = chunk_data & ({BEAT_W{1'b1}} >> {(6'd32 - chunk_bytes), 3'b000});
  assign merged = {{BEAT_W{1'b0}}, window_reg} | ({{BEAT_W{1'b0}}, chunk_masked} << {fill_reg, 3'b000});
  assign merged_fill = {1'b0, fill_reg} + chunk_bytes;
  assign merged_full = merged_fill[5];

  // Emit a full beat when the window overflows, or the partial last beat
  assign beat_valid   = (chunk_valid && merged_full) ||
      ((state_reg == ST_FINAL) && (fill_reg != 5'd0));
  assign beat_data = (state_reg == ST_FINAL) ? window_reg : merged[BEAT_W-1:0];
  assign beat_partial = (state_reg == ST_FINAL);
  assign beat_strb = fill_strb;
  assign data_final = (state_reg == ST_FINAL) && ((fill_reg == 5'd0) || beat_ready);

  assign info_take = (state_reg == ST_INFO) && s_info_valid;
  // Each ready follows its own valid only, so no path runs from one input port to the other
  assign word_take = data_sel && s_word_valid && beat_ready;
  assign alpha_take = alpha_sel && s_alpha_valid && beat_ready;
  assign single_take = single_valid && single_ready;

  assign s_info_ready = info_take || flush;
  assign s_word_ready = word_take || flush;
  assign s_alpha_ready = alpha_take;

  // Single-beat writes by state
  always @(*) begin
    single_valid = 1'b0;
    single_addr  = table_addr;
    single_data  = {BEAT_W{1'b0}};
    single_strb  = {STRB_W{1'b0}};
    case (state_reg)
      ST_TABLE: begin
        single_valid = 1'b1;
        single_data  = {{(BEAT_W - 16) {1'b0}}, slice_bytes_reg[7:0], slice_bytes_reg[15:8]} <<
            {table_lane, 3'b000};
        single_strb = {{(STRB_W - 2) {1'b0}}, 2'b11} << table_lane;
      end
      ST_INDEX, ST_INDEX_LAST: begin
        single_valid = (state_reg == ST_INDEX) || (index_lane_reg != 3'd0);
        single_addr  = index_addr_reg;
        single_data  = index_beat_reg;
        single_strb  = (state_reg == ST_INDEX) ? {STRB_W{1'b1}} : index_strb;
      end
      ST_PAD: begin
        single_valid = (table_lane != 5'd0);
        single_addr  = pad_addr;
        single_strb  = pad_strb;
      end
      ST_FRAME_HDR: begin
        single_valid = 1'b1;
        single_addr  = cfg_out_addr + {32'd0, hdr_beat_reg, 5'd0};
        single_data  = hdr_beat_data;
        single_strb  = {STRB_W{1'b1}};
      end
      default: begin
        single_valid = 1'b0;
      end
    endcase
  end

  // Walk the frame slice by slice
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (frame_start) begin
          state_next = ST_INFO;
        end
      end
      ST_INFO: begin
        if (info_take) begin
          state_next = info_overflow ? ST_HALT : ST_TABLE;
        end
      end
      ST_TABLE: begin
        if (single_take) begin
          state_next = (index_lane_reg == 3'd7) ? ST_INDEX : ST_SLICE_HDR;
        end
      end
      ST_INDEX: begin
        if (single_take) begin
          state_next = ST_SLICE_HDR;
        end
      end
      ST_SLICE_HDR: begin
        if (chunk_take) begin
          state_next = ST_DATA;
        end
      end
      ST_DATA: begin
        if (word_take && s_word_last) begin
          state_next = alpha_reg ? ST_ALPHA : (frame_last_reg ? ST_FINAL : ST_INFO);
        end
      end
      ST_ALPHA: begin
        if (alpha_take && s_alpha_last) begin
          state_next = frame_last_reg ? ST_FINAL : ST_INFO;
        end
      end
      ST_FINAL: begin
        if (data_final) begin
          state_next = ST_INDEX_LAST;
        end
      end
      ST_INDEX_LAST: begin
        if (single_take || !single_valid) begin
          state_next = ST_PAD;
        end
      end
      ST_PAD: begin
        if (single_take || !single_valid) begin
          state_next = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (writer_quiet) begin
          state_next = ST_FRAME_HDR;
        end
      end
      ST_FRAME_HDR: begin
        if (single_take && (hdr_beat_reg == HDR_BEATS - 1)) begin
          state_next = ST_HDR_DRAIN;
        end
      end
      ST_HDR_DRAIN: begin
        if (writer_quiet) begin
          state_next = ST_IDLE;
        end
      end
      default: begin
        state_next = state_reg;
      end
    endcase
  end

  always @(posedge gclk) begin
    if (rst || flush) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // Latch the slice information
  always @(posedge gclk) begin
    if (rst) begin
      slice_reg       <= 18'd0;
      scale_reg       <= 7'd0;
      luma_bytes_reg  <= 16'd0;
      slice_bytes_reg <= 16'd0;
      frame_last_reg  <= 1'b0;
      alpha_bytes_reg <= {ALPHA_BYTES_W{1'b0}};
    end else if (info_take) begin
      slice_reg       <= s_info_data[INFO_SLICE_LSB+:SLICE_W];
      scale_reg       <= s_info_data[INFO_SCALE_LSB+:SCALE_W];
      luma_bytes_reg  <= s_info_data[INFO_LUMA_LSB+:16];
      slice_bytes_reg <= s_info_data[INFO_BYTES_LSB+:16];
      frame_last_reg  <= s_info_data[INFO_FRAME_LAST];
      alpha_bytes_reg <= s_info_data[INFO_ALPHA_LSB+:ALPHA_BYTES_W];
    end
  end

  // Count coder bytes of the slice
  always @(posedge gclk) begin
    if (rst || info_take) begin
      data_count_reg <= 16'd0;
    end else if (word_take) begin
      data_count_reg <= data_count_reg + {10'd0, s_word_bytes};
    end
  end

  // Hold the alpha flag for the frame
  always @(posedge gclk) begin
    if (rst) begin
      alpha_reg <= 1'b0;
    end else if (frame_start) begin
      alpha_reg <= cfg_alpha;
    end
  end

  // Advance offsets, table and index positions
  always @(posedge gclk) begin
    if (rst || frame_start) begin
      offset_reg     <= 32'd0;
      table_pos_reg  <= 19'd0;
      index_addr_reg <= cfg_index_addr;
      index_lane_reg <= 3'd0;
      index_beat_reg <= {BEAT_W{1'b0}};
    end else begin
      if ((state_reg == ST_TABLE) && single_take) begin
        offset_reg                                 <= offset_reg + {16'd0, slice_bytes_reg};
        table_pos_reg                              <= table_pos_reg + 19'd2;
        index_lane_reg                             <= index_lane_reg + 3'd1;
        index_beat_reg[{index_lane_reg, 5'd0}+:32] <= index_value;
      end
      if ((state_reg == ST_INDEX) && single_take) begin
        index_addr_reg <= index_addr_reg + 40'd32;
        index_beat_reg <= {BEAT_W{1'b0}};
      end
    end
  end

  // Step through the frame header beats
  always @(posedge gclk) begin
    if (rst || frame_start) begin
      hdr_beat_reg <= 3'd0;
    end else if ((state_reg == ST_FRAME_HDR) && single_take) begin
      hdr_beat_reg <= hdr_beat_reg + 3'd1;
    end
  end

  // Append chunks to the byte window
  always @(posedge gclk) begin
    if (rst || flush || frame_start) begin
      window_reg <= {BEAT_W{1'b0}};
      fill_reg   <= 5'd0;
    end else if (chunk_take) begin
      window_reg <= merged_full ? merged[2*BEAT_W-1:BEAT_W] : merged[BEAT_W-1:0];
      fill_reg   <= merged_fill[4:0];
    end
  end

  // Frame end and overflow
  always @(posedge gclk) begin
    if (rst) begin
      done_reg     <= 1'b0;
      overflow_reg <= 1'b0;
    end else begin
      done_reg     <= (state_reg == ST_HDR_DRAIN) && writer_quiet && !flush;
      overflow_reg <= info_take && info_overflow && !flush;
    end
  end

  rsl_pack_wr #(
      .AXI_DATA_W(AXI_DATA_W)
  ) u_wr (
      .clk           (gclk),
      .rst           (rst),
      .flush         (flush),
      .frame_start   (frame_start),
      .cfg_data_addr (cfg_out_addr + {8'd0, cfg_data_offset}),
      .s_beat_valid  (beat_valid),
      .s_beat_ready  (beat_ready),
      .s_beat_data   (beat_data),
      .s_beat_partial(beat_partial),
      .s_beat_strb   (beat_strb),
      .data_final    (data_final),
      .s_single_valid(single_valid),
      .s_single_ready(single_ready),
      .s_single_addr (single_addr),
      .s_single_data (single_data),
      .s_single_strb (single_strb),
      .s_proxy_valid (s_proxy_valid),
      .s_proxy_ready (s_proxy_ready),
      .s_proxy_addr  (s_proxy_addr),
      .s_proxy_beats (s_proxy_beats),
      .s_proxy_data  (s_proxy_data),
      .s_proxy_strb  (s_proxy_strb),
      .s_proxy_last  (s_proxy_last),
      .quiet         (writer_quiet),
      .write_error   (write_error),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bid     (m_axi_bid)
  );

  assign frame_done = done_reg;
  assign frame_bytes = cfg_data_offset + offset_reg;
  assign overflow = overflow_reg;
  assign idle = (state_reg == ST_IDLE) && writer_quiet && !frame_start;
  // Keep the clock for one more edge so the end pulses clear
  assign active      = (state_reg != ST_IDLE) || !writer_quiet || frame_start || s_info_valid ||
      s_word_valid || s_alpha_valid || s_proxy_valid || done_reg || overflow_reg || write_error;

endmodule
