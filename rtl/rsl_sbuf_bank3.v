// One slice group buffer of the three-lane build

module rsl_sbuf_bank3 #(
    parameter MAX_SLICE_MB = 8
) (
    input wire       clk,
    input wire       gclk,
    input wire       rst,
    input wire [1:0] owner,

    // Half-buffer writes of the two fill streams
    input wire [                       2*16-1:0] wr_ce,
    input wire [2*8*$clog2(24*MAX_SLICE_MB)-1:0] wr_addr,
    input wire [                     2*8*32-1:0] wr_data,

    // Row reads of the coarse, fine and coding stages
    input  wire [                     3*16-1:0] rd_ce,
    input  wire [3*$clog2(24*MAX_SLICE_MB)-1:0] rd_addr,
    output wire [                    16*32-1:0] rdata
);

  localparam RAM_ADDR_W = $clog2(24 * MAX_SLICE_MB);
  localparam DEPTH = 24 * MAX_SLICE_MB;
  localparam MACROS = 16;
  localparam [1:0] OWNER_FILL = 2'd0;

  wire                  we;
  wire [ MACROS*32-1:0] macro_rdata;
  reg                   read_reg;
  reg  [ MACROS*32-1:0] rdata_reg;
  reg  [    MACROS-1:0] read_ce;
  reg  [RAM_ADDR_W-1:0] read_addr;

  assign we = (owner == OWNER_FILL);

  // Pick the request of the reader that owns the buffer
  always @(*) begin
    case (owner)
      2'd1: begin
        read_ce   = rd_ce[0+:MACROS];
        read_addr = rd_addr[0+:RAM_ADDR_W];
      end
      2'd2: begin
        read_ce   = rd_ce[MACROS+:MACROS];
        read_addr = rd_addr[RAM_ADDR_W+:RAM_ADDR_W];
      end
      2'd3: begin
        read_ce   = rd_ce[2*MACROS+:MACROS];
        read_addr = rd_addr[2*RAM_ADDR_W+:RAM_ADDR_W];
      end
      default: begin
        read_ce   = {MACROS{1'b0}};
        read_addr = {RAM_ADDR_W{1'b0}};
      end
    endcase
  end

  // Pass the owner's requests to the macros, each half from the stream that writes it
  genvar ram;
  generate
    for (ram = 0; ram < MACROS; ram = ram + 1) begin : g_macro
      localparam BANK = ram % 8;

      reg                  ram_ce;
      reg [RAM_ADDR_W-1:0] ram_addr;
      reg [          31:0] ram_wdata;

      always @(*) begin
        ram_ce = 1'b0;
        ram_addr = read_addr;
        ram_wdata = wr_data[BANK*32+:32];
        if (!we) begin
          ram_ce = read_ce[ram];
        end else if (wr_ce[ram]) begin
          ram_ce   = 1'b1;
          ram_addr = wr_addr[BANK*RAM_ADDR_W+:RAM_ADDR_W];
        end else if (wr_ce[MACROS+ram]) begin
          ram_ce = 1'b1;
          ram_addr = wr_addr[(8+BANK)*RAM_ADDR_W+:RAM_ADDR_W];
          ram_wdata = wr_data[(8+BANK)*32+:32];
        end
      end

      rsl_spram #(
          .WIDTH(32),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (gclk),
          .ce   (ram_ce),
          .we   (we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(macro_rdata[ram*32+:32])
      );
    end
  endgenerate

  // Register the macro outputs after every read
  always @(posedge clk) begin
    if (rst) begin
      read_reg <= 1'b0;
    end else begin
      read_reg <= |read_ce;
    end
  end

  always @(posedge gclk) begin
    if (read_reg) begin
      rdata_reg <= macro_rdata;
    end
  end

  assign rdata = rdata_reg;

endmodule
