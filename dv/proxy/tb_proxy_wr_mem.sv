// Proxy burst sink and byte memory

module tb_proxy_wr_mem #(
    parameter int SEED = 1
) (
    input logic clk,
    input logic rst,
    input logic flush,

    // Proxy planes, alpha as plane 3; a plane past planes takes no byte
    input int          planes,
    input int          lines,
    input int          plane_width [4],
    input logic [39:0] plane_base  [4],
    input int          plane_stride[4],

    // Behaviour
    input int ready_percent,
    input int hold_cycles,

    // Results
    output int     bursts_taken,
    output int     beats_taken,
    output int     bytes_written,
    output int     page_splits,
    output int     errors,
    output longint last_write_cycle,
    output longint bursts_after_flush,

    input  logic         wr_valid,
    output logic         wr_ready,
    input  logic [ 39:0] wr_addr,
    input  logic [  4:0] wr_beats,
    input  logic [255:0] wr_data,
    input  logic [ 31:0] wr_strb,
    input  logic         wr_last
);

  import tb_fetch_pkg::*;

  localparam int BEAT_BYTES = 32;
  localparam int MAX_BEATS = 16;
  localparam int PROXY_MAX_BEATS = 8;
  localparam int CANARY_LINES = 2;
  localparam int TILE_LINE_BYTES = 256;
  localparam int PAGE_BYTES = 4096;

  logic   [  7:0] memory        [logic [39:0]];
  int             write_count   [logic [39:0]];
  logic   [  7:0] canary        [logic [39:0]];

  longint         cycle;
  int             beat_in_burst;
  logic   [ 39:0] burst_addr;
  int             burst_beats;
  bit             flushed;
  longint         flush_cycle;

  // Tile line ends of split parts still waiting for their other part, by the page address
  logic   [ 39:0] split_firsts  [logic [39:0]];
  logic   [ 39:0] split_seconds [logic [39:0]];

  logic           held_valid;
  logic   [ 39:0] held_addr;
  logic   [  4:0] held_beats;
  logic   [255:0] held_data;
  logic   [ 31:0] held_strb;
  logic           held_last;
  int             hold_left;

  task automatic fail(string message);
    errors++;
    if (errors <= 8) $display("  write memory: %s (cycle %0d)", message, cycle);
  endtask

  function automatic logic [7:0] canary_at(logic [39:0] addr);
    logic [15:0] c = container_at(addr, SEED + 101);
    return addr[0] ? c[15:8] : c[7:0];
  endfunction

  // Find the proxy line that holds a byte, -1 for a byte outside every line
  function automatic int plane_of_byte(logic [39:0] addr);
    for (int p = 0; p < planes; p++) begin
      if (addr >= plane_base[p] && addr < plane_base[p] + 40'(lines * plane_stride[p])) begin
        longint offset = longint'(addr - plane_base[p]);
        if (offset % plane_stride[p] < 2 * plane_width[p]) return p;
      end
    end
    return -1;
  endfunction

  // Count a proxy tile line split at the 4 KB page it crosses: one burst ends at the page and
  // another starts there, and both lie within the tile line. Either part may come first. A tile
  // line that ends on a page is no split. At AXI_DATA_W = 128 the bursts carry at most 128
  // bytes, so the parts need not reach the tile line's ends.
  function automatic void note_split(logic [39:0] start, int beats);
    int p = plane_of_byte(start);
    longint column;
    longint tile;
    logic [39:0] finish = start + 40'(beats * BEAT_BYTES);
    logic [39:0] tile_end;
    if (p < 0) return;
    column = longint'(start - plane_base[p]) % plane_stride[p];
    tile = column / TILE_LINE_BYTES * TILE_LINE_BYTES;
    tile_end = start - 40'(column) + 40'((tile + TILE_LINE_BYTES < 2 * plane_width[p]) ?
                                         tile + TILE_LINE_BYTES : 2 * plane_width[p]);

    // Match a first part to a second part, or the other way round
    if (finish % PAGE_BYTES == 0 && finish < tile_end) begin
      if (split_seconds.exists(finish) && split_seconds[finish] == tile_end) begin
        page_splits++;
        split_seconds.delete(finish);
      end else begin
        split_firsts[finish] = tile_end;
      end
    end else if (column != tile && start % PAGE_BYTES == 0 && finish < tile_end + BEAT_BYTES) begin
      if (split_firsts.exists(start) && split_firsts[start] == tile_end) begin
        page_splits++;
        split_firsts.delete(start);
      end else begin
        split_seconds[start] = tile_end;
      end
    end
  endfunction

  // Count the tile lines of the proxy planes that cross a 4 KB page
  function automatic int page_crossings();
    int crossings = 0;
    for (int p = 0; p < planes; p++) begin
      for (int y = 0; y < lines; y++) begin
        for (int tile = 0; tile < 2 * plane_width[p]; tile += TILE_LINE_BYTES) begin
          logic [39:0] first = plane_base[p] + 40'(y * plane_stride[p] + tile);
          int bytes = (tile + TILE_LINE_BYTES < 2 * plane_width[p]) ? TILE_LINE_BYTES :
              2 * plane_width[p] - tile;
          if (first[39:12] != (first + 40'(bytes - 1)) >> 12) crossings++;
        end
      end
    end
    return crossings;
  endfunction

  // Empty the memory and place canaries around every line of all four planes
  task automatic clear();
    memory.delete();
    write_count.delete();
    canary.delete();
    bursts_taken = 0;
    beats_taken = 0;
    bytes_written = 0;
    page_splits = 0;
    split_firsts.delete();
    split_seconds.delete();
    errors = 0;
    flushed = 1'b0;
    bursts_after_flush = 0;
    for (int p = 0; p < 4; p++) begin
      for (int b = 1; b <= BEAT_BYTES; b++) begin
        canary[plane_base[p]-40'(b)] = canary_at(plane_base[p] - 40'(b));
      end
      for (int y = 0; y < lines + CANARY_LINES; y++) begin
        int from = (y < lines) ? 2 * plane_width[p] : 0;
        for (int b = from; b < plane_stride[p]; b++) begin
          logic [39:0] addr = plane_base[p] + 40'(y * plane_stride[p] + b);
          canary[addr] = canary_at(addr);
        end
      end
    end
    foreach (canary[addr]) memory[addr] = canary[addr];
  endtask

  // Count canary bytes that no longer hold their value
  function automatic int canaries_hit(output logic [39:0] first_addr);
    int hits = 0;
    first_addr = '1;
    foreach (canary[addr]) begin
      if (memory[addr] !== canary[addr]) begin
        if (hits == 0) first_addr = addr;
        hits++;
      end
    end
    return hits;
  endfunction

  function automatic int writes_at(logic [39:0] addr);
    return write_count.exists(addr) ? write_count[addr] : 0;
  endfunction

  function automatic logic [7:0] byte_at(logic [39:0] addr);
    return memory.exists(addr) ? memory[addr] : 8'hxx;
  endfunction

  // Mark the flush, which drops the rest of the burst in progress
  task automatic note_flush();
    flushed = 1'b1;
    flush_cycle = cycle;
    beat_in_burst = 0;
  endtask

  always @(posedge clk) begin
    cycle <= rst ? 0 : cycle + 1;
    if (rst) begin
      beat_in_burst = 0;
      held_valid <= 1'b0;
      wr_ready   <= 1'b0;
      hold_left = 0;
    end else begin
      if (flush) note_flush();

      // Check that an offered beat stays until it is taken
      if (held_valid && !flush) begin
        if (!wr_valid) begin
          fail("WVALID dropped before it was taken");
        end else if (wr_addr !== held_addr || wr_beats !== held_beats || wr_data !== held_data ||
                     wr_strb !== held_strb || wr_last !== held_last) begin
          fail("beat changed while it waited");
        end
      end
      held_valid <= wr_valid && !wr_ready;
      held_addr  <= wr_addr;
      held_beats <= wr_beats;
      held_data  <= wr_data;
      held_strb  <= wr_strb;
      held_last  <= wr_last;

      if (wr_valid && wr_ready) begin
        logic [39:0] beat_addr;
        bit last_wanted;

        // Open a burst on its first beat
        if (beat_in_burst == 0) begin
          burst_addr  = wr_addr;
          burst_beats = int'(wr_beats);
          if (flushed) begin
            bursts_after_flush++;
            fail($sformatf(
                 "burst at %h of %0d beats started %0d cycles after the flush",
                 wr_addr,
                 wr_beats,
                 cycle - flush_cycle
                 ));
          end
          if (wr_addr[4:0] != 5'd0)
            fail($sformatf("burst address %h not a multiple of 32", wr_addr));
          if (burst_beats < 1 || burst_beats > MAX_BEATS) begin
            fail($sformatf("burst at %h of %0d beats", wr_addr, burst_beats));
          end else if (burst_beats > PROXY_MAX_BEATS) begin
            fail($sformatf("burst at %h of %0d beats, more than 8", wr_addr, burst_beats));
          end
          if (int'(wr_addr[11:0]) + burst_beats * BEAT_BYTES > 4096) begin
            fail($sformatf("burst at %h of %0d beats crosses 4 KB", wr_addr, burst_beats));
          end
          bursts_taken++;
        end else if (wr_addr !== burst_addr || int'(wr_beats) != burst_beats) begin
          fail($sformatf(
               "burst at %h of %0d beats changed to %h of %0d at beat %0d",
               burst_addr,
               burst_beats,
               wr_addr,
               wr_beats,
               beat_in_burst
               ));
        end

        // Check last and strobes
        last_wanted = (beat_in_burst == burst_beats - 1) || burst_beats < 1;
        if (wr_last !== last_wanted) begin
          fail($sformatf(
               "WLAST %0b on beat %0d of %0d at %h", wr_last, beat_in_burst, burst_beats, burst_addr
               ));
        end
        if (!last_wanted && wr_strb !== '1) begin
          fail($sformatf(
               "partial strobe %h on beat %0d of burst at %h", wr_strb, beat_in_burst, burst_addr));
        end
        if (last_wanted && (wr_strb == '0 || ((wr_strb + 32'd1) & wr_strb) != '0)) begin
          fail($sformatf("last strobe %h of burst at %h is not a prefix", wr_strb, burst_addr));
        end

        // Store the strobed bytes, each inside a proxy line
        beat_addr = burst_addr + 40'(beat_in_burst * BEAT_BYTES);
        for (int b = 0; b < BEAT_BYTES; b++) begin
          if (wr_strb[b]) begin
            logic [39:0] addr;
            addr = beat_addr + 40'(b);
            if (plane_of_byte(addr) < 0)
              fail($sformatf("byte written at %h outside every proxy line", addr));
            if (writes_at(addr) != 0) fail($sformatf("byte at %h written twice", addr));
            memory[addr] = wr_data[8*b+:8];
            write_count[addr] = writes_at(addr) + 1;
            bytes_written++;
          end
        end
        beats_taken++;
        last_write_cycle = cycle;

        // Close the burst, and count a tile line split at 4 KB
        if (last_wanted) begin
          note_split(burst_addr, burst_beats);
          beat_in_burst = 0;
        end else begin
          beat_in_burst++;
        end
      end

      // Random ready, with a long stall every hold_cycles beats when asked
      if (hold_left > 0) begin
        hold_left--;
        wr_ready <= 1'b0;
      end else begin
        if (hold_cycles > 0 && wr_valid && wr_ready && $urandom_range(15) == 0)
          hold_left = hold_cycles;
        wr_ready <= ($urandom_range(99) < ready_percent);
      end
    end
  end

endmodule
