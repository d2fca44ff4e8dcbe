// Rossland-VENC registers, descriptor queue and status

module rsl_csr #(
    parameter MAX_WIDTH    = 8192,
    parameter MAX_SLICE_MB = 8,
    parameter NUM_LANES    = 2,
    parameter RD_DATA_W    = 256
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
    output wire        irq,

    // Active descriptor, stable from frame_start until the frame ends
    output wire         frame_start,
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
    output wire [ 39:0] cfg_proxy_y_addr,
    output wire [ 39:0] cfg_proxy_cb_addr,
    output wire [ 39:0] cfg_proxy_cr_addr,
    output wire [ 39:0] cfg_proxy_alpha_addr,
    output wire [ 23:0] cfg_proxy_y_stride,
    output wire [ 23:0] cfg_proxy_c_stride,

    // Frame end and errors
    input  wire        units_idle,
    input  wire        frame_done,
    input  wire [31:0] frame_bytes,
    input  wire        read_error,
    input  wire        write_error,
    input  wire        overflow,
    output wire        flush,

    // Activity counters
    output wire [ 4:0] count_sel,
    input  wire [31:0] count_value
);

  // The shared constants are read by the bound checker and cover module only
  `include "rsl_defs.vh"

  // Align planes to the 64-byte read beat on three lanes, and to 32 bytes otherwise
  localparam PLANE_ALIGN = (NUM_LANES == 3) ? 64 : 32;

  // Reject lane counts and read widths that no build has
  generate
    if (NUM_LANES != 2 && NUM_LANES != 3) begin : g_bad_lanes
      $error("rsl_csr: NUM_LANES must be 2 or 3");
    end
    if (NUM_LANES == 3 && RD_DATA_W != 512) begin : g_bad_read_width
      $error("rsl_csr: NUM_LANES = 3 needs RD_DATA_W = 512");
    end
  endgenerate

  // Register writes
  wire         write_go;
  wire [  9:0] write_word;
  wire [ 31:0] write_data;
  wire [  3:0] write_strb;
  wire         submit_write;
  wire         abort_write;
  wire         stop_write;
  wire         stop;
  wire         abort_aligned;
  wire         stop_aligned;
  wire [  9:0] read_word;

  // Queue and start sequencer
  wire [  2:0] copy_word;
  wire [255:0] copy_data;
  wire [255:0] proxy_copy_data;
  wire         stage_proxy;
  wire         copy_active;
  wire         submit_reject;
  wire [  3:0] queue_count;
  wire         queue_freed;
  wire         capture_valid;
  wire [  2:0] capture_word;
  wire [255:0] ram_rdata;
  wire         loading;
  wire         start_idle;
  wire         proxy_loading;
  wire         check_proxy;
  wire         descriptor_start;
  wire         descriptor_reject;
  wire         proxy_start;
  wire         proxy_cancel_load;

  // Frame and its result
  wire         descriptor_ok;
  wire         active;
  wire         proxy_load_begin;
  wire [ 15:0] source_width;
  wire [ 15:0] source_height;
  wire         result_push;
  wire [  3:0] result_code;
  wire [ 95:0] result_push_data;
  wire         result_room;
  wire         result_valid;
  wire [ 95:0] result_head;
  wire [  3:0] result_level;
  wire [  2:0] irq_status;
  wire [  2:0] irq_enable;
  wire [  1:0] error;

  // Proxy fields
  wire         proxy_read_hit;
  wire [ 31:0] proxy_read_value;
  wire [ 15:0] proxy_width;
  wire [ 15:0] proxy_height;
  wire         proxy_size_ok;
  wire [ 39:0] proxy_out_addr;
  wire [ 31:0] proxy_out_size;
  wire [ 39:0] proxy_index_addr;
  wire [ 31:0] proxy_target;

  // Registers and AXI4-Lite slave
  rsl_csr_regs #(
      .NUM_LANES  (NUM_LANES),
      .RD_DATA_W  (RD_DATA_W),
      .PLANE_ALIGN(PLANE_ALIGN)
  ) u_regs (
      .clk             (clk),
      .rst             (rst),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .copy_active     (copy_active),
      .loading         (loading),
      .write_go        (write_go),
      .write_word      (write_word),
      .write_data      (write_data),
      .write_strb      (write_strb),
      .submit_write    (submit_write),
      .abort_write     (abort_write),
      .stop_write      (stop_write),
      .stop            (stop),
      .abort_aligned   (abort_aligned),
      .stop_aligned    (stop_aligned),
      .copy_word       (copy_word),
      .proxy_copy_data (proxy_copy_data),
      .copy_data       (copy_data),
      .stage_proxy     (stage_proxy),
      .read_word       (read_word),
      .proxy_read_hit  (proxy_read_hit),
      .proxy_read_value(proxy_read_value),
      .active          (active),
      .start_idle      (start_idle),
      .proxy_loading   (proxy_loading),
      .queue_count     (queue_count),
      .result_valid    (result_valid),
      .result_head     (result_head),
      .result_level    (result_level),
      .irq_status      (irq_status),
      .irq_enable      (irq_enable),
      .error           (error),
      .count_sel       (count_sel),
      .count_value     (count_value)
  );

  // Descriptor queue and start sequencer
  rsl_csr_queue u_queue (
      .clk              (clk),
      .rst              (rst),
      .submit_write     (submit_write),
      .stage_proxy      (stage_proxy),
      .copy_data        (copy_data),
      .copy_active      (copy_active),
      .copy_word        (copy_word),
      .submit_reject    (submit_reject),
      .queue_count      (queue_count),
      .queue_freed      (queue_freed),
      .capture_valid    (capture_valid),
      .capture_word     (capture_word),
      .ram_rdata        (ram_rdata),
      .stop             (stop),
      .abort_write      (abort_write),
      .stop_write       (stop_write),
      .abort_aligned    (abort_aligned),
      .stop_aligned     (stop_aligned),
      .active           (active),
      .result_room      (result_room),
      .proxy_load_begin (proxy_load_begin),
      .shadow_proxy     (cfg_proxy),
      .descriptor_ok    (descriptor_ok),
      .proxy_size_ok    (proxy_size_ok),
      .loading          (loading),
      .start_idle       (start_idle),
      .proxy_loading    (proxy_loading),
      .check_proxy      (check_proxy),
      .descriptor_start (descriptor_start),
      .descriptor_reject(descriptor_reject),
      .proxy_start      (proxy_start),
      .proxy_cancel_load(proxy_cancel_load),
      .frame_start      (frame_start)
  );

  // Stage, queue and shadow the proxy fields
  rsl_csr_proxy u_proxy (
      .clk          (clk),
      .rst          (rst),
      .write_go     (write_go),
      .write_word   (write_word),
      .write_data   (write_data),
      .write_strb   (write_strb),
      .read_word    (read_word),
      .read_hit     (proxy_read_hit),
      .read_value   (proxy_read_value),
      .copy_word    (copy_word),
      .copy_data    (proxy_copy_data),
      .capture_valid(capture_valid),
      .capture_word (capture_word),
      .capture_data (ram_rdata[247:0]),
      .width        (source_width),
      .height       (source_height),
      .interlaced   (cfg_interlaced),
      .proxy_width  (proxy_width),
      .proxy_height (proxy_height),
      .size_ok      (proxy_size_ok),
      .y_addr       (cfg_proxy_y_addr),
      .cb_addr      (cfg_proxy_cb_addr),
      .cr_addr      (cfg_proxy_cr_addr),
      .alpha_addr   (cfg_proxy_alpha_addr),
      .y_stride     (cfg_proxy_y_stride),
      .c_stride     (cfg_proxy_c_stride),
      .out_addr     (proxy_out_addr),
      .out_size     (proxy_out_size),
      .index_addr   (proxy_index_addr),
      .target       (proxy_target)
  );

  // Shadow, check and frame end
  rsl_csr_frame #(
      .MAX_WIDTH   (MAX_WIDTH),
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .PLANE_ALIGN (PLANE_ALIGN)
  ) u_frame (
      .clk              (clk),
      .rst              (rst),
      .capture_valid    (capture_valid),
      .capture_word     (capture_word),
      .ram_rdata        (ram_rdata),
      .check_proxy      (check_proxy),
      .descriptor_start (descriptor_start),
      .descriptor_reject(descriptor_reject),
      .proxy_start      (proxy_start),
      .proxy_cancel_load(proxy_cancel_load),
      .abort            (abort_aligned),
      .stop             (stop_aligned),
      .descriptor_ok    (descriptor_ok),
      .active           (active),
      .proxy_load_begin (proxy_load_begin),
      .proxy_width      (proxy_width),
      .proxy_height     (proxy_height),
      .proxy_y_addr     (cfg_proxy_y_addr),
      .proxy_cb_addr    (cfg_proxy_cb_addr),
      .proxy_cr_addr    (cfg_proxy_cr_addr),
      .proxy_alpha_addr (cfg_proxy_alpha_addr),
      .proxy_y_stride   (cfg_proxy_y_stride),
      .proxy_c_stride   (cfg_proxy_c_stride),
      .proxy_out_addr   (proxy_out_addr),
      .proxy_out_size   (proxy_out_size),
      .proxy_index_addr (proxy_index_addr),
      .proxy_target     (proxy_target),
      .source_width     (source_width),
      .source_height    (source_height),
      .cfg_width        (cfg_width),
      .cfg_height       (cfg_height),
      .cfg_chroma444    (cfg_chroma444),
      .cfg_depth12      (cfg_depth12),
      .cfg_slice_log2   (cfg_slice_log2),
      .cfg_mb_cols      (cfg_mb_cols),
      .cfg_mb_rows      (cfg_mb_rows),
      .cfg_num_slices   (cfg_num_slices),
      .cfg_data_offset  (cfg_data_offset),
      .cfg_y_addr       (cfg_y_addr),
      .cfg_cb_addr      (cfg_cb_addr),
      .cfg_cr_addr      (cfg_cr_addr),
      .cfg_y_stride     (cfg_y_stride),
      .cfg_c_stride     (cfg_c_stride),
      .cfg_out_addr     (cfg_out_addr),
      .cfg_out_size     (cfg_out_size),
      .cfg_index_addr   (cfg_index_addr),
      .cfg_target       (cfg_target),
      .cfg_matrix_y     (cfg_matrix_y),
      .cfg_matrix_c     (cfg_matrix_c),
      .cfg_alpha        (cfg_alpha),
      .cfg_alpha_addr   (cfg_alpha_addr),
      .cfg_alpha_stride (cfg_alpha_stride),
      .cfg_interlaced   (cfg_interlaced),
      .cfg_bottom_first (cfg_bottom_first),
      .cfg_field_rows   (cfg_field_rows),
      .cfg_first_slices (cfg_first_slices),
      .cfg_proxy        (cfg_proxy),
      .cfg_proxy_frame  (cfg_proxy_frame),
      .units_idle       (units_idle),
      .frame_done       (frame_done),
      .frame_bytes      (frame_bytes),
      .read_error       (read_error),
      .write_error      (write_error),
      .overflow         (overflow),
      .flush            (flush),
      .result_push      (result_push),
      .result_code      (result_code),
      .result_push_data (result_push_data)
  );

  // Result FIFO and interrupt
  rsl_csr_result u_result (
      .clk             (clk),
      .rst             (rst),
      .write_go        (write_go),
      .write_word      (write_word),
      .write_data      (write_data[2:0]),
      .write_strb      (write_strb),
      .submit_write    (submit_write),
      .submit_reject   (submit_reject),
      .queue_freed     (queue_freed),
      .result_push     (result_push),
      .result_code     (result_code),
      .result_push_data(result_push_data),
      .result_room     (result_room),
      .result_valid    (result_valid),
      .result_head     (result_head),
      .result_level    (result_level),
      .irq_status      (irq_status),
      .irq_enable      (irq_enable),
      .error           (error),
      .irq             (irq)
  );

endmodule
