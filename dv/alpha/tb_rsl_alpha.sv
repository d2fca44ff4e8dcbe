// Alpha coder testbench

module tb_rsl_alpha #(
    parameter int MAX_SLICE_MB = 8
);

  `include "rsl_defs.vh"

  import "DPI-C" function void alpha_tb_init(input int seed);
  import "DPI-C" function int alpha_tb_random(input int n);
  import "DPI-C" function int alpha_tb_slots();
  import "DPI-C" function void alpha_tb_frame(
    input int kind,
    input int width,
    input int height,
    input int depth
  );
  import "DPI-C" function int alpha_tb_slice(
    input int slice,
    input int mb_x,
    input int mb_y,
    input int mbs
  );
  import "DPI-C" function int alpha_tb_sample(
    input int slice,
    input int index
  );
  import "DPI-C" function int alpha_tb_byte(
    input int slice,
    input int index
  );
  import "DPI-C" function void alpha_tb_tally(input int slice);
  import "DPI-C" function int alpha_tb_stat(
    input int which,
    input int index
  );

  localparam int LINE_W = 16 * SAMPLE_W;
  localparam int WORD_BYTES = ALPHA_WORD_W / 8;
  localparam int GATE_HOLD = 16;
  localparam int IDLE_LIMIT = 48;
  localparam int SHOWN_LIMIT = 20;
  localparam int MAX_LOG2 = $clog2(MAX_SLICE_MB);

  localparam int KIND_NOISE = 0;
  localparam int KIND_OPAQUE = 1;
  localparam int KIND_TRANSPARENT = 2;
  localparam int KIND_MATTE = 3;
  localparam int KIND_LONGEST = 4;
  localparam int KIND_SMOOTH = 5;
  localparam int KIND_SPARSE = 6;
  localparam int KIND_HALF = 7;
  localparam int KIND_NO_END = 8;
  localparam int KIND_MIXED = 9;
  localparam int KIND_CHECKER = 10;
  localparam int KIND_LONG_RUNS = 11;
  localparam int KIND_RUN_STATES = 12;
  localparam int KIND_HALF_CHECKER = 13;
  localparam int NUM_KINDS = 14;

  localparam int STAT_SLICES = 0;
  localparam int STAT_TOKENS = 1;
  localparam int STAT_TOKEN_ESCAPES = 2;
  localparam int STAT_END_RUNS = 3;
  localparam int STAT_END_ESCAPES = 4;
  localparam int STAT_LONGEST = 5;
  localparam int STAT_RUN_STATE = 6;
  localparam int STAT_VALUE_STATE = 7;
  localparam int STAT_NO_END_RUN = 8;
  localparam int STAT_ONLY_END_RUN = 9;
  localparam int STAT_MAX_BYTES = 10;

  localparam int STOP_MID_SLICE = 0;
  localparam int STOP_MID_WORDS = 1;
  localparam int STOP_BUFFER_FULL = 2;
  localparam int STOP_FILL_WAITS = 3;

  typedef struct {
    logic [LINE_W-1:0]      data;
    logic [ALPHA_TAG_W-1:0] tag;
  } line_t;

  typedef struct {
    int slice;
    int bytes;
    int group;
  } record_t;

  string kind_names[NUM_KINDS] = '{
      "noise",
      "flat opaque",
      "flat transparent",
      "hard matte",
      "longest codes",
      "soft matte",
      "sparse steps",
      "all-zero values",
      "no end run",
      "mixed tiles",
      "checkerboard",
      "long runs",
      "run state climb",
      "half-range checkerboard"
  };
  string stop_names[4] = '{"mid-slice", "mid-word-stream", "buffer full", "fill waiting"};

  logic clk;
  logic rst;
  logic flush;
  logic coder_gate_en;
  logic buffer_gate_en;
  logic coder_active;
  logic buffer_active;
  logic idle;
  logic frame_start;
  logic cfg_alpha;
  logic cfg_depth12;
  logic s_line_valid;
  logic s_line_ready;
  logic [LINE_W-1:0] s_line_data;
  logic [ALPHA_TAG_W-1:0] s_line_tag;
  logic m_size_valid;
  logic m_size_ready;
  logic [13:0] m_size_bytes;
  logic [17:0] m_size_slice;
  logic m_word_valid;
  logic m_word_ready;
  logic [ALPHA_WORD_W-1:0] m_word_data;
  logic [5:0] m_word_bytes;
  logic m_word_last;
  logic [17:0] m_word_slice;

  // Stimulus and expected records
  line_t lines[$];
  record_t sizes_expected[$];
  record_t words_expected[$];
  int slice_group[int];
  int slice_end_cycle[int];

  // Traffic shape
  int gap_percent;
  int size_ready_percent;
  int word_ready_percent;
  int stall_permille;
  int stall_max;
  bit word_hold;
  bit size_hold;
  bit gate_tied;
  bit reset_offer;
  bit ready_forced;
  bit offer_after_reset;
  bit words_free;
  logic line_offer;
  logic size_ready_reg;
  logic word_ready_reg;
  int size_stall;
  int line_pause;
  int pause_permille;
  int word_stall;
  int coder_hold;
  int buffer_hold;

  // Progress of the current frame
  int seed;
  int frame_count;
  int frame_slices;
  int sizes_taken;
  int words_done;
  int groups_filled;
  int word_index;
  bit slice_bad;
  bit in_words;
  bit in_slice;

  // Results and measurements
  int cycle;
  int passed;
  int failed;
  int shown;
  int lines_accepted;
  int offer_cycles;
  int line_wait_run;
  int line_wait_longest;
  int size_latency_max;
  int first_wait;
  bit measuring;
  int frames_checked;
  int slices_checked;

  rsl_alpha #(
      .MAX_SLICE_MB(MAX_SLICE_MB)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .flush         (flush),
      .coder_gate_en (coder_gate_en),
      .buffer_gate_en(buffer_gate_en),
      .coder_active  (coder_active),
      .buffer_active (buffer_active),
      .idle          (idle),
      .frame_start   (frame_start),
      .cfg_alpha     (cfg_alpha),
      .cfg_depth12   (cfg_depth12),
      .s_line_valid  (s_line_valid),
      .s_line_ready  (s_line_ready),
      .s_line_data   (s_line_data),
      .s_line_tag    (s_line_tag),
      .m_size_valid  (m_size_valid),
      .m_size_ready  (m_size_ready),
      .m_size_bytes  (m_size_bytes),
      .m_size_slice  (m_size_slice),
      .m_word_valid  (m_word_valid),
      .m_word_ready  (m_word_ready),
      .m_word_data   (m_word_data),
      .m_word_bytes  (m_word_bytes),
      .m_word_last   (m_word_last),
      .m_word_slice  (m_word_slice)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Handshake rules at the ports
  a_size_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      m_size_valid && !m_size_ready |=> m_size_valid && $stable(
      m_size_bytes
  ) && $stable(
      m_size_slice
  ));
  a_word_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      m_word_valid && !m_word_ready |=> m_word_valid && $stable(
      m_word_data
  ) && $stable(
      m_word_bytes
  ) && $stable(
      m_word_last
  ) && $stable(
      m_word_slice
  ));
  a_no_line_in_reset :
  assert property (@(posedge clk) rst |-> !(s_line_valid && s_line_ready));
  a_quiet_in_reset :
  assert property (@(posedge clk) rst || flush |-> !m_size_valid && !m_word_valid);
  a_no_line_in_flush :
  assert property (@(posedge clk) flush |-> !(s_line_valid && s_line_ready));
  a_word_bytes :
  assert property (@(posedge clk) disable iff (rst || flush)
      m_word_valid |-> m_word_bytes != 6'd0 && m_word_bytes <= 6'd32 &&
      (m_word_last || m_word_bytes == 6'd32));
  a_size_bytes :
  assert property (@(posedge clk) disable iff (rst || flush)
      m_size_valid |-> m_size_bytes != 14'd0 && m_size_bytes <= 14'(1024 * MAX_SLICE_MB));
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (rst || flush)
      idle |-> !m_size_valid && !m_word_valid);

  // Gate enables as the power controller makes them
  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      coder_hold  <= 0;
      buffer_hold <= 0;
    end else begin
      coder_hold  <= coder_active ? GATE_HOLD : (coder_hold != 0 ? coder_hold - 1 : 0);
      buffer_hold <= buffer_active ? GATE_HOLD : (buffer_hold != 0 ? buffer_hold - 1 : 0);
    end
  end

  assign coder_gate_en  = gate_tied || coder_active || coder_hold != 0 || rst || flush;
  assign buffer_gate_en = gate_tied || buffer_active || buffer_hold != 0 || rst || flush;

  // A line is also offered during a reset, which must not take it
  assign s_line_valid   = line_offer || (rst && reset_offer);
  assign m_size_ready   = size_ready_reg || ready_forced;
  assign m_word_ready   = word_ready_reg || ready_forced;

  // Offer queued lines with random gaps, holding each until taken. The first line of a frame
  // queued during a reset is offered in the first cycle after it.
  always @(posedge clk) begin
    if (rst && offer_after_reset && lines.size() != 0) begin
      line_offer  <= 1'b1;
      s_line_data <= lines[0].data;
      s_line_tag  <= lines[0].tag;
    end else if (rst || flush) begin
      line_offer <= 1'b0;
    end else begin
      if (line_offer && s_line_ready) begin
        void'(lines.pop_front());
      end
      if (line_offer && s_line_ready && alpha_tb_random(1000) < pause_permille) begin
        line_pause = 17 + alpha_tb_random(80);
      end
      if (line_offer && !s_line_ready) begin
        line_offer <= 1'b1;
      end else if (line_pause != 0) begin
        line_pause--;
        line_offer <= 1'b0;
      end else if (lines.size() != 0 && alpha_tb_random(100) >= gap_percent) begin
        line_offer  <= 1'b1;
        s_line_data <= lines[0].data;
        s_line_tag  <= lines[0].tag;
      end else begin
        line_offer <= 1'b0;
      end
    end
  end

  // Take sizes and words with random backpressure and long stalls. Words of a slice are
  // taken only after its size record, as the pack copies a slice only after the search
  // has decided it.
  always @(posedge clk) begin
    bit words_allowed;
    int size_roll;
    int word_roll;
    if (rst || flush) begin
      word_index = 0;
      slice_bad = 1'b0;
      in_words = 1'b0;
      line_wait_run = 0;
    end else begin
      if (m_size_valid && m_size_ready) check_size();
      if (m_word_valid && m_word_ready) check_word();
      if (m_word_valid) check_word_group();
      if (s_line_valid && s_line_ready) note_line();
      if (s_line_valid && first_wait < 0) first_wait = s_line_ready ? 0 : 1;
      if (s_line_valid) offer_cycles++;
      if (s_line_valid && !s_line_ready) begin
        line_wait_run++;
        if (line_wait_run > line_wait_longest) line_wait_longest = line_wait_run;
      end else begin
        line_wait_run = 0;
      end
    end

    if (size_stall != 0) begin
      size_stall--;
    end else if (alpha_tb_random(1000) < stall_permille) begin
      size_stall = 1 + alpha_tb_random(stall_max);
    end
    if (word_stall != 0) begin
      word_stall--;
    end else if (alpha_tb_random(1000) < stall_permille) begin
      word_stall = 1 + alpha_tb_random(stall_max);
    end
    words_allowed = words_free || sizes_taken > words_done;
    size_roll = alpha_tb_random(100);
    word_roll = alpha_tb_random(100);
    size_ready_reg <= !size_hold && size_stall == 0 && size_roll < size_ready_percent;
    word_ready_reg <= !word_hold && word_stall == 0 && words_allowed && word_roll < word_ready_percent;
  end

  task automatic fail_case(input string what);
    failed++;
    if (shown < SHOWN_LIMIT) begin
      $display("  FAIL seed %0d frame %0d cycle %0d: %s", seed, frame_count, cycle, what);
      shown++;
    end
  endtask

  task automatic check_size();
    record_t expect_item;
    int latency;
    if (sizes_expected.size() == 0) begin
      fail_case(
          $sformatf(
          "size record of slice %0d (%0d bytes) with none expected", m_size_slice, m_size_bytes));
      return;
    end
    expect_item = sizes_expected.pop_front();
    sizes_taken++;
    if (int'(m_size_slice) != expect_item.slice || int'(m_size_bytes) != expect_item.bytes) begin
      fail_case($sformatf(
                "size record slice %0d bytes %0d, expected slice %0d bytes %0d",
                m_size_slice,
                m_size_bytes,
                expect_item.slice,
                expect_item.bytes
                ));
    end
    if (measuring && slice_end_cycle.exists(expect_item.slice)) begin
      latency = cycle - slice_end_cycle[expect_item.slice];
      if (latency > size_latency_max) size_latency_max = latency;
    end
  endtask

  // Compare one word with the model's bytes of its slice
  task automatic check_word();
    record_t expect_item;
    int words;
    int count;
    bit last;
    int seen;
    int wanted;
    if (words_expected.size() == 0) begin
      fail_case($sformatf("word of slice %0d with none expected", m_word_slice));
      return;
    end
    expect_item = words_expected[0];
    words = (expect_item.bytes + WORD_BYTES - 1) / WORD_BYTES;
    last = word_index == words - 1;
    count = last ? expect_item.bytes - WORD_BYTES * word_index : WORD_BYTES;
    if (!slice_bad) begin
      if (int'(m_word_slice) != expect_item.slice || m_word_last != last ||
          int'(m_word_bytes) != count) begin
        fail_case($sformatf(
                  "word %0d: slice %0d, %0d bytes, last %0d; expected slice %0d, %0d bytes, last %0d",
                  word_index,
                  m_word_slice,
                  m_word_bytes,
                  m_word_last,
                  expect_item.slice,
                  count,
                  last
                  ));
        slice_bad = 1'b1;
      end else begin
        for (int k = 0; k < count; k++) begin
          seen   = int'(m_word_data[8*k+:8]);
          wanted = alpha_tb_byte(expect_item.slice, WORD_BYTES * word_index + k);
          if (seen != wanted) begin
            fail_case($sformatf(
                      "slice %0d byte %0d of %0d: expected %02x, seen %02x",
                      expect_item.slice,
                      WORD_BYTES * word_index + k,
                      expect_item.bytes,
                      wanted,
                      seen
                      ));
            slice_bad = 1'b1;
            break;
          end
        end
      end
    end
    word_index++;
    in_words = !m_word_last;

    // Move to the next slice on the design's last flag, to stay in step after an error
    if (m_word_last || word_index > words) begin
      if (!slice_bad && last) begin
        passed++;
        slices_checked++;
        alpha_tb_tally(expect_item.slice);
      end else if (!slice_bad) begin
        fail_case($sformatf("slice %0d ended without its last flag", expect_item.slice));
      end
      void'(words_expected.pop_front());
      words_done++;
      word_index = 0;
      slice_bad  = 1'b0;
      in_words   = 1'b0;
    end
  endtask

  // Words of a group only after the group's last line
  task automatic check_word_group();
    int slice = int'(m_word_slice);
    if (!slice_group.exists(slice)) begin
      fail_case($sformatf("word of slice %0d, which the frame does not have", slice));
    end else if (slice_group[slice] >= groups_filled) begin
      fail_case(
          $sformatf(
          "word of slice %0d offered before the end of its group %0d", slice, slice_group[slice]));
    end
  endtask

  function automatic void note_line();
    lines_accepted++;
    in_slice = !(s_line_tag[ALPHA_TAG_SLICE_LAST] && s_line_tag[ALPHA_TAG_LINE_W-1:0] == 4'd15);
    if (s_line_tag[ALPHA_TAG_SLICE_LAST] && s_line_tag[ALPHA_TAG_LINE_W-1:0] == 4'd15) begin
      slice_end_cycle[int'(s_line_tag[ALPHA_TAG_SLICE_LSB+:SLICE_W])] = cycle;
    end
    if (s_line_tag[ALPHA_TAG_GROUP_LAST] && s_line_tag[ALPHA_TAG_LINE_W-1:0] == 4'd15) begin
      groups_filled++;
    end
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("  ok %s", what);
    end else begin
      fail_case(what);
    end
  endtask

  // Queue the lines and expected records of a frame, cut into groups and slices
  task automatic build_frame(input int kind, input int width, input int height, input bit depth12,
                             input int slice_log2);
    int mb_cols = (width + 15) / 16;
    int mb_rows = (height + 15) / 16;
    int slice_mbs = 1 << slice_log2;
    int groups_per_row = (mb_cols + MAX_SLICE_MB - 1) / MAX_SLICE_MB;
    int slice = 0;
    int group = 0;
    int group_mbs;
    int mbs;
    int bytes;
    record_t item;
    line_t line;
    alpha_tb_frame(kind, width, height, depth12 ? 12 : 10);
    slice_group.delete();
    slice_end_cycle.delete();
    for (int row = 0; row < mb_rows; row++) begin
      for (int group_x = 0; group_x < mb_cols; group_x += MAX_SLICE_MB) begin
        group_mbs = mb_cols - group_x < MAX_SLICE_MB ? mb_cols - group_x : MAX_SLICE_MB;
        for (int slice_x = group_x; slice_x < group_x + group_mbs; slice_x += slice_mbs) begin
          mbs = group_x + group_mbs - slice_x < slice_mbs ? group_x + group_mbs - slice_x :
              slice_mbs;
          bytes = alpha_tb_slice(slice, slice_x, row, mbs);
          item.slice = slice;
          item.bytes = bytes;
          item.group = group;
          sizes_expected.push_back(item);
          words_expected.push_back(item);
          slice_group[slice] = group;
          for (int m = 0; m < mbs; m++) begin
            for (int y = 0; y < 16; y++) begin
              for (int x = 0; x < 16; x++) begin
                line.data[SAMPLE_W*x+:SAMPLE_W] =
                    SAMPLE_W'(alpha_tb_sample(slice, 256 * m + 16 * y + x));
              end
              line.tag = '0;
              line.tag[ALPHA_TAG_LINE_LSB+:ALPHA_TAG_LINE_W] = ALPHA_TAG_LINE_W'(y);
              line.tag[ALPHA_TAG_SLICE_FIRST] = m == 0;
              line.tag[ALPHA_TAG_SLICE_LAST] = m == mbs - 1;
              line.tag[ALPHA_TAG_GROUP_LAST] = slice_x + m == group_x + group_mbs - 1;
              line.tag[ALPHA_TAG_FRAME_LAST] = row == mb_rows - 1 && group == mb_rows * groups_per_row - 1;
              line.tag[ALPHA_TAG_SLICE_LSB+:SLICE_W] = SLICE_W'(slice);
              lines.push_back(line);
            end
          end
          slice++;
        end
        group++;
      end
    end
    frame_slices = slice;
    if (frame_slices > alpha_tb_slots()) begin
      $fatal(1, "frame of %0d slices, the model side holds %0d", frame_slices, alpha_tb_slots());
    end
  endtask

  // Set the frame's configuration, raise frame_start and queue the frame behind it
  task automatic prepare_frame(input int kind, input int width, input int height, input bit depth12,
                               input int slice_log2);
    frame_count++;
    sizes_taken = 0;
    words_done = 0;
    groups_filled = 0;
    word_index = 0;
    in_words = 1'b0;
    slice_bad = 1'b0;
    first_wait = -1;
    cfg_alpha = 1'b1;
    cfg_depth12 = depth12;
    frame_start = 1'b1;
    build_frame(kind, width, height, depth12, slice_log2);
  endtask

  // Pulse frame_start at the current negedge, one cycle ahead of the first line
  task automatic begin_frame(input int kind, input int width, input int height, input bit depth12,
                             input int slice_log2);
    prepare_frame(kind, width, height, depth12, slice_log2);
    @(negedge clk);
    frame_start = 1'b0;
  endtask

  task automatic drop_frame();
    lines.delete();
    sizes_expected.delete();
    words_expected.delete();
    word_index = 0;
    in_words   = 1'b0;
    slice_bad  = 1'b0;
  endtask

  // Wait for every record, then for idle and both regions inactive
  task automatic finish_frame(input int limit);
    int waited = 0;
    bit idle_ok;
    while ((lines.size() != 0 || sizes_expected.size() != 0 || words_expected.size() != 0 ||
            line_offer) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail_case($sformatf(
                "frame stalled with %0d lines, %0d size records and %0d slices of words left",
                lines.size(),
                sizes_expected.size(),
                words_expected.size()
                ));
      recover();
      return;
    end
    check_idle("after the frame", idle_ok);
    if (idle_ok) frames_checked++;
  endtask

  task automatic check_idle(input string when, output bit ok);
    int waited = 0;
    ok = 1'b0;
    while (!(idle && !coder_active && !buffer_active) && waited < IDLE_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= IDLE_LIMIT) begin
      fail_case($sformatf(
                "not idle %0d cycles %s (idle %0d, coder %0d, buffer %0d)",
                IDLE_LIMIT,
                when,
                idle,
                coder_active,
                buffer_active
                ));
      recover();
      return;
    end
    ok = 1'b1;

    // Half the time start the next frame while the gates are still held open
    if (!gate_tied && alpha_tb_random(2) == 0) begin
      repeat (GATE_HOLD + 1) @(negedge clk);
      if (coder_gate_en || buffer_gate_en) begin
        fail_case($sformatf("gates open %0d cycles after idle %s", GATE_HOLD + 1, when));
      end
    end
  endtask

  // Reset the design after a failure, so that the next case starts clean
  task automatic recover();
    @(negedge clk);
    rst = 1'b1;
    drop_frame();
    repeat (3) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);
  endtask

  task automatic set_traffic(input int gaps, input int size_ready, input int word_ready,
                             input int stall_chance, input int stall_length);
    gap_percent = gaps;
    size_ready_percent = size_ready;
    word_ready_percent = word_ready;
    stall_permille = stall_chance;
    stall_max = stall_length;
    pause_permille = 0;

    // End a stall or pause left running by the last traffic shape
    size_stall = 0;
    word_stall = 0;
    line_pause = 0;
  endtask

  task automatic random_traffic();
    int shape = alpha_tb_random(5);
    case (shape)
      0: set_traffic(0, 100, 100, 0, 1);
      1: set_traffic(alpha_tb_random(50), 50 + alpha_tb_random(51), 50 + alpha_tb_random(51), 0, 1);
      2: set_traffic(alpha_tb_random(20), 80, 80, 2, 400);
      3:
      set_traffic(alpha_tb_random(30), 30 + alpha_tb_random(71), 30 + alpha_tb_random(71), 1, 3000);
      default: begin
        // Pauses between lines long enough to close the coder gate inside a slice
        set_traffic(0, 90, 90, 0, 1);
        pause_permille = 20 + alpha_tb_random(100);
      end
    endcase
  endtask

  // One frame with its own geometry
  task automatic run_frame(input string name, input int kind, input int width, input int height,
                           input bit depth12, input int slice_log2);
    int before_pass = passed;
    int before_fail = failed;
    string gates = gate_tied ? "tied high" : "gated";
    begin_frame(kind, width, height, depth12, slice_log2);
    $display("frame %0d %s: %0d x %0d, %0d-bit, slices of %0d, %0d slices, gates %s", frame_count,
             name, width, height, depth12 ? 12 : 10, 1 << slice_log2, frame_slices, gates);
    finish_frame(40000 + 100 * lines.size());
    $display("  %0d passed, %0d failed", passed - before_pass, failed - before_fail);
  endtask

  task automatic random_geometry(output int width, output int height, output int slice_log2);
    int mb_cols = 1 + alpha_tb_random(3 * MAX_SLICE_MB + 3);
    width = 16 * (mb_cols - 1) + 1 + alpha_tb_random(16);
    if (width < 2) width = 2;
    height = 1 + alpha_tb_random(48);
    slice_log2 = alpha_tb_random(MAX_LOG2 + 1);
  endtask

  task automatic run_random_frame(input int kind);
    int width;
    int height;
    int slice_log2;
    random_geometry(width, height, slice_log2);
    random_traffic();
    run_frame(kind_names[kind], kind, width, height, alpha_tb_random(2), slice_log2);
  endtask

  // Frames without alpha: no line arrives and the unit stays inactive and idle
  task automatic run_alpha_off(input int length);
    int busy = 0;
    $display("frame without alpha: %0d cycles", length);
    @(negedge clk);
    cfg_alpha   = 1'b0;
    cfg_depth12 = alpha_tb_random(2);
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;

    // The gates of the last frame may still be held open for GATE_HOLD cycles, and a flush
    // in the middle opens them for its own cycle
    for (int n = 0; n < length; n++) begin
      if (coder_active || buffer_active || !idle || m_size_valid || m_word_valid) busy++;
      if (!gate_tied && !flush && n > GATE_HOLD && (coder_gate_en || buffer_gate_en)) busy++;
      flush = n + 1 == length / 2;
      @(negedge clk);
    end
    flush = 1'b0;
    check(busy == 0, "no activity, no output and gates closed without alpha");
  endtask

  // Samples per clock with every line offered at once and no backpressure
  task automatic measure_rate(input int kind, input int width, input int height, input bit depth12,
                              input int slice_log2);
    real rate;
    set_traffic(0, 100, 100, 0, 1);
    lines_accepted = 0;
    offer_cycles = 0;
    measuring = 1'b1;
    run_frame({"rate, ", kind_names[kind]}, kind, width, height, depth12, slice_log2);
    measuring = 1'b0;
    rate = 16.0 * real'(lines_accepted) / real'(offer_cycles);
    $display("  %0d samples in %0d offered cycles: %0.2f samples per clock", 16 * lines_accepted,
             offer_cycles, rate);
    check(rate >= 8.0, $sformatf("%s at 8 samples per clock or more", kind_names[kind]));
  endtask

  // Stop a frame with a flush or a reset at a chosen point, then code a new frame exactly
  task automatic interrupt_frame(input int stop, input bit use_reset);
    int waited = 0;
    int target;
    bit reached;
    int width = 16 * MAX_SLICE_MB * 3 - alpha_tb_random(16);
    int slice_log2 = alpha_tb_random(MAX_LOG2 + 1);
    $display("%s %s", use_reset ? "reset" : "flush", stop_names[stop]);
    set_traffic(alpha_tb_random(20), 70, 70, 0, 1);
    word_hold = stop == STOP_BUFFER_FULL || stop == STOP_FILL_WAITS;
    size_hold = stop == STOP_BUFFER_FULL;
    target = 2 + alpha_tb_random(60);
    lines_accepted = 0;
    @(negedge clk);
    begin_frame(stop == STOP_MID_WORDS || alpha_tb_random(2) ? KIND_NOISE : KIND_MIXED, width,
                32 + alpha_tb_random(17), alpha_tb_random(2), slice_log2);
    reached = 1'b0;
    while (!reached && waited < 100000 && (lines.size() != 0 || words_expected.size() != 0)) begin
      @(negedge clk);
      waited++;
      case (stop)
        STOP_MID_SLICE: reached = lines_accepted >= target && in_slice;
        STOP_MID_WORDS: reached = in_words;
        STOP_BUFFER_FULL: reached = groups_filled >= 1 + target % 3;
        default: reached = line_wait_run >= 200;
      endcase
    end
    if (!reached) begin
      fail_case($sformatf("%s never reached", stop_names[stop]));
    end

    if (use_reset) rst = 1'b1;
    else flush = 1'b1;
    reset_offer = use_reset;
    drop_frame();
    word_hold = 1'b0;
    size_hold = 1'b0;
    set_traffic(0, 100, 100, 0, 1);
    repeat (use_reset ? 1 + alpha_tb_random(3) : alpha_tb_random(3)) @(negedge clk);

    if (use_reset) begin
      // Queue the next frame in the last reset cycle, then offer its first line and both
      // readies in the first cycle after reset
      prepare_frame(KIND_MIXED, 16 * MAX_SLICE_MB + alpha_tb_random(64), 17 + alpha_tb_random(16),
                    alpha_tb_random(2), slice_log2);
      offer_after_reset = 1'b1;
      @(negedge clk);
      rst = 1'b0;
      reset_offer = 1'b0;
      frame_start = 1'b0;
      offer_after_reset = 1'b0;
      ready_forced = 1'b1;
      @(negedge clk);
      ready_forced = 1'b0;
      check(first_wait == 0, "first line taken in the first cycle after reset");
      $display("  frame %0d, %0d slices", frame_count, frame_slices);
      finish_frame(100000);
    end else begin
      @(negedge clk);
      flush = 1'b0;
      @(negedge clk);
      check(idle && !m_size_valid && !m_word_valid, "idle in the cycle after the flush");
      check_idle("after the flush", reached);
      repeat (20) begin
        if (m_size_valid || m_word_valid) waited = -1;
        @(negedge clk);
      end
      check(waited >= 0, "nothing offered after the flush");

      // Start a frame at once and expect its first line to be taken when first offered
      set_traffic(0, 100, 100, 0, 1);
      begin_frame(KIND_MIXED, 16 * MAX_SLICE_MB + alpha_tb_random(64), 17 + alpha_tb_random(16),
                  alpha_tb_random(2), slice_log2);
      @(negedge clk);
      check(first_wait == 0, "first line after the flush taken when first offered");
      finish_frame(100000);
    end
    random_traffic();
    run_random_frame(KIND_MIXED);
  endtask

  // Hold sizes and words until the fill waits, which must be with four whole groups in the
  // buffers and every one of their size records queued
  task automatic fill_size_queue(input int slice_log2);
    int waited = 0;
    int before_pass = passed;
    int before_fail = failed;
    int group_slices = MAX_SLICE_MB >> slice_log2;
    $display("size queue full: slices of %0d", 1 << slice_log2);
    set_traffic(0, 100, 100, 0, 1);
    size_hold = 1'b1;
    word_hold = 1'b1;
    @(negedge clk);
    begin_frame(KIND_MIXED, 16 * MAX_SLICE_MB * 3, 32, alpha_tb_random(2), slice_log2);
    while (line_wait_run < 300 && waited < 50000) begin
      @(negedge clk);
      waited++;
    end
    check(groups_filled == 4 && sizes_taken == 0 && m_size_valid, $sformatf(
          "fill waits after four groups with %0d size records queued (%0d groups filled)",
          4 * group_slices,
          groups_filled
          ));
    size_hold = 1'b0;
    word_hold = 1'b0;
    finish_frame(100000);
    $display("  %0d passed, %0d failed", passed - before_pass, failed - before_fail);
  endtask

  // Take words freely while the search holds every size record. The fill must stop at the
  // first line of a slice once the size FIFO holds 4 x MAX_SLICE_MB records, and lose none.
  task automatic late_search(input int slice_log2);
    int waited = 0;
    int before_pass = passed;
    int before_fail = failed;
    int groups_per_row = 4 * (1 << slice_log2) / 2 + 2;
    $display("late search: slices of %0d", 1 << slice_log2);
    set_traffic(0, 100, 100, 0, 1);
    words_free = 1'b1;
    size_hold  = 1'b1;
    @(negedge clk);
    begin_frame(KIND_MIXED, 16 * MAX_SLICE_MB * groups_per_row, 32, alpha_tb_random(2), slice_log2);
    while (line_wait_run < 300 && waited < 100000) begin
      @(negedge clk);
      waited++;
    end
    check(
        slice_end_cycle.size() == 4 * MAX_SLICE_MB && sizes_taken == 0 && m_size_valid && !in_slice,
        $sformatf(
        "fill waits at a slice start with %0d slices coded and none reported",
        slice_end_cycle.size()
        ));
    size_hold = 1'b0;
    finish_frame(200000);
    words_free = 1'b0;
    $display("  %0d passed, %0d failed", passed - before_pass, failed - before_fail);
  endtask

  // Counts from the model over the checked slices
  task automatic report_codes();
    int run_missing = 0;
    int value_missing = 0;
    // Run state 7 needs three runs of 128 or more, which a slice of one macroblock cannot hold
    int run_states = MAX_SLICE_MB >= 2 ? 8 : 7;
    $display(
        "codes over %0d checked slices: %0d tokens, %0d token escapes, %0d end runs, %0d end escapes",
        alpha_tb_stat(STAT_SLICES, 0), alpha_tb_stat(STAT_TOKENS, 0), alpha_tb_stat(
        STAT_TOKEN_ESCAPES, 0), alpha_tb_stat(STAT_END_RUNS, 0), alpha_tb_stat(STAT_END_ESCAPES, 0
        ));
    $display(
        "  longest code %0d bits, largest slice %0d bytes, %0d slices with no end run, %0d with only an end run",
        alpha_tb_stat(STAT_LONGEST, 0), alpha_tb_stat(STAT_MAX_BYTES, 0), alpha_tb_stat(
        STAT_NO_END_RUN, 0), alpha_tb_stat(STAT_ONLY_END_RUN, 0));
    for (int s = 0; s < 8; s++) begin
      $display("  state %0d: %0d run codes, %0d value codes", s, alpha_tb_stat(STAT_RUN_STATE, s),
               alpha_tb_stat(STAT_VALUE_STATE, s));
      if (s < run_states && alpha_tb_stat(STAT_RUN_STATE, s) == 0) run_missing++;
      if (alpha_tb_stat(STAT_VALUE_STATE, s) == 0) value_missing++;
    end
    check(run_missing == 0, $sformatf("run states 0 to %0d reached", run_states - 1));
    check(value_missing == 0, "value states 0 to 7 reached");
    check(alpha_tb_stat(STAT_TOKEN_ESCAPES, 0) != 0, "token escapes");
    check(alpha_tb_stat(STAT_END_ESCAPES, 0) != 0, "end-run escapes");
    check(alpha_tb_stat(STAT_NO_END_RUN, 0) != 0, "slices with no end run");
    check(alpha_tb_stat(STAT_ONLY_END_RUN, 0) != 0, "slices of only an end run");
  endtask

  initial begin
    int width;
    int height;
    int slice_log2;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    alpha_tb_init(seed);
    $display("tb_rsl_alpha: MAX_SLICE_MB %0d, seed %0d", MAX_SLICE_MB, seed);
    cycle = 0;
    passed = 0;
    failed = 0;
    shown = 0;
    frame_count = 0;
    frame_slices = 0;
    frames_checked = 0;
    slices_checked = 0;
    lines_accepted = 0;
    offer_cycles = 0;
    line_wait_run = 0;
    line_wait_longest = 0;
    size_latency_max = 0;
    measuring = 1'b0;
    sizes_taken = 0;
    words_done = 0;
    groups_filled = 0;
    size_stall = 0;
    word_stall = 0;
    line_pause = 0;
    pause_permille = 0;
    word_hold = 1'b0;
    size_hold = 1'b0;
    gate_tied = 1'b0;
    reset_offer = 1'b0;
    ready_forced = 1'b0;
    offer_after_reset = 1'b0;
    words_free = 1'b0;
    first_wait = -1;
    in_slice = 1'b0;
    set_traffic(0, 100, 100, 0, 1);
    rst = 1'b1;
    flush = 1'b0;
    frame_start = 1'b0;
    cfg_alpha = 1'b0;
    cfg_depth12 = 1'b0;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);

    run_alpha_off(200);

    // Directed pictures at both depths
    $display("phase directed pictures");
    for (int depth12 = 0; depth12 < 2; depth12++) begin
      for (int kind = 0; kind < NUM_KINDS; kind++) begin
        random_geometry(width, height, slice_log2);
        if (kind == KIND_NO_END) begin
          width  = 16 * ((width + 15) / 16);
          height = 16 * ((height + 15) / 16);
        end
        if (kind == KIND_RUN_STATES) begin
          width = 16 * MAX_SLICE_MB;
          height = 16 * (1 + alpha_tb_random(3));
          slice_log2 = MAX_LOG2;
        end
        random_traffic();
        run_frame(kind_names[kind], kind, width, height, depth12[0], slice_log2);
      end
    end

    // Widest slices of one value, 2048 samples at MAX_SLICE_MB = 8
    set_traffic(10, 90, 90, 0, 1);
    run_frame("widest all-zero slices", KIND_HALF, 16 * MAX_SLICE_MB * 2, 32, 1'b0, MAX_LOG2);
    run_frame("widest longest-code slices", KIND_HALF_CHECKER, 16 * MAX_SLICE_MB * 2, 32, 1'b1,
              MAX_LOG2);
    run_frame("widest longest-code slices", KIND_HALF_CHECKER, 16 * MAX_SLICE_MB * 2, 32, 1'b0,
              MAX_LOG2);

    // Last groups of every width from one macroblock to MAX_SLICE_MB
    $display("phase group widths");
    for (int mbs = 1; mbs <= MAX_SLICE_MB; mbs++) begin
      random_traffic();
      run_frame("mixed tiles", KIND_MIXED, 16 * (MAX_SLICE_MB + mbs) - alpha_tb_random(16),
                1 + alpha_tb_random(40), alpha_tb_random(2), alpha_tb_random(MAX_LOG2 + 1));
    end

    $display("phase throughput");
    measure_rate(KIND_NOISE, 16 * MAX_SLICE_MB * 4, 48, 1'b1, MAX_LOG2);
    measure_rate(KIND_HALF_CHECKER, 16 * MAX_SLICE_MB * 4, 48, 1'b1, 0);
    measure_rate(KIND_MIXED, 16 * MAX_SLICE_MB * 4, 48, 1'b0, MAX_LOG2);

    $display("phase random frames, gated");
    for (int n = 0; n < 24; n++) run_random_frame(KIND_MIXED);
    for (int n = 0; n < 8; n++) run_random_frame(alpha_tb_random(NUM_KINDS));

    $display("phase long stalls");
    set_traffic(0, 100, 100, 20, 3000);
    line_wait_longest = 0;
    run_frame("long stalls", KIND_MIXED, 16 * MAX_SLICE_MB * 6, 32, 1'b1, MAX_LOG2);
    check(line_wait_longest >= 500, $sformatf(
          "fill waited for a buffer, longest wait %0d cycles", line_wait_longest));

    fill_size_queue(0);
    fill_size_queue(MAX_LOG2);
    late_search(0);
    late_search(MAX_LOG2);

    $display("phase flush and reset");
    for (int stop = 0; stop < 4; stop++) begin
      interrupt_frame(stop, 1'b0);
      interrupt_frame(stop, 1'b0);
    end
    for (int stop = 0; stop < 4; stop++) interrupt_frame(stop, 1'b1);

    run_alpha_off(100);

    $display("phase random frames, gates tied high");
    gate_tied = 1'b1;
    for (int n = 0; n < 10; n++) run_random_frame(KIND_MIXED);
    interrupt_frame(STOP_MID_SLICE, 1'b0);
    interrupt_frame(STOP_FILL_WAITS, 1'b1);
    gate_tied = 1'b0;

    report_codes();
    $display(
        "size records taken at most %0d cycles after the last line of their slice, with no backpressure",
        size_latency_max);
    $display("%0d frames and %0d slices checked, %0d passed, %0d failed", frames_checked,
             slices_checked, passed, failed);
    if (failed != 0) begin
      $display("FAIL");
      $fatal(1, "alpha coder test failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
