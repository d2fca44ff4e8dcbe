// Rossland-VENC registers, descriptor queue and status

module rsl_csr #(
    parameter MAX_WIDTH    = 8192,
    parameter MAX_SLICE_MB = 8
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

  `include "rsl_defs.vh"

  localparam WORD_W = 256;
  localparam WORDS = 6;
  localparam WORD_INDEX_W = 3;
  localparam ENTRY_W = 3;
  localparam QUEUE_RAM_DEPTH = QUEUE_DEPTH * 8;
  localparam QUEUE_ADDR_W = ENTRY_W + WORD_INDEX_W;
  localparam COUNT_W = 4;
  localparam RESULT_W = 96;
  localparam RESULT_LEVEL_W = 4;
  localparam CHECK_LATENCY = 6;
  localparam CHECK_COUNT_W = 3;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [COUNT_W-1:0] QUEUE_FULL_COUNT = QUEUE_DEPTH;
  localparam [WORD_INDEX_W-1:0] LAST_WORD = WORDS - 1;
  localparam [WORD_INDEX_W-1:0] PROXY_LAST_WORD = 3'd7;
  localparam [CHECK_COUNT_W-1:0] CHECK_LAST = CHECK_LATENCY - 1;
  localparam [CHECK_COUNT_W-1:0] SETTLE_LAST = CHECK_LATENCY;

  // Start sequencer states
  localparam START_STATE_W = 3;
  localparam [START_STATE_W-1:0] START_IDLE = 3'd0;
  localparam [START_STATE_W-1:0] START_LOAD = 3'd1;
  localparam [START_STATE_W-1:0] START_CHECK = 3'd2;
  localparam [START_STATE_W-1:0] START_PROXY_CHECK = 3'd3;
  localparam [START_STATE_W-1:0] START_PROXY_LOAD = 3'd4;

  // Queue word 1 bit of the proxy request
  localparam SHADOW_PROXY_BIT = 189;

  // Register word addresses
  localparam [9:0] WORD_ID = REG_ID[11:2];
  localparam [9:0] WORD_STATUS = REG_STATUS[11:2];
  localparam [9:0] WORD_CONTROL = REG_CONTROL[11:2];
  localparam [9:0] WORD_IRQ_STATUS = REG_IRQ_STATUS[11:2];
  localparam [9:0] WORD_IRQ_ENABLE = REG_IRQ_ENABLE[11:2];
  localparam [9:0] WORD_ERROR = REG_ERROR[11:2];
  localparam [9:0] WORD_SUBMIT = REG_SUBMIT[11:2];
  localparam [9:0] WORD_RESULT = REG_RESULT[11:2];
  localparam [9:0] WORD_RESULT_BYTES = REG_RESULT_BYTES[11:2];
  localparam [9:0] WORD_RESULT_POP = REG_RESULT_POP[11:2];
  localparam [9:0] WORD_RESULT_PROXY_BYTES = REG_RESULT_PROXY_BYTES[11:2];
  localparam [9:0] WORD_Y_ADDR_LO = REG_Y_ADDR_LO[11:2];
  localparam [9:0] WORD_Y_ADDR_HI = REG_Y_ADDR_HI[11:2];
  localparam [9:0] WORD_CB_ADDR_LO = REG_CB_ADDR_LO[11:2];
  localparam [9:0] WORD_CB_ADDR_HI = REG_CB_ADDR_HI[11:2];
  localparam [9:0] WORD_CR_ADDR_LO = REG_CR_ADDR_LO[11:2];
  localparam [9:0] WORD_CR_ADDR_HI = REG_CR_ADDR_HI[11:2];
  localparam [9:0] WORD_Y_STRIDE = REG_Y_STRIDE[11:2];
  localparam [9:0] WORD_C_STRIDE = REG_C_STRIDE[11:2];
  localparam [9:0] WORD_OUT_ADDR_LO = REG_OUT_ADDR_LO[11:2];
  localparam [9:0] WORD_OUT_ADDR_HI = REG_OUT_ADDR_HI[11:2];
  localparam [9:0] WORD_OUT_SIZE = REG_OUT_SIZE[11:2];
  localparam [9:0] WORD_INDEX_ADDR_LO = REG_INDEX_ADDR_LO[11:2];
  localparam [9:0] WORD_INDEX_ADDR_HI = REG_INDEX_ADDR_HI[11:2];
  localparam [9:0] WORD_SIZE = REG_SIZE[11:2];
  localparam [9:0] WORD_FORMAT = REG_FORMAT[11:2];
  localparam [9:0] WORD_TARGET = REG_TARGET[11:2];
  localparam [9:0] WORD_TAG = REG_TAG[11:2];
  localparam [9:0] WORD_ALPHA_ADDR_LO = REG_ALPHA_ADDR_LO[11:2];
  localparam [9:0] WORD_ALPHA_ADDR_HI = REG_ALPHA_ADDR_HI[11:2];
  localparam [9:0] WORD_ALPHA_STRIDE = REG_ALPHA_STRIDE[11:2];
  localparam [5:0] PAGE_MATRIX_Y = REG_MATRIX_Y[11:6];
  localparam [5:0] PAGE_MATRIX_C = REG_MATRIX_C[11:6];
  localparam [4:0] PAGE_ACTIVITY = REG_ACTIVITY[11:7];

  // AXI4-Lite write path
  reg                       aw_held_reg;
  reg  [               9:0] aw_word_reg;
  reg                       w_held_reg;
  reg  [              31:0] w_data_reg;
  reg  [               3:0] w_strb_reg;
  reg                       b_valid_reg;
  wire                      write_submit;
  wire                      write_ready;
  wire                      submit_blocked;
  wire                      write_go;
  wire [              31:0] byte_mask;
  wire [              31:0] keep_mask;
  wire [              31:0] write_bits;
  wire                      write_any;

  // AXI4-Lite read path
  reg                       read_busy_reg;
  reg  [               9:0] read_word_reg;
  reg  [               1:0] read_step_reg;
  reg                       r_valid_reg;
  reg  [              31:0] r_data_reg;
  reg  [              31:0] read_value;

  // Staging registers
  reg  [              39:0] stage_y_addr_reg;
  reg  [              39:0] stage_cb_addr_reg;
  reg  [              39:0] stage_cr_addr_reg;
  reg  [              23:0] stage_y_stride_reg;
  reg  [              23:0] stage_c_stride_reg;
  reg  [              39:0] stage_out_addr_reg;
  reg  [              31:0] stage_out_size_reg;
  reg  [              39:0] stage_index_addr_reg;
  reg  [              15:0] stage_width_reg;
  reg  [              15:0] stage_height_reg;
  reg  [               1:0] stage_chroma_reg;
  reg  [               3:0] stage_depth_reg;
  reg  [               3:0] stage_slice_mbs_reg;
  reg  [              31:0] stage_target_reg;
  reg  [              15:0] stage_tag_reg;
  reg                       stage_alpha_reg;
  reg  [              39:0] stage_alpha_addr_reg;
  reg  [              23:0] stage_alpha_stride_reg;
  reg                       stage_interlaced_reg;
  reg                       stage_bottom_first_reg;
  reg                       stage_proxy_reg;
  reg  [      MATRIX_W-1:0] stage_matrix_y_reg;
  reg  [      MATRIX_W-1:0] stage_matrix_c_reg;

  // Control and status
  reg                       stop_reg;
  reg  [               2:0] irq_status_reg;
  reg  [               2:0] irq_status_next;
  reg  [               2:0] irq_enable_reg;
  reg  [               2:0] irq_enable_next;
  reg  [               1:0] error_reg;
  reg  [               1:0] error_next;
  reg                       irq_reg;

  // Descriptor queue
  reg  [       ENTRY_W-1:0] head_reg;
  reg  [       ENTRY_W-1:0] tail_reg;
  reg  [       COUNT_W-1:0] count_reg;
  reg  [       COUNT_W-1:0] count_next;
  reg                       copy_active_reg;
  reg  [  WORD_INDEX_W-1:0] copy_word_reg;
  reg  [        WORD_W-1:0] copy_data;
  wire [  WORD_INDEX_W-1:0] copy_last;
  wire [        WORD_W-1:0] proxy_copy_data;
  wire                      submit_write;
  wire                      queue_full;
  wire                      submit_reject;
  wire                      copy_begin;
  wire                      copy_end;
  wire                      queue_push;
  wire                      queue_pop;
  wire                      ram_ce;
  wire                      ram_we;
  wire [  QUEUE_ADDR_W-1:0] ram_addr;
  wire [        WORD_W-1:0] ram_rdata;

  // Start sequencer and shadow
  reg  [ START_STATE_W-1:0] start_state_reg;
  reg  [ START_STATE_W-1:0] start_state_next;
  reg  [  WORD_INDEX_W-1:0] load_word_reg;
  reg                       load_issue_reg;
  reg                       capture_valid_reg;
  reg  [  WORD_INDEX_W-1:0] capture_word_reg;
  reg  [ CHECK_COUNT_W-1:0] check_count_reg;
  reg                       frame_start_reg;
  wire                      load_begin;
  wire [  WORD_INDEX_W-1:0] load_last;
  wire                      check_counting;
  wire                      check_end;
  wire                      descriptor_start;
  wire                      descriptor_reject;
  reg  [              39:0] shadow_y_addr_reg;
  reg  [              39:0] shadow_cb_addr_reg;
  reg  [              39:0] shadow_cr_addr_reg;
  reg  [              23:0] shadow_y_stride_reg;
  reg  [              23:0] shadow_c_stride_reg;
  reg  [              39:0] shadow_out_addr_reg;
  reg  [              31:0] shadow_out_size_reg;
  reg  [              39:0] shadow_index_addr_reg;
  reg  [              15:0] shadow_width_reg;
  reg  [              15:0] shadow_height_reg;
  reg  [               1:0] shadow_chroma_reg;
  reg  [               3:0] shadow_depth_reg;
  reg  [               3:0] shadow_slice_mbs_reg;
  reg  [              31:0] shadow_target_reg;
  reg  [              15:0] shadow_tag_reg;
  reg                       shadow_alpha_reg;
  reg  [              39:0] shadow_alpha_addr_reg;
  reg  [              23:0] shadow_alpha_stride_reg;
  reg                       shadow_interlaced_reg;
  reg                       shadow_bottom_first_reg;
  reg  [      MATRIX_W-1:0] shadow_matrix_y_reg;
  reg  [      MATRIX_W-1:0] shadow_matrix_c_reg;
  reg                       shadow_proxy_reg;
  reg                       shadow_proxy_frame_reg;
  wire                      descriptor_ok;

  // Proxy fields, proxy check and the load of the proxy pass
  reg                       proxy_ok_reg;
  wire                      proxy_verdict;
  wire                      check_proxy;
  wire [              15:0] check_width;
  wire [              15:0] check_height;
  wire [              34:0] check_low_bits;
  wire [              23:0] check_y_stride;
  wire [              23:0] check_c_stride;
  wire [               9:0] check_alpha_low_bits;
  wire [              23:0] check_alpha_stride;
  wire [              31:0] check_out_size;
  wire [              31:0] check_target;
  wire                      proxy_read_hit;
  wire [              31:0] proxy_read_value;
  wire [              15:0] proxy_width;
  wire [              15:0] proxy_height;
  wire                      proxy_size_ok;
  wire [              39:0] proxy_y_addr;
  wire [              39:0] proxy_cb_addr;
  wire [              39:0] proxy_cr_addr;
  wire [              39:0] proxy_alpha_addr;
  wire [              23:0] proxy_y_stride;
  wire [              23:0] proxy_c_stride;
  wire [              39:0] proxy_out_addr;
  wire [              31:0] proxy_out_size;
  wire [              39:0] proxy_index_addr;
  wire [              31:0] proxy_target;
  wire                      proxy_load_begin;
  wire                      proxy_start;
  wire                      proxy_cancel_load;

  // Frame tracking
  reg                       active_reg;
  reg                       done_seen_reg;
  reg  [              31:0] frame_bytes_reg;
  reg                       flush_reg;
  reg  [               3:0] flush_code_reg;
  reg  [               1:0] flush_age_reg;
  reg                       units_idle_reg;
  reg  [              31:0] main_bytes_reg;
  reg                       proxy_cancel_reg;
  wire                      proxy_cancel_event;
  wire                      proxy_cancel_now;
  wire                      main_end_cancel;
  wire                      abort_write;
  wire                      flush_begin;
  wire [               3:0] flush_cause;
  wire                      frame_end;

  // Result FIFO
  wire                      result_push;
  wire [      RESULT_W-1:0] result_push_data;
  wire [               3:0] result_code;
  wire                      result_proxy;
  wire                      result_index_valid;
  wire                      result_proxy_valid;
  wire                      result_proxy_pass;
  wire                      result_valid;
  wire                      result_pop;
  wire [      RESULT_W-1:0] result_head;
  wire [RESULT_LEVEL_W-1:0] result_level;
  wire                      result_room;
  wire                      result_push_ready;
  wire                      pop_write;
  wire                      pop_empty;

  // AXI4-Lite handshakes
  // Readies are forced low in reset so no access is taken while the block is reset.
  assign s_axil_awready = !rst && !aw_held_reg;
  assign s_axil_wready = !rst && !w_held_reg;
  assign s_axil_bvalid = !rst && b_valid_reg;
  assign s_axil_bresp = RESP_OKAY;
  assign s_axil_arready = !rst && !read_busy_reg;
  assign s_axil_rvalid = !rst && r_valid_reg;
  assign s_axil_rdata = r_data_reg;
  assign s_axil_rresp = RESP_OKAY;

  assign byte_mask = {
    {8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}
  };
  assign keep_mask = ~byte_mask;
  assign write_bits = w_data_reg & byte_mask;
  assign write_any = |w_strb_reg;

  // Take effect once address and data are held, the last response has gone and no copy runs
  assign write_submit = (aw_word_reg == WORD_SUBMIT) && write_any;
  assign write_ready = aw_held_reg && w_held_reg && !b_valid_reg && !copy_active_reg;
  assign submit_blocked = write_submit && !submit_reject && (start_state_reg == START_LOAD);
  assign write_go = write_ready && !submit_blocked;
  assign submit_write = write_go && write_submit;


  // Hold one write address and one write data beat
  always @(posedge clk) begin
    if (rst) begin
      aw_held_reg <= 1'b0;
      aw_word_reg <= 10'd0;
      w_held_reg  <= 1'b0;
      w_data_reg  <= 32'd0;
      w_strb_reg  <= 4'd0;
      b_valid_reg <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_reg <= 1'b1;
        aw_word_reg <= s_axil_awaddr[11:2];
      end else if (write_go) begin
        aw_held_reg <= 1'b0;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_held_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
        w_strb_reg <= s_axil_wstrb;
      end else if (write_go) begin
        w_held_reg <= 1'b0;
      end

      if (write_go) begin
        b_valid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        b_valid_reg <= 1'b0;
      end
    end
  end

  // Write staging registers by byte lane
  always @(posedge clk) begin
    if (rst) begin
      stage_y_addr_reg       <= 40'd0;
      stage_cb_addr_reg      <= 40'd0;
      stage_cr_addr_reg      <= 40'd0;
      stage_y_stride_reg     <= 24'd0;
      stage_c_stride_reg     <= 24'd0;
      stage_out_addr_reg     <= 40'd0;
      stage_out_size_reg     <= 32'd0;
      stage_index_addr_reg   <= 40'd0;
      stage_width_reg        <= 16'd0;
      stage_height_reg       <= 16'd0;
      stage_chroma_reg       <= 2'd0;
      stage_depth_reg        <= 4'd0;
      stage_slice_mbs_reg    <= 4'd0;
      stage_target_reg       <= 32'd0;
      stage_tag_reg          <= 16'd0;
      stage_alpha_reg        <= 1'b0;
      stage_alpha_addr_reg   <= 40'd0;
      stage_alpha_stride_reg <= 24'd0;
      stage_interlaced_reg   <= 1'b0;
      stage_bottom_first_reg <= 1'b0;
      stage_proxy_reg        <= 1'b0;
    end else if (write_go) begin
      case (aw_word_reg)
        WORD_Y_ADDR_LO: stage_y_addr_reg[31:0] <= (stage_y_addr_reg[31:0] & keep_mask) | write_bits;
        WORD_Y_ADDR_HI: if (w_strb_reg[0]) stage_y_addr_reg[39:32] <= w_data_reg[7:0];
        WORD_CB_ADDR_LO:
        stage_cb_addr_reg[31:0] <= (stage_cb_addr_reg[31:0] & keep_mask) | write_bits;
        WORD_CB_ADDR_HI: if (w_strb_reg[0]) stage_cb_addr_reg[39:32] <= w_data_reg[7:0];
        WORD_CR_ADDR_LO:
        stage_cr_addr_reg[31:0] <= (stage_cr_addr_reg[31:0] & keep_mask) | write_bits;
        WORD_CR_ADDR_HI: if (w_strb_reg[0]) stage_cr_addr_reg[39:32] <= w_data_reg[7:0];
        WORD_Y_STRIDE:
        stage_y_stride_reg <= (stage_y_stride_reg & keep_mask[23:0]) | write_bits[23:0];
        WORD_C_STRIDE:
        stage_c_stride_reg <= (stage_c_stride_reg & keep_mask[23:0]) | write_bits[23:0];
        WORD_OUT_ADDR_LO:
        stage_out_addr_reg[31:0] <= (stage_out_addr_reg[31:0] & keep_mask) | write_bits;
        WORD_OUT_ADDR_HI: if (w_strb_reg[0]) stage_out_addr_reg[39:32] <= w_data_reg[7:0];
        WORD_OUT_SIZE: stage_out_size_reg <= (stage_out_size_reg & keep_mask) | write_bits;
        WORD_INDEX_ADDR_LO:
        stage_index_addr_reg[31:0] <= (stage_index_addr_reg[31:0] & keep_mask) | write_bits;
        WORD_INDEX_ADDR_HI: if (w_strb_reg[0]) stage_index_addr_reg[39:32] <= w_data_reg[7:0];
        WORD_SIZE: begin
          stage_width_reg  <= (stage_width_reg & keep_mask[15:0]) | write_bits[15:0];
          stage_height_reg <= (stage_height_reg & keep_mask[31:16]) | write_bits[31:16];
        end
        WORD_FORMAT: begin
          if (w_strb_reg[0]) stage_chroma_reg <= w_data_reg[FORMAT_CHROMA_LSB+:FORMAT_CHROMA_W];
          if (w_strb_reg[1]) stage_depth_reg <= w_data_reg[FORMAT_DEPTH_LSB+:FORMAT_DEPTH_W];
          if (w_strb_reg[2])
            stage_slice_mbs_reg <= w_data_reg[FORMAT_SLICE_MBS_LSB+:FORMAT_SLICE_MBS_W];
          if (w_strb_reg[3]) begin
            stage_alpha_reg        <= w_data_reg[FORMAT_ALPHA];
            stage_interlaced_reg   <= w_data_reg[FORMAT_INTERLACED];
            stage_bottom_first_reg <= w_data_reg[FORMAT_BOTTOM_FIRST];
            stage_proxy_reg        <= w_data_reg[FORMAT_PROXY];
          end
        end
        WORD_TARGET: stage_target_reg <= (stage_target_reg & keep_mask) | write_bits;
        WORD_TAG: stage_tag_reg <= (stage_tag_reg & keep_mask[15:0]) | write_bits[15:0];
        WORD_ALPHA_ADDR_LO:
        stage_alpha_addr_reg[31:0] <= (stage_alpha_addr_reg[31:0] & keep_mask) | write_bits;
        WORD_ALPHA_ADDR_HI: if (w_strb_reg[0]) stage_alpha_addr_reg[39:32] <= w_data_reg[7:0];
        WORD_ALPHA_STRIDE:
        stage_alpha_stride_reg <= (stage_alpha_stride_reg & keep_mask[23:0]) | write_bits[23:0];
        default: begin
        end
      endcase
    end
  end

  // Write matrix staging, four entries a word
  genvar matrix_word;
  generate
    for (matrix_word = 0; matrix_word < 16; matrix_word = matrix_word + 1) begin : g_matrix_word
      localparam [3:0] OFFSET = matrix_word;
      localparam [9:0] Y_WORD = {PAGE_MATRIX_Y, OFFSET};
      localparam [9:0] C_WORD = {PAGE_MATRIX_C, OFFSET};

      always @(posedge clk) begin
        if (rst) begin
          stage_matrix_y_reg[matrix_word*32+:32] <= 32'd0;
          stage_matrix_c_reg[matrix_word*32+:32] <= 32'd0;
        end else if (write_go) begin
          if (aw_word_reg == Y_WORD) begin
            stage_matrix_y_reg[matrix_word*32+:32] <=
                (stage_matrix_y_reg[matrix_word*32+:32] & keep_mask) | write_bits;
          end
          if (aw_word_reg == C_WORD) begin
            stage_matrix_c_reg[matrix_word*32+:32] <=
                (stage_matrix_c_reg[matrix_word*32+:32] & keep_mask) | write_bits;
          end
        end
      end
    end
  endgenerate

  // Queue occupancy
  assign queue_full = (count_reg == QUEUE_FULL_COUNT) && !queue_pop;
  assign submit_reject = queue_full;
  assign copy_begin = submit_write && !submit_reject;
  assign copy_last = stage_proxy_reg ? PROXY_LAST_WORD : LAST_WORD;
  assign copy_end = copy_active_reg && (copy_word_reg == copy_last);
  assign queue_push = copy_begin;
  assign queue_pop = descriptor_start || descriptor_reject;

  always @(*) begin
    count_next = count_reg;
    if (queue_push && !queue_pop) begin
      count_next = count_reg + 4'd1;
    end else if (queue_pop && !queue_push) begin
      count_next = count_reg - 4'd1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg        <= {ENTRY_W{1'b0}};
      tail_reg        <= {ENTRY_W{1'b0}};
      count_reg       <= {COUNT_W{1'b0}};
      copy_active_reg <= 1'b0;
      copy_word_reg   <= {WORD_INDEX_W{1'b0}};
    end else begin
      count_reg <= count_next;
      if (queue_pop) begin
        head_reg <= head_reg + 3'd1;
      end

      // Copy the staged descriptor into the tail entry, one word a cycle
      if (copy_begin) begin
        copy_active_reg <= 1'b1;
        copy_word_reg   <= {WORD_INDEX_W{1'b0}};
      end else if (copy_end) begin
        copy_active_reg <= 1'b0;
        tail_reg        <= tail_reg + 3'd1;
      end else if (copy_active_reg) begin
        copy_word_reg <= copy_word_reg + 3'd1;
      end
    end
  end

  // Select the staged word being copied
  always @(*) begin
    case (copy_word_reg)
      3'd0:
      copy_data = {
        8'd0,
        stage_index_addr_reg,
        stage_out_addr_reg,
        stage_c_stride_reg,
        stage_y_stride_reg,
        stage_cr_addr_reg,
        stage_cb_addr_reg,
        stage_y_addr_reg
      };
      3'd1:
      copy_data = {
        66'd0,
        stage_proxy_reg,
        stage_bottom_first_reg,
        stage_interlaced_reg,
        stage_alpha_stride_reg,
        stage_alpha_addr_reg,
        stage_alpha_reg,
        stage_tag_reg,
        stage_slice_mbs_reg,
        stage_depth_reg,
        stage_chroma_reg,
        stage_height_reg,
        stage_width_reg,
        stage_target_reg,
        stage_out_size_reg
      };
      3'd2: copy_data = stage_matrix_y_reg[255:0];
      3'd3: copy_data = stage_matrix_y_reg[511:256];
      3'd4: copy_data = stage_matrix_c_reg[255:0];
      3'd5: copy_data = stage_matrix_c_reg[511:256];
      default: copy_data = proxy_copy_data;
    endcase
  end

  // Queue storage, eight words an entry, the last two for proxy descriptors only
  assign ram_ce   = copy_active_reg || load_issue_reg;
  assign ram_we   = copy_active_reg;
  assign ram_addr = copy_active_reg ? {tail_reg, copy_word_reg} : {head_reg, load_word_reg};

  rsl_spram #(
      .WIDTH(WORD_W),
      .DEPTH(QUEUE_RAM_DEPTH)
  ) u_queue_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(copy_data),
      .rdata(ram_rdata)
  );

  // Start the head descriptor when nothing else needs the queue RAM
  assign load_begin = (start_state_reg == START_IDLE) && (count_reg != 4'd0) && !active_reg &&
      !stop_reg && result_room && !copy_active_reg && !copy_begin;
  assign check_end = (start_state_reg == START_CHECK) && (check_count_reg == CHECK_LAST);
  assign proxy_verdict = !shadow_proxy_reg || proxy_ok_reg;
  assign descriptor_start = check_end && !stop_reg && descriptor_ok && proxy_verdict;
  assign descriptor_reject = check_end && !stop_reg && !(descriptor_ok && proxy_verdict);

  // Read two more words for a proxy descriptor, once word 1 has told which it is
  assign load_last = shadow_proxy_reg ? PROXY_LAST_WORD : LAST_WORD;

  // Start the proxy pass after the settle time of the check, unless abort or stop ends it
  assign proxy_cancel_load = (start_state_reg == START_PROXY_LOAD) && (abort_write || stop_reg);
  assign proxy_start = (start_state_reg == START_PROXY_LOAD) && (check_count_reg == SETTLE_LAST) &&
      !abort_write && !stop_reg;

  assign check_counting = (start_state_reg == START_CHECK) ||
      (start_state_reg == START_PROXY_CHECK) || (start_state_reg == START_PROXY_LOAD);

  always @(*) begin
    start_state_next = start_state_reg;
    case (start_state_reg)
      START_IDLE: begin
        if (load_begin) begin
          start_state_next = START_LOAD;
        end else if (proxy_load_begin) begin
          start_state_next = START_PROXY_LOAD;
        end
      end
      START_LOAD: begin
        if (capture_valid_reg && (capture_word_reg == load_last)) begin
          start_state_next = shadow_proxy_reg ? START_PROXY_CHECK : START_CHECK;
        end
      end
      START_PROXY_CHECK: begin
        if (check_count_reg == SETTLE_LAST) begin
          start_state_next = START_CHECK;
        end
      end
      START_PROXY_LOAD: begin
        if (proxy_start || proxy_cancel_load) begin
          start_state_next = START_IDLE;
        end
      end
      default: begin
        if (check_end) begin
          start_state_next = START_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      start_state_reg   <= START_IDLE;
      load_word_reg     <= {WORD_INDEX_W{1'b0}};
      load_issue_reg    <= 1'b0;
      capture_valid_reg <= 1'b0;
      capture_word_reg  <= {WORD_INDEX_W{1'b0}};
      check_count_reg   <= {CHECK_COUNT_W{1'b0}};
      frame_start_reg   <= 1'b0;
      proxy_ok_reg      <= 1'b0;
    end else begin
      start_state_reg   <= start_state_next;
      capture_valid_reg <= load_issue_reg;
      capture_word_reg  <= load_word_reg;
      frame_start_reg   <= descriptor_start || proxy_start;

      // Read the head entry, six words or eight with the proxy
      if (load_begin) begin
        load_issue_reg <= 1'b1;
        load_word_reg  <= {WORD_INDEX_W{1'b0}};
      end else if (load_issue_reg) begin
        load_issue_reg <= (load_word_reg != load_last);
        load_word_reg  <= load_word_reg + 3'd1;
      end

      // Count each checking state from zero
      if (!check_counting || (start_state_next != start_state_reg)) begin
        check_count_reg <= {CHECK_COUNT_W{1'b0}};
      end else begin
        check_count_reg <= check_count_reg + 3'd1;
      end

      // Keep the verdict of the proxy frame for the end of the main check
      if ((start_state_reg == START_PROXY_CHECK) && (check_count_reg == SETTLE_LAST)) begin
        proxy_ok_reg <= descriptor_ok && proxy_size_ok;
      end
    end
  end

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
    end else if (capture_valid_reg) begin
      case (capture_word_reg)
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

  // Stage, queue and shadow the proxy fields
  rsl_csr_proxy u_proxy (
      .clk          (clk),
      .rst          (rst),
      .write_go     (write_go),
      .write_word   (aw_word_reg),
      .write_data   (w_data_reg),
      .write_strb   (w_strb_reg),
      .read_word    (read_word_reg),
      .read_hit     (proxy_read_hit),
      .read_value   (proxy_read_value),
      .copy_word    (copy_word_reg),
      .copy_data    (proxy_copy_data),
      .capture_valid(capture_valid_reg),
      .capture_word (capture_word_reg),
      .capture_data (ram_rdata[247:0]),
      .width        (shadow_width_reg),
      .height       (shadow_height_reg),
      .interlaced   (shadow_interlaced_reg),
      .proxy_width  (proxy_width),
      .proxy_height (proxy_height),
      .size_ok      (proxy_size_ok),
      .y_addr       (proxy_y_addr),
      .cb_addr      (proxy_cb_addr),
      .cr_addr      (proxy_cr_addr),
      .alpha_addr   (proxy_alpha_addr),
      .y_stride     (proxy_y_stride),
      .c_stride     (proxy_c_stride),
      .out_addr     (proxy_out_addr),
      .out_size     (proxy_out_size),
      .index_addr   (proxy_index_addr),
      .target       (proxy_target)
  );

  // Check the proxy frame with the same logic, before the main check. The inputs go back
  // to the main fields one cycle before the proxy verdict is taken, because the verdict of
  // the main check that follows depends on inputs up to six cycles old.
  assign check_proxy = (start_state_reg == START_PROXY_CHECK) && (check_count_reg != SETTLE_LAST);
  assign check_width = check_proxy ? proxy_width : shadow_width_reg;
  assign check_height = check_proxy ? proxy_height : shadow_height_reg;
  assign check_low_bits = check_proxy ? {
    proxy_y_addr[4:0],
    proxy_cb_addr[4:0],
    proxy_cr_addr[4:0],
    proxy_out_addr[4:0],
    proxy_index_addr[4:0],
    proxy_y_stride[4:0],
    proxy_c_stride[4:0]
  } : {
    shadow_y_addr_reg[4:0],
    shadow_cb_addr_reg[4:0],
    shadow_cr_addr_reg[4:0],
    shadow_out_addr_reg[4:0],
    shadow_index_addr_reg[4:0],
    shadow_y_stride_reg[4:0],
    shadow_c_stride_reg[4:0]
  };
  assign check_y_stride = check_proxy ? proxy_y_stride : shadow_y_stride_reg;
  assign check_c_stride = check_proxy ? proxy_c_stride : shadow_c_stride_reg;
  assign check_alpha_low_bits = check_proxy ? {proxy_alpha_addr[4:0], proxy_y_stride[4:0]} :
      {shadow_alpha_addr_reg[4:0], shadow_alpha_stride_reg[4:0]};
  assign check_alpha_stride = check_proxy ? proxy_y_stride : shadow_alpha_stride_reg;
  assign check_out_size = check_proxy ? proxy_out_size : shadow_out_size_reg;
  assign check_target = check_proxy ? proxy_target : shadow_target_reg;

  // Derive geometry and check the shadow
  rsl_csr_check #(
      .MAX_WIDTH   (MAX_WIDTH),
      .MAX_SLICE_MB(MAX_SLICE_MB)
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

  assign frame_start = frame_start_reg;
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
  assign cfg_proxy_y_addr = proxy_y_addr;
  assign cfg_proxy_cb_addr = proxy_cb_addr;
  assign cfg_proxy_cr_addr = proxy_cr_addr;
  assign cfg_proxy_alpha_addr = proxy_alpha_addr;
  assign cfg_proxy_y_stride = proxy_y_stride;
  assign cfg_proxy_c_stride = proxy_c_stride;

  // Pick the first flush cause, hardware errors ahead of an abort
  assign abort_write = write_go && (aw_word_reg == WORD_CONTROL) && w_strb_reg[0] &&
      w_data_reg[CONTROL_ABORT];
  assign flush_cause = read_error ? RESULT_READ_ERROR :
      write_error ? RESULT_WRITE_ERROR :
      overflow ? RESULT_OVERFLOW : RESULT_ABORTED;
  assign flush_begin = active_reg && !flush_reg && !done_seen_reg && !frame_done &&
      (read_error || write_error || overflow || abort_write || stop_reg);

  // End the frame once every unit is idle after its done or a settled flush
  assign frame_end = active_reg && units_idle_reg &&
      (done_seen_reg || (flush_reg && (flush_age_reg == 2'd3)));

  // From the main pass's done to the proxy pass's start, abort and stop end the proxy pass
  // without a flush, because the main frame has completed and no proxy traffic has begun
  assign proxy_cancel_event = active_reg && shadow_proxy_reg && !flush_reg &&
      (done_seen_reg || frame_done) && (abort_write || stop_reg);
  assign proxy_cancel_now = proxy_cancel_reg || proxy_cancel_event;
  assign main_end_cancel = frame_end && done_seen_reg && shadow_proxy_reg && proxy_cancel_now;
  assign proxy_load_begin = frame_end && done_seen_reg && shadow_proxy_reg && !proxy_cancel_now;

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
    end else begin
      units_idle_reg <= units_idle;

      if (descriptor_start || proxy_start) begin
        active_reg <= 1'b1;
      end else if (frame_end) begin
        active_reg <= 1'b0;
      end

      if (frame_end) begin
        done_seen_reg <= 1'b0;
      end else if (active_reg && !flush_reg && frame_done) begin
        done_seen_reg   <= 1'b1;
        frame_bytes_reg <= frame_bytes;
      end

      // Keep the main frame's size through the proxy pass
      if (active_reg && !flush_reg && frame_done && shadow_proxy_reg) begin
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
  assign pop_write = write_go && (aw_word_reg == WORD_RESULT_POP) && write_any;
  assign result_pop = pop_write && result_valid;
  assign pop_empty = pop_write && !result_valid;
  assign result_room = result_push_ready;

  rsl_fifo #(
      .WIDTH(RESULT_W),
      .DEPTH(RESULT_DEPTH)
  ) u_results (
      .clk    (clk),
      .rst    (rst),
      .s_valid(result_push),
      .s_ready(result_push_ready),
      .s_data (result_push_data),
      .m_valid(result_valid),
      .m_ready(result_pop),
      .m_data (result_head),
      .level  (result_level)
  );

  // Update control, interrupt and error registers
  always @(*) begin
    irq_enable_next = irq_enable_reg;
    irq_status_next = irq_status_reg;
    error_next = error_reg;

    if (write_go && (aw_word_reg == WORD_IRQ_ENABLE) && w_strb_reg[0]) begin
      irq_enable_next = w_data_reg[2:0];
    end
    if (write_go && (aw_word_reg == WORD_IRQ_STATUS) && w_strb_reg[0]) begin
      irq_status_next = irq_status_next & ~w_data_reg[2:0];
    end
    if (write_go && (aw_word_reg == WORD_ERROR) && w_strb_reg[0]) begin
      error_next = error_next & ~w_data_reg[1:0];
    end

    // Set events after clears, so an event is never lost
    if (submit_write && submit_reject) begin
      error_next[ERROR_SUBMIT_FULL] = 1'b1;
    end
    if (pop_empty) begin
      error_next[ERROR_POP_EMPTY] = 1'b1;
    end
    if (result_push) begin
      irq_status_next[IRQ_DONE] = 1'b1;
    end
    if ((result_push && (result_code != RESULT_OK)) || (submit_write && submit_reject) ||
        pop_empty) begin
      irq_status_next[IRQ_ERROR] = 1'b1;
    end
    if ((count_reg == QUEUE_FULL_COUNT) && (count_next != QUEUE_FULL_COUNT)) begin
      irq_status_next[IRQ_QUEUE_SPACE] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      stop_reg       <= 1'b0;
      irq_enable_reg <= 3'd0;
      irq_status_reg <= 3'd0;
      error_reg      <= 2'd0;
      irq_reg        <= 1'b0;
    end else begin
      if (write_go && (aw_word_reg == WORD_CONTROL) && w_strb_reg[0]) begin
        stop_reg <= w_data_reg[CONTROL_STOP];
      end
      irq_enable_reg <= irq_enable_next;
      irq_status_reg <= irq_status_next;
      error_reg      <= error_next;
      irq_reg        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = irq_reg;

  // Read one register at a time, two cycles after the address for the activity counters
  assign count_sel = read_word_reg[4:0];

  always @(*) begin
    read_value = 32'd0;
    case (read_word_reg)
      WORD_ID: read_value = REG_ID_VALUE;
      WORD_STATUS: begin
        read_value[STATUS_IDLE] = !active_reg && (start_state_reg == START_IDLE);
        read_value[STATUS_BUSY] = active_reg || (start_state_reg == START_PROXY_LOAD);
        read_value[STATUS_QUEUE_FULL] = (count_reg == QUEUE_FULL_COUNT);
        read_value[STATUS_RESULT_VALID] = result_valid;
        read_value[STATUS_QUEUE_LSB+:4] = count_reg;
        read_value[STATUS_RESULTS_LSB+:4] = result_level;
      end
      WORD_CONTROL: read_value[CONTROL_STOP] = stop_reg;
      WORD_IRQ_STATUS: read_value[2:0] = irq_status_reg;
      WORD_IRQ_ENABLE: read_value[2:0] = irq_enable_reg;
      WORD_ERROR: read_value[1:0] = error_reg;
      WORD_RESULT: read_value = result_valid ? result_head[31:0] : 32'd0;
      WORD_RESULT_BYTES: read_value = result_valid ? result_head[63:32] : 32'd0;
      WORD_RESULT_PROXY_BYTES: read_value = result_valid ? result_head[95:64] : 32'd0;
      WORD_Y_ADDR_LO: read_value = stage_y_addr_reg[31:0];
      WORD_Y_ADDR_HI: read_value[7:0] = stage_y_addr_reg[39:32];
      WORD_CB_ADDR_LO: read_value = stage_cb_addr_reg[31:0];
      WORD_CB_ADDR_HI: read_value[7:0] = stage_cb_addr_reg[39:32];
      WORD_CR_ADDR_LO: read_value = stage_cr_addr_reg[31:0];
      WORD_CR_ADDR_HI: read_value[7:0] = stage_cr_addr_reg[39:32];
      WORD_Y_STRIDE: read_value[23:0] = stage_y_stride_reg;
      WORD_C_STRIDE: read_value[23:0] = stage_c_stride_reg;
      WORD_OUT_ADDR_LO: read_value = stage_out_addr_reg[31:0];
      WORD_OUT_ADDR_HI: read_value[7:0] = stage_out_addr_reg[39:32];
      WORD_OUT_SIZE: read_value = stage_out_size_reg;
      WORD_INDEX_ADDR_LO: read_value = stage_index_addr_reg[31:0];
      WORD_INDEX_ADDR_HI: read_value[7:0] = stage_index_addr_reg[39:32];
      WORD_SIZE: read_value = {stage_height_reg, stage_width_reg};
      WORD_FORMAT: begin
        read_value[FORMAT_CHROMA_LSB+:FORMAT_CHROMA_W] = stage_chroma_reg;
        read_value[FORMAT_DEPTH_LSB+:FORMAT_DEPTH_W] = stage_depth_reg;
        read_value[FORMAT_SLICE_MBS_LSB+:FORMAT_SLICE_MBS_W] = stage_slice_mbs_reg;
        read_value[FORMAT_ALPHA] = stage_alpha_reg;
        read_value[FORMAT_INTERLACED] = stage_interlaced_reg;
        read_value[FORMAT_BOTTOM_FIRST] = stage_bottom_first_reg;
        read_value[FORMAT_PROXY] = stage_proxy_reg;
      end
      WORD_TARGET: read_value = stage_target_reg;
      WORD_TAG: read_value[15:0] = stage_tag_reg;
      WORD_ALPHA_ADDR_LO: read_value = stage_alpha_addr_reg[31:0];
      WORD_ALPHA_ADDR_HI: read_value[7:0] = stage_alpha_addr_reg[39:32];
      WORD_ALPHA_STRIDE: read_value[23:0] = stage_alpha_stride_reg;
      default: begin
        if (proxy_read_hit) begin
          read_value = proxy_read_value;
        end else if (read_word_reg[9:4] == PAGE_MATRIX_Y) begin
          read_value = stage_matrix_y_reg[read_word_reg[3:0]*32+:32];
        end else if (read_word_reg[9:4] == PAGE_MATRIX_C) begin
          read_value = stage_matrix_c_reg[read_word_reg[3:0]*32+:32];
        end else if (read_word_reg[9:5] == PAGE_ACTIVITY) begin
          read_value = count_value;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      read_busy_reg <= 1'b0;
      read_word_reg <= 10'd0;
      read_step_reg <= 2'd0;
      r_valid_reg   <= 1'b0;
      r_data_reg    <= 32'd0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        read_busy_reg <= 1'b1;
        read_word_reg <= s_axil_araddr[11:2];
        read_step_reg <= 2'd0;
      end else if (read_busy_reg && !r_valid_reg) begin
        read_step_reg <= read_step_reg + 2'd1;
        if (read_step_reg == 2'd1) begin
          r_valid_reg <= 1'b1;
          r_data_reg  <= read_value;
        end
      end else if (r_valid_reg && s_axil_rready) begin
        r_valid_reg   <= 1'b0;
        read_busy_reg <= 1'b0;
      end
    end
  end

endmodule
