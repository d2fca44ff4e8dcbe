// Scale search and rate control against the reference model's rate control

module tb_rsl_qsearch #(
    parameter int NUM_COUNTERS = 8
);

  `include "rsl_defs.vh"

  localparam int ROUNDS = 8 / NUM_COUNTERS;
  localparam int COUNT_LATENCY = 16;
  localparam int ISSUE_LIMIT = 12;
  localparam int LANES3_PASS = 21;

  import "DPI-C" function void tb_rate_setup(
    input int mode,
    input int seed,
    input int num_slices,
    input int target,
    input int data_offset
  );
  import "DPI-C" function int tb_rate_target(
    input int num_slices,
    input int data_offset,
    input int scale,
    input int with_alpha
  );
  import "DPI-C" function void tb_rate_alpha_setup(
    input int mode,
    input int slice_mbs
  );
  import "DPI-C" function int tb_rate_alpha(input int j);
  import "DPI-C" function int tb_rate_part(
    input int j,
    input int s,
    input int chroma
  );
  import "DPI-C" function int tb_rate_scale(input int j);
  import "DPI-C" function longint tb_rate_budget(input int j);
  import "DPI-C" function int tb_rate_top(input int j);

  typedef struct {
    int                         slice;
    int                         round;
    bit [6:0]                   scale[NUM_COUNTERS];
    logic [NUM_COUNTERS*32-1:0] sizes;
    longint                     due;
  } pass_t;

  logic                              clk;
  logic                              rst;
  logic                              flush;
  logic                              idle;
  logic                              frame_start;
  logic        [               31:0] cfg_target;
  logic        [               31:0] cfg_data_offset;
  logic        [               17:0] cfg_num_slices;
  logic                              cfg_alpha;
  logic                              m_cscale_valid;
  logic                              m_cscale_ready;
  logic        [ NUM_COUNTERS*7-1:0] m_cscale_data;
  logic                              s_csize_valid;
  logic                              s_csize_ready;
  logic        [NUM_COUNTERS*32-1:0] s_csize_data;
  logic        [               17:0] s_csize_slice;
  logic                              s_csize_round;
  logic                              s_csize_frame_last;
  logic                              m_fscale_valid;
  logic                              m_fscale_ready;
  logic        [ NUM_COUNTERS*7-1:0] m_fscale_data;
  logic                              s_fsize_valid;
  logic                              s_fsize_ready;
  logic        [NUM_COUNTERS*32-1:0] s_fsize_data;
  logic        [               17:0] s_fsize_slice;
  logic                              s_fsize_round;
  logic                              s_fsize_frame_last;
  logic                              m_qscale_valid;
  logic                              m_qscale_ready;
  logic        [                6:0] m_qscale_data;
  logic        [               17:0] m_qscale_slice;
  logic                              m_info_valid;
  logic                              m_info_ready;
  logic        [               95:0] m_info_data;
  logic                              s_asize_valid;
  logic                              s_asize_ready;
  logic        [               13:0] s_asize_bytes;
  logic        [               17:0] s_asize_slice;

  pass_t                             coarse_out         [$];
  pass_t                             fine_out           [$];
  longint                            cycle;
  longint                            coarse_bank_free;
  longint                            fine_bank_free;
  longint                            fine_done_cycle    [int];
  longint                            coarse_done_cycle  [int];
  int                                coarse_records;
  int                                fine_records;
  int                                qscales_checked;
  int                                infos_checked;
  int                                frame_slices;
  int                                pass_cycles;
  int                                ready_percent;
  int                                failures;
  int                                checks;
  int                                max_issue;
  int                                overruns;
  int                                record_stalls;
  bit                                count_stalls;
  int unsigned                       rng;

  // Alpha sizes of the frame and when each is offered
  int                                frame_alpha;
  int                                frame_mbs;
  int                                alpha_timing;
  int                                alpha_target;
  bit                                asize_live;
  int                                asize_next;
  bit          [               13:0] asize_value;
  bit                                asize_late;
  int                                asize_gap;
  longint                            asize_taken_cycle;
  int                                alpha_over;
  int                                alpha_frames;
  int                                plain_issue;
  int                                sustained_pass;
  int                                period_stalls;

  rsl_qsearch #(
      .NUM_COUNTERS(NUM_COUNTERS)
  ) u_dut (
      .clk               (clk),
      .rst               (rst),
      .flush             (flush),
      .idle              (idle),
      .frame_start       (frame_start),
      .cfg_target        (cfg_target),
      .cfg_data_offset   (cfg_data_offset),
      .cfg_num_slices    (cfg_num_slices),
      .cfg_alpha         (cfg_alpha),
      .m_cscale_valid    (m_cscale_valid),
      .m_cscale_ready    (m_cscale_ready),
      .m_cscale_data     (m_cscale_data),
      .s_csize_valid     (s_csize_valid),
      .s_csize_ready     (s_csize_ready),
      .s_csize_data      (s_csize_data),
      .s_csize_slice     (s_csize_slice),
      .s_csize_round     (s_csize_round),
      .s_csize_frame_last(s_csize_frame_last),
      .m_fscale_valid    (m_fscale_valid),
      .m_fscale_ready    (m_fscale_ready),
      .m_fscale_data     (m_fscale_data),
      .s_fsize_valid     (s_fsize_valid),
      .s_fsize_ready     (s_fsize_ready),
      .s_fsize_data      (s_fsize_data),
      .s_fsize_slice     (s_fsize_slice),
      .s_fsize_round     (s_fsize_round),
      .s_fsize_frame_last(s_fsize_frame_last),
      .s_asize_valid     (s_asize_valid),
      .s_asize_ready     (s_asize_ready),
      .s_asize_bytes     (s_asize_bytes),
      .s_asize_slice     (s_asize_slice),
      .m_qscale_valid    (m_qscale_valid),
      .m_qscale_ready    (m_qscale_ready),
      .m_qscale_data     (m_qscale_data),
      .m_qscale_slice    (m_qscale_slice),
      .m_info_valid      (m_info_valid),
      .m_info_ready      (m_info_ready),
      .m_info_data       (m_info_data)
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

  task automatic fail(string message);
    if (failures < 20) $display("cycle %0d: %s", cycle, message);
    failures++;
  endtask

  // Size record of a pass at the scales it asked for
  function automatic logic [NUM_COUNTERS*32-1:0] pass_sizes(pass_t pass);
    logic [NUM_COUNTERS*32-1:0] sizes;
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      sizes[32*counter+SIZE_LUMA_LSB+:16] = 16'(tb_rate_part(pass.slice, pass.scale[counter], 0));
      sizes[32*counter+SIZE_CHROMA_LSB+:16] = 16'(tb_rate_part(pass.slice, pass.scale[counter], 1));
    end
    return sizes;
  endfunction

  // Both banks: take scale records, count for a pass time, answer after the
  // counter latency
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst || flush || frame_start) begin
      fine_done_cycle.delete();
      coarse_done_cycle.delete();
      coarse_out.delete();
      fine_out.delete();
      coarse_records <= 0;
      fine_records <= 0;
      coarse_bank_free <= 0;
      fine_bank_free <= 0;
    end else begin
      if (m_cscale_valid && m_cscale_ready) begin
        pass_t pass;
        pass.slice = coarse_records / ROUNDS;
        pass.round = coarse_records % ROUNDS;
        for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
          pass.scale[counter] = m_cscale_data[7*counter+:7];
          checks++;
          if (int'(pass.scale[counter]) != 8 * (pass.round * NUM_COUNTERS + counter + 1)) begin
            fail($sformatf(
                 "coarse record %0d counter %0d asks scale %0d",
                 coarse_records,
                 counter,
                 pass.scale[counter]
                 ));
          end
        end
        pass.sizes = pass_sizes(pass);
        pass.due   = (coarse_bank_free > cycle ? coarse_bank_free : cycle) + pass_cycles;
        coarse_bank_free <= pass.due;
        pass.due += COUNT_LATENCY;
        coarse_out.push_back(pass);
        coarse_records <= coarse_records + 1;
      end
      if (m_fscale_valid && m_fscale_ready) begin
        pass_t pass;
        int top;
        pass.slice = fine_records / ROUNDS;
        pass.round = fine_records % ROUNDS;
        top = tb_rate_top(pass.slice);
        for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
          pass.scale[counter] = m_fscale_data[7*counter+:7];
          checks++;
          if (int'(pass.scale[counter]) != top - 7 + pass.round * NUM_COUNTERS + counter) begin
            fail($sformatf(
                 "slice %0d fine counter %0d asks scale %0d, bracket top %0d",
                 pass.slice,
                 counter + pass.round * NUM_COUNTERS,
                 pass.scale[counter],
                 top
                 ));
          end
        end
        if (count_stalls && pass.round == 0 && pass.slice >= 2 && fine_done_cycle.exists(
                pass.slice - 2
            ) && coarse_done_cycle.exists(
                pass.slice
            )) begin
          int issue;
          longint ready_cycle;
          ready_cycle = fine_done_cycle[pass.slice-2];
          if (coarse_done_cycle[pass.slice] > ready_cycle) begin
            ready_cycle = coarse_done_cycle[pass.slice];
          end
          issue = int'(cycle - ready_cycle);
          if (issue > max_issue) max_issue = issue;
        end
        if (count_stalls && pass.round == 0 && pass.slice >= 2 && fine_bank_free < cycle) begin
          record_stalls += int'(cycle - fine_bank_free);
        end
        pass.sizes = pass_sizes(pass);
        pass.due   = (fine_bank_free > cycle ? fine_bank_free : cycle) + pass_cycles;
        fine_bank_free <= pass.due;
        pass.due += COUNT_LATENCY;
        fine_out.push_back(pass);
        fine_records <= fine_records + 1;
      end
      if (s_csize_valid && s_csize_ready && (ROUNDS == 1 || s_csize_round)) begin
        coarse_done_cycle[int'(s_csize_slice)] = cycle;
      end
      if (s_fsize_valid && s_fsize_ready && (ROUNDS == 1 || s_fsize_round)) begin
        fine_done_cycle[int'(s_fsize_slice)] = cycle;
      end
    end
  end

  // Offer each bank's size records when they are due
  always @(posedge clk) begin
    if (!rst && !flush) begin
      if (s_csize_valid && s_csize_ready) begin
        void'(coarse_out.pop_front());
      end
      if (s_fsize_valid && s_fsize_ready) begin
        void'(fine_out.pop_front());
      end
    end
  end

  always @(*) begin
    s_csize_valid = 1'b0;
    s_csize_data = '0;
    s_csize_slice = '0;
    s_csize_round = 1'b0;
    s_csize_frame_last = 1'b0;
    if (!rst && !flush && coarse_out.size() != 0 && coarse_out[0].due <= cycle) begin
      s_csize_valid = 1'b1;
      s_csize_data = coarse_out[0].sizes;
      s_csize_slice = 18'(coarse_out[0].slice);
      s_csize_round = coarse_out[0].round[0];
      s_csize_frame_last = coarse_out[0].slice == frame_slices - 1;
    end
    s_fsize_valid = 1'b0;
    s_fsize_data = '0;
    s_fsize_slice = '0;
    s_fsize_round = 1'b0;
    s_fsize_frame_last = 1'b0;
    if (!rst && !flush && fine_out.size() != 0 && fine_out[0].due <= cycle) begin
      s_fsize_valid = 1'b1;
      s_fsize_data = fine_out[0].sizes;
      s_fsize_slice = 18'(fine_out[0].slice);
      s_fsize_round = fine_out[0].round[0];
      s_fsize_frame_last = fine_out[0].slice == frame_slices - 1;
    end
  end

  // Offer one alpha size per slice, soon after the last one was taken or a
  // while after the slice's coarse counts have been taken
  function automatic bit draw_late();
    if (alpha_timing == 1) return 1'b1;
    if (alpha_timing == 2) return chance(50);
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst || flush) begin
      asize_live <= 1'b0;
      asize_next <= 0;
    end else if (frame_start) begin
      asize_live <= frame_alpha != 0;
      asize_next <= 0;
      asize_taken_cycle <= cycle;
      if (frame_alpha != 0) begin
        asize_value <= 14'(tb_rate_alpha(0));
        asize_late  <= draw_late();
        asize_gap   <= pick(0, 3);
      end
    end else if (s_asize_valid && s_asize_ready) begin
      bit late;
      late = draw_late();
      asize_live <= asize_next + 1 < frame_slices;
      asize_next <= asize_next + 1;
      asize_value <= 14'(tb_rate_alpha(asize_next + 1));
      asize_late <= late;
      asize_gap <= late ? pick(0, 60) : pick(0, 3);
      asize_taken_cycle <= cycle;
    end
  end

  always @(*) begin
    s_asize_valid = 1'b0;
    s_asize_bytes = '0;
    s_asize_slice = '0;
    if (!rst && !flush && asize_live && asize_next < frame_slices) begin
      if (asize_late) begin
        s_asize_valid = coarse_done_cycle.exists(asize_next) &&
            cycle >= coarse_done_cycle[asize_next] + longint'(asize_gap);
      end else begin
        s_asize_valid = cycle >= asize_taken_cycle + longint'(asize_gap);
      end
    end
    if (s_asize_valid) begin
      s_asize_bytes = asize_value;
      s_asize_slice = 18'(asize_next);
    end
  end

  // Check every chosen scale and slice information against the model
  always @(posedge clk) begin
    if (rst || flush || frame_start) begin
      qscales_checked <= 0;
      infos_checked   <= 0;
    end else begin
      if (m_qscale_valid && m_qscale_ready) begin
        checks++;
        if (int'(m_qscale_slice) != qscales_checked || int'(m_qscale_data) != tb_rate_scale(
                qscales_checked
            )) begin
          fail($sformatf(
               "scale of slice %0d is %0d for slice %0d, expected %0d",
               m_qscale_slice,
               m_qscale_data,
               qscales_checked,
               tb_rate_scale(
                   qscales_checked
               )
               ));
        end
        qscales_checked <= qscales_checked + 1;
      end
      if (m_info_valid && m_info_ready) begin
        check_info(infos_checked);
        infos_checked <= infos_checked + 1;
      end
    end
  end

  task automatic check_info(int slice);
    int scale;
    int luma;
    int chroma;
    int bytes;
    int alpha;
    bit overrun;
    scale = tb_rate_scale(slice);
    luma = tb_rate_part(slice, scale, 0);
    chroma = tb_rate_part(slice, scale, 1);
    alpha = frame_alpha != 0 ? tb_rate_alpha(slice) : 0;
    bytes = 4 + luma + chroma + (frame_alpha != 0 ? 2 + alpha : 0);
    overrun = longint'(bytes) > tb_rate_budget(slice);
    if (overrun) overruns++;
    if (frame_alpha != 0 && longint'(6 + alpha) > tb_rate_budget(slice)) begin
      alpha_over++;
      checks++;
      if (scale != 64 || !overrun) fail($sformatf("slice %0d alpha alone over budget", slice));
    end
    checks++;
    if (int'(m_info_data[INFO_SLICE_LSB+:SLICE_W]) != slice ||
        int'(m_info_data[INFO_SCALE_LSB+:SCALE_W]) != scale ||
        int'(m_info_data[INFO_LUMA_LSB+:16]) != luma ||
        int'(m_info_data[INFO_CHROMA_LSB+:16]) != chroma ||
        int'(m_info_data[INFO_BYTES_LSB+:16]) != bytes ||
        m_info_data[INFO_FRAME_LAST] != (slice == frame_slices - 1) ||
        m_info_data[INFO_OVERRUN] != overrun ||
        int'(m_info_data[INFO_ALPHA_LSB+:ALPHA_BYTES_W]) != alpha) begin
      fail($sformatf(
           "info %h for slice %0d, expected scale %0d luma %0d chroma %0d alpha %0d bytes %0d overrun %0d",
           m_info_data,
           slice,
           scale,
           luma,
           chroma,
           alpha,
           bytes,
           overrun
           ));
    end
  endtask

  initial begin
    m_cscale_ready = 1'b0;
    m_fscale_ready = 1'b0;
    m_qscale_ready = 1'b0;
    m_info_ready   = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      m_cscale_ready = chance(ready_percent);
      m_fscale_ready = chance(ready_percent);
      m_qscale_ready = chance(ready_percent);
      m_info_ready   = chance(ready_percent);
    end
  end

  // Run one frame, or drop it part way with a flush or reset
  task automatic run_frame(int mode, int slices, int target_scale, int stop_after,
                           bit at_once = 1'b0);
    int data_offset;
    int target;
    int waited;
    data_offset = 160 + 32 * ((2 * slices + 31) / 32);
    tb_rate_alpha_setup(frame_alpha, frame_mbs);
    target = tb_rate_target(slices, data_offset, target_scale, alpha_target);
    if (target_scale == 0) target = data_offset + pick(0, slices);
    tb_rate_setup(mode, pick(1, 1 << 30), slices, target, data_offset);
    frame_slices = slices;
    if (!at_once) begin
      @(posedge clk);
      #1;
    end
    cfg_target = target;
    cfg_data_offset = data_offset;
    cfg_num_slices = 18'(slices);
    cfg_alpha = frame_alpha != 0;
    frame_start = 1'b1;
    @(posedge clk);
    #1;
    frame_start = 1'b0;
    if (idle) fail("idle just after frame start");
    waited = 0;
    while (!idle && waited < 200 * slices + 2000) begin
      if (stop_after >= 0 && infos_checked >= stop_after) break;
      @(posedge clk);
      #1;
      waited++;
    end
    if (stop_after >= 0) begin
      if (pick(0, 1) == 0) flush = 1'b1;
      else rst = 1'b1;
      @(posedge clk);
      #1;
      flush = 1'b0;
      rst   = 1'b0;
      @(posedge clk);
      #1;
      if (!idle) fail("not idle after a flush or reset");
      return;
    end
    if (!idle) fail($sformatf("frame of %0d slices never finished", slices));
    if (frame_alpha != 0) alpha_frames++;
    if (asize_next != (frame_alpha != 0 ? slices : 0)) begin
      fail($sformatf("frame of %0d slices took %0d alpha sizes", slices, asize_next));
    end
    if (qscales_checked != slices || infos_checked != slices) begin
      fail($sformatf(
           "frame of %0d slices gave %0d scales and %0d records",
           slices,
           qscales_checked,
           infos_checked
           ));
    end
  endtask

  initial begin
    rng = 32'h0bad_cafe + NUM_COUNTERS;
    cycle = 0;
    failures = 0;
    checks = 0;
    max_issue = 0;
    overruns = 0;
    record_stalls = 0;
    count_stalls = 1'b0;
    rst = 1'b1;
    flush = 1'b0;
    frame_start = 1'b0;
    cfg_target = '0;
    cfg_data_offset = '0;
    cfg_num_slices = '0;
    cfg_alpha = 1'b0;
    frame_alpha = 0;
    frame_mbs = 1;
    alpha_timing = 0;
    alpha_target = 1;
    alpha_over = 0;
    alpha_frames = 0;
    pass_cycles = 32;
    ready_percent = 100;
    repeat (4) @(posedge clk);
    #1 rst = 1'b0;
    $display("search with %0d counters", NUM_COUNTERS);

    // Short frames, where the budget rule starts
    for (int slices = 1; slices <= 4; slices++) begin
      for (int mode = 0; mode < 6; mode++) run_frame(mode, slices, pick(8, 56), -1);
    end
    $display("short frames: %0d checks, %0d failures", checks, failures);

    // Every table shape at steady throughput, one slice period per pass
    count_stalls = 1'b1;
    for (int mode = 0; mode < 6; mode++) run_frame(mode, 120, pick(4, 60), -1);
    count_stalls = 1'b0;
    $display("full rate: %0d checks, %0d failures, %0d stall cycles", checks, failures,
             record_stalls);
    if (record_stalls != 0) fail("the fine bank waited for scale records");

    // Shorten the pass until the fine bank waits for its scale records. Only
    // slices 2 to 59 of each frame can wait, because the first two have no lag.
    sustained_pass = 0;
    for (int period = 32; period >= 8; period--) begin
      pass_cycles = period;
      record_stalls = 0;
      count_stalls = 1'b1;
      for (int mode = 0; mode < 6; mode++) run_frame(mode, 60, pick(4, 60), -1);
      count_stalls  = 1'b0;
      period_stalls = record_stalls;
      if (period_stalls == 0) sustained_pass = period;
      $display("pass of %0d cycles: %0d checks, %0d failures, %0d stall cycles, %.2f a slice",
               period, checks, failures, period_stalls, real'(period_stalls) / (6.0 * 58.0));
    end
    $display("shortest pass sustained without a wait: %0d cycles per size record", sustained_pass);
    if (sustained_pass == 0) fail("no pass time was sustained");
    if (sustained_pass > LANES3_PASS) begin
      $display("note: a three-lane pass of %0d cycles makes the fine bank wait", LANES3_PASS);
    end

    // Waits under records faster than the loop, with backpressure
    for (int frame = 0; frame < 12; frame++) begin
      ready_percent = pick(40, 100);
      pass_cycles   = pick(4, sustained_pass);
      run_frame(pick(0, 5), pick(40, 200), frame % 6 == 0 ? 0 : pick(1, 64), -1);
    end
    ready_percent = 100;
    pass_cycles   = 32;
    record_stalls = 0;
    $display("fast records: %0d checks, %0d failures", checks, failures);

    // Random backpressure, pass times, targets at the edges
    for (int frame = 0; frame < 24; frame++) begin
      ready_percent = pick(40, 100);
      pass_cycles   = pick(4, 80);
      run_frame(pick(0, 5), pick(1, 300), frame % 6 == 0 ? 0 : pick(1, 64), -1);
    end
    ready_percent = 100;
    pass_cycles   = 32;
    $display("random frames: %0d checks, %0d failures, %0d overruns", checks, failures, overruns);

    // Flush or reset part way, then a whole frame
    for (int frame = 0; frame < 8; frame++) begin
      run_frame(pick(0, 5), pick(10, 60), pick(8, 56), pick(0, 9));
      // Start the next frame in the first cycle after the reset or flush
      run_frame(pick(0, 5), pick(2, 40), pick(8, 56), -1, 1'b1);
    end
    $display("interrupted frames: %0d checks, %0d failures", checks, failures);

    // Short frames with alpha
    for (int slices = 1; slices <= 4; slices++) begin
      for (int alpha = 1; alpha <= 4; alpha++) begin
        frame_alpha = alpha;
        frame_mbs = 1 << pick(0, 3);
        alpha_timing = pick(0, 2);
        run_frame(pick(0, 5), slices, pick(8, 56), -1);
      end
    end
    $display("short alpha frames: %0d checks, %0d failures", checks, failures);

    // Alpha sizes ahead of the counts at steady throughput cost no cycle
    plain_issue = max_issue;
    max_issue = 0;
    count_stalls = 1'b1;
    alpha_timing = 0;
    for (int mode = 0; mode < 6; mode++) begin
      frame_alpha = 1 + mode % 4;
      frame_mbs   = 1 << (mode % 4);
      run_frame(mode, 120, pick(4, 60), -1);
    end
    count_stalls = 1'b0;
    $display("full rate with alpha: %0d checks, %0d failures, %0d stall cycles", checks, failures,
             record_stalls);
    if (record_stalls != 0) fail("the fine bank waited for scale records in a frame with alpha");
    $display("largest issue latency after a fine record: %0d cycles without alpha, %0d with",
             plain_issue, max_issue);
    if (max_issue > plain_issue) fail("alpha frames issue later than frames without alpha");
    if (plain_issue > max_issue) max_issue = plain_issue;

    // Every alpha shape with early, late and mixed sizes, targets with and
    // without the alpha bytes, and random backpressure
    for (int frame = 0; frame < 36; frame++) begin
      frame_alpha   = 1 + frame % 4;
      alpha_timing  = (frame / 4) % 3;
      alpha_target  = frame % 5 != 0;
      frame_mbs     = 1 << pick(0, 3);
      ready_percent = pick(40, 100);
      pass_cycles   = pick(4, 80);
      run_frame(pick(0, 5), pick(1, 200), frame % 6 == 0 ? 0 : pick(1, 64), -1);
    end
    alpha_target  = 1;
    ready_percent = 100;
    pass_cycles   = 32;
    $display("random alpha frames: %0d checks, %0d failures, %0d slices with alpha over budget",
             checks, failures, alpha_over);
    if (alpha_over == 0) fail("no slice had alpha alone over its budget");

    // Frames with and without alpha in turn, flushed or reset part way
    for (int frame = 0; frame < 8; frame++) begin
      frame_alpha  = frame % 2 == 0 ? pick(1, 4) : 0;
      frame_mbs    = 1 << pick(0, 3);
      alpha_timing = pick(0, 2);
      run_frame(pick(0, 5), pick(10, 60), pick(8, 56), pick(0, 9));
      frame_alpha = frame % 2 == 0 ? 0 : pick(1, 4);
      run_frame(pick(0, 5), pick(2, 40), pick(8, 56), -1, 1'b1);
    end
    frame_alpha = 0;
    $display("interrupted alpha frames: %0d checks, %0d failures, %0d frames with alpha", checks,
             failures, alpha_frames);

    // The largest frame's base budget, checked on its first slices
    run_frame(0, 138240, 64, 40);
    $display("largest frame: %0d checks, %0d failures", checks, failures);

    $display("largest issue latency after a fine record: %0d cycles", max_issue);
    if (max_issue > ISSUE_LIMIT || max_issue == 0) fail("issue latency out of range");
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $fatal(1, "FAIL");
    $finish;
  end

endmodule
