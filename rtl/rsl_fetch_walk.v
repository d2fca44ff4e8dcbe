// Tile read walker of one plane
//
// Only the running, start and odd-start flags sit on the free-running clock. The addresses and
// counters sit behind the fetch clock gate and move only in a cycle with the gate open: a start
// that finds the gate closed waits in load_reg, and a burst is offered only with the gate open.

module rsl_fetch_walk #(
    parameter RD_DATA_W = 256
) (
    input  wire        clk,
    input  wire        gclk,
    input  wire        rst,
    input  wire        gate_en,
    input  wire        start,
    input  wire        stop,
    input  wire [39:0] cfg_addr,
    input  wire [23:0] cfg_stride,
    input  wire [13:0] cfg_width,
    input  wire        cfg_interlaced,
    input  wire        cfg_bottom_first,
    input  wire [12:0] cfg_first_height,
    input  wire [12:0] cfg_second_height,
    input  wire [ 8:0] cfg_mb_rows,
    input  wire [ 8:0] cfg_field_rows,
    input  wire [ 6:0] cfg_tile_mbs,
    input  wire        slot_free,
    output wire        tile_alloc,
    output wire        running,

    output wire        m_req_valid,
    input  wire        m_req_ready,
    output wire [39:0] m_req_addr,
    output wire [ 3:0] m_req_len,
    output wire [ 1:0] m_req_slot,
    output wire [ 3:0] m_req_line,
    output wire [ 3:0] m_req_beat,
    output wire        m_req_tile_last,
    output wire [ 8:0] m_req_row,
    output wire [ 9:0] m_req_mb
);

  localparam SAMPLE_SHIFT = (RD_DATA_W == 512) ? 5 : ((RD_DATA_W == 256) ? 4 : 3);
  localparam BEAT_SHIFT = SAMPLE_SHIFT + 1;
  localparam BEAT_SAMPLES = 1 << SAMPLE_SHIFT;
  localparam TILE_SAMPLES = 16 * BEAT_SAMPLES;
  localparam TILE_BYTES = 32 * BEAT_SAMPLES;
  localparam [13:0] TILE_SAMPLES_W = TILE_SAMPLES;
  localparam [39:0] TILE_STEP = TILE_BYTES;
  localparam [12:0] PAGE_BYTES = 13'd4096;
  localparam [1:0] SLOT_LAST = 2'd2;

  reg         running_reg;
  reg         running_next;
  reg         load_reg;
  reg         load_next;
  reg  [ 8:0] row_reg;
  reg  [ 8:0] row_next;
  reg  [ 9:0] tile_mb_reg;
  reg  [ 9:0] tile_mb_next;
  reg  [39:0] row_addr_reg;
  reg  [39:0] row_addr_next;
  reg  [39:0] tile_addr_reg;
  reg  [39:0] tile_addr_next;
  reg  [39:0] line_addr_reg;
  reg  [39:0] line_addr_next;
  reg  [ 3:0] line_reg;
  reg  [ 3:0] line_next;
  reg         split_reg;
  reg         split_next;
  reg  [ 1:0] slot_reg;
  reg  [ 1:0] slot_next;
  reg  [13:0] width_left_reg;
  reg  [13:0] width_left_next;
  reg  [12:0] height_left_reg;
  reg  [12:0] height_left_next;
  reg  [24:0] line_step_reg;
  reg  [24:0] line_step_next;
  reg         odd_start_reg;
  reg         odd_start_next;
  reg  [39:0] odd_addr_reg;

  wire        row_last_tile;
  wire        frame_last_row;
  wire        field_last_row;
  wire [ 4:0] width_beats;
  wire [ 4:0] tile_beats;
  wire [ 3:0] tile_len;
  wire [ 3:0] last_line;
  wire [12:0] line_bytes;
  wire [12:0] line_end;
  wire        crosses;
  wire [ 3:0] head_beats;
  wire        tile_first;
  wire        line_last;
  wire        accept;
  wire [39:0] row_addr_step;
  wire [39:0] tile_addr_step;
  wire [39:0] page_addr;
  wire        odd_start;
  wire [39:0] second_addr;
  wire [39:0] next_row_addr;
  wire        load;

  // Shape the lines of the current tile
  assign row_last_tile = (width_left_reg <= TILE_SAMPLES_W);
  assign frame_last_row = (row_reg == cfg_mb_rows - 9'd1);
  assign field_last_row = cfg_interlaced && (row_reg == cfg_field_rows - 9'd1);
  assign width_beats = width_left_reg[SAMPLE_SHIFT+4:SAMPLE_SHIFT] +
      {4'd0, |width_left_reg[SAMPLE_SHIFT-1:0]};
  assign tile_beats = row_last_tile ? width_beats : 5'd16;
  assign tile_len = tile_beats[3:0] - 4'd1;
  assign last_line = (height_left_reg > 13'd15) ? 4'd15 : height_left_reg[3:0] - 4'd1;
  assign line_last = (line_reg == last_line);

  // Split a line that runs over a 4 KB page
  assign line_bytes = {8'd0, tile_beats} << BEAT_SHIFT;
  assign line_end = {1'b0, line_addr_reg[11:0]} + line_bytes;
  assign crosses = line_end > PAGE_BYTES;
  assign head_beats = 4'd0 - line_addr_reg[BEAT_SHIFT+3:BEAT_SHIFT];
  assign page_addr = {line_addr_reg[39:12] + 28'd1, 12'd0};

  // Present the next burst
  assign tile_first = (line_reg == 4'd0) && !split_reg;
  assign m_req_valid = running_reg && gate_en && (!tile_first || slot_free);
  assign m_req_addr = split_reg ? page_addr : line_addr_reg;
  assign m_req_len = split_reg ? tile_len - head_beats : (crosses ? head_beats - 4'd1 : tile_len);
  assign m_req_beat = split_reg ? head_beats : 4'd0;
  assign m_req_slot = slot_reg;
  assign m_req_line = line_reg;
  assign m_req_tile_last = line_last && (split_reg || !crosses);
  assign m_req_row = row_reg;
  assign m_req_mb = tile_mb_reg;

  assign accept = m_req_valid && m_req_ready;
  assign tile_alloc = accept && tile_first;
  assign running = running_reg;

  assign row_addr_step = row_addr_reg + {11'd0, line_step_reg, 4'd0};
  assign tile_addr_step = tile_addr_reg + TILE_STEP;

  // Start each field on its own first line. A frame that starts with the bottom field waits
  // one cycle for the registered odd line address, to keep the add off the port paths.
  assign odd_start = cfg_interlaced && cfg_bottom_first;
  assign second_addr = cfg_bottom_first ? cfg_addr : odd_addr_reg;
  assign next_row_addr = field_last_row ? second_addr : row_addr_step;

  // Load the frame's first line in the first cycle from start on with the gate open
  assign load = (start || load_reg) && gate_en;

  // Step line, tile and row
  always @(*) begin
    running_next     = running_reg;
    load_next        = load_reg;
    row_next         = row_reg;
    tile_mb_next     = tile_mb_reg;
    row_addr_next    = row_addr_reg;
    tile_addr_next   = tile_addr_reg;
    line_addr_next   = line_addr_reg;
    line_next        = line_reg;
    split_next       = split_reg;
    slot_next        = slot_reg;
    width_left_next  = width_left_reg;
    height_left_next = height_left_reg;
    line_step_next   = line_step_reg;
    odd_start_next   = odd_start_reg;

    if (stop) begin
      running_next   = 1'b0;
      load_next      = 1'b0;
      odd_start_next = 1'b0;
    end else if (load) begin
      running_next     = !odd_start;
      load_next        = 1'b0;
      row_next         = 9'd0;
      tile_mb_next     = 10'd0;
      row_addr_next    = cfg_addr;
      tile_addr_next   = cfg_addr;
      line_addr_next   = cfg_addr;
      line_next        = 4'd0;
      split_next       = 1'b0;
      slot_next        = 2'd0;
      width_left_next  = cfg_width;
      height_left_next = cfg_first_height;
      line_step_next   = cfg_interlaced ? {cfg_stride, 1'b0} : {1'b0, cfg_stride};
      odd_start_next   = odd_start;
    end else if (start) begin
      running_next   = 1'b0;
      load_next      = 1'b1;
      odd_start_next = 1'b0;
    end else if (odd_start_reg && gate_en) begin
      running_next   = 1'b1;
      row_addr_next  = odd_addr_reg;
      tile_addr_next = odd_addr_reg;
      line_addr_next = odd_addr_reg;
      odd_start_next = 1'b0;
    end else if (accept) begin
      if (crosses && !split_reg) begin
        split_next = 1'b1;
      end else begin
        split_next = 1'b0;
        if (!line_last) begin
          line_next      = line_reg + 4'd1;
          line_addr_next = line_addr_reg + {15'd0, line_step_reg};
        end else begin
          line_next = 4'd0;
          slot_next = (slot_reg == SLOT_LAST) ? 2'd0 : slot_reg + 2'd1;
          if (!row_last_tile) begin
            tile_mb_next    = tile_mb_reg + {3'd0, cfg_tile_mbs};
            tile_addr_next  = tile_addr_step;
            line_addr_next  = tile_addr_step;
            width_left_next = width_left_reg - TILE_SAMPLES_W;
          end else if (frame_last_row) begin
            running_next = 1'b0;
          end else begin
            row_next         = row_reg + 9'd1;
            tile_mb_next     = 10'd0;
            row_addr_next    = next_row_addr;
            tile_addr_next   = next_row_addr;
            line_addr_next   = next_row_addr;
            width_left_next  = cfg_width;
            height_left_next = field_last_row ? cfg_second_height : height_left_reg - 13'd16;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      running_reg   <= 1'b0;
      load_reg      <= 1'b0;
      odd_start_reg <= 1'b0;
    end else begin
      running_reg   <= running_next;
      load_reg      <= load_next;
      odd_start_reg <= odd_start_next;
    end
  end

  always @(posedge gclk) begin
    if (rst) begin
      row_reg         <= 9'd0;
      tile_mb_reg     <= 10'd0;
      row_addr_reg    <= 40'd0;
      tile_addr_reg   <= 40'd0;
      line_addr_reg   <= 40'd0;
      line_reg        <= 4'd0;
      split_reg       <= 1'b0;
      slot_reg        <= 2'd0;
      width_left_reg  <= 14'd0;
      height_left_reg <= 13'd0;
      line_step_reg   <= 25'd0;
      odd_addr_reg    <= 40'd0;
    end else begin
      row_reg         <= row_next;
      tile_mb_reg     <= tile_mb_next;
      row_addr_reg    <= row_addr_next;
      tile_addr_reg   <= tile_addr_next;
      line_addr_reg   <= line_addr_next;
      line_reg        <= line_next;
      split_reg       <= split_next;
      slot_reg        <= slot_next;
      width_left_reg  <= width_left_next;
      height_left_reg <= height_left_next;
      line_step_reg   <= line_step_next;
      odd_addr_reg    <= cfg_addr + {16'd0, cfg_stride};
    end
  end

endmodule
