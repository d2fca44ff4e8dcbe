// Synchronous flop FIFO

module rsl_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] level
);

  localparam PTR_W = $clog2(DEPTH);
  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST_INDEX[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ZERO = 0;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [LEVEL_W-1:0] LEVEL_ZERO = 0;
  localparam [LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam [LEVEL_W-1:0] LEVEL_NEARLY_FULL = LAST_INDEX[LEVEL_W-1:0];

  reg  [  WIDTH-1:0] mem         [0:DEPTH-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] wr_ptr_next;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_next;
  reg  [LEVEL_W-1:0] level_reg;
  reg  [LEVEL_W-1:0] level_next;
  reg                full_reg;
  reg                full_next;
  reg                empty_reg;
  reg                empty_next;

  wire               push;
  wire               pop;

  assign push    = s_valid && !full_reg;
  assign pop     = m_ready && !empty_reg;

  assign s_ready = !full_reg;
  assign m_valid = !empty_reg;
  assign m_data  = mem[rd_ptr_reg];
  assign level   = level_reg;

  // Advance pointers and flags
  always @(*) begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    level_next  = level_reg;
    full_next   = full_reg;
    empty_next  = empty_reg;

    if (push) begin
      wr_ptr_next = (wr_ptr_reg == PTR_LAST) ? PTR_ZERO : wr_ptr_reg + PTR_ONE;
    end
    if (pop) begin
      rd_ptr_next = (rd_ptr_reg == PTR_LAST) ? PTR_ZERO : rd_ptr_reg + PTR_ONE;
    end

    if (push && !pop) begin
      level_next = level_reg + LEVEL_ONE;
      full_next  = (level_reg == LEVEL_NEARLY_FULL);
      empty_next = 1'b0;
    end else if (pop && !push) begin
      level_next = level_reg - LEVEL_ONE;
      full_next  = 1'b0;
      empty_next = (level_reg == LEVEL_ONE);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= PTR_ZERO;
      rd_ptr_reg <= PTR_ZERO;
      level_reg  <= LEVEL_ZERO;
      full_reg   <= 1'b0;
      empty_reg  <= 1'b1;
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      level_reg  <= level_next;
      full_reg   <= full_next;
      empty_reg  <= empty_next;
    end
  end

  // Store entry
  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_reg] <= s_data;
    end
  end

endmodule
