// Forward DCT testbench

module tb_rsl_dct;

  import "DPI-C" function void rsl_fdct_ref(
    input  int samples[64],
    output int coefs  [64]
  );

  localparam int TAG_W = 32;
  localparam int POINTS = 8;
  localparam int BLOCK = 64;
  localparam int MAX_BLOCKS = 10000;
  localparam int RING = 64;
  localparam int DRAIN_LIMIT = 200000;

  logic             clk;
  logic             rst;
  logic             flush;
  logic [      1:0] gate_en;
  logic [      1:0] active;
  logic             s_row_valid;
  logic             s_row_ready;
  logic [16*12-1:0] s_row_data;
  logic [TAG_W-1:0] s_row_tag;
  logic             m_coef_valid;
  logic             m_coef_ready;
  logic [ 8*32-1:0] m_coef_data;
  logic [      2:0] m_coef_col;
  logic [TAG_W-1:0] m_coef_tag;

  rsl_dct #(
      .TAG_W(TAG_W)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .flush       (flush),
      .gate_en     (gate_en),
      .active      (active),
      .s_row_valid (s_row_valid),
      .s_row_ready (s_row_ready),
      .s_row_data  (s_row_data),
      .s_row_tag   (s_row_tag),
      .m_coef_valid(m_coef_valid),
      .m_coef_ready(m_coef_ready),
      .m_coef_data (m_coef_data),
      .m_coef_col  (m_coef_col),
      .m_coef_tag  (m_coef_tag)
  );

  // Clock
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Power control keeps each gate open while its lane asks, and at random
  logic gate_extra;
  assign gate_en = active | {2{rst || flush || gate_extra}};

  // Controls set by the test sequence
  int            drive_pct;
  int            ready_pct;
  int            gate_pct;
  int            pair_limit;
  logic          restart;
  logic          force_offer;
  logic          tb_clear;
  logic          dump_enable;

  // Test blocks
  logic   [11:0] samples       [MAX_BLOCKS*BLOCK];
  int            block_count;
  int            dump_coefs    [MAX_BLOCKS*BLOCK];
  string         blocks_path;
  string         coefs_path;

  // Driver state
  int            pair_next;
  int            pair_row;

  // Scoreboard, pairs accepted whole and not yet seen at the output
  int            expected_pairs[               $];
  int            ring_tag      [            RING];
  int            ring_coefs    [            RING] [2*BLOCK];
  int            ring_block    [            RING];
  logic          ring_dump     [            RING];
  int            sink_col;
  int            pairs_out;
  int            beats_out;
  int            mismatches;

  // Rate counters
  longint        cycle;
  longint        first_accept;
  longint        last_accept;
  longint        first_beat;
  longint        last_beat;
  longint        rows_in;
  longint        ready_low;

  int            passed;
  int            failed;

  function automatic int pair_block(int pair);
    return (2 * pair) % block_count;
  endfunction

  function automatic logic [TAG_W-1:0] pair_tag(int pair);
    return (TAG_W'(pair) * 32'h9E3779B1) ^ 32'h5A5A0000;
  endfunction

  function automatic logic [16*12-1:0] pair_line(int pair, int row);
    logic [16*12-1:0] line;
    int               first;
    first = pair_block(pair);
    for (int i = 0; i < POINTS; i++) begin
      line[12*i+:12]          = samples[first*BLOCK+row*POINTS+i];
      line[12*(i+POINTS)+:12] = samples[(first+1)*BLOCK+row*POINTS+i];
    end
    return line;
  endfunction

  // Record the reference coefficients of a pair once its last row is in
  task automatic expect_pair(int pair);
    int slot;
    int input_block [BLOCK];
    int output_block[BLOCK];
    slot = pair % RING;
    for (int lane = 0; lane < 2; lane++) begin
      for (int i = 0; i < BLOCK; i++) begin
        input_block[i] = int'(samples[(pair_block(pair)+lane)*BLOCK+i]) - 2048;
      end
      rsl_fdct_ref(input_block, output_block);
      for (int i = 0; i < BLOCK; i++) begin
        ring_coefs[slot][lane*BLOCK+i] = output_block[i];
      end
    end
    ring_tag[slot]   = int'(pair_tag(pair));
    ring_block[slot] = pair_block(pair);
    ring_dump[slot]  = dump_enable;
    expected_pairs.push_back(pair);
  endtask

  // Drive rows
  always @(posedge clk) begin
    logic offer;
    int   row;
    int   pair;

    if (tb_clear) begin
      pair_next    <= 0;
      pair_row     <= 0;
      s_row_valid  <= 1'b0;
      rows_in      <= 0;
      ready_low    <= 0;
      first_accept <= -1;
      last_accept  <= 0;
    end else begin
      if (s_row_valid && s_row_ready) begin
        rows_in     <= rows_in + 1;
        last_accept <= cycle;
        if (first_accept < 0) begin
          first_accept <= cycle;
        end
        if (pair_row == POINTS - 1) begin
          expect_pair(pair_next);
        end
      end
      if (!s_row_ready && !rst && !flush) begin
        ready_low <= ready_low + 1;
      end

      if (restart) begin
        // Drop the pair in progress, the unit forgets its rows
        s_row_valid <= 1'b0;
        if (pair_row != 0) begin
          pair_next <= pair_next + 1;
        end
        pair_row <= 0;
      end else begin
        row  = pair_row;
        pair = pair_next;
        if (s_row_valid && s_row_ready) begin
          row = (pair_row + 1) % POINTS;
          if (row == 0) begin
            pair = pair_next + 1;
          end
        end
        pair_row  <= row;
        pair_next <= pair;
        if (s_row_valid && !s_row_ready) begin
          offer = 1'b1;
        end else begin
          offer = (pair < pair_limit) && (force_offer || ($urandom_range(99) < drive_pct));
        end
        s_row_valid <= offer;
        if (offer) begin
          s_row_data <= pair_line(pair, row);
          s_row_tag  <= pair_tag(pair);
        end else begin
          s_row_data <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
          s_row_tag  <= $urandom;
        end
      end
    end

    m_coef_ready <= ($urandom_range(99) < ready_pct);
    gate_extra   <= ($urandom_range(99) < gate_pct);
  end

  // Check coefficient beats
  always @(posedge clk) begin
    int slot;
    int errors;
    int got;
    int want;

    cycle <= cycle + 1;
    if (tb_clear) begin
      cycle      <= 0;
      sink_col   <= 0;
      pairs_out  <= 0;
      beats_out  <= 0;
      mismatches <= 0;
      first_beat <= -1;
      last_beat  <= 0;
      expected_pairs.delete();
    end else if (restart) begin
      expected_pairs.delete();
      sink_col <= 0;
    end else if (m_coef_valid && m_coef_ready) begin
      beats_out <= beats_out + 1;
      last_beat <= cycle;
      if (first_beat < 0) begin
        first_beat <= cycle;
      end
      if (expected_pairs.size() == 0) begin
        $display("ERROR: beat at cycle %0d with no pair expected", cycle);
        mismatches <= mismatches + 1;
      end else begin
        slot   = expected_pairs[0] % RING;
        errors = 0;
        if (int'(m_coef_col) != sink_col) begin
          errors++;
        end
        if (int'(m_coef_tag) != ring_tag[slot]) begin
          errors++;
        end
        for (int v = 0; v < POINTS; v++) begin
          for (int lane = 0; lane < 2; lane++) begin
            got  = int'($signed(m_coef_data[32*v+16*lane+:16]));
            want = ring_coefs[slot][lane*BLOCK+v*POINTS+sink_col];
            if (got != want) begin
              errors++;
            end
            if (ring_dump[slot]) begin
              dump_coefs[(ring_block[slot]+lane)*BLOCK+v*POINTS+sink_col] = got;
            end
          end
        end
        if (errors != 0) begin
          if (mismatches < 10) begin
            $display("ERROR: pair %0d column %0d: %0d mismatches (col %0d, tag %08x)",
                     expected_pairs[0], sink_col, errors, m_coef_col, m_coef_tag);
          end
          mismatches <= mismatches + 1;
        end
        if (sink_col == POINTS - 1) begin
          void'(expected_pairs.pop_front());
          pairs_out <= pairs_out + 1;
          sink_col  <= 0;
        end else begin
          sink_col <= sink_col + 1;
        end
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

  // Run until every pair up to the limit has left, or give up
  task automatic drain(output logic ok);
    int waited;
    waited = 0;
    while ((pair_next < pair_limit || expected_pairs.size() != 0 || s_row_valid) &&
           waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    ok = (waited < DRAIN_LIMIT);
    if (!ok) begin
      $display("ERROR: traffic did not drain, %0d pairs still expected", expected_pairs.size());
    end
  endtask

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
  task automatic disturb(string name, int events, logic use_reset);
    logic ok;
    logic taken;
    int   missed;
    int   start_pair;
    clear_counters();
    drive_pct  = 80;
    ready_pct  = 70;
    pair_limit = 40 * events;
    start_pair = pair_next;
    missed     = 0;
    for (int e = 0; e < events; e++) begin
      wait_cycles($urandom_range(300, 20));
      pulse(use_reset, $urandom_range(4, 2), taken);
      if (!taken) begin
        missed++;
      end
    end
    drain(ok);
    $display("%s: %0d events, %0d pairs out of %0d, %0d mismatches, %0d first rows refused", name,
             events, pairs_out, pair_next - start_pair, mismatches, missed);
    report(name, ok && mismatches == 0 && missed == 0 && pairs_out > 0);
  endtask

  initial begin
    logic   ok;
    int     fd;
    real    in_rate;
    real    out_rate;
    longint in_cycles;
    longint out_cycles;

    passed      = 0;
    failed      = 0;
    rst         = 1'b1;
    flush       = 1'b0;
    restart     = 1'b0;
    force_offer = 1'b0;
    tb_clear    = 1'b1;
    dump_enable = 1'b0;
    drive_pct   = 0;
    ready_pct   = 0;
    gate_pct    = 20;
    pair_limit  = 0;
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
    $readmemh(blocks_path, samples);
    block_count = MAX_BLOCKS;
    if ($isunknown(samples[MAX_BLOCKS*BLOCK-1])) begin
      $display("FAIL: %s does not hold %0d blocks", blocks_path, MAX_BLOCKS);
      $fatal(1);
    end
    $display("loaded %0d blocks from %s", block_count, blocks_path);

    wait_cycles(4);
    @(negedge clk);
    rst      = 1'b0;
    tb_clear = 1'b0;

    // Every block bit-exact under random valid and ready
    $display("bit-exact run: %0d blocks", block_count);
    dump_enable = 1'b1;
    drive_pct   = 75;
    ready_pct   = 75;
    pair_limit  = block_count / 2;
    drain(ok);
    dump_enable = 1'b0;
    $display("bit-exact run: %0d pairs out, %0d mismatching beats", pairs_out, mismatches);
    report("bit-exact against the C reference",
           ok && mismatches == 0 && pairs_out == block_count / 2);

    fd = $fopen(coefs_path, "w");
    for (int i = 0; i < block_count * BLOCK; i++) begin
      $fdisplay(fd, "%0d", dump_coefs[i]);
    end
    $fclose(fd);
    $display("wrote coefficients to %s", coefs_path);

    // Sustained rate without backpressure
    clear_counters();
    drive_pct  = 100;
    ready_pct  = 100;
    gate_pct   = 0;
    pair_limit = 2000;
    drain(ok);
    in_cycles  = last_accept - first_accept + 1;
    out_cycles = last_beat - first_beat + 1;
    in_rate    = 16.0 * real'(rows_in) / real'(in_cycles);
    out_rate   = 16.0 * real'(beats_out) / real'(out_cycles);
    $display("throughput: %0d rows in %0d cycles, %.3f samples per clock in, %.3f out", rows_in,
             in_cycles, in_rate, out_rate);
    report(
        "16 samples per clock sustained",
        ok && mismatches == 0 && ready_low == 0 && in_cycles == rows_in && out_cycles == beats_out);

    // Heavy output backpressure, the transpose fills and holds the input
    clear_counters();
    drive_pct  = 100;
    ready_pct  = 15;
    gate_pct   = 20;
    pair_limit = 300;
    drain(ok);
    $display("backpressure: %0d pairs out, input held %0d cycles", pairs_out, ready_low);
    report("heavy output backpressure", ok && mismatches == 0 && ready_low > 0);

    // Output stopped for long stretches
    clear_counters();
    drive_pct  = 90;
    ready_pct  = 100;
    pair_limit = 200;
    for (int stop = 0; stop < 10; stop++) begin
      wait_cycles($urandom_range(200, 20));
      ready_pct = 0;
      wait_cycles($urandom_range(300, 50));
      ready_pct = 100;
    end
    drain(ok);
    $display("output stops: %0d pairs out, input held %0d cycles", pairs_out, ready_low);
    report("long output stops", ok && mismatches == 0 && ready_low > 0);

    // Flush and reset in mid-traffic
    disturb("flush in mid-traffic", 20, 1'b0);
    disturb("reset in mid-traffic", 20, 1'b1);

    // Gates close whenever the lanes are idle
    clear_counters();
    drive_pct  = 10;
    ready_pct  = 50;
    gate_pct   = 0;
    pair_limit = 100;
    drain(ok);
    report("sparse traffic with idle gating", ok && mismatches == 0 && pairs_out == 100);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
