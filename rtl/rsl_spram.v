// Single-port RAM wrapper

module rsl_spram #(
    parameter WIDTH = 32,
    parameter DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_LIMIT_BITS = 4096;
  localparam MACRO_COUNT = 9;

  // Macro shapes, indexed by macro_width/macro_depth
  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 256;
        1: macro_width = 256;
        2: macro_width = 128;
        3: macro_width = 64;
        4: macro_width = 64;
        5: macro_width = 32;
        6: macro_width = 34;
        7: macro_width = 39;
        default: macro_width = 8;
      endcase
    end
  endfunction

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 256;
        1: macro_depth = 64;
        2: macro_depth = 256;
        3: macro_depth = 256;
        4: macro_depth = 128;
        5: macro_depth = 256;
        6: macro_depth = 256;
        7: macro_depth = 2048;
        default: macro_depth = 512;
      endcase
    end
  endfunction

  function integer tile_bits;
    input integer index;
    input integer width;
    input integer depth;
    integer columns;
    integer rows;
    begin
      columns   = (width + macro_width(index) - 1) / macro_width(index);
      rows      = (depth + macro_depth(index) - 1) / macro_depth(index);
      tile_bits = columns * rows * macro_width(index) * macro_depth(index);
    end
  endfunction

  function integer tile_count;
    input integer index;
    input integer width;
    input integer depth;
    begin
      tile_count = ((width + macro_width(index) - 1) / macro_width(index)) *
          ((depth + macro_depth(index) - 1) / macro_depth(index));
    end
  endfunction

  // Pick the macro with the fewest total bits, then the fewest instances
  function integer pick_macro;
    input integer width;
    input integer depth;
    integer index;
    integer best;
    begin
      best = 0;
      for (index = 1; index < MACRO_COUNT; index = index + 1) begin
        if ((tile_bits(
                index, width, depth
            ) < tile_bits(
                best, width, depth
            )) || ((tile_bits(
                index, width, depth
            ) == tile_bits(
                best, width, depth
            )) && (tile_count(
                index, width, depth
            ) < tile_count(
                best, width, depth
            )))) begin
          best = index;
        end
      end
      pick_macro = best;
    end
  endfunction

  generate
    if (DEPTH < 2) begin : g_bad_depth
      $error("rsl_spram: DEPTH must be at least 2");

    end else if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      assign rdata = rdata_reg;

      // Read old word, then write
      always @(posedge clk) begin
        if (ce) begin
          rdata_reg <= mem[addr];
          if (we) begin
            mem[addr] <= wdata;
          end
        end
      end

    end else begin : g_macros
      localparam MACRO = pick_macro(WIDTH, DEPTH);
      localparam MACRO_W = macro_width(MACRO);
      localparam MACRO_DEPTH = macro_depth(MACRO);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PAD_W = COLUMNS * MACRO_W;

      wire [       PAD_W-1:0] wdata_padded;
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [       ROW_W-1:0] row_select;
      wire [       PAD_W-1:0] row_rdata    [0:ROWS-1];
      reg  [       ROW_W-1:0] row_read_reg;

      if (tile_bits(MACRO, WIDTH, DEPTH) > 2 * WIDTH * DEPTH) begin : g_bad_shape
        $error("rsl_spram: %0d x %0d wastes over half of its macros", DEPTH, WIDTH);
      end

      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_padded = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_padded = wdata;
      end

      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign row_select = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row_select = {ROW_W{1'b0}};
      end

      // Track the row behind rdata
      always @(posedge clk) begin
        if (ce) begin
          row_read_reg <= row_select;
        end
      end

      assign rdata = row_rdata[row_read_reg][WIDTH-1:0];

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = row;

        wire row_ce;

        assign row_ce = ce && (row_select == ROW_INDEX);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          rsl_spram_tile #(
              .MACRO (MACRO),
              .WIDTH (MACRO_W),
              .ADDR_W(MACRO_ADDR_W)
          ) u_tile (
              .clk  (clk),
              .ce   (row_ce),
              .we   (we),
              .addr (macro_addr),
              .wdata(wdata_padded[column*MACRO_W+:MACRO_W]),
              .rdata(row_rdata[row][column*MACRO_W+:MACRO_W])
          );
        end
      end
    end
  endgenerate

endmodule
