// Register file and AXI4-Lite slave

module rsl_csr_regs #(
    parameter NUM_LANES   = 2,
    parameter RD_DATA_W   = 256,
    parameter PLANE_ALIGN = 32
) (
    input wire clk,
    input wire rst,

    // AXI4-Lite slave
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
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
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // Register writes
    input  wire        copy_active,
    input  wire        loading,
    output wire        write_go,
    output wire [ 9:0] write_word,
    output wire [31:0] write_data,
    output wire [ 3:0] write_strb,
    output wire        submit_write,
    output wire        abort_write,
    output wire        stop_write,
    output wire        stop,
    output wire        abort_aligned,
    output wire        stop_aligned,

    // Staged descriptor words for the queue
    input  wire [  2:0] copy_word,
    input  wire [255:0] proxy_copy_data,
    output reg  [255:0] copy_data,
    output wire         stage_proxy,

    // Register reads
    output wire [ 9:0] read_word,
    input  wire        proxy_read_hit,
    input  wire [31:0] proxy_read_value,
    input  wire        active,
    input  wire        start_idle,
    input  wire        proxy_loading,
    input  wire [ 3:0] queue_count,
    input  wire        result_valid,
    input  wire [95:0] result_head,
    input  wire [ 3:0] result_level,
    input  wire [ 2:0] irq_status,
    input  wire [ 2:0] irq_enable,
    input  wire [ 1:0] error,
    output wire [ 4:0] count_sel,
    input  wire [31:0] count_value
);

  `include "rsl_defs.vh"

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [3:0] QUEUE_FULL_COUNT = QUEUE_DEPTH;

  // Build configuration
  localparam integer LANES_VALUE = NUM_LANES;
  localparam integer READ_BEAT_VALUE = RD_DATA_W / 8;
  localparam integer PLANE_ALIGN_VALUE = PLANE_ALIGN;
  localparam [31:0] CONFIG_VALUE =
      (LANES_VALUE << CONFIG_LANES_LSB) | (READ_BEAT_VALUE << CONFIG_READ_BEAT_LSB) |
      (PLANE_ALIGN_VALUE << CONFIG_PLANE_ALIGN_LSB);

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
  localparam [9:0] WORD_RESULT_PROXY_BYTES = REG_RESULT_PROXY_BYTES[11:2];
  localparam [9:0] WORD_CONFIG = REG_CONFIG[11:2];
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

  // Write path
  reg                 aw_held_reg;
  reg  [         9:0] aw_word_reg;
  reg                 w_held_reg;
  reg  [        31:0] w_data_reg;
  reg  [         3:0] w_strb_reg;
  reg                 b_valid_reg;
  wire                write_submit;
  wire                write_ready;
  wire                submit_blocked;
  wire [        31:0] byte_mask;
  wire [        31:0] keep_mask;
  wire [        31:0] write_bits;
  wire                write_any;

  // Read path
  reg                 read_busy_reg;
  reg  [         9:0] read_word_reg;
  reg  [         1:0] read_step_reg;
  reg                 r_valid_reg;
  reg  [        31:0] r_data_reg;
  reg  [        31:0] read_value;

  // Staging registers
  reg  [        39:0] stage_y_addr_reg;
  reg  [        39:0] stage_cb_addr_reg;
  reg  [        39:0] stage_cr_addr_reg;
  reg  [        23:0] stage_y_stride_reg;
  reg  [        23:0] stage_c_stride_reg;
  reg  [        39:0] stage_out_addr_reg;
  reg  [        31:0] stage_out_size_reg;
  reg  [        39:0] stage_index_addr_reg;
  reg  [        15:0] stage_width_reg;
  reg  [        15:0] stage_height_reg;
  reg  [         1:0] stage_chroma_reg;
  reg  [         3:0] stage_depth_reg;
  reg  [         3:0] stage_slice_mbs_reg;
  reg  [        31:0] stage_target_reg;
  reg  [        15:0] stage_tag_reg;
  reg                 stage_alpha_reg;
  reg  [        39:0] stage_alpha_addr_reg;
  reg  [        23:0] stage_alpha_stride_reg;
  reg                 stage_interlaced_reg;
  reg                 stage_bottom_first_reg;
  reg                 stage_proxy_reg;
  reg  [MATRIX_W-1:0] stage_matrix_y_reg;
  reg  [MATRIX_W-1:0] stage_matrix_c_reg;


  // Control
  wire                control_write;
  reg                 stop_reg;
  reg  [         1:0] abort_delay_reg;
  reg                 stop_delay_reg;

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

  // Take effect once address and data are held, the last response has gone and no copy runs.
  // A submit also waits while the head is loaded and checked, until the cycle it leaves the
  // queue, so that it meets the count that the head leaves behind.
  assign write_submit = (aw_word_reg == WORD_SUBMIT) && write_any;
  assign write_ready = aw_held_reg && w_held_reg && !b_valid_reg && !copy_active;
  assign submit_blocked = write_submit && loading;
  assign write_go = write_ready && !submit_blocked;
  assign submit_write = write_go && write_submit;

  assign write_word = aw_word_reg;
  assign write_data = w_data_reg;
  assign write_strb = w_strb_reg;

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

  assign stage_proxy = stage_proxy_reg;

  // Select the staged word being copied
  always @(*) begin
    case (copy_word)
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

  // Take abort and stop from the control register, in the cycle the write takes effect
  assign control_write = write_go && (aw_word_reg == WORD_CONTROL) && w_strb_reg[0];
  assign abort_write = control_write && w_data_reg[CONTROL_ABORT];
  assign stop_write = control_write && w_data_reg[CONTROL_STOP];

  always @(posedge clk) begin
    if (rst) begin
      stop_reg <= 1'b0;
    end else if (control_write) begin
      stop_reg <= w_data_reg[CONTROL_STOP];
    end
  end

  assign stop = stop_reg;

  // Delay abort and stop to two cycles after the cycle of their write, the delay with which
  // a read error and the completion of a frame reach the choice of the flush cause. An abort
  // counts only while a descriptor is busy in the cycle of its write.
  always @(posedge clk) begin
    if (rst) begin
      abort_delay_reg <= 2'b00;
      stop_delay_reg  <= 1'b0;
    end else begin
      abort_delay_reg <= {abort_delay_reg[0], abort_write && (active || proxy_loading)};
      stop_delay_reg  <= stop_reg;
    end
  end

  assign abort_aligned = abort_delay_reg[1];
  assign stop_aligned = stop_delay_reg;

  // Read one register at a time, two cycles after the address for the activity counters
  assign count_sel = read_word_reg[4:0];

  always @(*) begin
    read_value = 32'd0;
    case (read_word_reg)
      WORD_ID: read_value = REG_ID_VALUE;
      WORD_STATUS: begin
        read_value[STATUS_IDLE] = !active && start_idle;
        read_value[STATUS_BUSY] = active || proxy_loading;
        read_value[STATUS_QUEUE_FULL] = (queue_count == QUEUE_FULL_COUNT);
        read_value[STATUS_RESULT_VALID] = result_valid;
        read_value[STATUS_QUEUE_LSB+:4] = queue_count;
        read_value[STATUS_RESULTS_LSB+:4] = result_level;
      end
      WORD_CONTROL: read_value[CONTROL_STOP] = stop_reg;
      WORD_IRQ_STATUS: read_value[2:0] = irq_status;
      WORD_IRQ_ENABLE: read_value[2:0] = irq_enable;
      WORD_ERROR: read_value[1:0] = error;
      WORD_RESULT: read_value = result_valid ? result_head[31:0] : 32'd0;
      WORD_RESULT_BYTES: read_value = result_valid ? result_head[63:32] : 32'd0;
      WORD_RESULT_PROXY_BYTES: read_value = result_valid ? result_head[95:64] : 32'd0;
      WORD_CONFIG: read_value = CONFIG_VALUE;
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

  assign read_word = read_word_reg;

endmodule
