// Slice buffer testbench

module tb_rsl_sbuf;

  parameter int MAX_SLICE_MB = 8;
  parameter int NUM_COUNTERS = 8;
  parameter int NUM_LANES = 2;
  parameter int SEED = 1;

  `include "rsl_defs.vh"
  `include "rsl_lanes.vh"

  localparam int PASS_ROUNDS = (NUM_COUNTERS == 4) ? 2 : 1;
  localparam int PORTS = 3;
  localparam int MAX_SHOWN = 8;
  localparam int MACROS = (NUM_LANES == 3) ? 16 : 12;
  localparam int WRITE_PORTS = NUM_LANES - 1;

  // Input schedules: random gaps at the frame's rates, the DCT's rate of 4:4:4 on three
  // lanes (Cb/Cr every cycle, luma every other cycle, luma offset by the frame's phase),
  // or both streams every cycle
  localparam int SCHEDULE_RANDOM = 0;
  localparam int SCHEDULE_DCT = 1;
  localparam int SCHEDULE_PEAK = 2;

  typedef struct {
    logic [8*32-1:0] data;
    logic [2:0]      col;
    logic [31:0]     tag;
  } coef_beat_t;

  typedef struct {
    logic [CORE_PAIRS*32-1:0]   data;
    logic [CORE_SCAN_TAG_W-1:0] tag;
  } scan_beat_t;

  typedef struct {
    bit chroma444;
    bit field;
    int slice_log2;
    int mb_cols;
    int mb_rows;
    int input_rate;
    int luma_rate;
    int ready_rate;
    int schedule;
    int phase;
    string name;
  } frame_t;

  // Zigzag and field scans of the bitstream format, raster index 8v + u of every position
  // verilog_format: off
  localparam int ZIGZAG[64] = '{
      0, 1, 8, 16, 9, 2, 3, 10, 17, 24, 32, 25, 18, 11, 4, 5,
      12, 19, 26, 33, 40, 48, 41, 34, 27, 20, 13, 6, 7, 14, 21, 28,
      35, 42, 49, 56, 57, 50, 43, 36, 29, 22, 15, 23, 30, 37, 44, 51,
      58, 59, 52, 45, 38, 31, 39, 46, 53, 60, 61, 54, 47, 55, 62, 63
  };
  localparam int FIELD[64] = '{
      0, 8, 1, 16, 9, 24, 2, 17, 32, 10, 25, 40, 3, 18, 33, 48,
      11, 26, 41, 56, 4, 19, 34, 49, 12, 27, 42, 57, 5, 20, 35, 50,
      13, 28, 43, 58, 6, 21, 36, 51, 14, 29, 44, 59, 7, 22, 37, 52,
      15, 30, 45, 60, 23, 38, 53, 31, 46, 61, 39, 54, 47, 62, 55, 63
  };
  // verilog_format: on

  logic                  clk;
  logic                  rst;
  logic                  flush;
  logic                  gate_en;
  logic                  active;
  logic                  idle;
  logic                  frame_start;
  logic                  cfg_chroma444;
  logic [           1:0] cfg_slice_log2;
  logic                  cfg_interlaced;
  logic                  s_coef_valid = 1'b0;
  logic                  s_coef_ready;
  logic [      8*32-1:0] s_coef_data;
  logic [           2:0] s_coef_col;
  logic [          31:0] s_coef_tag;
  logic                  s_luma_valid = 1'b0;
  logic                  s_luma_ready;
  logic [      8*32-1:0] s_luma_data;
  logic [           2:0] s_luma_col;
  logic [          31:0] s_luma_tag;
  logic [     PORTS-1:0] m_valid;
  logic [     PORTS-1:0] m_ready;
  logic [CORE_PAIRS*32-1:0] m_data           [PORTS];
  logic [CORE_SCAN_TAG_W-1:0] m_tag          [PORTS];

  rsl_sbuf #(
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .NUM_COUNTERS(NUM_COUNTERS),
      .NUM_LANES   (NUM_LANES)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .flush         (flush),
      .gate_en       (gate_en),
      .active        (active),
      .idle          (idle),
      .frame_start   (frame_start),
      .cfg_chroma444 (cfg_chroma444),
      .cfg_slice_log2(cfg_slice_log2),
      .cfg_interlaced(cfg_interlaced),
      .s_coef_valid  (s_coef_valid),
      .s_coef_ready  (s_coef_ready),
      .s_coef_data   (s_coef_data),
      .s_coef_col    (s_coef_col),
      .s_coef_tag    (s_coef_tag),
      .s_luma_valid  (s_luma_valid),
      .s_luma_ready  (s_luma_ready),
      .s_luma_data   (s_luma_data),
      .s_luma_col    (s_luma_col),
      .s_luma_tag    (s_luma_tag),
      .m_coarse_valid(m_valid[0]),
      .m_coarse_ready(m_ready[0]),
      .m_coarse_data (m_data[0]),
      .m_coarse_tag  (m_tag[0]),
      .m_fine_valid  (m_valid[1]),
      .m_fine_ready  (m_ready[1]),
      .m_fine_data   (m_data[1]),
      .m_fine_tag    (m_tag[1]),
      .m_code_valid  (m_valid[2]),
      .m_code_ready  (m_ready[2]),
      .m_code_data   (m_data[2]),
      .m_code_tag    (m_tag[2])
  );

  // Stimulus and expected streams
  coef_beat_t input_queue      [    $];
  coef_beat_t luma_queue       [    $];
  scan_beat_t expected         [PORTS] [$];
  int         input_rate = 100;
  int         luma_rate = 100;
  int         ready_rate = 100;
  int         schedule = SCHEDULE_RANDOM;
  int         coef_delay = 0;
  int         luma_delay = 0;
  bit         drop = 1'b0;
  bit         clear = 1'b0;
  int         passed = 0;
  int         failed = 0;
  longint     cycle = 0;

  // Mismatches and throughput of the current frame
  int         port_errors      [PORTS];
  int         port_shown       [PORTS];
  longint     first_beat       [PORTS];
  longint     last_beat        [PORTS];
  longint     beat_count       [PORTS];
  longint     input_first = 0;
  longint     input_last = 0;
  longint     input_count = 0;
  longint     luma_count = 0;
  longint     coef_stalls = 0;
  longint     luma_stalls = 0;
  longint     write_peaks = 0;
  int         skid_most = 0;

  // Power control model: the gate follows activity one cycle late
  logic       gate_reg = 1'b1;
  int         gate_hold = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (active || rst || flush) begin
      gate_hold <= 4;
      gate_reg  <= 1'b1;
    end else if (gate_hold > 0) begin
      gate_hold <= gate_hold - 1;
    end else begin
      gate_reg <= 1'b0;
    end
  end

  assign gate_en = gate_reg || rst || flush;

  // Drive the coefficient stream, holding every beat until it is taken
  always @(posedge clk) begin
    if (clear) begin
      input_count <= 0;
      coef_stalls <= 0;
    end else if (s_coef_valid && !s_coef_ready && !rst && !flush && gate_en) begin
      coef_stalls <= coef_stalls + 1;
    end
    if (coef_delay > 0) begin
      coef_delay <= coef_delay - 1;
    end
    if (drop) begin
      input_queue.delete();
      s_coef_valid <= 1'b0;
    end else begin
      if (s_coef_valid && s_coef_ready) begin
        void'(input_queue.pop_front());
        if (input_count == 0 || clear) input_first <= cycle;
        input_last  <= cycle;
        input_count <= clear ? 1 : input_count + 1;
      end
      if (s_coef_valid && !s_coef_ready) begin
        s_coef_valid <= 1'b1;
      end else if (input_queue.size() != 0 && coef_delay == 0 &&
                   (schedule != SCHEDULE_RANDOM || $urandom_range(99) < input_rate)) begin
        s_coef_valid <= 1'b1;
        s_coef_data  <= input_queue[0].data;
        s_coef_col   <= input_queue[0].col;
        s_coef_tag   <= input_queue[0].tag;
      end else begin
        s_coef_valid <= 1'b0;
        s_coef_data  <= {8 * 32{1'bx}};
      end
    end
  end

  // Drive the luma stream of three lanes in the same way
  if (NUM_LANES == 3) begin : g_luma_driver
    always @(posedge clk) begin
      if (clear) begin
        luma_count  <= 0;
        luma_stalls <= 0;
      end else if (s_luma_valid && !s_luma_ready && !rst && !flush && gate_en) begin
        luma_stalls <= luma_stalls + 1;
      end
      if (luma_delay > 0) begin
        luma_delay <= luma_delay - 1;
      end
      if (drop) begin
        luma_queue.delete();
        s_luma_valid <= 1'b0;
      end else begin
        if (s_luma_valid && s_luma_ready) begin
          void'(luma_queue.pop_front());
          luma_count <= clear ? 1 : luma_count + 1;
          if (input_count == 0 && luma_count == 0) input_first <= cycle;
          input_last <= cycle;
        end
        if (s_luma_valid && !s_luma_ready) begin
          s_luma_valid <= 1'b1;
        end else if (luma_queue.size() != 0 && luma_delay == 0 &&
                     !(s_luma_valid && s_luma_ready && schedule == SCHEDULE_DCT) &&
                     (schedule != SCHEDULE_RANDOM || $urandom_range(99) < luma_rate)) begin
          s_luma_valid <= 1'b1;
          s_luma_data  <= luma_queue[0].data;
          s_luma_col   <= luma_queue[0].col;
          s_luma_tag   <= luma_queue[0].tag;
        end else begin
          s_luma_valid <= 1'b0;
          s_luma_data  <= {8 * 32{1'bx}};
        end
      end
    end
  end

  // Drain the reader ports and compare every beat
  for (genvar port = 0; port < PORTS; port++) begin : g_monitor
    logic ready_reg = 1'b0;

    assign m_ready[port] = ready_reg;

    always @(posedge clk) begin
      ready_reg <= ($urandom_range(99) < ready_rate);
      if (clear) begin
        port_errors[port] <= 0;
        port_shown[port]  <= 0;
        beat_count[port]  <= 0;
      end
      if (drop) begin
        expected[port].delete();
      end else if (m_valid[port] && m_ready[port] && !rst && !flush) begin
        if (beat_count[port] == 0) first_beat[port] <= cycle;
        last_beat[port]  <= cycle;
        beat_count[port] <= beat_count[port] + 1;
        if (expected[port].size() == 0) begin
          port_errors[port] <= port_errors[port] + 1;
          if (port_shown[port] < MAX_SHOWN) begin
            $display("  port %0d: unexpected beat, tag %h", port, m_tag[port]);
            port_shown[port] <= port_shown[port] + 1;
          end
        end else begin
          if (m_data[port] !== expected[port][0].data || m_tag[port] !== expected[port][0].tag) begin
            port_errors[port] <= port_errors[port] + 1;
            if (port_shown[port] < MAX_SHOWN) begin
              $display("  port %0d beat %0d: tag %h, expected %h", port, beat_count[port],
                       m_tag[port], expected[port][0].tag);
              if (m_data[port] !== expected[port][0].data) begin
                $display("    data %h\n    expected %h", m_data[port], expected[port][0].data);
              end
              port_shown[port] <= port_shown[port] + 1;
            end
          end
          void'(expected[port].pop_front());
        end
      end
    end
  end

  // Check that group g of a frame takes buffer g mod 4 in the fill and in every reader
  logic [PORTS-1:0] take_load;
  logic [      1:0] take_buf             [  PORTS];
  logic [      1:0] fill_pointer;
  int               stage_groups         [PORTS+1];
  int               numbering_errors = 0;

  logic [  8*4-1:0] req_select           [  PORTS];

  if (NUM_LANES == 3) begin : g_three_probe
    assign fill_pointer = u_dut.g_three.u_wr.coef_buf_reg;

    // Record the fullest the luma skid gets
    always @(posedge clk) begin
      if (clear) begin
        skid_most <= 0;
      end else if (int'(u_dut.g_three.u_wr.skid_level) > skid_most) begin
        skid_most <= int'(u_dut.g_three.u_wr.skid_level);
      end
    end

    for (genvar reader = 0; reader < PORTS; reader++) begin : g_take
      assign take_load[reader]  = u_dut.g_three.g_reader[reader].u_rd.take_load;
      assign take_buf[reader]   = u_dut.g_three.g_reader[reader].u_rd.take_buf;
      assign req_select[reader] = '0;
    end
  end else begin : g_two_probe
    assign fill_pointer = u_dut.g_two.u_wr.fill_buf_reg;
    for (genvar reader = 0; reader < PORTS; reader++) begin : g_take
      assign take_load[reader]  = u_dut.g_two.g_reader[reader].u_rd.take_load;
      assign take_buf[reader]   = u_dut.g_two.g_reader[reader].u_rd.take_buf;
      assign req_select[reader] = u_dut.g_two.g_reader[reader].u_rd.req_select_reg;
    end
  end

  always @(posedge clk) begin
    if (rst || flush || frame_start) begin
      for (int stage = 0; stage <= PORTS; stage++) stage_groups[stage] <= 0;
    end else begin
      if (u_dut.record_write) begin
        if (u_dut.record_buf != 2'(stage_groups[0])) begin
          numbering_errors <= numbering_errors + 1;
          $display("  fill: group %0d in buffer %0d", stage_groups[0], u_dut.record_buf);
        end
        stage_groups[0] <= stage_groups[0] + 1;
      end
      for (int reader = 0; reader < PORTS; reader++) begin
        if (take_load[reader]) begin
          if (take_buf[reader] != 2'(stage_groups[reader+1])) begin
            numbering_errors <= numbering_errors + 1;
            $display("  port %0d: group %0d from buffer %0d", reader, stage_groups[reader+1],
                     take_buf[reader]);
          end
          stage_groups[reader+1] <= stage_groups[reader+1] + 1;
        end
      end
    end
  end

  // Count the RAM accesses and every RAM that two lanes or two ports use in one cycle
  longint bank_writes = 0;
  longint bank_reads = 0;
  int     bank_conflicts = 0;

  always @(posedge clk) begin
    logic [MACROS-1:0] used     [4];
    logic [MACROS-1:0] enables;
    logic [MACROS-1:0] selected;
    int                select;
    int                buffer;
    for (int index = 0; index < 4; index++) used[index] = '0;
    if (!rst && !flush && u_dut.wr_valid == '1 && NUM_LANES == 3) begin
      write_peaks <= write_peaks + 1;
    end
    for (int port = 0; port < WRITE_PORTS; port++) begin
      if (!rst && !flush && u_dut.wr_valid[port]) begin
        buffer  = int'(u_dut.wr_buf[2*port+:2]);
        enables = u_dut.wr_ce[MACROS*port+:MACROS];
        bank_writes <= bank_writes + 1;
        if ($countones(enables) != 8 || (used[buffer] & enables) != '0) begin
          bank_conflicts <= bank_conflicts + 1;
          $display("  fill: RAMs %h written by eight lanes, %h already in use", enables,
                   used[buffer]);
        end
        used[buffer] = used[buffer] | enables;
      end
    end
    for (int reader = 0; reader < PORTS; reader++) begin
      if (!rst && !flush && u_dut.req_valid[reader]) begin
        buffer   = int'(u_dut.req_buf[2*reader+:2]);
        enables  = u_dut.req_ce[MACROS*reader+:MACROS];
        selected = '0;
        if (NUM_LANES == 3) begin
          selected = (enables != '0) ? '1 : '0;
        end else begin
          for (int pair = 0; pair < 8; pair++) begin
            select = int'(req_select[reader][4*pair+:4]);
            if (select < 12) selected[select] = 1'b1;
          end
        end
        bank_reads <= bank_reads + 1;
        if ((NUM_LANES == 2 && $countones(enables) != 8) || selected != enables ||
            (used[buffer] & enables) != '0) begin
          bank_conflicts <= bank_conflicts + 1;
          $display("  port %0d: RAMs %h enabled, %h selected, %h already in use", reader, enables,
                   selected, used[buffer]);
        end
        used[buffer] = used[buffer] | enables;
      end
    end
  end

  // Build one group: its DCT beats and the three scan streams
  task automatic add_group(input frame_t frame, input int group_mbs, input int first_slice,
                           input bit frame_last);
    logic [15:0] coef          [8][2][8][64];
    int          chroma_blocks;
    int          width;
    int          slices;
    int          pairs;
    bit          luma_stream;

    chroma_blocks = frame.chroma444 ? 8 : 4;
    width = 1 << frame.slice_log2;
    slices = (group_mbs + width - 1) / width;
    luma_stream = (NUM_LANES == 3) && frame.chroma444;

    // Fill the blocks with random coefficients
    for (int mb = 0; mb < group_mbs; mb++) begin
      for (int comp = 0; comp < 2; comp++) begin
        for (int block = 0; block < 8; block++) begin
          for (int raster = 0; raster < 64; raster++) begin
            coef[mb][comp][block][raster] = 16'($urandom);
          end
        end
      end
    end

    // Send block pairs column by column, luma pairs before chroma pairs. In 4:4:4 on three
    // lanes the luma pairs go to their own stream.
    for (int mb = 0; mb < group_mbs; mb++) begin
      for (int comp = 0; comp < 2; comp++) begin
        pairs = (comp == 1) ? chroma_blocks / 2 : 2;
        for (int pair = 0; pair < pairs; pair++) begin
          for (int u = 0; u < 8; u++) begin
            coef_beat_t beat;
            beat.col = 3'(u);
            for (int v = 0; v < 8; v++) begin
              beat.data[32*v+:32] = {
                coef[mb][comp][2*pair+1][8*v+u], coef[mb][comp][2*pair][8*v+u]
              };
            end
            beat.tag = 32'd0;
            beat.tag[TAG_COMP] = 1'(comp);
            beat.tag[TAG_PAIR_LSB+:TAG_PAIR_W] = 2'(pair);
            beat.tag[TAG_MB_LSB+:TAG_MB_W] = 3'(mb);
            beat.tag[TAG_MB_LAST_PAIR] = (comp == 1) && (pair == pairs - 1);
            beat.tag[TAG_GROUP_LAST_MB] = (mb == group_mbs - 1);
            beat.tag[TAG_FRAME_LAST_GROUP] = frame_last;
            beat.tag[TAG_GROUP_MBS_LSB+:TAG_GROUP_MBS_W] = 4'(group_mbs);
            beat.tag[TAG_FIRST_SLICE_LSB+:SLICE_W] = SLICE_W'(first_slice);
            if (luma_stream && comp == 0) luma_queue.push_back(beat);
            else input_queue.push_back(beat);
          end
        end
      end
    end

    // Scan every slice: scan index i = p * N + k holds position p of block k. A word holds
    // CORE_PAIRS pairs and never spans two components, so the last word of a component is
    // padded at its top with zero pairs of raster index 0, in groups of four pairs.
    for (int slice = 0; slice < slices; slice++) begin
      int mb_first = slice * width;
      int mbs = (group_mbs - mb_first < width) ? group_mbs - mb_first : width;
      for (int port = 0; port < PORTS; port++) begin
        int rounds = (port < 2) ? PASS_ROUNDS : 1;
        for (int round = 0; round < rounds; round++) begin
          for (int comp = 0; comp < 2; comp++) begin
            int per_mb = (comp == 1) ? chroma_blocks : 4;
            int blocks = per_mb * mbs;
            int comp_pairs = 32 * blocks;
            int words = (comp_pairs + CORE_PAIRS - 1) / CORE_PAIRS;
            for (int b = 0; b < words; b++) begin
              scan_beat_t beat;
              beat.tag  = {CORE_SCAN_TAG_W{1'b0}};
              beat.data = {CORE_PAIRS * 32{1'b0}};
              for (int m = 0; m < CORE_PAIRS; m++) begin
                int q = CORE_PAIRS * b + m;
                int index = 2 * q;
                int position = index / blocks;
                int block = index % blocks;
                int mb = mb_first + block / per_mb;
                int inside_mb = block % per_mb;
                int raster;
                if (q < comp_pairs) begin
                  raster = frame.field ? FIELD[position] : ZIGZAG[position];
                  beat.data[32*m+:32] = {
                    coef[mb][comp][inside_mb+1][raster], coef[mb][comp][inside_mb][raster]
                  };
                  beat.tag[6*m+:6] = 6'(raster);
                end
              end
              beat.tag[CORE_SCAN_SLICE_LSB+:SLICE_W] = SLICE_W'(first_slice + slice);
              beat.tag[CORE_SCAN_COMP] = 1'(comp);
              beat.tag[CORE_SCAN_SLICE_FIRST] = (comp == 0) && (b == 0);
              beat.tag[CORE_SCAN_SLICE_LAST] = (comp == 1) && (b == words - 1);
              beat.tag[CORE_SCAN_COMP_FIRST] = (b == 0);
              beat.tag[CORE_SCAN_COMP_LAST] = (b == words - 1);
              beat.tag[CORE_SCAN_FRAME_LAST] = frame_last && (slice == slices - 1);
              beat.tag[CORE_SCAN_ROUND] = 1'(round);
              beat.tag[CORE_SCAN_MBS_LSB+:SCAN_MBS_W] = 4'(mbs);
              beat.tag[CORE_SCAN_FIELD] = frame.field;
              if (b == words - 1) begin
                beat.tag[CORE_SCAN_PAD_LSB+:CORE_SCAN_PAD_W] =
                    CORE_SCAN_PAD_W'((CORE_PAIRS * words - comp_pairs) / CORE_PAD_GROUP);
              end
              expected[port].push_back(beat);
            end
          end
        end
      end
    end
  endtask

  // Queue a whole frame, one group per run of up to MAX_SLICE_MB macroblocks
  task automatic add_frame(input frame_t frame);
    int width = 1 << frame.slice_log2;
    int slices_per_row = (frame.mb_cols + width - 1) / width;
    for (int row = 0; row < frame.mb_rows; row++) begin
      for (int mb = 0; mb < frame.mb_cols; mb += MAX_SLICE_MB) begin
        int group_mbs = (frame.mb_cols - mb < MAX_SLICE_MB) ? frame.mb_cols - mb : MAX_SLICE_MB;
        bit last = (row == frame.mb_rows - 1) && (mb + group_mbs == frame.mb_cols);
        add_group(frame, group_mbs, row * slices_per_row + mb / width, last);
      end
    end
  endtask

  // Control changes are made at the falling edge, away from the driver and monitors
  task automatic clear_counts();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
  endtask

  function automatic int errors();
    int total = 0;
    for (int port = 0; port < PORTS; port++) total += port_errors[port];
    return total;
  endfunction

  function automatic int pending();
    int total = input_queue.size() + luma_queue.size();
    for (int port = 0; port < PORTS; port++) total += expected[port].size();
    return total;
  endfunction

  task automatic start_frame(input frame_t frame);
    @(negedge clk);
    cfg_chroma444 = frame.chroma444;
    cfg_slice_log2 = 2'(frame.slice_log2);
    cfg_interlaced = frame.field;
    input_rate = frame.input_rate;
    luma_rate = frame.luma_rate;
    ready_rate = frame.ready_rate;
    schedule = frame.schedule;
    coef_delay = (frame.phase < 0) ? -frame.phase : 0;
    luma_delay = (frame.phase > 0) ? frame.phase : 0;
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
    add_frame(frame);
  endtask

  // Wait for every beat to come out and the buffers to go idle
  task automatic finish_frame(input frame_t frame, input int limit, output bit ok);
    int waited = 0;
    while ((pending() != 0 || !idle || s_coef_valid || s_luma_valid) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    repeat (8) @(negedge clk);
    ok = (errors() == 0) && (pending() == 0) && idle && (m_valid == '0);
    if (waited >= limit) $display("  timeout with %0d beats outstanding", pending());
    if (!idle) $display("  not idle at the end of the frame");
  endtask

  task automatic report(input string name, input bit ok);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d mismatches)", name, errors());
    end
  endtask

  // Run one frame and check every port
  task automatic run_frame(input frame_t frame);
    bit ok;
    clear_counts();
    start_frame(frame);
    $display("frame %s: %0d beats in, %0d/%0d/%0d beats out", frame.name,
             input_queue.size() + luma_queue.size(), expected[0].size(), expected[1].size(),
             expected[2].size());
    finish_frame(frame, 40 * (input_queue.size() + luma_queue.size()) + 20000, ok);
    report(frame.name, ok);
  endtask

  // Run a frame at the DCT's rate into free buffers, where the fill must never stall either
  // stream while its clock runs
  task automatic run_no_stall(input frame_t frame);
    bit ok;
    clear_counts();
    start_frame(frame);
    finish_frame(frame, 40 * (input_queue.size() + luma_queue.size()) + 20000, ok);
    $display("no stall %s: %0d Cb/Cr and %0d luma cycles stalled, skid held up to %0d columns",
             frame.name, coef_stalls, luma_stalls, skid_most);
    report({"no stall ", frame.name}, ok && coef_stalls == 0 && luma_stalls == 0);
  endtask

  // Words of one reader pass over a whole group of MAX_SLICE_MB macroblocks
  function automatic int group_words(input frame_t frame);
    int width = 1 << frame.slice_log2;
    int luma_words = (128 * width + CORE_PAIRS - 1) / CORE_PAIRS;
    int chroma_words = ((frame.chroma444 ? 256 : 128) * width + CORE_PAIRS - 1) / CORE_PAIRS;
    return (MAX_SLICE_MB / width) * (luma_words + chroma_words);
  endfunction

  // Run a frame with every reader ready and measure beats per clock
  task automatic run_rate(input frame_t frame, input real bound);
    bit ok;
    real rate[PORTS];
    real input_rate_measured;
    int group_beats;
    int words;
    clear_counts();
    start_frame(frame);
    finish_frame(frame, 40 * (input_queue.size() + luma_queue.size()) + 20000, ok);
    input_rate_measured = real'(input_count + luma_count) / real'(input_last - input_first + 1);
    for (int port = 0; port < PORTS; port++) begin
      rate[port] = real'(beat_count[port]) / real'(last_beat[port] - first_beat[port] + 1);
    end
    rate[2] = rate[2] * PASS_ROUNDS;
    group_beats = MAX_SLICE_MB * (frame.chroma444 ? 48 : 32);
    words = group_words(frame);
    $display("rate %s: input %.4f, coarse %.4f, fine %.4f, coding %.4f %s per clock",
             frame.name, input_rate_measured, rate[0], rate[1], rate[2] / PASS_ROUNDS,
             (NUM_LANES == 3) ? string'("input beats and words") : string'("beats"));
    if (NUM_LANES == 3) begin
      $display("  coding %.2f pairs per clock, %0d pairs in %0d words per group",
               rate[2] / PASS_ROUNDS * 8.0 * real'(group_beats) / real'(words), 8 * group_beats,
               words);
    end
    if (bound > 0.0) begin
      $display("  bound %.4f (%0d-word group, %0d input beats, 8-cycle handover)", bound, words,
               group_beats);
      for (int port = 0; port < PORTS; port++) begin
        if (rate[port] < bound) ok = 1'b0;
      end
      if (input_rate_measured * PASS_ROUNDS * real'(words) < bound * real'(group_beats)) ok = 1'b0;
    end
    report({"rate ", frame.name}, ok);
  endtask

  // Interrupt a frame after some beats, by flush or by reset
  task automatic run_interrupted(input frame_t frame, input bit use_reset, input int after,
                                 input frame_t next);
    bit ok;
    bit first_ready;
    clear_counts();
    start_frame(frame);
    if (after > input_queue.size() / 2) after = input_queue.size() / 2;
    while (input_count + luma_count < after) @(negedge clk);
    repeat ($urandom_range(40)) @(negedge clk);
    $display("%s after %0d input beats", use_reset ? "reset" : "flush", input_count);
    if (use_reset) rst = 1'b1;
    else flush = 1'b1;
    drop  = 1'b1;
    clear = 1'b1;
    repeat (use_reset ? 3 : 1 + $urandom_range(2)) @(negedge clk);

    // Present a beat in the first cycle after the interruption ends
    drop = 1'b0;
    clear = 1'b0;
    cfg_chroma444 = next.chroma444;
    cfg_slice_log2 = 2'(next.slice_log2);
    cfg_interlaced = next.field;
    input_rate = 100;
    luma_rate = 100;
    ready_rate = next.ready_rate;
    schedule = SCHEDULE_RANDOM;
    coef_delay = 0;
    luma_delay = 0;
    add_frame(next);
    @(negedge clk);
    rst   = 1'b0;
    flush = 1'b0;
    @(posedge clk);
    first_ready = s_coef_valid && s_coef_ready && (!s_luma_valid || s_luma_ready);
    if (!first_ready) $display("  first beat after the interruption was not taken");
    input_rate = next.input_rate;
    luma_rate  = next.luma_rate;
    finish_frame(next, 40 * (input_queue.size() + luma_queue.size()) + 20000, ok);
    report($sformatf("%s then %s", use_reset ? "reset" : "flush", next.name), ok && first_ready);
  endtask

  // Run frames back to back, each started in the first idle cycle after the one before
  task automatic run_back_to_back(input frame_t frames[$]);
    bit ok = 1'b1;
    int offsets = 0;
    int waited;
    int numbering_before = numbering_errors;
    clear_counts();
    foreach (frames[index]) begin
      if (fill_pointer != 2'd0) offsets++;
      $display("back to back %0d: %s, fill pointer %0d before the start", index,
               frames[index].name, fill_pointer);
      start_frame(frames[index]);
      waited = 0;
      while ((pending() != 0 || !idle || s_coef_valid || s_luma_valid) && waited < 200000) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= 200000) begin
        $display("  timeout with %0d beats outstanding", pending());
        ok = 1'b0;
      end
    end
    repeat (8) @(negedge clk);
    if (offsets == 0) $display("  no frame started with the fill pointer away from buffer 0");
    ok = ok && (offsets != 0) && (numbering_errors == numbering_before) && (errors() == 0);
    ok = ok && (pending() == 0) && idle;
    report($sformatf(
           "%0d frames back to back, %0d started away from buffer 0", frames.size(), offsets), ok);
  endtask

  function automatic frame_t make_frame(bit chroma444, int slice_log2, int mb_cols, int mb_rows,
                                        int input_rate, int ready_rate, bit field = 1'b0);
    frame_t frame;
    frame.chroma444 = chroma444;
    frame.field = field;
    frame.slice_log2 = slice_log2;
    frame.mb_cols = mb_cols;
    frame.mb_rows = mb_rows;
    frame.input_rate = input_rate;
    frame.luma_rate = input_rate;
    frame.ready_rate = ready_rate;
    frame.schedule = SCHEDULE_RANDOM;
    frame.phase = 0;
    frame.name = $sformatf(
        "%s %s slice %0d, %0dx%0d mb, in %0d%%, ready %0d%%",
        field ? string'("field") : string'("zigzag"),
        chroma444 ? "4:4:4" : "4:2:2",
        1 << slice_log2,
        mb_cols,
        mb_rows,
        input_rate,
        ready_rate
    );
    return frame;
  endfunction

  // A 4:4:4 frame on a fixed input schedule, luma offset by phase cycles
  function automatic frame_t make_schedule_frame(int schedule, int slice_log2, int mb_cols,
                                                 int mb_rows, int ready_rate, bit field,
                                                 int phase);
    frame_t frame = make_frame(1, slice_log2, mb_cols, mb_rows, 100, ready_rate, field);
    frame.schedule = schedule;
    frame.phase = phase;
    frame.name = $sformatf(
        "%s %s, luma %0d cycles after Cb/Cr",
        (schedule == SCHEDULE_DCT) ? "DCT rate" : "both streams every cycle",
        frame.name,
        phase
    );
    return frame;
  endfunction

  int max_log2;

  initial begin
    process::self().srandom(SEED);
    $display("tb_rsl_sbuf: MAX_SLICE_MB %0d, NUM_COUNTERS %0d, NUM_LANES %0d", MAX_SLICE_MB,
             NUM_COUNTERS, NUM_LANES);
    max_log2 = $clog2(MAX_SLICE_MB);
    rst = 1'b1;
    flush = 1'b0;
    frame_start = 1'b0;
    cfg_chroma444 = 1'b0;
    cfg_slice_log2 = 2'd0;
    cfg_interlaced = 1'b0;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    clear_counts();

    // Every slice width and every narrow last slice, in both scans
    for (int field = 0; field < 2; field++) begin
      for (int log2 = 0; log2 <= max_log2; log2++) begin
        run_frame(make_frame(0, log2, 3 * MAX_SLICE_MB + 3, 2, 70, 60, field[0]));
        run_frame(make_frame(1, log2, 2 * MAX_SLICE_MB + 1, 2, 85, 75, field[0]));
      end
      for (int rest = 1; rest < MAX_SLICE_MB; rest++) begin
        run_frame(make_frame(rest % 2, max_log2, MAX_SLICE_MB + rest, 1, 90, 80, field[0]));
        run_frame(make_frame((rest + 1) % 2, max_log2, rest, 2, 60, 90, field[0]));
      end
      if (max_log2 >= 2) begin
        for (int rest = 1; rest < MAX_SLICE_MB / 2; rest++) begin
          run_frame(make_frame(1, max_log2 - 1, MAX_SLICE_MB + rest, 1, 95, 50, field[0]));
        end
      end
    end

    // Every group size at every slice width, in both scans and both chroma formats
    for (int field = 0; field < 2; field++) begin
      for (int chroma444 = 0; chroma444 < 2; chroma444++) begin
        for (int log2 = 0; log2 <= max_log2; log2++) begin
          for (int group_mbs = 1; group_mbs <= MAX_SLICE_MB; group_mbs++) begin
            run_frame(make_frame(chroma444[0], log2, group_mbs, 1, 100, 100, field[0]));
          end
        end
      end
    end

    // Random geometries, rates and scans
    for (int trial = 0; trial < 24; trial++) begin
      run_frame(make_frame(
                $urandom_range(
                    1
                ),
                $urandom_range(
                    max_log2
                ),
                $urandom_range(
                    1, 3 * MAX_SLICE_MB + 7
                ),
                $urandom_range(
                    1, 2
                ),
                $urandom_range(
                    30, 100
                ),
                $urandom_range(
                    30, 100
                ),
                $urandom_range(
                    1)
                ));
    end

    // Slow readers, then stalled input
    run_frame(make_frame(0, max_log2, 4 * MAX_SLICE_MB, 1, 100, 20, 1'b1));
    run_frame(make_frame(1, 0, 2 * MAX_SLICE_MB + 1, 1, 15, 100));

    // Flush and reset in the middle of traffic, some of them followed by the other scan
    run_interrupted(make_frame(0, max_log2, 6 * MAX_SLICE_MB, 1, 90, 50), 0, 300, make_frame(
                    1, 0, 2 * MAX_SLICE_MB + 1, 1, 90, 70, 1'b1));
    run_interrupted(make_frame(1, 0, 6 * MAX_SLICE_MB, 1, 80, 70, 1'b1), 0, 1000, make_frame(
                    0, max_log2, 3 * MAX_SLICE_MB + 1, 1, 80, 60));
    run_interrupted(make_frame(0, 0, 6 * MAX_SLICE_MB, 1, 90, 60, 1'b1), 1, 700, make_frame(
                    0, max_log2, 2 * MAX_SLICE_MB + 3, 1, 90, 90, 1'b1));
    run_interrupted(make_frame(1, max_log2, 6 * MAX_SLICE_MB, 1, 70, 80), 1, 90, make_frame(
                    1, max_log2, 2 * MAX_SLICE_MB, 1, 70, 80));

    // Frames back to back whose group counts are mostly not a multiple of 4
    begin
      automatic int narrow_cols = (MAX_SLICE_MB > 1) ? MAX_SLICE_MB - 1 : 1;
      frame_t frames[$];
      frames.push_back(make_frame(0, max_log2, MAX_SLICE_MB, 1, 90, 80));
      frames.push_back(make_frame(1, 0, MAX_SLICE_MB + 1, 1, 80, 90));
      frames.push_back(make_frame(0, max_log2, 2 * MAX_SLICE_MB + 1, 1, 100, 100));
      frames.push_back(make_frame(1, max_log2, 5 * MAX_SLICE_MB, 1, 70, 60));
      frames.push_back(make_frame(0, 0, MAX_SLICE_MB + 2, 3, 90, 70));
      frames.push_back(make_frame(1, max_log2, narrow_cols, 7, 100, 100));
      frames.push_back(make_frame(0, max_log2, 2 * MAX_SLICE_MB, 1, 60, 50));
      run_back_to_back(frames);
    end

    // Frames back to back that switch scan at every start, at the narrowest slice
    begin
      frame_t frames[$];
      frames.push_back(make_frame(0, 0, MAX_SLICE_MB + 1, 2, 100, 100));
      frames.push_back(make_frame(0, 0, 2 * MAX_SLICE_MB + 1, 1, 100, 100, 1'b1));
      frames.push_back(make_frame(1, 0, MAX_SLICE_MB + 3, 1, 90, 80));
      frames.push_back(make_frame(1, 0, 2 * MAX_SLICE_MB + 1, 1, 80, 90, 1'b1));
      frames.push_back(make_frame(0, max_log2, 3 * MAX_SLICE_MB + 1, 1, 100, 100));
      frames.push_back(make_frame(0, max_log2, MAX_SLICE_MB + 1, 1, 100, 100, 1'b1));
      frames.push_back(make_frame(1, 0, MAX_SLICE_MB, 1, 70, 60));
      run_back_to_back(frames);
    end

    // Three lanes: the DCT's rate into free buffers at every phase of luma against Cb/Cr, and
    // both streams every cycle, sixteen pairs a clock where their halves differ
    if (NUM_LANES == 3) begin
      for (int field = 0; field < 2; field++) begin
        for (int log2 = 0; log2 <= max_log2; log2++) begin
          for (int phase = -13; phase <= 16; phase += 29 / (max_log2 + 2)) begin
            run_no_stall(make_schedule_frame(SCHEDULE_DCT, log2, 4 * MAX_SLICE_MB, 1, 100,
                                             field[0], phase));
          end
        end
      end
      for (int log2 = 0; log2 <= max_log2; log2++) begin
        run_frame(make_schedule_frame(SCHEDULE_PEAK, log2, 3 * MAX_SLICE_MB + 3, 2, 80 + 5 * log2,
                                      log2[0], 3 * log2 - 4));
      end
      run_frame(make_schedule_frame(SCHEDULE_DCT, max_log2, 5 * MAX_SLICE_MB + 1, 2, 60, 1'b0, 1));

      // One stream far behind the other, so that the leading one comes round the ring to a
      // buffer whose group the other has not finished
      for (int lagging = 0; lagging < 2; lagging++) begin
        automatic frame_t frame = make_frame(1, 0, 7 * MAX_SLICE_MB, 1, 100, 100, lagging[0]);
        frame.luma_rate = lagging ? 100 : 3;
        frame.input_rate = lagging ? 3 : 100;
        frame.name = {frame.name, lagging ? ", Cb/Cr at 3%" : ", luma at 3%"};
        run_frame(frame);
      end
    end

    // Beats per clock with every reader always ready. A group takes as many cycles as its
    // words or its input beats, which on three lanes come two at a time in 4:4:4, and each
    // handover costs a stage about eight cycles at most.
    for (int field = 0; field < 2; field++) begin
      for (int chroma444 = 0; chroma444 < 2; chroma444++) begin
        for (int log2 = 0; log2 <= max_log2; log2 += (max_log2 > 0 ? max_log2 : 1)) begin
          automatic frame_t frame = make_frame(chroma444[0], log2, 24 * MAX_SLICE_MB, 1, 100, 100,
                                               field[0]);
          automatic int words = group_words(frame);
          automatic int group_beats = MAX_SLICE_MB * (chroma444 ? 48 : 32);
          automatic int input_cycles = (NUM_LANES == 3 && chroma444) ? group_beats / 2 :
              group_beats;
          automatic real bound = real'(words) / real'(((words > input_cycles) ? words :
              input_cycles) + 8);
          if (MAX_SLICE_MB != 8) bound = 0.0;
          run_rate(frame, bound);
        end
      end
    end

    // Group numbering of every frame and RAM accesses of the whole run
    report("group g of every frame in buffer g mod 4", numbering_errors == 0);
    report($sformatf(
           "no RAM accessed twice in a cycle over %0d column writes and %0d reads",
           bank_writes,
           bank_reads
           ), bank_conflicts == 0 && bank_writes != 0 && bank_reads != 0);
    if (NUM_LANES == 3) begin
      report($sformatf("sixteen pairs written in one cycle %0d times", write_peaks),
             write_peaks != 0);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rsl_sbuf: FAIL");
    $finish;
  end

endmodule
