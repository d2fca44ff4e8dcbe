// Read-ahead FIFO in two single-port RAMs

module rsl_sbuf_ahead #(
    parameter WIDTH = 256,
    parameter ROWS  = 64,
    parameter QUEUE = 4
) (
    input  wire                              clk,
    input  wire                              gclk,
    input  wire                              rst,
    input  wire                              s_valid,
    input  wire [                 WIDTH-1:0] s_data,
    output wire                              m_valid,
    input  wire                              m_ready,
    output wire [                 WIDTH-1:0] m_data,
    output wire [$clog2(2*ROWS+QUEUE+1)-1:0] level
);

  localparam ROW_W = $clog2(ROWS);
  localparam ENTRY_W = ROW_W + 1;
  localparam COUNT_W = ENTRY_W + 1;
  localparam QUEUE_W = $clog2(QUEUE);
  localparam QUEUE_COUNT_W = $clog2(QUEUE + 1);
  localparam LEVEL_W = $clog2(2 * ROWS + QUEUE + 1);
  localparam [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE;
  localparam integer QUEUE_LAST_INDEX = QUEUE - 1;
  localparam [QUEUE_W-1:0] QUEUE_LAST = QUEUE_LAST_INDEX[QUEUE_W-1:0];

  // RAM ring
  reg  [      ENTRY_W-1:0] write_ptr_reg;
  reg  [      ENTRY_W-1:0] read_ptr_reg;
  reg  [      COUNT_W-1:0] stored_reg;
  reg                      pending_reg;
  reg                      pending_bank_reg;

  // Output queue
  reg  [        WIDTH-1:0] queue_mem        [0:QUEUE-1];
  reg  [      QUEUE_W-1:0] head_reg;
  reg  [      QUEUE_W-1:0] tail_reg;
  reg  [QUEUE_COUNT_W-1:0] count_reg;
  reg  [      LEVEL_W-1:0] level_reg;

  wire                     bypass;
  wire                     ram_push;
  wire                     read_issue;
  wire                     arrive;
  wire                     enqueue;
  wire                     pop;
  wire [        WIDTH-1:0] enqueue_data;
  wire [              1:0] bank_ce;
  wire [              1:0] bank_we;
  wire [        ROW_W-1:0] bank_addr        [      0:1];
  wire [        WIDTH-1:0] bank_rdata       [      0:1];

  // Pass a push straight to the queue while nothing older sits in the RAMs
  assign bypass = s_valid && (stored_reg == {COUNT_W{1'b0}}) && !pending_reg &&
      (count_reg != QUEUE_FULL);
  assign ram_push = s_valid && !bypass;

  // Read the oldest entry unless its RAM is being written
  assign read_issue = (stored_reg != {COUNT_W{1'b0}}) &&
      ({1'b0, count_reg} + {{QUEUE_COUNT_W{1'b0}}, pending_reg} < {1'b0, QUEUE_FULL}) &&
      !(ram_push && (write_ptr_reg[0] == read_ptr_reg[0]));

  assign arrive = pending_reg;
  assign enqueue = arrive || bypass;
  assign enqueue_data = arrive ? bank_rdata[pending_bank_reg] : s_data;
  assign pop = m_ready && (count_reg != {QUEUE_COUNT_W{1'b0}});

  // Even entries in RAM 0, odd entries in RAM 1
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      assign bank_we[bank] = ram_push && (write_ptr_reg[0] == bank[0]);
      assign bank_ce[bank] = bank_we[bank] || (read_issue && (read_ptr_reg[0] == bank[0]));
      assign bank_addr[bank] = bank_we[bank] ? write_ptr_reg[ENTRY_W-1:1] :
          read_ptr_reg[ENTRY_W-1:1];

      rsl_spram #(
          .WIDTH(WIDTH),
          .DEPTH(ROWS)
      ) u_ram (
          .clk  (gclk),
          .ce   (bank_ce[bank]),
          .we   (bank_we[bank]),
          .addr (bank_addr[bank]),
          .wdata(s_data),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // Pointers and counts
  always @(posedge clk) begin
    if (rst) begin
      write_ptr_reg <= {ENTRY_W{1'b0}};
      read_ptr_reg <= {ENTRY_W{1'b0}};
      stored_reg <= {COUNT_W{1'b0}};
      pending_reg <= 1'b0;
      pending_bank_reg <= 1'b0;
      head_reg <= {QUEUE_W{1'b0}};
      tail_reg <= {QUEUE_W{1'b0}};
      count_reg <= {QUEUE_COUNT_W{1'b0}};
      level_reg <= {LEVEL_W{1'b0}};
    end else begin
      if (ram_push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (read_issue) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      stored_reg <= stored_reg + {{(COUNT_W - 1) {1'b0}}, ram_push} -
          {{(COUNT_W - 1) {1'b0}}, read_issue};
      pending_reg <= read_issue;
      pending_bank_reg <= read_ptr_reg[0];
      if (enqueue) begin
        tail_reg <= (tail_reg == QUEUE_LAST) ? {QUEUE_W{1'b0}} : tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= (head_reg == QUEUE_LAST) ? {QUEUE_W{1'b0}} : head_reg + 1'b1;
      end
      count_reg <= count_reg + {{(QUEUE_COUNT_W - 1) {1'b0}}, enqueue} -
          {{(QUEUE_COUNT_W - 1) {1'b0}}, pop};
      level_reg <= level_reg + {{(LEVEL_W - 1) {1'b0}}, s_valid} - {{(LEVEL_W - 1) {1'b0}}, pop};
    end
  end

  // Queue entries
  always @(posedge gclk) begin
    if (enqueue) begin
      queue_mem[tail_reg] <= enqueue_data;
    end
  end

  assign m_valid = (count_reg != {QUEUE_COUNT_W{1'b0}});
  assign m_data  = queue_mem[head_reg];
  assign level   = level_reg;

endmodule
