// AXI4 read memory of the testbench

module tb_axi_rd_mem #(
    parameter int DATA_W    = 256,
    parameter int NUM_LANES = 2
) (
    input  logic                   clk,
    input  logic                   rst,
    input  logic                   arvalid,
    output logic                   arready,
    input  logic      [      39:0] araddr,
    input  logic      [       7:0] arlen,
    input  logic      [       2:0] arsize,
    input  logic      [       1:0] arburst,
    input  logic      [       3:0] arid,
    output logic                   rvalid,
    input  logic                   rready,
    output logic      [DATA_W-1:0] rdata,
    output logic      [       1:0] rresp,
    output logic                   rlast,
    output logic      [       3:0] rid,
           tb_ctl_if               ctl,
           tb_axil_if              axil
);

  import tb_pkg::*;

  localparam int BYTES = DATA_W / 8;
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(BYTES));
  localparam int PLANE_ALIGN = NUM_LANES == 3 ? 64 : 32;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int STAGE_FIRST = REG_Y_ADDR_LO;
  localparam int STAGE_WORDS = (REG_PROXY_TARGET - REG_Y_ADDR_LO) / 4 + 1;
  localparam int PLANES = 4;
  localparam int ALPHA_PLANE = 3;
  localparam int MAX_REPORTS = 8;

  typedef struct {
    logic [39:0]     addr;
    int unsigned     beats;
    logic [3:0]      id;
    longint unsigned due;
    int unsigned     number;
    bit              alpha;
    bit              second;
    bit              proxy;
    bit              marked_error;
  } burst_t;

  burst_t              bursts    [$];
  int unsigned         beat;
  int unsigned         accepted;
  int unsigned         alpha_accepted;
  int unsigned         second_accepted;
  int unsigned         proxy_accepted;
  int unsigned         proxy_passes;
  logic                beat_proxy;
  int unsigned         field_changes;
  int unsigned         field_changes_in_flight;
  logic                beat_second;
  int unsigned         completed;
  logic                beat_alpha;
  logic                beat_error;
  bit                  error_beat;
  bit                  error_held;
  logic        [511:0] line;
  logic        [ 39:0] beat_addr;
  bit                  trace;

  // Picture planes of every descriptor submitted since reset, taken from the
  // register writes on the AXI4-Lite port. The alpha plane (3) has no samples
  // unless the descriptor's alpha enable bit is set.
  typedef struct {
    longint unsigned low[PLANES];
    longint unsigned high[PLANES];
    longint unsigned stride[PLANES];
    longint unsigned line_bytes[PLANES];
    longint unsigned lines;
    bit              interlaced;
    bit              bottom_first;
    bit              proxy;
  } planes_t;

  logic        [11:0] lite_addr       [          $];
  logic        [35:0] lite_data       [          $];
  logic        [35:0] lite_beat;
  logic        [31:0] staging         [STAGE_WORDS];
  planes_t            submitted       [          $];
  int unsigned        active;
  int unsigned        outside_reads;
  int unsigned        outside_reports;
  int unsigned        beat_errors;
  int                 burst_plane;
  bit                 burst_second;
  bit                 burst_proxy;
  bit                 second_started  [          $];
  bit                 pass_started    [          $];

  initial trace = $test$plusargs("trace_axi");
  initial outside_reads = 0;
  initial outside_reports = 0;
  initial beat_errors = 0;

  function automatic longint unsigned beat_round(longint unsigned bytes);
    return (bytes + BYTES - 1) / BYTES * BYTES;
  endfunction

  function automatic longint unsigned stage_addr(int lo);
    return {staging[lo/4+1][7:0], staging[lo/4]};
  endfunction

  // Take the planes of the staged descriptor
  // Every line holds line_bytes of samples, 2 bytes a sample rounded up to a
  // whole beat, and the rest of its stride is padding that must not be read.
  // The span from low to high only names a miss in a report.
  function automatic planes_t staged_planes();
    planes_t         planes;
    longint unsigned width = staging[(REG_SIZE-STAGE_FIRST)/4][15:0];
    longint unsigned height = staging[(REG_SIZE-STAGE_FIRST)/4][31:16];
    bit              chroma444 = staging[(REG_FORMAT-STAGE_FIRST)/4][1:0] == 2'd1;
    bit              alpha = staging[(REG_FORMAT-STAGE_FIRST)/4][FORMAT_ALPHA];
    longint unsigned chroma_width = chroma444 ? width : (width + 1) / 2;
    planes.low[0] = stage_addr(REG_Y_ADDR_LO - STAGE_FIRST);
    planes.low[1] = stage_addr(REG_CB_ADDR_LO - STAGE_FIRST);
    planes.low[2] = stage_addr(REG_CR_ADDR_LO - STAGE_FIRST);
    planes.stride[0] = staging[(REG_Y_STRIDE-STAGE_FIRST)/4][23:0];
    planes.stride[1] = staging[(REG_C_STRIDE-STAGE_FIRST)/4][23:0];
    planes.stride[2] = planes.stride[1];
    planes.line_bytes[0] = beat_round(2 * width);
    planes.line_bytes[1] = beat_round(2 * chroma_width);
    planes.line_bytes[2] = planes.line_bytes[1];
    planes.low[ALPHA_PLANE] = stage_addr(REG_ALPHA_ADDR_LO - STAGE_FIRST);
    planes.stride[ALPHA_PLANE] = staging[(REG_ALPHA_STRIDE-STAGE_FIRST)/4][23:0];
    planes.line_bytes[ALPHA_PLANE] = alpha ? beat_round(2 * width) : 0;
    planes.lines = height;
    planes.interlaced = staging[(REG_FORMAT-STAGE_FIRST)/4][FORMAT_INTERLACED];
    planes.bottom_first = planes.interlaced &&
        staging[(REG_FORMAT-STAGE_FIRST)/4][FORMAT_BOTTOM_FIRST];
    for (int c = 0; c < PLANES; c++) begin
      planes.high[c] = planes.low[c];
      if (height != 0 && width != 0) begin
        planes.high[c] += planes.stride[c] * (height - 1) + planes.line_bytes[c];
      end
    end
    return planes;
  endfunction

  // Take the proxy planes of the staged descriptor, as its proxy pass reads them
  function automatic planes_t staged_proxy_planes();
    planes_t         planes;
    longint unsigned width = staging[(REG_SIZE-STAGE_FIRST)/4][15:0];
    longint unsigned height = staging[(REG_SIZE-STAGE_FIRST)/4][31:16];
    bit              chroma444 = staging[(REG_FORMAT-STAGE_FIRST)/4][1:0] == 2'd1;
    bit              alpha = staging[(REG_FORMAT-STAGE_FIRST)/4][FORMAT_ALPHA];
    bit              interlaced = staging[(REG_FORMAT-STAGE_FIRST)/4][FORMAT_INTERLACED];
    longint unsigned luma_width = proxy_width(int'(width));
    longint unsigned chroma_width = proxy_chroma_width(int'(width), chroma444);
    planes.low[0] = stage_addr(REG_PROXY_Y_ADDR_LO - STAGE_FIRST);
    planes.low[1] = stage_addr(REG_PROXY_CB_ADDR_LO - STAGE_FIRST);
    planes.low[2] = stage_addr(REG_PROXY_CR_ADDR_LO - STAGE_FIRST);
    planes.low[ALPHA_PLANE] = stage_addr(REG_PROXY_ALPHA_ADDR_LO - STAGE_FIRST);
    planes.stride[0] = staging[(REG_PROXY_Y_STRIDE-STAGE_FIRST)/4][23:0];
    planes.stride[1] = staging[(REG_PROXY_C_STRIDE-STAGE_FIRST)/4][23:0];
    planes.stride[2] = planes.stride[1];
    planes.stride[ALPHA_PLANE] = planes.stride[0];
    planes.line_bytes[0] = beat_round(2 * luma_width);
    planes.line_bytes[1] = beat_round(2 * chroma_width);
    planes.line_bytes[2] = planes.line_bytes[1];
    planes.line_bytes[ALPHA_PLANE] = alpha ? planes.line_bytes[0] : 0;
    planes.lines = width == 0 ? 0 : proxy_height(int'(height), interlaced);
    planes.interlaced = interlaced;
    planes.bottom_first = interlaced && staging[(REG_FORMAT-STAGE_FIRST)/4][FORMAT_BOTTOM_FIRST];
    planes.proxy = 1'b1;
    for (int c = 0; c < PLANES; c++) begin
      planes.high[c] = planes.low[c];
      if (planes.lines != 0) begin
        planes.high[c] += planes.stride[c] * (planes.lines - 1) + planes.line_bytes[c];
      end
    end
    return planes;
  endfunction

  // Publish the proxy planes to the write memory, with exact line lengths
  function automatic void publish_proxy_planes(planes_t planes);
    longint unsigned width = staging[(REG_SIZE-STAGE_FIRST)/4][15:0];
    bit chroma444 = staging[(REG_FORMAT-STAGE_FIRST)/4][1:0] == 2'd1;
    longint unsigned bytes[PLANES];
    bytes[0] = 2 * proxy_width(int'(width));
    bytes[1] = 2 * proxy_chroma_width(int'(width), chroma444);
    bytes[2] = bytes[1];
    bytes[ALPHA_PLANE] = planes.line_bytes[ALPHA_PLANE] == 0 ? 0 : bytes[0];
    for (int c = 0; c < PLANES; c++) begin
      if (bytes[c] == 0) continue;
      ctl.proxy_plane_low.push_back(planes.low[c]);
      ctl.proxy_plane_stride.push_back(planes.stride[c]);
      ctl.proxy_plane_bytes.push_back(bytes[c]);
      ctl.proxy_plane_lines.push_back(planes.lines);
      ctl.proxy_plane_key.push_back(planes.low[0]);
    end
  endfunction

  // Check the planes that a descriptor reads against the build's plane alignment
  function automatic bit planes_aligned(planes_t planes);
    for (int c = 0; c < PLANES; c++) begin
      if (planes.line_bytes[c] == 0) continue;
      if (planes.low[c] % PLANE_ALIGN != 0 || planes.stride[c] % PLANE_ALIGN != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Leave a descriptor that breaks the plane alignment no sample to read, because the block
  // rejects it before any memory traffic
  function automatic planes_t without_samples(planes_t planes);
    foreach (planes.line_bytes[c]) planes.line_bytes[c] = 0;
    return planes;
  endfunction

  // Apply one register write; a submit records the staged planes
  function automatic void lite_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe);
    int word = (int'({addr[11:2], 2'b00}) - STAGE_FIRST) / 4;
    if (strobe == 4'h0) return;
    if ({addr[11:2], 2'b00} == REG_SUBMIT) begin
      planes_t main_planes = staged_planes();
      planes_t proxy_planes;
      planes_t proxy_staged;
      bit proxy = staging[(REG_FORMAT-STAGE_FIRST)/4][FORMAT_PROXY];
      bit aligned = planes_aligned(main_planes);
      if (proxy) begin
        proxy_staged = staged_proxy_planes();
        proxy_planes = proxy_staged;
        aligned = aligned && planes_aligned(proxy_planes);
      end
      if (!aligned) begin
        main_planes  = without_samples(main_planes);
        proxy_planes = without_samples(proxy_planes);
      end
      submitted.push_back(main_planes);
      second_started.push_back(1'b0);
      pass_started.push_back(1'b0);
      count_submit(submitted[$]);

      // A proxy descriptor's second pass reads the proxy picture after the main pass
      if (proxy) begin
        submitted.push_back(proxy_planes);
        second_started.push_back(1'b0);
        pass_started.push_back(1'b0);
        count_submit(submitted[$]);
        publish_proxy_planes(proxy_staged);
      end
      if (trace) begin
        for (int c = 0; c < PLANES; c++) begin
          $display("[%0d] submit %0d plane %0d 0x%010h to 0x%010h", ctl.cycle,
                   submitted.size() - 1, c, submitted[$].low[c], submitted[$].high[c]);
        end
      end
    end else if (addr >= 12'(STAGE_FIRST) && word < STAGE_WORDS) begin
      for (int b = 0; b < 4; b++) begin
        if (strobe[b]) staging[word][8*b+:8] = data[8*b+:8];
      end
    end
  endfunction

  // Start the read count of a submitted descriptor
  function automatic void count_submit(planes_t planes);
    longint unsigned key = planes.low[0];
    longint unsigned beats = 0;
    for (int c = 0; c < PLANES; c++) beats += planes.line_bytes[c] / BYTES * planes.lines;
    ctl.read_expected[key] = beats;
    ctl.read_beats[key] = 0;
    ctl.read_submits[key] = ctl.read_submits.exists(key) ? ctl.read_submits[key] + 1 : 1;
  endfunction

  function automatic bit inside_planes(planes_t planes, longint unsigned low,
                                       longint unsigned high);
    for (int c = 0; c < PLANES; c++) begin
      if (planes.line_bytes[c] == 0) continue;
      if (low >= planes.low[c] && high <= planes.high[c]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Find the plane whose line samples hold one beat, or -1
  // A stride below the line's samples belongs to an invalid descriptor, whose
  // planes hold nothing that may be read.
  function automatic int beat_plane(planes_t planes, longint unsigned addr);
    longint unsigned offset;
    for (int c = 0; c < PLANES; c++) begin
      if (planes.stride[c] < planes.line_bytes[c] || planes.line_bytes[c] == 0) continue;
      if (addr < planes.low[c]) continue;
      offset = addr - planes.low[c];
      if (offset / planes.stride[c] >= planes.lines) continue;
      if (offset % planes.stride[c] + BYTES <= planes.line_bytes[c]) return c;
    end
    return -1;
  endfunction

  // Check every beat of a burst; the plane of its first beat goes to burst_plane
  function automatic bit inside_samples(planes_t planes, longint unsigned low, int unsigned beats);
    for (int unsigned b = 0; b < beats; b++) begin
      int plane = beat_plane(planes, low + longint'(b) * BYTES);
      if (plane < 0) return 1'b0;
      if (b == 0) burst_plane = plane;
    end
    return 1'b1;
  endfunction

  // Take the field of a burst of an interlaced frame from the parity of its first line, and
  // count the first burst of the second coded field, with the bursts then in flight
  function automatic void note_field(int index, longint unsigned low);
    planes_t planes = submitted[index];
    longint unsigned line = (low - planes.low[burst_plane]) / planes.stride[burst_plane];
    burst_second = planes.interlaced && line[0] != planes.bottom_first;
    if (!burst_second || second_started[index]) return;
    second_started[index] = 1'b1;
    field_changes++;
    if (accepted != completed) field_changes_in_flight++;
    if (trace) begin
      $display("[%0d] second field of submit %0d starts with %0d bursts in flight", ctl.cycle,
               index, accepted - completed);
    end
  endfunction

  // Check a read burst against the samples of the active frame's planes
  // Frames run in submission order, so a burst may move on to a later
  // descriptor but never back to an earlier one.
  function automatic void check_burst(logic [39:0] addr, int unsigned beats);
    longint unsigned low = longint'(addr) & ~longint'(BYTES - 1);
    longint unsigned high = low + longint'(beats) * BYTES;
    string           where = "outside the planes of every submitted descriptor";
    burst_plane  = -1;
    burst_second = 1'b0;
    burst_proxy  = 1'b0;
    for (int i = active; i < submitted.size(); i++) begin
      if (inside_samples(submitted[i], low, beats)) begin
        active = i;
        burst_proxy = submitted[i].proxy;
        if (burst_proxy && !pass_started[i]) begin
          pass_started[i] = 1'b1;
          proxy_passes++;
        end
        if (ctl.read_beats.exists(submitted[i].low[0])) begin
          ctl.read_beats[submitted[i].low[0]] += longint'(beats);
        end
        note_field(i, low);
        return;
      end
    end

    // Name the nearest miss
    burst_plane = -1;
    for (int i = 0; i < active && i < submitted.size(); i++) begin
      if (inside_samples(submitted[i], low, beats)) where = "in the planes of a finished frame";
    end
    for (int i = active; i < submitted.size(); i++) begin
      if (inside_planes(submitted[i], low, high)) begin
        where = $sformatf("in line padding of descriptor %0d, past the picture's samples", i);
      end
    end

    burst_plane = -1;
    outside_reads++;
    if (outside_reports < MAX_REPORTS) begin
      outside_reports++;
      $display("[%0d] FAIL read burst 0x%010h of %0d beats %s", ctl.cycle, addr, beats, where);
    end
  endfunction

  // Follow the register writes; AW and W pair up in order
  always @(posedge clk) begin
    if (rst) begin
      lite_addr.delete();
      lite_data.delete();
      submitted.delete();
      second_started.delete();
      pass_started.delete();
      ctl.proxy_plane_low.delete();
      ctl.proxy_plane_stride.delete();
      ctl.proxy_plane_bytes.delete();
      ctl.proxy_plane_lines.delete();
      ctl.proxy_plane_key.delete();
      ctl.proxy_written.delete();
      active = 0;
      ctl.read_beats.delete();
      ctl.read_expected.delete();
      ctl.read_submits.delete();
      foreach (staging[i]) staging[i] = '0;
    end else begin
      if (axil.awvalid && axil.awready) lite_addr.push_back(axil.awaddr);
      if (axil.wvalid && axil.wready) lite_data.push_back({axil.wstrb, axil.wdata});
      while (lite_addr.size() != 0 && lite_data.size() != 0) begin
        lite_beat = lite_data.pop_front();
        lite_write(lite_addr.pop_front(), lite_beat[31:0], lite_beat[35:32]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      // Drop every burst in flight
      bursts.delete();
      beat = 0;
      accepted = 0;
      completed = 0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      beat_alpha <= 1'b0;
      beat_error <= 1'b0;
      ctl.rd_error_waiting <= 1'b0;
      beat_second <= 1'b0;
      beat_proxy <= 1'b0;
      rresp <= RESP_OKAY;
      rid <= '0;
      rdata <= '0;
      ctl.ar_count <= 0;
      ctl.r_beats <= 0;
      ctl.r_bursts <= 0;
      ctl.rd_outstanding <= 0;
      ctl.alpha_ar_count <= 0;
      ctl.alpha_r_beats <= 0;
      ctl.alpha_errors <= 0;
      ctl.second_ar_count <= 0;
      ctl.second_r_beats <= 0;
      ctl.second_errors <= 0;
      ctl.field_changes <= 0;
      ctl.field_changes_in_flight <= 0;
      ctl.proxy_ar_count <= 0;
      ctl.proxy_r_beats <= 0;
      ctl.proxy_errors <= 0;
      ctl.proxy_passes <= 0;
      proxy_accepted = 0;
      proxy_passes = 0;
      alpha_accepted = 0;
      second_accepted = 0;
      field_changes = 0;
      field_changes_in_flight = 0;
    end else begin
      // Take a burst
      if (trace && arvalid && arready) begin
        $display("[%0d] AR 0x%010h len %0d", ctl.cycle, araddr, arlen);
      end
      if (arvalid && arready) begin
        bit alpha;
        bit marked;
        if (arsize != BEAT_SIZE || araddr % BYTES != 0) begin
          beat_errors++;
          if (beat_errors <= MAX_REPORTS) begin
            $display("[%0d] FAIL read burst 0x%010h of size %0d, expected size %0d on a %0d-byte beat",
                     ctl.cycle, araddr, arsize, BEAT_SIZE, BYTES);
          end
        end
        check_burst(araddr, int'(arlen) + 1);
        alpha = burst_plane == ALPHA_PLANE;
        marked = (alpha && int'(alpha_accepted) == ctl.rd_error_alpha_burst) ||
            (burst_second && int'(second_accepted) == ctl.rd_error_second_burst) ||
            (burst_proxy && int'(proxy_accepted) == ctl.rd_error_proxy_burst);
        bursts.push_back('{araddr, int'(arlen) + 1, arid, ctl.cycle + ctl.rd_latency, accepted,
                         alpha, burst_second, burst_proxy, marked});
        accepted = accepted + 1;
        if (burst_proxy) proxy_accepted = proxy_accepted + 1;
        if (alpha) alpha_accepted = alpha_accepted + 1;
        if (burst_second) second_accepted = second_accepted + 1;
      end

      // Retire a beat
      if (rvalid && rready && rlast) completed = completed + 1;
      if (rvalid && rready) ctl.r_beats <= ctl.r_beats + 1;
      if (rvalid && rready && beat_alpha) ctl.alpha_r_beats <= ctl.alpha_r_beats + 1;
      if (rvalid && rready && beat_second) ctl.second_r_beats <= ctl.second_r_beats + 1;
      if (rvalid && rready && beat_proxy) ctl.proxy_r_beats <= ctl.proxy_r_beats + 1;
      if (rvalid && rready && beat_error) ctl.rd_error_cycle <= ctl.cycle;

      // Present the next beat. The error beat goes out no earlier than its release cycle.
      ctl.rd_error_waiting <= 1'b0;
      if (!rvalid || rready) begin
        error_beat = bursts.size() != 0 &&
            (int'(bursts[0].number) == ctl.rd_error_burst || bursts[0].marked_error) &&
            (beat == ctl.rd_error_beat ||
             (beat + 1 == bursts[0].beats && ctl.rd_error_beat >= bursts[0].beats));
        error_held = error_beat && ctl.cycle + 1 < ctl.rd_error_release;
        if (error_held && bursts[0].due <= ctl.cycle) ctl.rd_error_waiting <= 1'b1;
        if (bursts.size() != 0 && bursts[0].due <= ctl.cycle &&
            ($urandom % 100) >= ctl.rd_gap_percent && !error_held) begin
          beat_addr = (bursts[0].addr & ~40'(BYTES - 1)) + 40'(beat * BYTES);
          tb_mem_read(beat_addr, BYTES, line);
          rvalid <= 1'b1;
          rdata  <= line[DATA_W-1:0];
          rid    <= bursts[0].id;
          rlast  <= beat + 1 == bursts[0].beats;
          beat_alpha <= bursts[0].alpha;
          beat_second <= bursts[0].second;
          beat_proxy <= bursts[0].proxy;
          beat_error <= error_beat;
          if (error_beat) begin
            rresp <= ctl.rd_error_resp;
            if (bursts[0].alpha) ctl.alpha_errors <= ctl.alpha_errors + 1;
            if (bursts[0].second) ctl.second_errors <= ctl.second_errors + 1;
            if (bursts[0].proxy) ctl.proxy_errors <= ctl.proxy_errors + 1;
            if (trace)
              $display(
                  "[%0d] R  error %0d on beat %0d of burst %0d",
                  ctl.cycle,
                  ctl.rd_error_resp,
                  beat,
                  bursts[0].number
              );
          end else begin
            rresp <= RESP_OKAY;
          end
          if (beat + 1 == bursts[0].beats) begin
            void'(bursts.pop_front());
            beat = 0;
          end else begin
            beat = beat + 1;
          end
        end else begin
          rvalid <= 1'b0;
        end
      end

      arready <= !ctl.ar_hold && ($urandom % 100) < ctl.ar_ready_percent;
      ctl.ar_count <= accepted;
      ctl.alpha_ar_count <= alpha_accepted;
      ctl.second_ar_count <= second_accepted;
      ctl.proxy_ar_count <= proxy_accepted;
      ctl.proxy_passes <= proxy_passes;
      ctl.field_changes <= field_changes;
      ctl.field_changes_in_flight <= field_changes_in_flight;
      ctl.r_bursts <= completed;
      ctl.rd_outstanding <= accepted - completed;
    end
  end

endmodule
