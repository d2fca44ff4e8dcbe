// Result FIFO and interrupt

module rsl_csr_result (
    input wire clk,
    input wire rst,

    // Register writes and queue events
    input wire       write_go,
    input wire [9:0] write_word,
    input wire [2:0] write_data,
    input wire [3:0] write_strb,
    input wire       submit_write,
    input wire       submit_reject,
    input wire       queue_freed,

    // Results
    input  wire        result_push,
    input  wire [ 3:0] result_code,
    input  wire [95:0] result_push_data,
    output wire        result_room,
    output wire        result_valid,
    output wire [95:0] result_head,
    output wire [ 3:0] result_level,

    // Interrupt and error registers
    output wire [2:0] irq_status,
    output wire [2:0] irq_enable,
    output wire [1:0] error,
    output wire       irq
);

  `include "rsl_defs.vh"

  localparam RESULT_W = 96;

  localparam [9:0] WORD_IRQ_STATUS = REG_IRQ_STATUS[11:2];
  localparam [9:0] WORD_IRQ_ENABLE = REG_IRQ_ENABLE[11:2];
  localparam [9:0] WORD_ERROR = REG_ERROR[11:2];
  localparam [9:0] WORD_RESULT_POP = REG_RESULT_POP[11:2];

  reg  [2:0] irq_status_reg;
  reg  [2:0] irq_status_next;
  reg  [2:0] irq_enable_reg;
  reg  [2:0] irq_enable_next;
  reg  [1:0] error_reg;
  reg  [1:0] error_next;
  reg        irq_reg;
  wire       result_push_ready;
  wire       result_pop;
  wire       pop_write;
  wire       pop_empty;

  // Pop the head result, or flag a pop of an empty FIFO
  assign pop_write   = write_go && (write_word == WORD_RESULT_POP) && |write_strb;
  assign result_pop  = pop_write && result_valid;
  assign pop_empty   = pop_write && !result_valid;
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

  // Update interrupt and error registers
  always @(*) begin
    irq_enable_next = irq_enable_reg;
    irq_status_next = irq_status_reg;
    error_next = error_reg;

    if (write_go && (write_word == WORD_IRQ_ENABLE) && write_strb[0]) begin
      irq_enable_next = write_data[2:0];
    end
    if (write_go && (write_word == WORD_IRQ_STATUS) && write_strb[0]) begin
      irq_status_next = irq_status_next & ~write_data[2:0];
    end
    if (write_go && (write_word == WORD_ERROR) && write_strb[0]) begin
      error_next = error_next & ~write_data[1:0];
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
    if (queue_freed) begin
      irq_status_next[IRQ_QUEUE_SPACE] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      irq_enable_reg <= 3'd0;
      irq_status_reg <= 3'd0;
      error_reg      <= 2'd0;
      irq_reg        <= 1'b0;
    end else begin
      irq_enable_reg <= irq_enable_next;
      irq_status_reg <= irq_status_next;
      error_reg      <= error_next;
      irq_reg        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = irq_reg;
  assign irq_status = irq_status_reg;
  assign irq_enable = irq_enable_reg;
  assign error = error_reg;

endmodule
