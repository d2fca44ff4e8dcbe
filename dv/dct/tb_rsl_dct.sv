// Forward DCT testbench

module tb_rsl_dct #(
    parameter int NUM_LANES = 2
);

  `include "rsl_defs.vh"
  `include "rsl_lanes.vh"

  import "DPI-C" function void rsl_fdct_ref(
    input  int samples[64],
    output int coefs  [64]
  );

  localparam int POINTS = 8;
  localparam int BLOCK = 64;
  localparam int MAX_BLOCKS = 10000;
  localparam int DRAIN_LIMIT = 200000;
  localparam int LINE_SAMPLES = 16;

  // Reference coefficients of one output block pair
  class pair_expect;
    int          low_block;
    int          high_block;
    logic [31:0] tag;
    logic        dump;
    int          low        [BLOCK];
    int          high       [BLOCK];
  endclass

  logic                 clk;
  logic                 rst;
  logic                 flush;
  logic                 cfg_chroma444;
  logic [NUM_LANES-1:0] gate_en;
  logic [NUM_LANES-1:0] active;
  logic                 s_row_valid;
  logic                 s_row_ready;
  logic [    ROW_W-1:0] s_row_data;
  logic [    TAG_W-1:0] s_row_tag;
  logic                 m_coef_valid;
  logic                 m_coef_ready;
  logic [     8*32-1:0] m_coef_data;
  logic [          2:0] m_coef_col;
  logic [    TAG_W-1:0] m_coef_tag;
  logic                 m_luma_valid;
  logic                 m_luma_ready;
  logic [     8*32-1:0] m_luma_data;
  logic [          2:0] m_luma_col;
  logic [    TAG_W-1:0] m_luma_tag;

  rsl_dct #(
      .TAG_W    (TAG_W),
      .NUM_LANES(NUM_LANES)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .cfg_chroma444(cfg_chroma444),
      .gate_en      (gate_en),
      .active       (active),
      .s_row_valid  (s_row_valid),
      .s_row_ready  (s_row_ready),
      .s_row_data   (s_row_data),
      .s_row_tag    (s_row_tag),
      .m_coef_valid (m_coef_valid),
      .m_coef_ready (m_coef_ready),
      .m_coef_data  (m_coef_data),
      .m_coef_col   (m_coef_col),
      .m_coef_tag   (m_coef_tag),
      .m_luma_valid (m_luma_valid),
      .m_luma_ready (m_luma_ready),
      .m_luma_data  (m_luma_data),
      .m_luma_col   (m_luma_col),
      .m_luma_tag   (m_luma_tag)
  );

  // Clock
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Power control keeps each gate open while its lane asks, and at random. The
  // third lane's gate can be held to its own requests alone.
  logic gate_extra;
  logic third_extra_off;
  logic [NUM_LANES-1:0] gate_extra_lanes;

  always_comb begin
    gate_extra_lanes = {NUM_LANES{rst || flush || gate_extra}};
    if (NUM_LANES == 3 && third_extra_off) begin
      gate_extra_lanes[NUM_LANES-1] = rst || flush;
    end
  end

  assign gate_en = active | gate_extra_lanes;

  // Controls set by the test sequence
  int                drive_pct;
  int                ready_pct;
  int                luma_ready_pct;
  int                gate_pct;
  int                offer_gap;
  int                group_limit;
  logic              restart;
  logic              force_offer;
  logic              tb_clear;
  logic              dump_enable;

  // Test blocks
  logic       [11:0] samples        [MAX_BLOCKS*BLOCK];
  int                block_count;
  int                dump_coefs     [MAX_BLOCKS*BLOCK];
  logic              dumped         [      MAX_BLOCKS];
  string             blocks_path;
  string             coefs_path;

  // Driver state. A group is the eight rows of one block pair, or on three
  // lanes in 4:4:4 the eight lines of a luma pair with its Cb and Cr blocks.
  int                group_next;
  int                group_row;
  int                holdoff;
  int                partial_events;

  // Scoreboard, block pairs accepted whole and not yet seen at the outputs
  pair_expect        coef_queue     [               $];
  pair_expect        luma_queue     [               $];
  int                coef_col;
  int                luma_col;
  int                coef_pairs_out;
  int                luma_pairs_out;
  int                coef_beats;
  int                luma_beats;
  int                mismatches;

  // Rate and power counters
  longint            cycle;
  longint            first_accept;
  longint            last_accept;
  longint            first_beat;
  longint            last_beat;
  longint            rows_in;
  longint            ready_low;
  longint            offer_waits;
  longint            third_active;
  longint            third_gate;
  longint            luma_stalls;
  longint            coef_stalls;

  int                passed;
  int                failed;

  function automatic logic planar();
    return NUM_LANES == 3 && cfg_chroma444;
  endfunction

  function automatic int group_blocks();
    return planar() ? 6 : 2;
  endfunction

  // Block k of a group: left and right luma, then Cb and Cr pairs in 4:4:4
  function automatic int group_block(int group, int k);
    return (group_blocks() * group + k) % block_count;
  endfunction

  function automatic logic [TAG_W-1:0] pair_tag(int group);
    return (TAG_W'(group) * 32'h9E3779B1) ^ 32'h5A5A0000;
  endfunction

  // Luma line tag as the fetch makes it: luma component, pair 0 or 1
  function automatic logic [TAG_W-1:0] luma_tag(int group);
    logic [TAG_W-1:0] tag;
    tag                           = pair_tag(group);
    tag[TAG_COMP]                 = 1'b0;
    tag[TAG_PAIR_LSB+:TAG_PAIR_W] = TAG_PAIR_W'(group % 2);
    tag[TAG_MB_LAST_PAIR]         = 1'b0;
    return tag;
  endfunction

  // Chroma pair 2p+half of luma pair p, the last of a macroblock being pair 3
  function automatic logic [TAG_W-1:0] chroma_tag(logic [TAG_W-1:0] tag, int half);
    int pair;
    pair                          = 2 * int'(tag[TAG_PAIR_LSB]) + half;
    tag[TAG_COMP]                 = 1'b1;
    tag[TAG_PAIR_LSB+:TAG_PAIR_W] = TAG_PAIR_W'(pair);
    tag[TAG_MB_LAST_PAIR]         = (pair == 3);
    return tag;
  endfunction

  function automatic logic [LINE_SAMPLES*12-1:0] block_line(int left, int right, int row);
    logic [LINE_SAMPLES*12-1:0] line;
    for (int i = 0; i < POINTS; i++) begin
      line[12*i+:12]          = samples[left*BLOCK+row*POINTS+i];
      line[12*(i+POINTS)+:12] = samples[right*BLOCK+row*POINTS+i];
    end
    return line;
  endfunction

  // Row beat: one line in slot 0, or luma, Cb and Cr lines in 4:4:4 on three
  // lanes. Slots that carry nothing hold noise.
  function automatic logic [ROW_W-1:0] noise_beat();
    logic [ROW_W-1:0] beat;
    for (int i = 0; i < ROW_W; i += 32) begin
      beat = {beat[ROW_W-33:0], $urandom};
    end
    return beat;
  endfunction

  function automatic logic [ROW_W-1:0] group_beat(int group, int row);
    logic [ROW_W-1:0] beat;
    beat = noise_beat();
    if (planar()) begin
      for (int plane = 0; plane < 3; plane++) begin
        beat[ROW_LINE_W*plane+:ROW_LINE_W] =
            block_line(group_block(group, 2 * plane), group_block(group, 2 * plane + 1), row);
      end
    end else begin
      beat[0+:ROW_LINE_W] = block_line(group_block(group, 0), group_block(group, 1), row);
    end
    return beat;
  endfunction

  function automatic logic [TAG_W-1:0] group_tag(int group);
    return planar() ? luma_tag(group) : pair_tag(group);
  endfunction

  function automatic pair_expect make_pair(int low_block, int high_block, logic [31:0] tag);
    pair_expect entry;
    int         input_block [BLOCK];
    int         output_block[BLOCK];
    entry            = new();
    entry.low_block  = low_block;
    entry.high_block = high_block;
    entry.tag        = tag;
    entry.dump       = dump_enable;
    for (int i = 0; i < BLOCK; i++) begin
      input_block[i] = int'(samples[low_block*BLOCK+i]) - 2048;
    end
    rsl_fdct_ref(input_block, output_block);
    entry.low = output_block;
    for (int i = 0; i < BLOCK; i++) begin
      input_block[i] = int'(samples[high_block*BLOCK+i]) - 2048;
    end
    rsl_fdct_ref(input_block, output_block);
    entry.high = output_block;
    return entry;
  endfunction

  // Record the reference coefficients of a group once its last row is in
  task automatic expect_group(int group);
    logic [TAG_W-1:0] tag;
    tag = group_tag(group);
    if (planar()) begin
      coef_queue.push_back(make_pair(
                           group_block(group, 2), group_block(group, 4), chroma_tag(tag, 0)));
      coef_queue.push_back(make_pair(
                           group_block(group, 3), group_block(group, 5), chroma_tag(tag, 1)));
      luma_queue.push_back(make_pair(group_block(group, 0), group_block(group, 1), tag));
    end else begin
      coef_queue.push_back(make_pair(group_block(group, 0), group_block(group, 1), tag));
    end
  endtask

  // Compare one beat with column col of the expected pair
  function automatic int beat_errors(pair_expect entry, int col, logic [8*32-1:0] data,
                                     logic [2:0] got_col, logic [TAG_W-1:0] got_tag);
    int errors;
    int got_low;
    int got_high;
    errors = 0;
    if (int'(got_col) != col) begin
      errors++;
    end
    if (got_tag !== entry.tag) begin
      errors++;
    end
    for (int v = 0; v < POINTS; v++) begin
      got_low  = int'($signed(data[32*v+:16]));
      got_high = int'($signed(data[32*v+16+:16]));
      if (got_low != entry.low[v*POINTS+col]) begin
        errors++;
      end
      if (got_high != entry.high[v*POINTS+col]) begin
        errors++;
      end
      if (entry.dump) begin
        dump_coefs[entry.low_block*BLOCK+v*POINTS+col]  = got_low;
        dump_coefs[entry.high_block*BLOCK+v*POINTS+col] = got_high;
        dumped[entry.low_block]                         = 1'b1;
        dumped[entry.high_block]                        = 1'b1;
      end
    end
    return errors;
  endfunction

  // Drive rows
  always @(posedge clk) begin
    logic offer;
    int   row;
    int   group;
    int   wait_left;

    if (tb_clear) begin
      group_next   <= 0;
      group_row    <= 0;
      holdoff      <= 0;
      s_row_valid  <= 1'b0;
      rows_in      <= 0;
      ready_low    <= 0;
      offer_waits  <= 0;
      first_accept <= -1;
      last_accept  <= 0;
    end else begin
      if (s_row_valid && s_row_ready) begin
        rows_in     <= rows_in + 1;
        last_accept <= cycle;
        if (first_accept < 0) begin
          first_accept <= cycle;
        end
        if (group_row == POINTS - 1) begin
          expect_group(group_next);
        end
      end
      if (!s_row_ready && !rst && !flush) begin
        ready_low <= ready_low + 1;
      end
      if (s_row_valid && !s_row_ready && !rst && !flush) begin
        offer_waits <= offer_waits + 1;
      end

      if (restart) begin
        // Drop the group in progress, the unit forgets its rows
        s_row_valid <= 1'b0;
        holdoff     <= 0;
        if (group_row != 0) begin
          group_next <= group_next + 1;
        end
        group_row <= 0;
      end else begin
        row   = group_row;
        group = group_next;
        if (s_row_valid && s_row_ready) begin
          row = (group_row + 1) % POINTS;
          if (row == 0) begin
            group = group_next + 1;
          end
          wait_left = offer_gap - 1;
        end else begin
          wait_left = (holdoff > 0) ? holdoff - 1 : 0;
        end
        group_row  <= row;
        group_next <= group;
        holdoff    <= wait_left;
        if (s_row_valid && !s_row_ready) begin
          offer = 1'b1;
        end else if (force_offer) begin
          offer = (group < group_limit);
        end else begin
          offer = (group < group_limit) && wait_left == 0 && ($urandom_range(99) < drive_pct);
        end
        s_row_valid <= offer;
        if (offer) begin
          if (!(s_row_valid && !s_row_ready)) begin
            s_row_data <= group_beat(group, row);
            s_row_tag  <= group_tag(group);
          end
        end else begin
          s_row_data <= noise_beat();
          s_row_tag  <= $urandom;
        end
      end
    end

    m_coef_ready <= ($urandom_range(99) < ready_pct);
    m_luma_ready <= ($urandom_range(99) < luma_ready_pct);
    gate_extra   <= ($urandom_range(99) < gate_pct);
  end

  // Check coefficient beats of both streams
  always @(posedge clk) begin
    int errors;

    cycle <= cycle + 1;
    if (tb_clear) begin
      cycle          <= 0;
      coef_col       <= 0;
      luma_col       <= 0;
      coef_pairs_out <= 0;
      luma_pairs_out <= 0;
      coef_beats     <= 0;
      luma_beats     <= 0;
      mismatches     <= 0;
      first_beat     <= -1;
      last_beat      <= 0;
      third_active   <= 0;
      third_gate     <= 0;
      coef_stalls    <= 0;
      luma_stalls    <= 0;
      coef_queue.delete();
      luma_queue.delete();
    end else if (restart) begin
      coef_queue.delete();
      luma_queue.delete();
      coef_col <= 0;
      luma_col <= 0;
    end else begin
      if (m_coef_valid && m_coef_ready || m_luma_valid && m_luma_ready) begin
        last_beat <= cycle;
        if (first_beat < 0) begin
          first_beat <= cycle;
        end
      end
      if (m_coef_valid && !m_coef_ready) begin
        coef_stalls <= coef_stalls + 1;
      end
      if (m_luma_valid && !m_luma_ready) begin
        luma_stalls <= luma_stalls + 1;
      end

      if (m_coef_valid && m_coef_ready) begin
        coef_beats <= coef_beats + 1;
        if (coef_queue.size() == 0) begin
          $display("ERROR: coefficient beat at cycle %0d with no pair expected", cycle);
          mismatches <= mismatches + 1;
        end else begin
          errors = beat_errors(coef_queue[0], coef_col, m_coef_data, m_coef_col, m_coef_tag);
          if (errors != 0) begin
            if (mismatches < 10) begin
              $display("ERROR: blocks %0d and %0d column %0d: %0d mismatches (col %0d, tag %08x)",
                       coef_queue[0].low_block, coef_queue[0].high_block, coef_col, errors,
                       m_coef_col, m_coef_tag);
            end
            mismatches <= mismatches + 1;
          end
          if (coef_col == POINTS - 1) begin
            void'(coef_queue.pop_front());
            coef_pairs_out <= coef_pairs_out + 1;
            coef_col       <= 0;
          end else begin
            coef_col <= coef_col + 1;
          end
        end
      end

      if (m_luma_valid && m_luma_ready) begin
        luma_beats <= luma_beats + 1;
        if (luma_queue.size() == 0) begin
          $display("ERROR: luma beat at cycle %0d with no pair expected", cycle);
          mismatches <= mismatches + 1;
        end else begin
          errors = beat_errors(luma_queue[0], luma_col, m_luma_data, m_luma_col, m_luma_tag);
          if (errors != 0) begin
            if (mismatches < 10) begin
              $display(
                  "ERROR: luma blocks %0d and %0d column %0d: %0d mismatches (col %0d, tag %08x)",
                  luma_queue[0].low_block, luma_queue[0].high_block, luma_col, errors, m_luma_col,
                  m_luma_tag);
            end
            mismatches <= mismatches + 1;
          end
          if (luma_col == POINTS - 1) begin
            void'(luma_queue.pop_front());
            luma_pairs_out <= luma_pairs_out + 1;
            luma_col       <= 0;
          end else begin
            luma_col <= luma_col + 1;
          end
        end
      end
    end

    // Watch the third lane's region outside reset and flush
    if (NUM_LANES == 3 && !tb_clear && !rst && !flush) begin
      if (active[NUM_LANES-1]) begin
        third_active <= third_active + 1;
      end
      if (gate_en[NUM_LANES-1]) begin
        third_gate <= third_gate + 1;
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic clear_counters();
    @(negedge clk);
    tb_clear = 1'b1;
    @(negedge clk);
    tb_clear = 1'b0;
  endtask

  // Set the test's traffic, on a drained unit
  task automatic setup(logic chroma444, int drive, int ready, int luma_ready, int gate, int gap,
                       int groups);
    @(negedge clk);
    cfg_chroma444  = chroma444;
    drive_pct      = drive;
    ready_pct      = ready;
    luma_ready_pct = luma_ready;
    gate_pct       = gate;
    offer_gap      = gap;
    clear_counters();
    group_limit = groups;
  endtask

  // Run until every group up to the limit has left, or give up
  task automatic drain(output logic ok);
    int waited;
    waited = 0;
    while ((group_next < group_limit || coef_queue.size() != 0 || luma_queue.size() != 0 ||
            s_row_valid) && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    ok = (waited < DRAIN_LIMIT);
    if (!ok) begin
      $display("ERROR: traffic did not drain, %0d and %0d pairs still expected", coef_queue.size(),
               luma_queue.size());
    end
  endtask

  function automatic logic outputs_whole(int groups);
    if (planar()) begin
      return coef_pairs_out == 2 * groups && luma_pairs_out == groups;
    end
    return coef_pairs_out == groups && luma_pairs_out == 0;
  endfunction

  task automatic report(string name, logic ok);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // Raise flush or reset for a few cycles, then offer a row in the first cycle after
  task automatic pulse(logic use_reset, int cycles, output logic taken);
    @(negedge clk);
    if (group_row != 0) begin
      partial_events++;
    end
    if (use_reset) begin
      rst = 1'b1;
    end else begin
      flush = 1'b1;
    end
    restart = 1'b1;
    repeat (cycles - 1) @(negedge clk);
    restart     = 1'b0;
    force_offer = 1'b1;
    @(negedge clk);
    rst         = 1'b0;
    flush       = 1'b0;
    force_offer = 1'b0;
    @(posedge clk);
    taken = s_row_valid && s_row_ready;
  endtask

  // Traffic with random flushes or resets in it
  task automatic disturb(string name, logic chroma444, int events, logic use_reset);
    logic ok;
    logic taken;
    int   missed;
    setup(chroma444, 80, 70, 70, 20, 1, 40 * events);
    missed         = 0;
    partial_events = 0;
    for (int e = 0; e < events; e++) begin
      wait_cycles($urandom_range(300, 20));
      pulse(use_reset, $urandom_range(4, 2), taken);
      if (!taken) begin
        missed++;
      end
    end
    drain(ok);
    $display(
        "%s: %0d events, %0d in mid-group, %0d and %0d pairs out of %0d groups, %0d mismatches, %0d first rows refused",
        name, events, partial_events, coef_pairs_out, luma_pairs_out, group_next, mismatches,
        missed);
    report(name,
           ok && mismatches == 0 && missed == 0 && coef_pairs_out > 0 &&
           partial_events > 0 && (!planar() || luma_pairs_out > 0));
  endtask

  // Backpressure on one output stream or both, the transpose fills and holds the input
  task automatic backpressure(string name, int ready, int luma_ready);
    logic ok;
    setup(1'b1, 100, ready, luma_ready, 20, 1, 200);
    drain(ok);
    $display(
        "%s: %0d and %0d pairs out, input held %0d cycles, stalls %0d on m_coef and %0d on m_luma",
        name, coef_pairs_out, luma_pairs_out, ready_low, coef_stalls, luma_stalls);
    report(name, ok && mismatches == 0 && outputs_whole(200
           ) && ready_low > 0 && (ready == 100 || coef_stalls > 0) &&
               (luma_ready == 100 || luma_stalls > 0));
  endtask

  // Write the dumped coefficients for scoring
  task automatic write_coefs();
    int fd;
    int missing;
    missing = 0;
    for (int b = 0; b < block_count; b++) begin
      if (!dumped[b]) begin
        missing++;
      end
    end
    fd = $fopen(coefs_path, "w");
    for (int i = 0; i < block_count * BLOCK; i++) begin
      $fdisplay(fd, "%0d", dump_coefs[i]);
    end
    $fclose(fd);
    $display("wrote coefficients to %s, %0d blocks missing", coefs_path, missing);
  endtask

  // Rate with the stream offering a beat every gap cycles and both outputs ready
  task automatic rate(string name, logic chroma444, int gap, int groups, real target);
    logic   ok;
    real    in_rate;
    real    out_rate;
    longint in_cycles;
    longint out_cycles;
    int     beat_samples;
    setup(chroma444, 100, 100, 100, 0, gap, groups);
    drain(ok);
    beat_samples = planar() ? 3 * LINE_SAMPLES : LINE_SAMPLES;
    in_cycles    = last_accept - first_accept + gap;
    out_cycles   = last_beat - first_beat + 1;
    in_rate      = real'(beat_samples) * real'(rows_in) / real'(in_cycles);
    out_rate     = real'(LINE_SAMPLES) * real'(coef_beats + luma_beats) / real'(out_cycles);
    $display("throughput: %0d rows in %0d cycles, %.3f samples per clock in, %.3f out", rows_in,
             in_cycles, in_rate, out_rate);
    report(name, ok && mismatches == 0 && outputs_whole(groups
           ) && offer_waits == 0 && in_cycles == gap * rows_in && in_rate >= target &&
               (planar() || out_cycles == coef_beats));
  endtask

  initial begin
    logic ok;

    passed          = 0;
    failed          = 0;
    rst             = 1'b1;
    flush           = 1'b0;
    cfg_chroma444   = 1'b0;
    restart         = 1'b0;
    force_offer     = 1'b0;
    tb_clear        = 1'b1;
    dump_enable     = 1'b0;
    third_extra_off = 1'b0;
    drive_pct       = 0;
    ready_pct       = 0;
    luma_ready_pct  = 0;
    gate_pct        = 20;
    offer_gap       = 1;
    group_limit     = 0;
    void'($urandom(20261220));

    // Load blocks
    if (!$value$plusargs("blocks=%s", blocks_path)) begin
      $display("FAIL: +blocks=<file> missing");
      $fatal(1);
    end
    if (!$value$plusargs("coefs=%s", coefs_path)) begin
      $display("FAIL: +coefs=<file> missing");
      $fatal(1);
    end
    for (int i = 0; i < MAX_BLOCKS * BLOCK; i++) begin
      samples[i] = 12'hxxx;
    end
    for (int b = 0; b < MAX_BLOCKS; b++) begin
      dumped[b] = 1'b0;
    end
    $readmemh(blocks_path, samples);
    block_count = MAX_BLOCKS;
    if ($isunknown(samples[MAX_BLOCKS*BLOCK-1])) begin
      $display("FAIL: %s does not hold %0d blocks", blocks_path, MAX_BLOCKS);
      $fatal(1);
    end
    $display("loaded %0d blocks from %s, %0d lanes", block_count, blocks_path, NUM_LANES);

    wait_cycles(4);
    @(negedge clk);
    rst      = 1'b0;
    tb_clear = 1'b0;

    if (NUM_LANES == 2) begin
      // Every block bit-exact under random valid and ready
      $display("bit-exact run: %0d blocks", block_count);
      dump_enable = 1'b1;
      setup(1'b0, 75, 75, 75, 20, 1, block_count / 2);
      drain(ok);
      dump_enable = 1'b0;
      $display("bit-exact run: %0d pairs out, %0d mismatching beats", coef_pairs_out, mismatches);
      report("bit-exact against the C reference",
             ok && mismatches == 0 && coef_pairs_out == block_count / 2);
      write_coefs();

      rate("16 samples per clock sustained", 1'b0, 1, 2000, 16.0);

      // Heavy output backpressure, the transpose fills and holds the input
      setup(1'b0, 100, 15, 100, 20, 1, 300);
      drain(ok);
      $display("backpressure: %0d pairs out, input held %0d cycles", coef_pairs_out, ready_low);
      report("heavy output backpressure", ok && mismatches == 0 && ready_low > 0);
    end else begin
      // Every block bit-exact in 4:4:4 under random valid and ready on both streams
      $display("bit-exact run: %0d blocks in 4:4:4", block_count);
      dump_enable = 1'b1;
      setup(1'b1, 75, 75, 75, 20, 1, (block_count + 5) / 6);
      drain(ok);
      dump_enable = 1'b0;
      $display("bit-exact run: %0d chroma and %0d luma pairs out, %0d mismatching beats",
               coef_pairs_out, luma_pairs_out, mismatches);
      report("bit-exact in 4:4:4 against the C reference", ok && mismatches == 0 && outputs_whole(
             (block_count + 5) / 6));
      write_coefs();

      rate("24 samples per clock in 4:4:4, a beat every other cycle", 1'b1, 2, 1000, 24.0);

      // The lanes, not the stream, limit a beat offered in every cycle
      setup(1'b1, 100, 100, 100, 0, 1, 500);
      drain(ok);
      $display("beat in every cycle: %0d rows in %0d cycles, %.3f samples per clock in", rows_in,
               last_accept - first_accept + 1,
               48.0 * real'(rows_in) / real'(last_accept - first_accept + 1));
      report("4:4:4 offered in every cycle", ok && mismatches == 0 && outputs_whole(500));

      backpressure("backpressure on m_coef", 15, 100);
      backpressure("backpressure on m_luma", 100, 15);
      backpressure("backpressure on both streams", 20, 20);

      // An odd number of 4:2:2 pairs leaves the banks swapped for the next 4:4:4 run
      third_extra_off = 1'b1;
      setup(1'b0, 75, 75, 75, 20, 1, 1001);
      drain(ok);
      third_extra_off = 1'b0;
      $display("4:2:2 on three lanes: %0d pairs out, third lane active %0d and enabled %0d cycles",
               coef_pairs_out, third_active, third_gate);
      report("4:2:2 on three lanes with the third region idle",
             ok && mismatches == 0 && outputs_whole(1001) && third_active == 0 && third_gate == 0);

      rate("16 samples per clock in 4:2:2 on three lanes", 1'b0, 1, 1000, 16.0);
      rate("4:4:4 after an odd 4:2:2 run", 1'b1, 2, 101, 24.0);
    end

    // Output stopped for long stretches
    setup(planar(), 90, 100, 100, 20, 1, 200);
    for (int stop = 0; stop < 10; stop++) begin
      wait_cycles($urandom_range(200, 20));
      ready_pct      = 0;
      luma_ready_pct = 0;
      wait_cycles($urandom_range(300, 50));
      ready_pct      = 100;
      luma_ready_pct = 100;
    end
    drain(ok);
    $display("output stops: %0d and %0d pairs out, input held %0d cycles", coef_pairs_out,
             luma_pairs_out, ready_low);
    report("long output stops", ok && mismatches == 0 && ready_low > 0);

    // Flush and reset in mid-traffic
    disturb("flush in mid-traffic", planar(), 20, 1'b0);
    disturb("reset in mid-traffic", planar(), 20, 1'b1);
    if (NUM_LANES == 3) begin
      disturb("flush in mid-traffic in 4:2:2", 1'b0, 10, 1'b0);
    end

    // Gates close whenever the lanes are idle
    setup(NUM_LANES == 3, 10, 50, 50, 0, 1, 100);
    drain(ok);
    report("sparse traffic with idle gating", ok && mismatches == 0 && outputs_whole(100));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
