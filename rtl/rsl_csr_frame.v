// Shadow, descriptor check and frame end

module rsl_csr_frame #(
    parameter MAX_WIDTH    = 8192,
    parameter MAX_SLICE_MB = 8,
    parameter PLANE_ALIGN  = 32
) (
    input wire clk,
    input wire rst,

    // Head entry from the queue
    input wire         capture_valid,
    input wire [  2:0] capture_word,
    input wire [255:0] ram_rdata,

    // Sequencer events
    input  wire check_proxy,
    input  wire descriptor_start,
    input  wire descriptor_reject,
    input  wire proxy_start,
    input  wire proxy_cancel_load,
    input  wire abort,
    input  wire stop,
    output wire descriptor_ok,
    output wire active,
    output wire proxy_load_begin,

    // Proxy frame
    input  wire [15:0] proxy_width,
    input  wire [15:0] proxy_height,
    input  wire [39:0] proxy_y_addr,
    input  wire [39:0] proxy_cb_addr,
    input  wire [39:0] proxy_cr_addr,
    input  wire [39:0] proxy_alpha_addr,
    input  wire [23:0] proxy_y_stride,
    input  wire [23:0] proxy_c_stride,
    input  wire [39:0] proxy_out_addr,
    input  wire [31:0] proxy_out_size,
    input  wire [39:0] proxy_index_addr,
    input  wire [31:0] proxy_target,
    output wire [15:0] source_width,
    output wire [15:0] source_height,

    // Active descriptor
    output wire [ 13:0] cfg_width,
    output wire [ 12:0] cfg_height,
    output wire         cfg_chroma444,
    output wire         cfg_depth12,
    output wire [  1:0] cfg_slice_log2,
    output wire [  9:0] cfg_mb_cols,
    output wire [  8:0] cfg_mb_rows,
    output wire [ 17:0] cfg_num_slices,
    output wire [ 31:0] cfg_data_offset,
    output wire [ 39:0] cfg_y_addr,
    output wire [ 39:0] cfg_cb_addr,
    output wire [ 39:0] cfg_cr_addr,
    output wire [ 23:0] cfg_y_stride,
    output wire [ 23:0] cfg_c_stride,
    output wire [ 39:0] cfg_out_addr,
    output wire [ 31:0] cfg_out_size,
    output wire [ 39:0] cfg_index_addr,
    output wire [ 31:0] cfg_target,
    output wire [511:0] cfg_matrix_y,
    output wire [511:0] cfg_matrix_c,
    output wire         cfg_alpha,
    output wire [ 39:0] cfg_alpha_addr,
    output wire [ 23:0] cfg_alpha_stride,
    output wire         cfg_interlaced,
    output wire         cfg_bottom_first,
    output wire [  8:0] cfg_field_rows,
    output wire [ 17:0] cfg_first_slices,
    output wire         cfg_proxy,
    output wire         cfg_proxy_frame,

    // Frame end and errors
    input  wire        units_idle,
    input  wire        frame_done,
    input  wire [31:0] frame_bytes,
    input  wire        read_error,
    input  wire        write_error,
    input  wire        overflow,
    output wire        flush,

    // Result of the descriptor
    output wire        result_push,
    output wire [ 3:0] result_code,
    output wire [95:0] result_push_data
);

  `include "rsl_defs.vh"

  // Queue word 1 bit of the proxy request
  localparam SHADOW_PROXY_BIT = 189;

  // Low address and stride bits that must be zero. Output buffers and index tables are
  // only written, so they keep 32-byte alignment on every build.
  localparam PLANE_ALIGN_W = $clog2(PLANE_ALIGN);
  localparam BUFFER_ALIGN_W = 5;
  localparam LOW_W = 5 * PLANE_ALIGN_W + 2 * BUFFER_ALIGN_W;
  localparam ALPHA_LOW_W = 2 * PLANE_ALIGN_W;

  // Shadow registers
  reg  [           39:0] shadow_y_addr_reg;
  reg  [           39:0] shadow_cb_addr_reg;
  reg  [           39:0] shadow_cr_addr_reg;
  reg  [           23:0] shadow_y_stride_reg;
  reg  [           23:0] shadow_c_stride_reg;
  reg  [           39:0] shadow_out_addr_reg;
  reg  [           31:0] shadow_out_size_reg;
  reg  [           39:0] shadow_index_addr_reg;
  reg  [           15:0] shadow_width_reg;
  reg  [           15:0] shadow_height_reg;
  reg  [            1:0] shadow_chroma_reg;
  reg  [            3:0] shadow_depth_reg;
  reg  [            3:0] shadow_slice_mbs_reg;
  reg  [           31:0] shadow_target_reg;
  reg  [           15:0] shadow_tag_reg;
  reg                    shadow_alpha_reg;
  reg  [           39:0] shadow_alpha_addr_reg;
  reg  [           23:0] shadow_alpha_stride_reg;
  reg                    shadow_interlaced_reg;
  reg                    shadow_bottom_first_reg;
  reg  [   MATRIX_W-1:0] shadow_matrix_y_reg;
  reg  [   MATRIX_W-1:0] shadow_matrix_c_reg;
  reg                    shadow_proxy_reg;
  reg                    shadow_proxy_frame_reg;

  // Check inputs
  wire [           15:0] check_width;
  wire [           15:0] check_height;
  wire [      LOW_W-1:0] check_low_bits;
  wire [           23:0] check_y_stride;
  wire [           23:0] check_c_stride;
  wire [ALPHA_LOW_W-1:0] check_alpha_low_bits;
  wire [           23:0] check_alpha_stride;
  wire [           31:0] check_out_size;
  wire [           31:0] check_target;

  // Frame tracking
  reg                    active_reg;
  reg                    done_seen_reg;
  reg  [           31:0] frame_bytes_reg;
  reg                    flush_reg;
  reg  [            3:0] flush_code_reg;
  reg  [            1:0] flush_age_reg;
  reg                    units_idle_reg;
  reg  [           31:0] main_bytes_reg;
  reg                    proxy_cancel_reg;
  reg                    write_error_reg;
  reg                    overflow_reg;
  wire                   error_event;
  wire                   done_event;
  wire                   proxy_cancel_event;
  wire                   proxy_cancel_now;
  wire                   main_end_cancel;
  wire                   flush_begin;
  wire                   frame_end;
  wire [            3:0] flush_cause;

  // Result word
  wire                   result_proxy;
  wire                   result_index_valid;
  wire                   result_proxy_valid;
  wire                   result_proxy_pass;

  // Capture the head entry into the shadow
  always @(posedge clk) begin
    if (rst) begin
      shadow_y_addr_reg       <= 40'd0;
      shadow_cb_addr_reg      <= 40'd0;
      shadow_cr_addr_reg      <= 40'd0;
      shadow_y_stride_reg     <= 24'd0;
      shadow_c_stride_reg     <= 24'd0;
      shadow_out_addr_reg     <= 40'd0;
      shadow_index_addr_reg   <= 40'd0;
      shadow_out_size_reg     <= 32'd0;
      shadow_target_reg       <= 32'd0;
      shadow_width_reg        <= 16'd0;
      shadow_height_reg       <= 16'd0;
      shadow_chroma_reg       <= 2'd0;
      shadow_depth_reg        <= 4'd0;
      shadow_slice_mbs_reg    <= 4'd0;
      shadow_tag_reg          <= 16'd0;
      shadow_alpha_reg        <= 1'b0;
      shadow_alpha_addr_reg   <= 40'd0;
      shadow_alpha_stride_reg <= 24'd0;
      shadow_interlaced_reg   <= 1'b0;
      shadow_bottom_first_reg <= 1'b0;
      shadow_matrix_y_reg     <= {MATRIX_W{1'b0}};
      shadow_matrix_c_reg     <= {MATRIX_W{1'b0}};
      shadow_proxy_reg        <= 1'b0;
      shadow_proxy_frame_reg  <= 1'b0;
    end else if (proxy_load_begin) begin
      shadow_y_addr_reg       <= proxy_y_addr;
      shadow_cb_addr_reg      <= proxy_cb_addr;
      shadow_cr_addr_reg      <= proxy_cr_addr;
      shadow_y_stride_reg     <= proxy_y_stride;
      shadow_c_stride_reg     <= proxy_c_stride;
      shadow_out_addr_reg     <= proxy_out_addr;
      shadow_index_addr_reg   <= proxy_index_addr;
      shadow_out_size_reg     <= proxy_out_size;
      shadow_target_reg       <= proxy_target;
      shadow_width_reg        <= proxy_width;
      shadow_height_reg       <= proxy_height;
      shadow_alpha_addr_reg   <= proxy_alpha_addr;
      shadow_alpha_stride_reg <= proxy_y_stride;
      shadow_proxy_reg        <= 1'b0;
      shadow_proxy_frame_reg  <= 1'b1;
    end else if (capture_valid) begin
      case (capture_word)
        3'd0: begin
          shadow_y_addr_reg     <= ram_rdata[39:0];
          shadow_cb_addr_reg    <= ram_rdata[79:40];
          shadow_cr_addr_reg    <= ram_rdata[119:80];
          shadow_y_stride_reg   <= ram_rdata[143:120];
          shadow_c_stride_reg   <= ram_rdata[167:144];
          shadow_out_addr_reg   <= ram_rdata[207:168];
          shadow_index_addr_reg <= ram_rdata[247:208];
        end
        3'd1: begin
          shadow_out_size_reg     <= ram_rdata[31:0];
          shadow_target_reg       <= ram_rdata[63:32];
          shadow_width_reg        <= ram_rdata[79:64];
          shadow_height_reg       <= ram_rdata[95:80];
          shadow_chroma_reg       <= ram_rdata[97:96];
          shadow_depth_reg        <= ram_rdata[101:98];
          shadow_slice_mbs_reg    <= ram_rdata[105:102];
          shadow_tag_reg          <= ram_rdata[121:106];
          shadow_alpha_reg        <= ram_rdata[122];
          shadow_alpha_addr_reg   <= ram_rdata[162:123];
          shadow_alpha_stride_reg <= ram_rdata[186:163];
          shadow_interlaced_reg   <= ram_rdata[187];
          shadow_bottom_first_reg <= ram_rdata[188];
          shadow_proxy_reg        <= ram_rdata[SHADOW_PROXY_BIT];
          shadow_proxy_frame_reg  <= 1'b0;
        end
        3'd2: shadow_matrix_y_reg[255:0] <= ram_rdata;
        3'd3: shadow_matrix_y_reg[511:256] <= ram_rdata;
        3'd4: shadow_matrix_c_reg[255:0] <= ram_rdata;
        3'd5: shadow_matrix_c_reg[511:256] <= ram_rdata;
        default: begin
        end
      endcase
    end
  end

  // Feed the check the proxy fields or the shadow
  assign check_width = check_proxy ? proxy_width : shadow_width_reg;
  assign check_height = check_proxy ? proxy_height : shadow_height_reg;
  assign check_low_bits = check_proxy ? {
    proxy_y_addr[PLANE_ALIGN_W-1:0],
    proxy_cb_addr[PLANE_ALIGN_W-1:0],
    proxy_cr_addr[PLANE_ALIGN_W-1:0],
    proxy_out_addr[BUFFER_ALIGN_W-1:0],
    proxy_index_addr[BUFFER_ALIGN_W-1:0],
    proxy_y_stride[PLANE_ALIGN_W-1:0],
    proxy_c_stride[PLANE_ALIGN_W-1:0]
  } : {
    shadow_y_addr_reg[PLANE_ALIGN_W-1:0],
    shadow_cb_addr_reg[PLANE_ALIGN_W-1:0],
    shadow_cr_addr_reg[PLANE_ALIGN_W-1:0],
    shadow_out_addr_reg[BUFFER_ALIGN_W-1:0],
    shadow_index_addr_reg[BUFFER_ALIGN_W-1:0],
    shadow_y_stride_reg[PLANE_ALIGN_W-1:0],
    shadow_c_stride_reg[PLANE_ALIGN_W-1:0]
  };
  assign check_y_stride = check_proxy ? proxy_y_stride : shadow_y_stride_reg;
  assign check_c_stride = check_proxy ? proxy_c_stride : shadow_c_stride_reg;
  assign check_alpha_low_bits = check_proxy ?
      {proxy_alpha_addr[PLANE_ALIGN_W-1:0], proxy_y_stride[PLANE_ALIGN_W-1:0]} :
      {shadow_alpha_addr_reg[PLANE_ALIGN_W-1:0], shadow_alpha_stride_reg[PLANE_ALIGN_W-1:0]};
  assign check_alpha_stride = check_proxy ? proxy_y_stride : shadow_alpha_stride_reg;
  assign check_out_size = check_proxy ? proxy_out_size : shadow_out_size_reg;
  assign check_target = check_proxy ? proxy_target : shadow_target_reg;

  // Derive geometry and check the shadow
  rsl_csr_check #(
      .MAX_WIDTH   (MAX_WIDTH),
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .LOW_W       (LOW_W),
      .ALPHA_LOW_W (ALPHA_LOW_W)
  ) u_check (
      .clk(clk),
      .rst(rst),
      .width(check_width),
      .height(check_height),
      .chroma(shadow_chroma_reg),
      .depth(shadow_depth_reg),
      .slice_mbs(shadow_slice_mbs_reg),
      .interlaced(shadow_interlaced_reg),
      .bottom_first(shadow_bottom_first_reg),
      .low_bits(check_low_bits),
      .y_stride(check_y_stride),
      .c_stride(check_c_stride),
      .alpha(shadow_alpha_reg),
      .alpha_low_bits(check_alpha_low_bits),
      .alpha_stride(check_alpha_stride),
      .out_size(check_out_size),
      .target(check_target),
      .matrix_y(shadow_matrix_y_reg),
      .matrix_c(shadow_matrix_c_reg),
      .mb_cols(cfg_mb_cols),
      .mb_rows(cfg_mb_rows),
      .field_rows(cfg_field_rows),
      .num_slices(cfg_num_slices),
      .first_slices(cfg_first_slices),
      .data_offset(cfg_data_offset),
      .slice_log2(cfg_slice_log2),
      .descriptor_ok(descriptor_ok)
  );

  // Drive the active descriptor from the shadow
  assign cfg_width = shadow_width_reg[13:0];
  assign cfg_height = shadow_height_reg[12:0];
  assign cfg_chroma444 = (shadow_chroma_reg == CHROMA_444);
  assign cfg_depth12 = (shadow_depth_reg == 4'd12);
  assign cfg_y_addr = shadow_y_addr_reg;
  assign cfg_cb_addr = shadow_cb_addr_reg;
  assign cfg_cr_addr = shadow_cr_addr_reg;
  assign cfg_y_stride = shadow_y_stride_reg;
  assign cfg_c_stride = shadow_c_stride_reg;
  assign cfg_out_addr = shadow_out_addr_reg;
  assign cfg_out_size = shadow_out_size_reg;
  assign cfg_index_addr = shadow_index_addr_reg;
  assign cfg_target = shadow_target_reg;
  assign cfg_matrix_y = shadow_matrix_y_reg;
  assign cfg_matrix_c = shadow_matrix_c_reg;
  assign cfg_alpha = shadow_alpha_reg;
  assign cfg_alpha_addr = shadow_alpha_addr_reg;
  assign cfg_alpha_stride = shadow_alpha_stride_reg;
  assign cfg_interlaced = shadow_interlaced_reg;
  assign cfg_bottom_first = shadow_interlaced_reg && shadow_bottom_first_reg;
  assign cfg_proxy = shadow_proxy_reg;
  assign cfg_proxy_frame = shadow_proxy_frame_reg;
  assign source_width = shadow_width_reg;
  assign source_height = shadow_height_reg;

  // Every event reaches the choice of the first one two cycles after its cycle at the ports:
  // the read error and the frame's completion from their units, the write error and the
  // overflow after one more cycle here, abort and stop from rsl_csr_regs. Of the events of
  // one cycle, a read error comes first, then a write error, an overflow, the completion,
  // and last an abort or stop.
  assign error_event = read_error || write_error_reg || overflow_reg;
  assign done_event = frame_done && !error_event;
  assign flush_cause = read_error ? RESULT_READ_ERROR :
      write_error_reg ? RESULT_WRITE_ERROR :
      overflow_reg ? RESULT_OVERFLOW : RESULT_ABORTED;
  assign flush_begin = active_reg && !flush_reg && !done_seen_reg &&
      (error_event || (!frame_done && (abort || stop)));

  // End the frame once every unit is idle after its done or a settled flush
  assign frame_end = active_reg && units_idle_reg &&
      (done_seen_reg || (flush_reg && (flush_age_reg == 2'd3)));

  // From the main pass's done to the proxy pass's start, abort and stop end the proxy pass
  // without a flush, because the main frame has completed and no proxy traffic has begun
  assign proxy_cancel_event = active_reg && shadow_proxy_reg && !flush_reg &&
      (done_seen_reg || done_event) && (abort || stop);
  assign proxy_cancel_now = proxy_cancel_reg || proxy_cancel_event;
  assign main_end_cancel = frame_end && done_seen_reg && shadow_proxy_reg && proxy_cancel_now;
  assign proxy_load_begin = frame_end && done_seen_reg && shadow_proxy_reg && !proxy_cancel_now;

  // Track the running frame and its flush
  always @(posedge clk) begin
    if (rst) begin
      active_reg       <= 1'b0;
      done_seen_reg    <= 1'b0;
      frame_bytes_reg  <= 32'd0;
      flush_reg        <= 1'b0;
      flush_code_reg   <= RESULT_OK;
      flush_age_reg    <= 2'd0;
      units_idle_reg   <= 1'b0;
      main_bytes_reg   <= 32'd0;
      proxy_cancel_reg <= 1'b0;
      write_error_reg  <= 1'b0;
      overflow_reg     <= 1'b0;
    end else begin
      units_idle_reg  <= units_idle;
      write_error_reg <= write_error;
      overflow_reg    <= overflow;

      if (descriptor_start || proxy_start) begin
        active_reg <= 1'b1;
      end else if (frame_end) begin
        active_reg <= 1'b0;
      end

      if (frame_end) begin
        done_seen_reg <= 1'b0;
      end else if (active_reg && !flush_reg && done_event) begin
        done_seen_reg   <= 1'b1;
        frame_bytes_reg <= frame_bytes;
      end

      // Keep the main frame's size through the proxy pass
      if (active_reg && !flush_reg && done_event && shadow_proxy_reg) begin
        main_bytes_reg <= frame_bytes;
      end

      if (frame_end) begin
        proxy_cancel_reg <= 1'b0;
      end else if (proxy_cancel_event) begin
        proxy_cancel_reg <= 1'b1;
      end

      if (frame_end) begin
        flush_reg     <= 1'b0;
        flush_age_reg <= 2'd0;
      end else if (flush_begin) begin
        flush_reg      <= 1'b1;
        flush_code_reg <= flush_cause;
        flush_age_reg  <= 2'd0;
      end else if (flush_reg && (flush_age_reg != 2'd3)) begin
        flush_age_reg <= flush_age_reg + 2'd1;
      end
    end
  end

  assign flush = flush_reg;
  assign active = active_reg;

  // Post one result per descriptor, after its last pass. A proxy result always has a
  // completed main frame.
  assign result_proxy = shadow_proxy_frame_reg || main_end_cancel;
  assign result_code = descriptor_reject ? RESULT_INVALID :
      flush_reg ? flush_code_reg :
      (main_end_cancel || proxy_cancel_load) ? RESULT_ABORTED : RESULT_OK;
  assign result_push = (frame_end && !proxy_load_begin) || descriptor_reject || proxy_cancel_load;
  assign result_index_valid = result_proxy || (result_code == RESULT_OK);
  assign result_proxy_valid = shadow_proxy_frame_reg && frame_end && done_seen_reg;
  assign result_proxy_pass = result_proxy && !result_proxy_valid;
  assign result_push_data = {
    result_proxy_valid ? frame_bytes_reg : 32'd0,
    !result_index_valid ? 32'd0 : result_proxy ? main_bytes_reg : frame_bytes_reg,
    shadow_tag_reg,
    9'd0,
    result_proxy_pass,
    result_proxy_valid,
    result_index_valid,
    result_code
  };

endmodule
