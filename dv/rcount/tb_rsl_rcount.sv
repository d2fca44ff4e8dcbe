// Counter bank against the reference model's slice sizes

module tb_rsl_rcount #(
    parameter int NUM_COUNTERS = 8
);

  `include "rsl_defs.vh"

  localparam int SLOTS = 16;
  localparam int KINDS = 8;
  localparam int LATENCY_LIMIT = 24;
  // Longer than the bank's drain plus a late enable, so the gates close in the pause
  localparam int PAUSE_CYCLES = 60;

  import "DPI-C" function void tb_matrix_set(
    input int kind,
    input int seed
  );
  import "DPI-C" function int tb_matrix(
    input int component,
    input int index
  );
  import "DPI-C" function void tb_slice_make(
    input int slot,
    input int kind,
    input int n_y,
    input int n_c,
    input int field_scan_used,
    input int seed
  );
  import "DPI-C" function int tb_raster(
    input int field_scan_used,
    input int p
  );
  import "DPI-C" function int tb_field_scan_check();
  import "DPI-C" function int tb_slice_coef(
    input int slot,
    input int component,
    input int index
  );
  import "DPI-C" function int tb_slice_expect(
    input int slot,
    input int scale,
    input int component
  );

  typedef struct {
    int       slot;
    int       mbs;
    int       n_y;
    int       n_c;
    int       slice;
    bit       round;
    bit       frame_last;
    bit       field;
    bit [6:0] scale[NUM_COUNTERS];
  } pass_t;

  logic                              clk;
  logic                              rst;
  logic                              flush;
  logic        [   NUM_COUNTERS-1:0] gate_en;
  logic        [   NUM_COUNTERS-1:0] gate_reg;
  logic        [   NUM_COUNTERS-1:0] active;
  logic                              idle;
  logic        [              511:0] matrix_y;
  logic        [              511:0] matrix_c;
  logic                              s_scale_valid;
  logic                              s_scale_ready;
  logic        [ NUM_COUNTERS*7-1:0] s_scale_data;
  logic                              s_scan_valid;
  logic                              s_scan_ready;
  logic        [           8*32-1:0] s_scan_data;
  logic        [               79:0] s_scan_tag;
  logic                              m_size_valid;
  logic                              m_size_ready;
  logic        [NUM_COUNTERS*32-1:0] m_size_data;
  logic        [               17:0] m_size_slice;
  logic                              m_size_round;
  logic                              m_size_frame_last;

  pass_t                             scale_queue           [$];
  pass_t                             beat_queue            [$];
  pass_t                             expect_queue          [$];
  int                                gate_mode;
  int                                gap_percent;
  int                                stall_percent;
  int                                scale_gap_percent;
  int                                pause_percent;
  int                                paused_gated_cycles;
  int                                passes_checked;
  int                                values_checked;
  int                                failures;
  int                                stall_cycles;
  int                                max_latency;
  int                                slice_count;
  int                                flush_passes;
  longint                            cycle;
  bit                                drop_traffic;
  int                                epoch;
  logic                              s_scale_ready_sampled;
  logic                              s_scan_ready_sampled;
  int unsigned                       rng;

  rsl_rcount #(
      .NUM_COUNTERS(NUM_COUNTERS)
  ) u_dut (
      .clk              (clk),
      .rst              (rst),
      .flush            (flush),
      .gate_en          (gate_en),
      .active           (active),
      .idle             (idle),
      .cfg_matrix_y     (matrix_y),
      .cfg_matrix_c     (matrix_c),
      .s_scale_valid    (s_scale_valid),
      .s_scale_ready    (s_scale_ready),
      .s_scale_data     (s_scale_data),
      .s_scan_valid     (s_scan_valid),
      .s_scan_ready     (s_scan_ready),
      .s_scan_data      (s_scan_data),
      .s_scan_tag       (s_scan_tag),
      .m_size_valid     (m_size_valid),
      .m_size_ready     (m_size_ready),
      .m_size_data      (m_size_data),
      .m_size_slice     (m_size_slice),
      .m_size_round     (m_size_round),
      .m_size_frame_last(m_size_frame_last)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return pick(0, 99) < percent;
  endfunction

  // Clock enables as the power controller gives them: one cycle late, at
  // once, or always on, with random extra cycles
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      gate_reg[counter] <= active[counter] || chance(5);
    end
  end

  always @(*) begin
    case (gate_mode)
      0: gate_en = gate_reg | {NUM_COUNTERS{rst || flush}};
      1: gate_en = active | {NUM_COUNTERS{rst || flush}};
      default: gate_en = {NUM_COUNTERS{1'b1}};
    endcase
  end

  // Scale records
  initial begin
    s_scale_valid = 1'b0;
    s_scale_data  = '0;
    forever begin
      @(posedge clk);
      #1;
      if (s_scale_valid && s_scale_ready_sampled) begin
        s_scale_valid = 1'b0;
        if (scale_queue.size() != 0) void'(scale_queue.pop_front());
      end
      if (drop_traffic) begin
        s_scale_valid = 1'b0;
      end else if (!s_scale_valid && scale_queue.size() != 0 && !chance(scale_gap_percent)) begin
        for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
          s_scale_data[7*counter+:7] = scale_queue[0].scale[counter];
        end
        s_scale_valid = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    s_scale_ready_sampled <= s_scale_ready;
    s_scan_ready_sampled  <= s_scan_ready;
  end

  // Scan beats of each pass
  task automatic beat_tag(input pass_t pass, input int component, input int beat, input int beats,
                          output logic [79:0] tag, output logic [8*32-1:0] data);
    int n;
    int base;
    n = component ? pass.n_c : pass.n_y;
    base = 16 * beat;
    tag = '0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      tag[SCAN_RASTER_LSB+SCAN_RASTER_W*pair+:SCAN_RASTER_W] =
          6'(tb_raster(int'(pass.field), (base + 2 * pair) / n));
    end
    tag[SCAN_FIELD] = pass.field;
    tag[SCAN_SLICE_LSB+:SLICE_W] = 18'(pass.slice);
    tag[SCAN_COMP] = component[0];
    tag[SCAN_SLICE_FIRST] = component == 0 && beat == 0;
    tag[SCAN_SLICE_LAST] = component == 1 && beat == beats - 1;
    tag[SCAN_COMP_FIRST] = beat == 0;
    tag[SCAN_COMP_LAST] = beat == beats - 1;
    tag[SCAN_FRAME_LAST] = pass.frame_last;
    tag[SCAN_ROUND] = pass.round;
    tag[SCAN_MBS_LSB+:SCAN_MBS_W] = 4'(pass.mbs);
    for (int lane = 0; lane < LANES; lane++) begin
      data[COEF_W*lane+:COEF_W] = 16'(tb_slice_coef(pass.slot, component, base + lane));
    end
  endtask

  initial begin
    pass_t pass;
    logic [79:0] tag;
    logic [8*32-1:0] data;
    int beats;
    int pass_epoch;
    s_scan_valid = 1'b0;
    s_scan_data  = '0;
    s_scan_tag   = '0;
    forever begin
      @(posedge clk);
      #1;
      if (beat_queue.size() == 0 || drop_traffic) continue;
      pass = beat_queue[0];
      pass_epoch = epoch;
      for (int component = 0; component < 2 && epoch == pass_epoch; component++) begin
        beats = 4 * (component ? pass.n_c : pass.n_y);
        for (int beat = 0; beat < beats && epoch == pass_epoch; beat++) begin
          if (chance(pause_percent)) begin
            s_scan_valid = 1'b0;
            repeat (PAUSE_CYCLES) begin
              @(posedge clk);
              #1;
            end
          end
          while (chance(
              gap_percent
          ) && epoch == pass_epoch) begin
            s_scan_valid = 1'b0;
            @(posedge clk);
            #1;
          end
          if (epoch != pass_epoch) break;
          beat_tag(pass, component, beat, beats, tag, data);
          s_scan_tag   = tag;
          s_scan_data  = data;
          s_scan_valid = 1'b1;
          do begin
            @(posedge clk);
            #1;
          end while (!s_scan_ready_sampled && epoch == pass_epoch);
          s_scan_valid = 1'b0;
          if (epoch != pass_epoch) break;
        end
      end
      if (epoch == pass_epoch) void'(beat_queue.pop_front());
      else s_scan_valid = 1'b0;
    end
  end

  // Count refusals, note last beats and check every size record
  longint last_beat_cycles[$];
  longint head_cycle;
  bit head_seen;
  always @(posedge clk) begin
    if (rst || flush) begin
      last_beat_cycles.delete();
      head_seen <= 1'b0;
    end else begin
      if (s_scan_valid && !s_scan_ready && gap_percent == 0 && stall_percent == 0 &&
          scale_gap_percent == 0 && (u_dut.record_valid || u_dut.pass_open_reg)) begin
        stall_cycles++;
      end
      if (u_dut.pass_open_reg && active == '0) begin
        paused_gated_cycles++;
      end
      if (s_scan_valid && s_scan_ready && s_scan_tag[SCAN_SLICE_LAST]) begin
        last_beat_cycles.push_back(cycle);
      end
      if (m_size_valid && !head_seen) begin
        head_cycle = cycle;
      end
      head_seen <= m_size_valid && !m_size_ready;
      if (m_size_valid && m_size_ready) begin
        check_record(last_beat_cycles.size() != 0 ? last_beat_cycles.pop_front() : -1);
      end
    end
  end

  initial begin
    m_size_ready = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      m_size_ready = !chance(stall_percent);
    end
  end

  task automatic check_record(longint last_cycle);
    pass_t want;
    int luma;
    int chroma;
    int latency;
    if (expect_queue.size() == 0) begin
      $display("size record for slice %0d with no pass outstanding", m_size_slice);
      failures++;
      return;
    end
    want = expect_queue.pop_front();
    if (m_size_slice != 18'(want.slice) || m_size_round != want.round ||
        m_size_frame_last != want.frame_last) begin
      $display("record tags slice %0d round %0d last %0d, expected %0d %0d %0d", m_size_slice,
               m_size_round, m_size_frame_last, want.slice, want.round, want.frame_last);
      failures++;
    end
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      luma   = tb_slice_expect(want.slot, int'(want.scale[counter]), 0);
      chroma = tb_slice_expect(want.slot, int'(want.scale[counter]), 1);
      if (m_size_data[32*counter+SIZE_LUMA_LSB+:16] != 16'(luma) ||
          m_size_data[32*counter+SIZE_CHROMA_LSB+:16] != 16'(chroma)) begin
        if (failures < 20) begin
          $display("slice %0d counter %0d scale %0d: luma %0d chroma %0d, expected %0d %0d",
                   want.slice, counter, want.scale[counter],
                   m_size_data[32*counter+SIZE_LUMA_LSB+:16],
                   m_size_data[32*counter+SIZE_CHROMA_LSB+:16], luma, chroma);
        end
        failures++;
      end
      values_checked++;
    end
    if (last_cycle >= 0 && stall_percent == 0) begin
      latency = int'((head_seen ? head_cycle : cycle) - last_cycle);
      if (latency > max_latency) max_latency = latency;
    end
    passes_checked++;
  endtask

  // Queue one slice counted at the given scale records
  task automatic queue_slice(int kind, int mbs, bit chroma444, int records, int scale_mode,
                             bit frame_last, bit field = 1'b0);
    pass_t pass;
    int slot;
    slot = slice_count % SLOTS;
    pass.slot = slot;
    pass.mbs = mbs;
    pass.n_y = 4 * mbs;
    pass.n_c = chroma444 ? 8 * mbs : 4 * mbs;
    pass.slice = slice_count;
    pass.frame_last = frame_last;
    pass.field = field;
    tb_slice_make(slot, kind, pass.n_y, pass.n_c, int'(field), slice_count * 7919 + kind);
    for (int record = 0; record < records; record++) begin
      pass.round = record[0];
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        case (scale_mode)
          0: pass.scale[counter] = 7'((record * NUM_COUNTERS + counter) % NUM_SCALES + 1);
          1: pass.scale[counter] = chance(15) ? 7'd0 : 7'(pick(1, NUM_SCALES));
          default: pass.scale[counter] = 7'(pick(1, 2));
        endcase
      end
      scale_queue.push_back(pass);
      beat_queue.push_back(pass);
      expect_queue.push_back(pass);
    end
    slice_count++;
  endtask

  task automatic wait_drained(int limit);
    int waited;
    waited = 0;
    while ((expect_queue.size() != 0 || beat_queue.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (40) @(posedge clk);
    if (expect_queue.size() != 0) begin
      $display("%0d passes never reported", expect_queue.size());
      failures++;
      expect_queue.delete();
    end
    if (!idle) begin
      $display("bank not idle after its passes");
      failures++;
    end
  endtask

  task automatic load_matrix(int kind, int seed);
    tb_matrix_set(kind, seed);
    for (int index = 0; index < 64; index++) begin
      matrix_y[8*index+:8] = 8'(tb_matrix(0, index));
      matrix_c[8*index+:8] = 8'(tb_matrix(1, index));
    end
  endtask

  task automatic report(string phase);
    $display("%s: %0d passes, %0d counts checked, %0d failures", phase, passes_checked,
             values_checked, failures);
  endtask

  // Drop the traffic in flight at a flush or reset
  task automatic interrupt(bit use_reset);
    @(posedge clk);
    #1;
    drop_traffic = 1'b1;
    epoch++;
    if (use_reset) rst = 1'b1;
    else flush = 1'b1;
    @(posedge clk);
    #1;
    if (use_reset) begin
      repeat (2) @(posedge clk);
      #1;
    end
    scale_queue.delete();
    beat_queue.delete();
    expect_queue.delete();
    s_scan_valid  = 1'b0;
    s_scale_valid = 1'b0;
    repeat (pick(
        0, 1
    )) begin
      @(posedge clk);
      #1;
    end
    rst = 1'b0;
    flush = 1'b0;
    drop_traffic = 1'b0;
  endtask

  initial begin
    int all_records;
    rng = 32'h1234_5678 + NUM_COUNTERS;
    all_records = NUM_SCALES / NUM_COUNTERS;
    cycle = 0;
    rst = 1'b1;
    flush = 1'b0;
    drop_traffic = 1'b0;
    epoch = 0;
    gate_mode = 0;
    gap_percent = 0;
    stall_percent = 0;
    scale_gap_percent = 0;
    pause_percent = 0;
    paused_gated_cycles = 0;
    failures = 0;
    passes_checked = 0;
    values_checked = 0;
    stall_cycles = 0;
    max_latency = 0;
    slice_count = 0;
    load_matrix(0, 1);
    repeat (4) @(posedge clk);
    #1 rst = 1'b0;
    $display("bank of %0d counters", NUM_COUNTERS);

    // Every kind at every scale, back to back
    for (int kind = 0; kind < KINDS; kind++) begin
      queue_slice(kind, 1, 1'b0, all_records, 0, 1'b0);
      queue_slice(kind, 8, 1'b1, all_records, 0, 1'b0);
      queue_slice(kind, 3, 1'b0, all_records, 0, kind == KINDS - 1);
      wait_drained(200000);
    end
    report("kinds at all scales");
    if (stall_cycles != 0) begin
      $display("%0d stall cycles with no backpressure", stall_cycles);
      failures++;
    end

    // Checkerboards at scale 1 and other matrices
    for (int matrix = 1; matrix < 4; matrix++) begin
      load_matrix(matrix, matrix + 10);
      queue_slice(2, 2, 1'b1, all_records, 0, 1'b0);
      queue_slice(4, 4, 1'b0, all_records, 0, 1'b0);
      queue_slice(7, 1, 1'b1, 2, 2, 1'b0);
      wait_drained(200000);
    end
    report("matrices");

    // Field scan, every kind at every scale, with a matrix that tells the two scans apart
    if (tb_field_scan_check() != 0) begin
      $display("field scan table is not ordered by 2u + v");
      failures++;
    end
    load_matrix(1, 21);
    for (int kind = 0; kind < KINDS; kind++) begin
      queue_slice(kind, 1, 1'b0, all_records, 0, 1'b0, 1'b1);
      queue_slice(kind, 8, 1'b1, all_records, 0, 1'b0, 1'b1);
      queue_slice(kind, 3, 1'b0, all_records, 0, kind == KINDS - 1, 1'b1);
      wait_drained(200000);
    end
    report("field scan at all scales");

    // Switch scans between single-macroblock slices while every counter's gate is closed
    for (int slice = 0; slice < 12; slice++) begin
      gate_mode = slice % 2;
      queue_slice(pick(0, KINDS - 1), 1, pick(0, 1), 1, 1, slice == 11, slice[1]);
      wait_drained(200000);
      repeat (PAUSE_CYCLES) @(posedge clk);
      if (active != '0) begin
        $display("counters still active %0d cycles after slice %0d", PAUSE_CYCLES, slice);
        failures++;
      end
    end
    report("scan switches with the gates closed");

    // Random slices, scales, gaps, backpressure and clock enables
    load_matrix(0, 1);
    for (int slice = 0; slice < 160; slice++) begin
      bit field;
      field = chance(50);
      gate_mode = pick(0, 2);
      gap_percent = pick(0, 2) * 10;
      stall_percent = pick(0, 3) * 20;
      scale_gap_percent = pick(0, 1) * 30;
      queue_slice(pick(0, KINDS - 1), pick(1, 8), pick(0, 1), pick(1, 2), 1, chance(20), field);
      if (slice % 4 == 3) wait_drained(200000);
      if (slice % 40 == 39) report("random");
    end
    wait_drained(200000);

    // Long pauses inside passes, in which every counter must close its gate and keep its state
    pause_percent = 2;
    paused_gated_cycles = 0;
    for (int slice = 0; slice < 24; slice++) begin
      gate_mode = slice % 2;
      gap_percent = 0;
      stall_percent = 0;
      scale_gap_percent = 0;
      queue_slice(pick(0, KINDS - 1), pick(1, 8), pick(0, 1), pick(1, 2), 1, slice == 23);
      if (slice % 4 == 3) wait_drained(200000);
    end
    wait_drained(200000);
    pause_percent = 0;
    report("pauses inside passes");
    $display("%0d cycles inside a pass with every counter inactive", paused_gated_cycles);
    if (paused_gated_cycles == 0) begin
      $display("no pass paused with its counters inactive");
      failures++;
    end

    // Flush and reset in mid-pass, then carry on
    for (int attempt = 0; attempt < 8; attempt++) begin
      gate_mode = attempt % 3;
      gap_percent = 10;
      stall_percent = 20;
      scale_gap_percent = 0;
      queue_slice(pick(0, KINDS - 1), pick(1, 8), pick(0, 1), 2, 1, 1'b0);
      repeat (pick(5, 300)) @(posedge clk);
      interrupt(attempt[0]);

      // Offer the next record in the first cycle after the reset or flush
      queue_slice(pick(0, KINDS - 1), pick(1, 4), pick(0, 1), 2, 1, 1'b1);
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        s_scale_data[7*counter+:7] = scale_queue[0].scale[counter];
      end
      s_scale_valid = 1'b1;
      @(posedge clk);
      #1;
      if (!s_scale_ready_sampled) begin
        $display("scale record refused in the first cycle after %s",
                 attempt[0] ? "reset" : "flush");
        failures++;
      end
      wait_drained(200000);
    end
    report("flush and reset");

    $display("largest latency from last beat to size record: %0d cycles", max_latency);
    if (max_latency > LATENCY_LIMIT || max_latency == 0) begin
      $display("latency outside 1 to %0d cycles", LATENCY_LIMIT);
      failures++;
    end
    $display("%0d passed, %0d failed", values_checked - failures, failures);
    if (failures != 0) $fatal(1, "FAIL");
    $finish;
  end

endmodule
