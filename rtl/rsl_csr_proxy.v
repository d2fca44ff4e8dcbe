// Proxy descriptor fields

module rsl_csr_proxy (
    input wire clk,
    input wire rst,

    // Register access
    input  wire        write_go,
    input  wire [ 9:0] write_word,
    input  wire [31:0] write_data,
    input  wire [ 3:0] write_strb,
    input  wire [ 9:0] read_word,
    output wire        read_hit,
    output reg  [31:0] read_value,

    // Queue words 6 and 7
    input  wire [  2:0] copy_word,
    output reg  [255:0] copy_data,
    input  wire         capture_valid,
    input  wire [  2:0] capture_word,
    input  wire [247:0] capture_data,

    // Source size and the proxy size derived from it
    input  wire [15:0] width,
    input  wire [15:0] height,
    input  wire        interlaced,
    output wire [15:0] proxy_width,
    output wire [15:0] proxy_height,
    output wire        size_ok,

    // Shadowed proxy fields
    output wire [39:0] y_addr,
    output wire [39:0] cb_addr,
    output wire [39:0] cr_addr,
    output wire [39:0] alpha_addr,
    output wire [23:0] y_stride,
    output wire [23:0] c_stride,
    output wire [39:0] out_addr,
    output wire [31:0] out_size,
    output wire [39:0] index_addr,
    output wire [31:0] target
);

  `include "rsl_defs.vh"

  localparam [2:0] QUEUE_WORD_LOW = 3'd6;
  localparam [2:0] QUEUE_WORD_HIGH = 3'd7;
  localparam [15:0] SOURCE_MIN = PROXY_MIN_SIZE;

  // Register word addresses
  localparam [9:0] WORD_Y_ADDR_LO = REG_PROXY_Y_ADDR_LO[11:2];
  localparam [9:0] WORD_Y_ADDR_HI = REG_PROXY_Y_ADDR_HI[11:2];
  localparam [9:0] WORD_CB_ADDR_LO = REG_PROXY_CB_ADDR_LO[11:2];
  localparam [9:0] WORD_CB_ADDR_HI = REG_PROXY_CB_ADDR_HI[11:2];
  localparam [9:0] WORD_CR_ADDR_LO = REG_PROXY_CR_ADDR_LO[11:2];
  localparam [9:0] WORD_CR_ADDR_HI = REG_PROXY_CR_ADDR_HI[11:2];
  localparam [9:0] WORD_ALPHA_ADDR_LO = REG_PROXY_ALPHA_ADDR_LO[11:2];
  localparam [9:0] WORD_ALPHA_ADDR_HI = REG_PROXY_ALPHA_ADDR_HI[11:2];
  localparam [9:0] WORD_Y_STRIDE = REG_PROXY_Y_STRIDE[11:2];
  localparam [9:0] WORD_C_STRIDE = REG_PROXY_C_STRIDE[11:2];
  localparam [9:0] WORD_OUT_ADDR_LO = REG_PROXY_OUT_ADDR_LO[11:2];
  localparam [9:0] WORD_OUT_ADDR_HI = REG_PROXY_OUT_ADDR_HI[11:2];
  localparam [9:0] WORD_OUT_SIZE = REG_PROXY_OUT_SIZE[11:2];
  localparam [9:0] WORD_INDEX_ADDR_LO = REG_PROXY_INDEX_ADDR_LO[11:2];
  localparam [9:0] WORD_INDEX_ADDR_HI = REG_PROXY_INDEX_ADDR_HI[11:2];
  localparam [9:0] WORD_TARGET = REG_PROXY_TARGET[11:2];
  localparam [9:0] WORD_FIRST = REG_PROXY_Y_ADDR_LO[11:2];
  localparam [9:0] WORD_LAST = REG_PROXY_TARGET[11:2];

  wire [31:0] byte_mask;
  wire [31:0] keep_mask;
  wire [31:0] write_bits;

  // Staging registers
  reg  [39:0] stage_y_addr_reg;
  reg  [39:0] stage_cb_addr_reg;
  reg  [39:0] stage_cr_addr_reg;
  reg  [39:0] stage_alpha_addr_reg;
  reg  [23:0] stage_y_stride_reg;
  reg  [23:0] stage_c_stride_reg;
  reg  [39:0] stage_out_addr_reg;
  reg  [31:0] stage_out_size_reg;
  reg  [39:0] stage_index_addr_reg;
  reg  [31:0] stage_target_reg;

  // Shadow registers
  reg  [39:0] shadow_y_addr_reg;
  reg  [39:0] shadow_cb_addr_reg;
  reg  [39:0] shadow_cr_addr_reg;
  reg  [39:0] shadow_alpha_addr_reg;
  reg  [23:0] shadow_y_stride_reg;
  reg  [23:0] shadow_c_stride_reg;
  reg  [39:0] shadow_out_addr_reg;
  reg  [31:0] shadow_out_size_reg;
  reg  [39:0] shadow_index_addr_reg;
  reg  [31:0] shadow_target_reg;

  // Proxy size
  reg  [15:0] proxy_width_reg;
  reg  [15:0] proxy_height_reg;
  reg         size_ok_reg;

  assign byte_mask = {
    {8{write_strb[3]}}, {8{write_strb[2]}}, {8{write_strb[1]}}, {8{write_strb[0]}}
  };
  assign keep_mask = ~byte_mask;
  assign write_bits = write_data & byte_mask;

  // Write staging registers by byte lane
  always @(posedge clk) begin
    if (rst) begin
      stage_y_addr_reg     <= 40'd0;
      stage_cb_addr_reg    <= 40'd0;
      stage_cr_addr_reg    <= 40'd0;
      stage_alpha_addr_reg <= 40'd0;
      stage_y_stride_reg   <= 24'd0;
      stage_c_stride_reg   <= 24'd0;
      stage_out_addr_reg   <= 40'd0;
      stage_out_size_reg   <= 32'd0;
      stage_index_addr_reg <= 40'd0;
      stage_target_reg     <= 32'd0;
    end else if (write_go) begin
      case (write_word)
        WORD_Y_ADDR_LO: stage_y_addr_reg[31:0] <= (stage_y_addr_reg[31:0] & keep_mask) | write_bits;
        WORD_Y_ADDR_HI: if (write_strb[0]) stage_y_addr_reg[39:32] <= write_data[7:0];
        WORD_CB_ADDR_LO:
        stage_cb_addr_reg[31:0] <= (stage_cb_addr_reg[31:0] & keep_mask) | write_bits;
        WORD_CB_ADDR_HI: if (write_strb[0]) stage_cb_addr_reg[39:32] <= write_data[7:0];
        WORD_CR_ADDR_LO:
        stage_cr_addr_reg[31:0] <= (stage_cr_addr_reg[31:0] & keep_mask) | write_bits;
        WORD_CR_ADDR_HI: if (write_strb[0]) stage_cr_addr_reg[39:32] <= write_data[7:0];
        WORD_ALPHA_ADDR_LO:
        stage_alpha_addr_reg[31:0] <= (stage_alpha_addr_reg[31:0] & keep_mask) | write_bits;
        WORD_ALPHA_ADDR_HI: if (write_strb[0]) stage_alpha_addr_reg[39:32] <= write_data[7:0];
        WORD_Y_STRIDE:
        stage_y_stride_reg <= (stage_y_stride_reg & keep_mask[23:0]) | write_bits[23:0];
        WORD_C_STRIDE:
        stage_c_stride_reg <= (stage_c_stride_reg & keep_mask[23:0]) | write_bits[23:0];
        WORD_OUT_ADDR_LO:
        stage_out_addr_reg[31:0] <= (stage_out_addr_reg[31:0] & keep_mask) | write_bits;
        WORD_OUT_ADDR_HI: if (write_strb[0]) stage_out_addr_reg[39:32] <= write_data[7:0];
        WORD_OUT_SIZE: stage_out_size_reg <= (stage_out_size_reg & keep_mask) | write_bits;
        WORD_INDEX_ADDR_LO:
        stage_index_addr_reg[31:0] <= (stage_index_addr_reg[31:0] & keep_mask) | write_bits;
        WORD_INDEX_ADDR_HI: if (write_strb[0]) stage_index_addr_reg[39:32] <= write_data[7:0];
        WORD_TARGET: stage_target_reg <= (stage_target_reg & keep_mask) | write_bits;
        default: begin
        end
      endcase
    end
  end

  // Read staging registers
  assign read_hit = (read_word >= WORD_FIRST) && (read_word <= WORD_LAST);

  always @(*) begin
    read_value = 32'd0;
    case (read_word)
      WORD_Y_ADDR_LO: read_value = stage_y_addr_reg[31:0];
      WORD_Y_ADDR_HI: read_value[7:0] = stage_y_addr_reg[39:32];
      WORD_CB_ADDR_LO: read_value = stage_cb_addr_reg[31:0];
      WORD_CB_ADDR_HI: read_value[7:0] = stage_cb_addr_reg[39:32];
      WORD_CR_ADDR_LO: read_value = stage_cr_addr_reg[31:0];
      WORD_CR_ADDR_HI: read_value[7:0] = stage_cr_addr_reg[39:32];
      WORD_ALPHA_ADDR_LO: read_value = stage_alpha_addr_reg[31:0];
      WORD_ALPHA_ADDR_HI: read_value[7:0] = stage_alpha_addr_reg[39:32];
      WORD_Y_STRIDE: read_value[23:0] = stage_y_stride_reg;
      WORD_C_STRIDE: read_value[23:0] = stage_c_stride_reg;
      WORD_OUT_ADDR_LO: read_value = stage_out_addr_reg[31:0];
      WORD_OUT_ADDR_HI: read_value[7:0] = stage_out_addr_reg[39:32];
      WORD_OUT_SIZE: read_value = stage_out_size_reg;
      WORD_INDEX_ADDR_LO: read_value = stage_index_addr_reg[31:0];
      WORD_INDEX_ADDR_HI: read_value[7:0] = stage_index_addr_reg[39:32];
      WORD_TARGET: read_value = stage_target_reg;
      default: read_value = 32'd0;
    endcase
  end

  // Select the staged word being copied
  always @(*) begin
    if (copy_word == QUEUE_WORD_LOW) begin
      copy_data = {
        8'd0,
        stage_out_addr_reg,
        stage_c_stride_reg,
        stage_y_stride_reg,
        stage_alpha_addr_reg,
        stage_cr_addr_reg,
        stage_cb_addr_reg,
        stage_y_addr_reg
      };
    end else begin
      copy_data = {152'd0, stage_target_reg, stage_index_addr_reg, stage_out_size_reg};
    end
  end

  // Capture words 6 and 7 of the head entry
  always @(posedge clk) begin
    if (rst) begin
      shadow_y_addr_reg     <= 40'd0;
      shadow_cb_addr_reg    <= 40'd0;
      shadow_cr_addr_reg    <= 40'd0;
      shadow_alpha_addr_reg <= 40'd0;
      shadow_y_stride_reg   <= 24'd0;
      shadow_c_stride_reg   <= 24'd0;
      shadow_out_addr_reg   <= 40'd0;
      shadow_out_size_reg   <= 32'd0;
      shadow_index_addr_reg <= 40'd0;
      shadow_target_reg     <= 32'd0;
    end else if (capture_valid && (capture_word == QUEUE_WORD_LOW)) begin
      shadow_y_addr_reg     <= capture_data[39:0];
      shadow_cb_addr_reg    <= capture_data[79:40];
      shadow_cr_addr_reg    <= capture_data[119:80];
      shadow_alpha_addr_reg <= capture_data[159:120];
      shadow_y_stride_reg   <= capture_data[183:160];
      shadow_c_stride_reg   <= capture_data[207:184];
      shadow_out_addr_reg   <= capture_data[247:208];
    end else if (capture_valid && (capture_word == QUEUE_WORD_HIGH)) begin
      shadow_out_size_reg   <= capture_data[31:0];
      shadow_index_addr_reg <= capture_data[71:32];
      shadow_target_reg     <= capture_data[103:72];
    end
  end

  // Halve the source size. An interlaced source is halved field by field, which adds a
  // line only when H mod 4 is 2: both fields then have an odd line count.
  always @(posedge clk) begin
    if (rst) begin
      proxy_width_reg  <= 16'd0;
      proxy_height_reg <= 16'd0;
      size_ok_reg      <= 1'b0;
    end else begin
      proxy_width_reg  <= {1'b0, width[15:1]} + {15'd0, width[0]};
      proxy_height_reg <= {1'b0, height[15:1]} + {15'd0, height[0] | (interlaced & height[1])};
      size_ok_reg      <= (width >= SOURCE_MIN) && (height >= SOURCE_MIN);
    end
  end

  assign proxy_width = proxy_width_reg;
  assign proxy_height = proxy_height_reg;
  assign size_ok = size_ok_reg;
  assign y_addr = shadow_y_addr_reg;
  assign cb_addr = shadow_cb_addr_reg;
  assign cr_addr = shadow_cr_addr_reg;
  assign alpha_addr = shadow_alpha_addr_reg;
  assign y_stride = shadow_y_stride_reg;
  assign c_stride = shadow_c_stride_reg;
  assign out_addr = shadow_out_addr_reg;
  assign out_size = shadow_out_size_reg;
  assign index_addr = shadow_index_addr_reg;
  assign target = shadow_target_reg;

endmodule
