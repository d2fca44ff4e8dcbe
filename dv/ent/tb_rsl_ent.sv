// Entropy coder testbench

module tb_rsl_ent #(
    parameter int NUM_LANES = 2
);

  import "DPI-C" function void ent_tb_init(input int seed);
  import "DPI-C" function int ent_tb_slice_new(
    input int slice,
    input int kind,
    input int mbs,
    input int chroma444
  );
  import "DPI-C" function int ent_tb_blocks(
    input int slice,
    input int comp
  );
  import "DPI-C" function int ent_tb_level(
    input int slice,
    input int comp,
    input int index
  );
  import "DPI-C" function int ent_tb_expected_byte(
    input int slice,
    input int index
  );
  import "DPI-C" function int ent_tb_random(input int n);
  import "DPI-C" function int ent_tb_raster(
    input int field_scan_used,
    input int p
  );

  localparam int LANES = 8 * NUM_LANES;
  localparam int LEVEL_W = 15;
  localparam int TAG_TAIL = 3 * LANES;
  localparam int TAG_W = TAG_TAIL + 32;
  localparam int PAD_GROUP_LANES = 8;
  localparam int SLICE_W = 18;
  localparam int SLICE_MASK = (1 << SLICE_W) - 1;
  localparam int SLOTS = 256;
  localparam int QUEUE_BEATS = 96;
  localparam int GATE_HOLD = 12;
  localparam int HOLD_MIN = 16;
  localparam int HOLD_SPREAD = 48;

  localparam int KIND_RANDOM = 0;
  localparam int KIND_CHECKER = 1;
  localparam int KIND_ZERO = 2;
  localparam int KIND_SPARSE = 3;
  localparam int KIND_DCT = 4;
  localparam int KIND_MIXED = 5;

  // Scan tag fields after the raster indices
  localparam int SCAN_SLICE_LSB = TAG_TAIL + 0;
  localparam int SCAN_COMP = TAG_TAIL + 18;
  localparam int SCAN_SLICE_FIRST = TAG_TAIL + 19;
  localparam int SCAN_SLICE_LAST = TAG_TAIL + 20;
  localparam int SCAN_COMP_FIRST = TAG_TAIL + 21;
  localparam int SCAN_COMP_LAST = TAG_TAIL + 22;
  localparam int SCAN_FRAME_LAST = TAG_TAIL + 23;
  localparam int SCAN_MBS_LSB = TAG_TAIL + 25;
  localparam int SCAN_FIELD = TAG_TAIL + 29;
  localparam int SCAN_PAD_LSB = TAG_TAIL + 30;

  typedef struct {
    logic [LANES*LEVEL_W-1:0] data;
    logic [TAG_W-1:0]         tag;
  } beat_t;

  typedef struct {
    int slice;
    int bytes;
  } expect_t;

  logic                             clk;
  logic                             rst;
  logic                             flush;
  logic                             gate_en;
  logic                             active;
  logic                             idle;
  logic                             s_level_valid;
  logic                             s_level_ready;
  logic         [LANES*LEVEL_W-1:0] s_level_data;
  logic         [        TAG_W-1:0] s_level_tag;
  logic                             m_word_valid;
  logic                             m_word_ready;
  logic         [            255:0] m_word_data;
  logic         [              5:0] m_word_bytes;
  logic                             m_word_last;
  logic         [             17:0] m_word_slice;

  beat_t                            beats             [$];
  expect_t                          expected          [$];
  byte unsigned                     received          [$];
  int                               gap_percent;
  int                               ready_percent;
  int                               gate_timer;
  bit                               hold_words;
  bit                               hold_low;
  int                               ready_timer;
  int                               passed;
  int                               failed;
  int                               next_slice;
  int                               cycle;
  int                               words;
  int                               stall_cycles;
  int                               offer_cycles;
  int                               accepted_beats;
  int                               start_cycle;
  int                               last_word_cycle;
  int                               quiet;
  bit                               slice_bad;
  bit                               in_slice;
  int                               corner_long_tail;
  int                               corner_spill;
  int                               corner_full_last;
  int                               corner_one_word;
  int                               corner_lane_stall;
  int                               corner_short_wait;
  int                               corner_pad_one;
  int                               corner_wide_chunk;
  int                               longest_chunk;
  int                               corner_pad_two;

  rsl_ent #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .gate_en      (gate_en),
      .active       (active),
      .idle         (idle),
      .s_level_valid(s_level_valid),
      .s_level_ready(s_level_ready),
      .s_level_data (s_level_data),
      .s_level_tag  (s_level_tag),
      .m_word_valid (m_word_valid),
      .m_word_ready (m_word_ready),
      .m_word_data  (m_word_data),
      .m_word_bytes (m_word_bytes),
      .m_word_last  (m_word_last),
      .m_word_slice (m_word_slice)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Open the gate like the power unit: while busy, in reset or flush, and a while after
  always @(posedge clk) begin
    cycle++;
    if (rst || flush || active) begin
      gate_timer <= GATE_HOLD;
      gate_en    <= 1'b1;
    end else if (gate_timer != 0) begin
      gate_timer <= gate_timer - 1;
      gate_en    <= 1'b1;
    end else begin
      gate_en <= 1'b0;
    end
  end

  // Offer queued beats with random gaps, holding each until taken
  always @(posedge clk) begin
    if (rst || flush) begin
      s_level_valid <= 1'b0;
    end else begin
      if (s_level_valid && s_level_ready) begin
        void'(beats.pop_front());
      end
      if (s_level_valid && !s_level_ready) begin
        s_level_valid <= 1'b1;
      end else if (beats.size() != 0 && ent_tb_random(100) >= gap_percent) begin
        s_level_valid <= 1'b1;
        s_level_data  <= beats[0].data;
        s_level_tag   <= beats[0].tag;
      end else begin
        s_level_valid <= 1'b0;
      end
    end
  end

  // Random backpressure on the words
  // The draw is made every cycle, held or not, because moving it changes the stimulus of
  // every phase before the held one.
  always @(posedge clk) begin
    m_word_ready <= ent_tb_random(100) < ready_percent && !hold_low;
  end

  // Hold the words for long stretches with short releases between
  always @(posedge clk) begin
    if (!hold_words) begin
      hold_low    <= 1'b0;
      ready_timer <= 0;
    end else if (ready_timer != 0) begin
      ready_timer <= ready_timer - 1;
    end else if (!hold_low) begin
      hold_low    <= 1'b1;
      ready_timer <= HOLD_MIN + ent_tb_random(HOLD_SPREAD);
    end else begin
      hold_low    <= 1'b0;
      ready_timer <= ent_tb_random(3);
    end
  end

  // Throughput counters
  always @(posedge clk) begin
    if (!rst && !flush) begin
      if (s_level_valid) begin
        offer_cycles++;
        if (!s_level_ready) begin
          stall_cycles++;
        end
      end
      if (s_level_valid && s_level_ready) begin
        accepted_beats++;
      end
      if (m_word_valid && m_word_ready) begin
        words++;
        last_word_cycle = cycle;
      end
    end
  end

  // Corners of the word assembly that the phases must reach
  always @(posedge clk) begin
    if (!rst && !flush) begin
      if (u_dut.u_word.drain_reg && u_dut.u_word.fill_reg > 10'd256) corner_long_tail++;
      if (!u_dut.u_word.drain_reg && u_dut.u_word.fill_reg >= 10'd256) corner_spill++;
      if (m_word_valid && m_word_ready && m_word_last && m_word_bytes == 6'd32) corner_full_last++;
      if (m_word_valid && m_word_ready && m_word_last && !in_slice) corner_one_word++;
      if (!u_dut.ce_reg[0] && s_level_valid) corner_lane_stall++;
      if (u_dut.u_word.s_valid && !u_dut.u_word.drain_reg && u_dut.u_word.fill_reg < 10'd256 &&
          u_dut.u_word.s_slice_last && u_dut.u_word.padded < 11'd256 && !u_dut.u_word.out_ready)
        corner_short_wait++;
      if (u_dut.fifo_valid && u_dut.pop && int'(u_dut.word_length) > 512) corner_wide_chunk++;
      if (u_dut.fifo_valid && u_dut.pop && int'(u_dut.word_length) > longest_chunk)
        longest_chunk = int'(u_dut.word_length);
      if (m_word_valid && m_word_ready) in_slice = !m_word_last;
    end else begin
      in_slice = 1'b0;
    end
  end

  // Compare every slice with the reference bytes
  always @(posedge clk) begin
    if (rst || flush) begin
      slice_bad = 1'b0;
    end else if (m_word_valid && m_word_ready) begin
      if (expected.size() == 0) begin
        $display("  word for slice %0d with no slice expected", m_word_slice);
        failed++;
      end else begin
        if (m_word_slice != expected[0].slice[SLICE_W-1:0]) begin
          if (!slice_bad) begin
            $display("  word slice %0d, expected %0d", m_word_slice,
                     expected[0].slice & SLICE_MASK);
          end
          slice_bad = 1'b1;
        end
        if (m_word_bytes == 0 || m_word_bytes > 32 || (!m_word_last && m_word_bytes != 32)) begin
          if (!slice_bad) begin
            $display("  slice %0d: word of %0d bytes, last %0d", expected[0].slice, m_word_bytes,
                     m_word_last);
          end
          slice_bad = 1'b1;
        end
        for (int k = 0; k < int'(m_word_bytes) && k < 32; k++) begin
          received.push_back(m_word_data[8*k+:8]);
        end
        if (m_word_last) begin
          check_slice(expected[0], slice_bad);
          void'(expected.pop_front());
          received.delete();
          slice_bad = 1'b0;
        end
      end
    end
  end

  function automatic void check_slice(input expect_t item, input bit bad_words);
    int mismatches = 0;
    int first_bad = -1;
    if (bad_words) begin
      failed++;
      return;
    end
    if (received.size() != item.bytes) begin
      $display("  slice %0d: %0d bytes, expected %0d", item.slice, received.size(), item.bytes);
      failed++;
      return;
    end
    for (int k = 0; k < item.bytes; k++) begin
      if (received[k] != byte'(ent_tb_expected_byte(item.slice, k))) begin
        if (first_bad < 0) first_bad = k;
        mismatches++;
      end
    end
    if (mismatches != 0) begin
      $display("  slice %0d: %0d of %0d bytes differ, first at byte %0d", item.slice, mismatches,
               item.bytes, first_bad);
      failed++;
    end else begin
      passed++;
    end
  endfunction

  // Queue one slice's beats in scan order, the tag carrying each pair's raster index in the
  // zigzag or, on odd slices, the field scan. On three lanes the last beat of a component
  // is padded in groups of 8 levels, which carry random levels and raster indices.
  task automatic queue_slice(input int kind, input int mbs, input int chroma444,
                             input bit frame_last);
    int    slice = next_slice;
    int    bytes;
    int    blocks;
    int    count;
    int    levels;
    int    pad;
    int    index;
    beat_t beat;
    expect_t item;
    while (beats.size() > QUEUE_BEATS || expected.size() > SLOTS / 2) @(posedge clk);
    bytes = ent_tb_slice_new(slice, kind, mbs, chroma444);
    item.slice = slice;
    item.bytes = bytes;
    expected.push_back(item);
    for (int comp = 0; comp < 2; comp++) begin
      blocks = ent_tb_blocks(slice, comp);
      levels = 64 * blocks;
      count  = (levels + LANES - 1) / LANES;
      pad    = (LANES * count - levels) / PAD_GROUP_LANES;
      if (pad == 1) corner_pad_one++;
      if (pad == 2) corner_pad_two++;
      for (int b = 0; b < count; b++) begin
        beat.tag = '0;
        for (int i = 0; i < LANES; i++) begin
          index = LANES * b + i;
          beat.data[LEVEL_W*i+:LEVEL_W] = index < levels ? LEVEL_W'(ent_tb_level(slice, comp, index))
              : LEVEL_W'(ent_tb_random(1 << LEVEL_W));
        end
        for (int j = 0; j < LANES / 2; j++) begin
          index = LANES * b + 2 * j;
          beat.tag[6*j+:6] = index < levels ? 6'(ent_tb_raster(slice % 2, index / blocks))
              : 6'(ent_tb_random(2) * ent_tb_random(64));
        end
        if (b == count - 1) beat.tag[SCAN_PAD_LSB+:2] = 2'(pad);
        beat.tag[SCAN_FIELD] = slice[0];
        beat.tag[SCAN_SLICE_LSB+:SLICE_W] = SLICE_W'(slice);
        beat.tag[SCAN_COMP] = comp[0];
        beat.tag[SCAN_SLICE_FIRST] = (comp == 0 && b == 0);
        beat.tag[SCAN_SLICE_LAST] = (comp == 1 && b == count - 1);
        beat.tag[SCAN_COMP_FIRST] = (b == 0);
        beat.tag[SCAN_COMP_LAST] = (b == count - 1);
        beat.tag[SCAN_FRAME_LAST] = frame_last;
        beat.tag[SCAN_MBS_LSB+:4] = 4'(mbs);
        beats.push_back(beat);
      end
    end
    next_slice++;
  endtask

  function automatic int pick_kind(input int kind);
    if (kind != KIND_MIXED) return kind;
    case (ent_tb_random(
        8
    ))
      0: return KIND_ZERO;
      1, 2: return KIND_SPARSE;
      default: return KIND_RANDOM;
    endcase
  endfunction

  task automatic queue_slices(input int count, input int kind, input int mbs_fixed);
    int mbs;
    for (int n = 0; n < count; n++) begin
      mbs = mbs_fixed != 0 ? mbs_fixed : (1 << ent_tb_random(4));
      queue_slice(pick_kind(kind), mbs, ent_tb_random(2), n == count - 1);
    end
  endtask

  task automatic drain(input int limit);
    int waited = 0;
    while ((beats.size() != 0 || expected.size() != 0 || s_level_valid) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      $display("  timeout with %0d beats and %0d slices outstanding", beats.size(),
               expected.size());
      failed++;
      beats.delete();
      expected.delete();
    end
  endtask

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("  ok %s", what);
    end else begin
      failed++;
      $display("  FAIL %s", what);
    end
  endtask

  task automatic reset_counters();
    words = 0;
    stall_cycles = 0;
    offer_cycles = 0;
    accepted_beats = 0;
    start_cycle = cycle;
    last_word_cycle = 0;
  endtask

  task automatic run_phase(input string name, input int count, input int kind, input int mbs,
                           input int gaps, input int ready);
    int before_pass = passed;
    int before_fail = failed;
    $display("phase %s: %0d slices, gaps %0d%%, ready %0d%%", name, count, gaps, ready);
    gap_percent   = gaps;
    ready_percent = ready;
    @(posedge clk);
    reset_counters();
    queue_slices(count, kind, mbs);
    drain(200000);
    $display("  %0d passed, %0d failed", passed - before_pass, failed - before_fail);
  endtask

  // Flush or reset at a random beat inside a slice, then carry on
  task automatic interrupt_slice(input bit use_reset);
    int stop_at;
    queue_slices(3, KIND_MIXED, 0);
    stop_at = 8 + ent_tb_random(40);
    while (accepted_beats < stop_at) @(posedge clk);
    repeat (ent_tb_random(12)) @(posedge clk);
    @(negedge clk);
    if (use_reset) rst = 1'b1;
    else flush = 1'b1;
    beats.delete();
    expected.delete();
    received.delete();
    repeat (use_reset ? 3 : 1) @(negedge clk);
    rst   = 1'b0;
    flush = 1'b0;
    @(posedge clk);
    check(idle && !m_word_valid, use_reset ? "idle after reset" : "idle after flush");
    quiet = 0;
    repeat (40) begin
      @(posedge clk);
      if (m_word_valid) quiet++;
    end
    check(quiet == 0, "no word after the drop");
  endtask

  initial begin
    int  seed = 1;
    real rate;
    real stall_share;
    real beat_rate;
    int  held_pass;
    int  held_fail;
    void'($value$plusargs("seed=%d", seed));
    ent_tb_init(seed);
    corner_long_tail = 0;
    corner_spill = 0;
    corner_full_last = 0;
    corner_one_word = 0;
    corner_lane_stall = 0;
    corner_short_wait = 0;
    corner_pad_one = 0;
    corner_wide_chunk = 0;
    longest_chunk = 0;
    corner_pad_two = 0;
    passed = 0;
    failed = 0;
    next_slice = 0;
    cycle = 0;
    gate_timer = 0;
    hold_words = 1'b0;
    ready_timer = 0;
    gap_percent = 0;
    ready_percent = 100;
    rst = 1'b1;
    flush = 1'b0;
    gate_en = 1'b1;
    s_level_valid = 1'b0;
    reset_counters();
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // Realistic slices at full rate
    run_phase("random", 160, KIND_MIXED, 0, 0, 100);
    beat_rate = real'(accepted_beats) / real'(offer_cycles);
    $display("  %0d beats in %0d offered cycles, %0.3f beats per clock", accepted_beats,
             offer_cycles, beat_rate);
    check(beat_rate >= 0.95, "random slices at 0.95 beats per clock or more");

    run_phase("random with backpressure", 200, KIND_MIXED, 0, 25, 70);
    run_phase("sparse, narrow slices", 200, KIND_SPARSE, 1, 10, 90);
    run_phase("all-zero blocks", 40, KIND_ZERO, 0, 0, 60);

    // Longest codes at full output rate
    run_phase("checkerboard levels", 32, KIND_CHECKER, 0, 0, 100);
    rate = real'(words) / real'(last_word_cycle - start_cycle + 1);
    stall_share = real'(stall_cycles) / real'(offer_cycles);
    $display(
        "  %0d words in %0d cycles: %0.3f words per clock, input stalled %0.1f%% of offered cycles",
        words, last_word_cycle - start_cycle + 1, rate, 100.0 * stall_share);
    $display("  %0.3f clocks per word, %0d stalled cycles of %0d offered", 1.0 / rate, stall_cycles,
             offer_cycles);
    check(rate >= 0.9, "checkerboard at 0.9 words per clock or more");

    run_phase("checkerboard at scale 1", 24, KIND_DCT, 0, 0, 100);
    rate = real'(words) / real'(last_word_cycle - start_cycle + 1);
    stall_share = real'(stall_cycles) / real'(offer_cycles);
    $display("  %0.3f words per clock, input stalled %0.1f%% of offered cycles", rate,
             100.0 * stall_share);
    $display("  %0.3f clocks per word, %0d stalled cycles of %0d offered", 1.0 / rate, stall_cycles,
             offer_cycles);
    run_phase("checkerboard with backpressure", 24, KIND_CHECKER, 0, 15, 50);

    // Idle gaps long enough to close the gate
    $display("phase gated: slices with idle gaps");
    gap_percent   = 0;
    ready_percent = 100;
    for (int n = 0; n < 8; n++) begin
      queue_slices(1, KIND_MIXED, 0);
      drain(20000);
      repeat (GATE_HOLD + 10 + ent_tb_random(20)) @(posedge clk);
      check(!gate_en, "gate closed while idle");
    end

    // Drops in mid-slice
    $display("phase flush and reset in mid-slice");
    gap_percent   = 10;
    ready_percent = 80;
    for (int n = 0; n < 4; n++) begin
      reset_counters();
      interrupt_slice(1'b0);
      run_phase("after flush", 6, KIND_MIXED, 0, 10, 80);
    end
    for (int n = 0; n < 2; n++) begin
      reset_counters();
      interrupt_slice(1'b1);
      run_phase("after reset", 6, KIND_MIXED, 0, 10, 80);
    end

    // Hold the words long enough that a short last word waits for room
    $display("phase held words: 80 one-macroblock slices, ready low for %0d to %0d cycles at a time",
             HOLD_MIN, HOLD_MIN + HOLD_SPREAD - 1);
    held_pass     = passed;
    held_fail     = failed;
    gap_percent   = 0;
    ready_percent = 100;
    hold_words    = 1'b1;
    queue_slices(40, KIND_SPARSE, 1);
    queue_slices(40, KIND_MIXED, 1);
    drain(200000);
    hold_words = 1'b0;
    $display("  %0d passed, %0d failed", passed - held_pass, failed - held_fail);

    $display(
        "corners: %0d two-word tails, %0d spilled words, %0d full last words, %0d one-word slices, %0d lane stalls, %0d short last words held",
        corner_long_tail, corner_spill, corner_full_last, corner_one_word, corner_lane_stall,
        corner_short_wait);
    check(corner_long_tail != 0, "a slice tail of two words");
    check(corner_spill != 0, "a word spilled from a long chunk");
    check(corner_full_last != 0, "a slice ending on a full word");
    check(corner_one_word != 0, "a slice of one word");
    check(corner_lane_stall != 0, "lanes stalled by a full chunk FIFO");
    check(corner_short_wait != 0, "a short last word held by a full word output");
    if (NUM_LANES == 3) begin
      $display("padding: %0d components end on one padded group, %0d on two", corner_pad_one,
               corner_pad_two);
      check(corner_pad_one != 0, "a last beat with one padded group");
      check(corner_pad_two != 0, "a last beat with two padded groups");
      $display("wide chunks: %0d of more than 512 bits, longest %0d bits", corner_wide_chunk,
               longest_chunk);
      check(corner_wide_chunk != 0, "a chunk of more than 512 bits");
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $display("FAIL");
      $fatal(1, "coder test failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
