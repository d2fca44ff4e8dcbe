// AXI4 write memory of the testbench

module tb_axi_wr_mem #(
    parameter int DATA_W = 256
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    awvalid,
    output logic                    awready,
    input  logic     [        39:0] awaddr,
    input  logic     [         7:0] awlen,
    input  logic     [         2:0] awsize,
    input  logic     [         1:0] awburst,
    input  logic     [         3:0] awid,
    input  logic                    wvalid,
    output logic                    wready,
    input  logic     [  DATA_W-1:0] wdata,
    input  logic     [DATA_W/8-1:0] wstrb,
    input  logic                    wlast,
    output logic                    bvalid,
    input  logic                    bready,
    output logic     [         1:0] bresp,
    output logic     [         3:0] bid,
           tb_ctl_if                ctl
);

  import tb_pkg::*;

  localparam int BYTES = DATA_W / 8;
  localparam int W_QUEUE_MAX = 64;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
    logic [3:0]  id;
    int unsigned number;
    int          plane;
    int          proxy_number;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strb;
    logic                last;
  } beat_t;

  typedef struct {
    longint unsigned due;
    logic [1:0]      resp;
    logic [3:0]      id;
    bit              watched;
  } response_t;

  burst_t              bursts    [$];
  beat_t               beats     [$];
  response_t           responses [$];
  int unsigned         beat;
  int unsigned         accepted;
  int unsigned         written;
  int unsigned         answered;
  int unsigned         outside;
  int unsigned         errors;
  logic        [255:0] line;
  logic        [ 31:0] strobes;
  logic        [ 39:0] beat_addr;
  beat_t               next_beat;
  bit                  trace;
  int                  aw_plane;
  int unsigned         proxy_accepted;
  int unsigned         proxy_written_beats;
  int unsigned         stray;
  int unsigned         splits;
  int unsigned         tile_crossings;
  int unsigned         partial;
  int unsigned         aw_stalls;
  int unsigned         w_stalls;
  int unsigned         stray_reports;
  logic                bvalid_watched;
  logic        [  1:0] next_resp;
  bit                  watched;
  bit                  eligible;

  // Tile line ends of split parts still waiting for their other part, by the page address
  longint unsigned     split_firsts        [longint unsigned];
  longint unsigned     split_seconds       [longint unsigned];

  initial trace = $test$plusargs("trace_axi");

  // Find the proxy plane whose span holds an address, or -1
  function automatic int proxy_plane(logic [39:0] addr);
    for (int p = ctl.proxy_plane_low.size() - 1; p >= 0; p--) begin
      longint unsigned low = ctl.proxy_plane_low[p];
      longint unsigned lines = ctl.proxy_plane_lines[p];
      longint unsigned stride = ctl.proxy_plane_stride[p];
      if (lines == 0 || stride == 0) continue;
      if (longint'(addr) >= low && longint'(addr) < low + stride * lines) return p;
    end
    return -1;
  endfunction

  // Count the strobed bytes of a proxy beat that land in line samples, and the rest as
  // stray bytes in the stride padding or past the plane's last line
  function automatic void proxy_beat(int plane, logic [39:0] addr, logic [31:0] strobe);
    longint unsigned low = ctl.proxy_plane_low[plane];
    longint unsigned stride = ctl.proxy_plane_stride[plane];
    longint unsigned key = ctl.proxy_plane_key[plane];
    int in_line = 0;
    for (int b = 0; b < BYTES; b++) begin
      longint unsigned byte_addr = longint'(addr) + longint'(b);
      longint unsigned offset;
      if (!strobe[b]) continue;
      offset = byte_addr - low;
      if (byte_addr >= low && offset / stride < ctl.proxy_plane_lines[plane] &&
          offset % stride < ctl.proxy_plane_bytes[plane]) begin
        in_line++;
      end else begin
        stray = stray + 1;
        if (stray_reports < 8) begin
          stray_reports++;
          $display("[%0d] FAIL proxy write byte 0x%010h is outside the samples of proxy plane at 0x%010h (line %0d, column byte %0d)",
                   ctl.cycle, byte_addr, low, offset / stride, offset % stride);
        end
      end
    end
    if (!ctl.proxy_written.exists(key)) ctl.proxy_written[key] = 0;
    ctl.proxy_written[key] += longint'(in_line);
  endfunction

  // Count a proxy tile line split at the 4 KB page it crosses: one burst ends at the page and
  // another starts there, and both lie within the tile line (the second may run into the tile
  // line's last 32-byte unit). Either part may come first. A tile line that ends on a page is
  // no split. The 128-bit write master writes a tile line in bursts of at most 128 bytes, so
  // the parts need not reach the tile line's ends.
  function automatic void proxy_split(int plane, logic [39:0] addr, int beats);
    longint unsigned low = ctl.proxy_plane_low[plane];
    longint unsigned stride = ctl.proxy_plane_stride[plane];
    longint unsigned start = longint'(addr);
    longint unsigned finish = start + longint'(beats) * BYTES;
    longint unsigned column = (start - low) % stride;
    longint unsigned tile = column / PROXY_TILE_LINE_BYTES * PROXY_TILE_LINE_BYTES;
    longint unsigned tile_end = start - column + tile + PROXY_TILE_LINE_BYTES;
    longint unsigned line_end = start - column + ctl.proxy_plane_bytes[plane];
    bit matched = 1'b0;
    if (line_end < tile_end) tile_end = line_end;

    // Match a first part to a second part, or the other way round
    if (finish % PAGE_BYTES == 0 && finish < tile_end) begin
      if (split_seconds.exists(finish) && split_seconds[finish] == tile_end) begin
        split_seconds.delete(finish);
        matched = 1'b1;
      end else begin
        split_firsts[finish] = tile_end;
      end
    end else if (column != tile && start % PAGE_BYTES == 0 && finish < tile_end + 32) begin
      if (split_firsts.exists(start) && split_firsts[start] == tile_end) begin
        split_firsts.delete(start);
        matched = 1'b1;
      end else begin
        split_seconds[start] = tile_end;
      end
    end
    if (matched) begin
      splits = splits + 1;
      if (!ctl.proxy_plane_splits.exists(low)) ctl.proxy_plane_splits[low] = 0;
      ctl.proxy_plane_splits[low] += 1;
    end
  endfunction

  // Fail a proxy burst that holds samples of two tile lines
  function automatic void proxy_tile_check(int plane, logic [39:0] addr, int beats);
    longint unsigned column = (longint'(addr) - ctl.proxy_plane_low[plane]) %
        ctl.proxy_plane_stride[plane];
    longint unsigned last = column + longint'(beats) * BYTES - 1;
    if (column / PROXY_TILE_LINE_BYTES == last / PROXY_TILE_LINE_BYTES) return;
    tile_crossings = tile_crossings + 1;
    if (tile_crossings <= 8) begin
      $display("[%0d] FAIL proxy burst at 0x%010h of %0d beats holds column bytes %0d to %0d, two tile lines",
               ctl.cycle, addr, beats, column, last);
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      // Drop every burst and response in flight
      bursts.delete();
      beats.delete();
      responses.delete();
      beat = 0;
      accepted = 0;
      written = 0;
      answered = 0;
      outside = 0;
      errors = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bvalid_watched <= 1'b0;
      bresp <= RESP_OKAY;
      bid <= '0;
      ctl.b_watch_waiting <= 1'b0;
      ctl.aw_count <= 0;
      ctl.w_beats <= 0;
      ctl.b_count <= 0;
      ctl.b_last_due <= 0;
      ctl.b_pending <= 0;
      ctl.wr_outside <= 0;
      ctl.protocol_errors <= 0;
      proxy_accepted = 0;
      proxy_written_beats = 0;
      stray = 0;
      splits = 0;
      tile_crossings = 0;
      split_firsts.delete();
      split_seconds.delete();
      ctl.proxy_plane_splits.delete();
      partial = 0;
      aw_stalls = 0;
      w_stalls = 0;
      stray_reports = 0;
      ctl.proxy_aw_count <= 0;
      ctl.proxy_w_beats <= 0;
      ctl.proxy_stray_bytes <= 0;
      ctl.proxy_splits <= 0;
      ctl.proxy_tile_crossings <= 0;
      ctl.proxy_partial_beats <= 0;
      ctl.proxy_aw_stalls <= 0;
      ctl.proxy_w_stalls <= 0;
    end else begin
      // Take addresses and beats
      if (trace && awvalid && awready) begin
        $display("[%0d] AW 0x%010h len %0d", ctl.cycle, awaddr, awlen);
      end
      if (trace && wvalid && wready) begin
        $display("[%0d] W  strb %h last %0d", ctl.cycle, wstrb, wlast);
      end
      if (trace && bvalid && bready) $display("[%0d] B  %0d", ctl.cycle, bresp);
      aw_plane = awvalid ? proxy_plane(awaddr) : -1;
      if (awvalid && !awready && aw_plane >= 0) aw_stalls = aw_stalls + 1;
      if (wvalid && !wready && bursts.size() != 0 && bursts[0].plane >= 0) w_stalls = w_stalls + 1;
      if (awvalid && awready) begin
        bursts.push_back('{awaddr, int'(awlen) + 1, awid, accepted, aw_plane,
                          aw_plane >= 0 ? int'(proxy_accepted) : -1});

        if (aw_plane >= 0) begin
          proxy_split(aw_plane, awaddr, int'(awlen) + 1);
          proxy_tile_check(aw_plane, awaddr, int'(awlen) + 1);
          proxy_accepted = proxy_accepted + 1;
        end
        accepted = accepted + 1;
      end
      if (wvalid && wready) begin
        beats.push_back('{wdata, wstrb, wlast});
        written = written + 1;
      end
      if (bvalid && bready) begin
        answered = answered + 1;
        ctl.b_last_cycle <= ctl.cycle;
        if (bvalid_watched) ctl.b_watch_cycle <= ctl.cycle;
      end

      // Commit beats to memory in burst order
      while (bursts.size() != 0 && beats.size() != 0) begin
        next_beat = beats.pop_front();
        beat_addr = (bursts[0].addr & ~40'(BYTES - 1)) + 40'(beat * BYTES);
        line = '0;
        line[DATA_W-1:0] = next_beat.data;
        strobes = '0;
        strobes[BYTES-1:0] = next_beat.strb;
        outside = outside + int'(tb_mem_write(beat_addr, BYTES, line, strobes));
        if (bursts[0].plane >= 0) begin
          proxy_beat(bursts[0].plane, beat_addr, strobes);
          proxy_written_beats = proxy_written_beats + 1;
          if (beat + 1 == bursts[0].beats && next_beat.strb != '1) partial = partial + 1;
        end
        if (next_beat.last != (beat + 1 == bursts[0].beats)) begin
          errors = errors + 1;
          $display("tb: WLAST %0d on beat %0d of a %0d-beat burst at 0x%010h", next_beat.last,
                   beat, bursts[0].beats, bursts[0].addr);
        end
        if (beat + 1 == bursts[0].beats) begin
          ctl.b_last_due <= ctl.cycle + ctl.b_latency;
          next_resp = int'(bursts[0].number) == ctl.wr_error_burst ||
              (bursts[0].plane >= 0 && bursts[0].proxy_number == ctl.wr_error_proxy_burst) ?
              ctl.wr_error_resp : RESP_OKAY;
          watched = next_resp != RESP_OKAY || (ctl.b_watch_addr != 0 &&
              ctl.b_watch_addr >= longint'(bursts[0].addr & ~40'(BYTES - 1)) &&
              ctl.b_watch_addr < longint'(bursts[0].addr & ~40'(BYTES - 1)) +
              longint'(bursts[0].beats) * BYTES);
          responses.push_back('{ctl.cycle + ctl.b_latency, next_resp, bursts[0].id, watched});
          void'(bursts.pop_front());
          beat = 0;
        end else begin
          beat = beat + 1;
        end
      end

      // Answer in order. A watched response goes out no earlier than its release cycle.
      ctl.b_watch_waiting <= 1'b0;
      if (!bvalid || bready) begin
        eligible = !ctl.b_hold && responses.size() != 0 && responses[0].due <= ctl.cycle;
        if (eligible && responses[0].watched && ctl.cycle + 1 < ctl.b_release) begin
          bvalid <= 1'b0;
          ctl.b_watch_waiting <= 1'b1;
        end else if (eligible) begin
          bvalid <= 1'b1;
          bvalid_watched <= responses[0].watched;
          bresp  <= responses[0].resp;
          bid    <= responses[0].id;
          void'(responses.pop_front());
        end else begin
          bvalid <= 1'b0;
        end
      end

      // Draw backpressure
      awready <= !ctl.aw_hold && ($urandom % 100) < ctl.aw_ready_percent;
      wready <= !ctl.w_hold && beats.size() < W_QUEUE_MAX && ($urandom % 100) < ctl.w_ready_percent;

      ctl.aw_count <= accepted;
      ctl.w_beats <= written;
      ctl.b_count <= answered;
      ctl.wr_outside <= outside;
      ctl.protocol_errors <= errors;
      ctl.b_pending <= responses.size();
      ctl.proxy_aw_count <= proxy_accepted;
      ctl.proxy_w_beats <= proxy_written_beats;
      ctl.proxy_stray_bytes <= stray;
      ctl.proxy_splits <= splits;
      ctl.proxy_tile_crossings <= tile_crossings;
      ctl.proxy_partial_beats <= partial;
      ctl.proxy_aw_stalls <= aw_stalls;
      ctl.proxy_w_stalls <= w_stalls;
    end
  end

endmodule
