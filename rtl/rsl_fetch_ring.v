// Three-slot tile ring of one plane

module rsl_fetch_ring #(
    parameter RD_DATA_W = 256
) (
    input  wire clk,
    input  wire gclk,
    input  wire rst,
    input  wire start,
    input  wire tile_alloc,
    input  wire tile_filled,
    input  wire tile_done,
    output wire slot_free,
    output wire tile_ready,

    input wire                 wr_en,
    input wire [          1:0] wr_slot,
    input wire [          7:0] wr_addr,
    input wire [RD_DATA_W-1:0] wr_data,

    // A 512-bit slot word is read one half at a time, the half in the address LSB
    input  wire                                              rd_en,
    input  wire [          ((RD_DATA_W == 512) ? 9 : 8)-1:0] rd_addr,
    output wire [((RD_DATA_W == 512) ? 256 : RD_DATA_W)-1:0] rd_data
);

  localparam SLOTS = 3;
  localparam [1:0] SLOT_LAST = 2'd2;
  localparam [1:0] COUNT_ALL = 2'd3;
  localparam HALF_W = (RD_DATA_W == 512) ? 256 : RD_DATA_W;

  reg  [       1:0] free_count_reg;
  reg  [       1:0] free_count_next;
  reg  [       1:0] full_count_reg;
  reg  [       1:0] full_count_next;
  reg  [       1:0] rd_slot_reg;
  reg  [       1:0] rd_slot_next;
  reg  [       1:0] rd_slot_late_reg;
  reg               rd_late_reg;
  reg  [HALF_W-1:0] rd_data_reg;

  wire              rd_upper;
  wire [       7:0] rd_word;
  wire [HALF_W-1:0] read_word;
  wire [HALF_W-1:0] slot_rdata       [0:SLOTS-1];

  assign slot_free  = (free_count_reg != 2'd0);
  assign tile_ready = (full_count_reg != 2'd0);
  assign rd_data    = rd_data_reg;

  // Count free and filled slots
  always @(*) begin
    free_count_next = free_count_reg;
    full_count_next = full_count_reg;
    rd_slot_next    = rd_slot_reg;

    if (start) begin
      free_count_next = COUNT_ALL;
      full_count_next = 2'd0;
      rd_slot_next    = 2'd0;
    end else begin
      if (tile_alloc && !tile_done) begin
        free_count_next = free_count_reg - 2'd1;
      end else if (tile_done && !tile_alloc) begin
        free_count_next = free_count_reg + 2'd1;
      end
      if (tile_filled && !tile_done) begin
        full_count_next = full_count_reg + 2'd1;
      end else if (tile_done && !tile_filled) begin
        full_count_next = full_count_reg - 2'd1;
      end
      if (tile_done) begin
        rd_slot_next = (rd_slot_reg == SLOT_LAST) ? 2'd0 : rd_slot_reg + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      free_count_reg   <= COUNT_ALL;
      full_count_reg   <= 2'd0;
      rd_slot_reg      <= 2'd0;
      rd_slot_late_reg <= 2'd0;
      rd_late_reg      <= 1'b0;
    end else begin
      free_count_reg   <= free_count_next;
      full_count_reg   <= full_count_next;
      rd_slot_reg      <= rd_slot_next;
      rd_slot_late_reg <= rd_slot_reg;
      rd_late_reg      <= rd_en;
    end
  end

  // Write or read each slot macro, never both in one cycle. On the 512-bit bus the slot is
  // two macros side by side: a write fills both halves, a read enables only the half it needs.
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [1:0] SLOT_INDEX = slot;

      wire slot_we;
      wire slot_re;

      assign slot_we = wr_en && (wr_slot == SLOT_INDEX);
      assign slot_re = rd_en && (rd_slot_reg == SLOT_INDEX);

      rsl_spram #(
          .WIDTH(HALF_W),
          .DEPTH(256)
      ) u_slot (
          .clk  (gclk),
          .ce   (slot_we || (slot_re && !rd_upper)),
          .we   (slot_we),
          .addr (slot_we ? wr_addr : rd_word),
          .wdata(wr_data[0+:HALF_W]),
          .rdata(slot_rdata[slot])
      );
    end
  endgenerate

  // Pick the half and register the macro output
  generate
    if (RD_DATA_W == 512) begin : g_halves
      reg               rd_upper_late_reg;
      wire [HALF_W-1:0] upper_rdata       [0:SLOTS-1];

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_upper
        localparam [1:0] SLOT_INDEX = slot;

        wire slot_we;
        wire slot_re;

        assign slot_we = wr_en && (wr_slot == SLOT_INDEX);
        assign slot_re = rd_en && (rd_slot_reg == SLOT_INDEX);

        rsl_spram #(
            .WIDTH(HALF_W),
            .DEPTH(256)
        ) u_slot (
            .clk  (gclk),
            .ce   (slot_we || (slot_re && rd_upper)),
            .we   (slot_we),
            .addr (slot_we ? wr_addr : rd_word),
            .wdata(wr_data[HALF_W+:HALF_W]),
            .rdata(upper_rdata[slot])
        );
      end

      always @(posedge clk) begin
        if (rst) begin
          rd_upper_late_reg <= 1'b0;
        end else begin
          rd_upper_late_reg <= rd_upper;
        end
      end

      assign rd_upper = rd_addr[0];
      assign rd_word = rd_addr[8:1];
      assign read_word = rd_upper_late_reg ? upper_rdata[rd_slot_late_reg] :
          slot_rdata[rd_slot_late_reg];

    end else begin : g_whole
      assign rd_upper  = 1'b0;
      assign rd_word   = rd_addr;
      assign read_word = slot_rdata[rd_slot_late_reg];
    end
  endgenerate

  always @(posedge gclk) begin
    if (rd_late_reg) begin
      rd_data_reg <= read_word;
    end
  end

endmodule
