// Proxy tile buffers of one plane

module rsl_proxy_plane #(
    parameter AXI_DATA_W = 256,
    parameter CHROMA = 0
) (
    input wire clk,
    input wire rst,
    input wire clear,
    input wire frame_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Luma and alpha planes ignore the chroma format
    input wire cfg_chroma444,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire cfg_interlaced,
    input wire [39:0] cfg_addr,
    input wire [23:0] cfg_stride,

    // Tile end taken from the fetch, two cycles ahead of its means
    input  wire tile_take,
    output wire room,
    output wire busy,

    // Means of one proxy line of a macroblock
    input wire                                  s_valid,
    input wire [((CHROMA != 0) ? 4 : 8)*12-1:0] s_samples,
    /* verilator lint_off UNUSEDSIGNAL */
    // The row, the chroma flag and the low bits of lines and columns do not place a proxy line
    input wire [                          39:0] s_place,
    /* verilator lint_on UNUSEDSIGNAL */

    // Tiles to the drain
    output wire                                     rec_valid,
    output wire [                             39:0] rec_addr,
    output wire [                              2:0] rec_lines_last,
    output wire [                              6:0] rec_x_last,
    input  wire                                     drain_done,
    input  wire                                     rd_en,
    input  wire [((AXI_DATA_W == 256) ? 6 : 5)-1:0] rd_addr,
    output wire [                            255:0] rd_data
);

  `include "rsl_defs.vh"

  localparam SAMPLE_SHIFT = (AXI_DATA_W == 256) ? 4 : 3;
  localparam MB_BITS = SAMPLE_SHIFT;
  localparam WORD_BITS = SAMPLE_SHIFT - 1;
  localparam ADDR_BITS = 3 + WORD_BITS;
  localparam DEPTH = 8 << WORD_BITS;
  localparam TILE_SHIFT = WORD_BITS + 5;
  localparam IN_SAMPLES = (CHROMA != 0) ? 4 : 8;
  localparam HOLD_QUADS = (CHROMA != 0) ? 3 : 2;
  localparam QUAD_W = 4 * SAMPLE_W;
  localparam HOLD_W = HOLD_QUADS * QUAD_W;
  localparam CONTAINER_W = 16;
  localparam WORD_W = 256;
  localparam TILE_W = PLACE_COL_W - MB_BITS;
  localparam ROW_STEP_W = 24 + 4;

  reg                    in_sel_reg;
  reg                    fill_sel_reg;
  reg                    drain_sel_reg;
  reg  [            1:0] full_reg;
  reg  [            1:0] full_next;
  reg                    room_reg;
  reg                    read_sel_reg;

  reg  [           39:0] rec_addr_reg  [0:1];
  reg  [            2:0] rec_lines_reg [0:1];
  reg  [            6:0] rec_x_reg     [0:1];
  reg  [           39:0] row_addr_reg  [0:1];
  reg  [     HOLD_W-1:0] hold_reg      [0:7];

  wire [            2:0] line;
  wire [PLACE_COL_W-1:0] col;
  wire                   col_last;
  /* verilator lint_off UNUSEDSIGNAL */
  // Luma and alpha planes have no halves
  wire                   half;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   field;
  wire [  WORD_BITS-1:0] word;
  wire                   commit;
  wire [     TILE_W-1:0] tile;
  wire [           39:0] tile_offset;
  wire [ ROW_STEP_W-1:0] row_step;
  wire                   tile_done;
  wire                   in_sel_next;
  wire [     HOLD_W-1:0] hold_entry;
  wire [     HOLD_W-1:0] hold_merged;
  wire [     WORD_W-1:0] word_data;
  wire [  ADDR_BITS-1:0] write_addr;
  wire [            1:0] write_en;
  wire [            1:0] read_en;
  wire [     WORD_W-1:0] buffer_rdata  [0:1];

  // Widen 12-bit means to 16-bit containers
  function [WORD_W/4-1:0] widen_quad;
    input [QUAD_W-1:0] samples;
    integer i;
    begin
      widen_quad = {(WORD_W / 4) {1'b0}};
      for (i = 0; i < 4; i = i + 1) begin
        widen_quad[i*CONTAINER_W+:CONTAINER_W] = {4'd0, samples[i*SAMPLE_W+:SAMPLE_W]};
      end
    end
  endfunction

  function [WORD_W/2-1:0] widen;
    input [2*QUAD_W-1:0] samples;
    begin
      widen = {widen_quad(samples[QUAD_W+:QUAD_W]), widen_quad(samples[0+:QUAD_W])};
    end
  endfunction

  // Unpack the place
  assign line = s_place[PLACE_LINE_LSB+1+:3];
  assign col = s_place[PLACE_COL_LSB+:PLACE_COL_W];
  assign col_last = s_place[PLACE_COL_LAST];
  assign half = s_place[PLACE_HALF];
  assign field = s_place[PLACE_FIELD];

  // Map the macroblock to its word and merge the held quarters with the new means
  assign hold_entry = hold_reg[line];

  genvar q;
  generate
    if (CHROMA == 0) begin : g_luma
      wire [MB_BITS-1:0] mb;
      wire               upper;

      assign mb = col[MB_BITS-1:0];
      assign upper = mb[0];
      assign word = mb[MB_BITS-1:1];
      assign commit = upper || col_last;
      assign tile = col[PLACE_COL_W-1:MB_BITS];
      assign hold_merged = s_samples;
      assign word_data[0+:WORD_W/2] = widen(upper ? hold_entry : s_samples);
      assign word_data[WORD_W/2+:WORD_W/2] = upper ? widen(s_samples) : {(WORD_W / 2) {1'b0}};

    end else begin : g_chroma
      wire [MB_BITS:0] mb;
      wire [      1:0] quad;

      assign mb = cfg_chroma444 ? {1'b0, col[MB_BITS-1:0]} : col[MB_BITS:0];
      assign quad = cfg_chroma444 ? {mb[0], half} : mb[1:0];
      assign word = cfg_chroma444 ? mb[MB_BITS-1:1] : mb[MB_BITS:2];
      assign commit = (quad == 2'd3) || (col_last && (half || !cfg_chroma444));
      assign tile = cfg_chroma444 ? col[PLACE_COL_W-1:MB_BITS] :
          {1'b0, col[PLACE_COL_W-1:MB_BITS+1]};

      for (q = 0; q < 4; q = q + 1) begin : g_quad
        localparam [1:0] QUAD_INDEX = q;

        wire [QUAD_W-1:0] quad_data;

        if (q < HOLD_QUADS) begin : g_held
          assign quad_data = (quad == QUAD_INDEX) ? s_samples :
              ((quad > QUAD_INDEX) ? hold_entry[q*QUAD_W+:QUAD_W] : {QUAD_W{1'b0}});
          assign hold_merged[q*QUAD_W+:QUAD_W] = (quad == QUAD_INDEX) ? s_samples :
              hold_entry[q*QUAD_W+:QUAD_W];
        end else begin : g_last
          assign quad_data = (quad == QUAD_INDEX) ? s_samples : {QUAD_W{1'b0}};
        end

        assign word_data[q*(WORD_W/4)+:WORD_W/4] = widen_quad(quad_data);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (s_valid && !commit) begin
      hold_reg[line] <= hold_merged;
    end
  end

  // Write whole words into the filling buffer, read the draining one
  assign write_addr = {line, word};
  assign write_en = (s_valid && commit) ? (fill_sel_reg ? 2'b10 : 2'b01) : 2'b00;
  assign read_en = rd_en ? (drain_sel_reg ? 2'b10 : 2'b01) : 2'b00;

  genvar buffer;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buffer
      rsl_spram #(
          .WIDTH(WORD_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .ce   (write_en[buffer] || read_en[buffer]),
          .we   (write_en[buffer]),
          .addr (write_en[buffer] ? write_addr : rd_addr),
          .wdata(word_data),
          .rdata(buffer_rdata[buffer])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      read_sel_reg <= 1'b0;
    end else if (rd_en) begin
      read_sel_reg <= drain_sel_reg;
    end
  end

  assign rd_data = buffer_rdata[read_sel_reg];

  // Place each tile line by line: field lines of parity f land on frame lines 2y + f
  assign tile_done = s_valid && s_place[PLACE_TILE_END];
  assign tile_offset = {{(40 - TILE_W - TILE_SHIFT) {1'b0}}, tile, {TILE_SHIFT{1'b0}}};
  assign row_step = cfg_interlaced ? {cfg_stride, 4'd0} : {1'b0, cfg_stride, 3'd0};

  always @(posedge clk) begin
    if (frame_start) begin
      row_addr_reg[0] <= cfg_addr;
      row_addr_reg[1] <= cfg_addr + {16'd0, cfg_stride};
    end else if (tile_done && col_last) begin
      row_addr_reg[field] <= row_addr_reg[field] + {{(40 - ROW_STEP_W) {1'b0}}, row_step};
    end
  end

  always @(posedge clk) begin
    if (tile_done) begin
      rec_addr_reg[fill_sel_reg]  <= row_addr_reg[field] + tile_offset;
      rec_lines_reg[fill_sel_reg] <= s_place[PLACE_LAST_LINE_LSB+1+:3];
      rec_x_reg[fill_sel_reg]     <= s_place[PLACE_LAST_X_LSB+1+:7];
    end
  end

  // Track the two buffers: filling, full, draining
  assign in_sel_next = tile_take ? !in_sel_reg : in_sel_reg;

  always @(*) begin
    full_next = full_reg;
    if (drain_done) begin
      full_next[drain_sel_reg] = 1'b0;
    end
    if (tile_done) begin
      full_next[fill_sel_reg] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst || clear || frame_start) begin
      in_sel_reg    <= 1'b0;
      fill_sel_reg  <= 1'b0;
      drain_sel_reg <= 1'b0;
      full_reg      <= 2'b00;
      room_reg      <= 1'b1;
    end else begin
      in_sel_reg <= in_sel_next;
      if (tile_done) begin
        fill_sel_reg <= !fill_sel_reg;
      end
      if (drain_done) begin
        drain_sel_reg <= !drain_sel_reg;
      end
      full_reg <= full_next;
      room_reg <= !full_next[in_sel_next];
    end
  end

  assign room = room_reg;
  assign busy = |full_reg;

  assign rec_valid = full_reg[drain_sel_reg];
  assign rec_addr = rec_addr_reg[drain_sel_reg];
  assign rec_lines_last = rec_lines_reg[drain_sel_reg];
  assign rec_x_last = rec_x_reg[drain_sel_reg];

endmodule
