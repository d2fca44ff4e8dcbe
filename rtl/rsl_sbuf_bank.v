// One slice group buffer

module rsl_sbuf_bank #(
    parameter MAX_SLICE_MB = 8
) (
    input wire       clk,
    input wire       gclk,
    input wire       rst,
    input wire [1:0] owner,

    // Fill writes
    input wire [                          11:0] wr_ce,
    input wire [12*$clog2(32*MAX_SLICE_MB)-1:0] wr_addr,
    input wire [                     12*32-1:0] wr_data,

    // Reads of the coarse, fine and coding stages
    input  wire [                     3*12-1:0] rd_ce,
    input  wire [3*$clog2(32*MAX_SLICE_MB)-1:0] rd_addr_low,
    input  wire [3*$clog2(32*MAX_SLICE_MB)-1:0] rd_addr_high,
    output wire [                    12*32-1:0] rdata
);

  localparam RAM_ADDR_W = $clog2(32 * MAX_SLICE_MB);
  localparam DEPTH = 32 * MAX_SLICE_MB;
  localparam MACROS = 12;
  localparam LOW_MACROS = 8;
  localparam [1:0] OWNER_FILL = 2'd0;

  integer                         macro;

  reg     [           MACROS-1:0] ce;
  reg                             we;
  reg     [MACROS*RAM_ADDR_W-1:0] addr;
  wire    [        MACROS*32-1:0] macro_rdata;
  reg                             read_reg;
  reg     [        MACROS*32-1:0] rdata_reg;
  reg     [                  1:0] reader;

  // Pass the owner's requests to the macros
  always @(*) begin
    reader = owner - 2'd1;
    we = (owner == OWNER_FILL);
    for (macro = 0; macro < MACROS; macro = macro + 1) begin
      if (we) begin
        addr[macro*RAM_ADDR_W+:RAM_ADDR_W] = wr_addr[macro*RAM_ADDR_W+:RAM_ADDR_W];
      end else if (macro < LOW_MACROS) begin
        addr[macro*RAM_ADDR_W+:RAM_ADDR_W] = rd_addr_low[reader*RAM_ADDR_W+:RAM_ADDR_W];
      end else begin
        addr[macro*RAM_ADDR_W+:RAM_ADDR_W] = rd_addr_high[reader*RAM_ADDR_W+:RAM_ADDR_W];
      end
    end
    ce = we ? wr_ce : rd_ce[reader*MACROS+:MACROS];
  end

  genvar ram;
  generate
    for (ram = 0; ram < MACROS; ram = ram + 1) begin : g_macro
      rsl_spram #(
          .WIDTH(32),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (gclk),
          .ce   (ce[ram]),
          .we   (we),
          .addr (addr[ram*RAM_ADDR_W+:RAM_ADDR_W]),
          .wdata(wr_data[ram*32+:32]),
          .rdata(macro_rdata[ram*32+:32])
      );
    end
  endgenerate

  // Register the macro outputs after every read
  always @(posedge clk) begin
    if (rst) begin
      read_reg <= 1'b0;
    end else begin
      read_reg <= !we && |ce;
    end
  end

  always @(posedge gclk) begin
    if (read_reg) begin
      rdata_reg <= macro_rdata;
    end
  end

  assign rdata = rdata_reg;

endmodule
