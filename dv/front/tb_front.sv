// Front-end throughput testbench

module tb_front #(
    parameter int NUM_LANES = 2
);

  `include "rsl_defs.vh"

  localparam int AXI_DATA_W = 256;
  localparam int MAX_SLICE_MB = 8;
  localparam int NUM_COUNTERS = 8;
  localparam int SEED = 3;
  localparam int LATENCY = 200;
  localparam logic [39:0] PLANE_SPACING = 40'h01_0000_0000;

  // Three lanes read 512-bit beats and give 12 pairs a word at every reader port
  localparam int RD_DATA_W = (NUM_LANES == 3) ? 512 : AXI_DATA_W;
  localparam int ROW_W = ((NUM_LANES == 3) ? 3 : 1) * 16 * 12;
  localparam int READER_PAIRS = 4 * NUM_LANES;
  localparam int WORD_W = READER_PAIRS * 32;
  localparam int WORD_TAG_W = 6 * READER_PAIRS + 32;

  // Plane addresses and strides are multiples of the read beat
  localparam int PLANE_ALIGN = RD_DATA_W / 8;

  logic                  clk;
  logic                  rst;
  logic                  frame_start;

  // Descriptor
  logic [          13:0] cfg_width;
  logic [          12:0] cfg_height;
  logic                  cfg_chroma444;
  logic                  cfg_depth12;
  logic [           1:0] cfg_slice_log2;
  logic [           9:0] cfg_mb_cols;
  logic [           8:0] cfg_mb_rows;
  logic                  cfg_interlaced;
  logic                  cfg_bottom_first;
  logic [           8:0] cfg_field_rows;
  logic [          39:0] cfg_y_addr;
  logic [          39:0] cfg_cb_addr;
  logic [          39:0] cfg_cr_addr;
  logic [          23:0] cfg_y_stride;
  logic [          23:0] cfg_c_stride;
  logic                  cfg_alpha;
  logic [          39:0] cfg_alpha_addr;
  logic [          23:0] cfg_alpha_stride;

  // Fetch, DCT and buffer status
  logic                  fetch_active;
  logic                  fetch_idle;
  logic                  read_error;
  logic [ NUM_LANES-1:0] dct_active;
  logic                  sbuf_active;
  logic                  sbuf_idle;

  // AXI read
  logic                  arvalid;
  logic                  arready;
  logic [          39:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic [           3:0] arid;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic                  rvalid;
  logic                  rready;
  logic [ RD_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic [           3:0] rid;

  // Rows, coefficients and reader streams
  logic                  row_valid;
  logic                  row_ready;
  logic [     ROW_W-1:0] row_data;
  logic [          31:0] row_tag;
  logic [          39:0] row_place;
  logic                  alpha_valid;
  logic                  alpha_ready;
  logic [     16*12-1:0] alpha_data;
  logic [          31:0] alpha_tag;
  logic [          39:0] alpha_place;
  logic                  coef_valid;
  logic                  coef_ready;
  logic [      8*32-1:0] coef_data;
  logic [           2:0] coef_col;
  logic [          31:0] coef_tag;
  logic                  luma_valid;
  logic                  luma_ready;
  logic [      8*32-1:0] luma_data;
  logic [           2:0] luma_col;
  logic [          31:0] luma_tag;
  logic [           2:0] reader_valid;
  logic [    WORD_W-1:0] reader_data      [3];
  logic [WORD_TAG_W-1:0] reader_tag       [3];

  // Picture
  int                    pic_height;
  int                    planes;
  int                    plane_width      [4];
  logic [          39:0] plane_base       [4];
  int                    plane_stride     [4];
  logic                  clear_counts;
  int                    bursts_accepted;
  int                    alpha_bursts;
  int                    beats_delivered;
  int                    memory_errors;
  int                    outstanding;

  rsl_fetch #(
      .MAX_WIDTH   (8192),
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .AXI_DATA_W  (AXI_DATA_W),
      .NUM_LANES   (NUM_LANES)
  ) u_fetch (
      .clk             (clk),
      .rst             (rst),
      .flush           (1'b0),
      .gate_en         (1'b1),
      .active          (fetch_active),
      .idle            (fetch_idle),
      .frame_start     (frame_start),
      .cfg_width       (cfg_width),
      .cfg_height      (cfg_height),
      .cfg_chroma444   (cfg_chroma444),
      .cfg_depth12     (cfg_depth12),
      .cfg_slice_log2  (cfg_slice_log2),
      .cfg_mb_cols     (cfg_mb_cols),
      .cfg_mb_rows     (cfg_mb_rows),
      .cfg_interlaced  (cfg_interlaced),
      .cfg_bottom_first(cfg_bottom_first),
      .cfg_field_rows  (cfg_field_rows),
      .cfg_y_addr      (cfg_y_addr),
      .cfg_cb_addr     (cfg_cb_addr),
      .cfg_cr_addr     (cfg_cr_addr),
      .cfg_y_stride    (cfg_y_stride),
      .cfg_c_stride    (cfg_c_stride),
      .cfg_alpha       (cfg_alpha),
      .cfg_alpha_addr  (cfg_alpha_addr),
      .cfg_alpha_stride(cfg_alpha_stride),
      .read_error      (read_error),
      .m_axi_arvalid   (arvalid),
      .m_axi_arready   (arready),
      .m_axi_araddr    (araddr),
      .m_axi_arlen     (arlen),
      .m_axi_arsize    (arsize),
      .m_axi_arburst   (arburst),
      .m_axi_arid      (arid),
      .m_axi_arcache   (arcache),
      .m_axi_arprot    (arprot),
      .m_axi_rvalid    (rvalid),
      .m_axi_rready    (rready),
      .m_axi_rdata     (rdata),
      .m_axi_rresp     (rresp),
      .m_axi_rlast     (rlast),
      .m_axi_rid       (rid),
      .m_row_valid     (row_valid),
      .m_row_ready     (row_ready),
      .m_row_data      (row_data),
      .m_row_tag       (row_tag),
      .m_row_place     (row_place),
      .m_alpha_valid   (alpha_valid),
      .m_alpha_ready   (alpha_ready),
      .m_alpha_data    (alpha_data),
      .m_alpha_tag     (alpha_tag),
      .m_alpha_place   (alpha_place)
  );

  rsl_dct #(
      .TAG_W    (32),
      .NUM_LANES(NUM_LANES)
  ) u_dct (
      .clk          (clk),
      .rst          (rst),
      .flush        (1'b0),
      .cfg_chroma444(cfg_chroma444),
      .gate_en      ({NUM_LANES{1'b1}}),
      .active       (dct_active),
      .s_row_valid  (row_valid),
      .s_row_ready  (row_ready),
      .s_row_data   (row_data),
      .s_row_tag    (row_tag),
      .m_coef_valid (coef_valid),
      .m_coef_ready (coef_ready),
      .m_coef_data  (coef_data),
      .m_coef_col   (coef_col),
      .m_coef_tag   (coef_tag),
      .m_luma_valid (luma_valid),
      .m_luma_ready (luma_ready),
      .m_luma_data  (luma_data),
      .m_luma_col   (luma_col),
      .m_luma_tag   (luma_tag)
  );

  rsl_sbuf #(
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .NUM_COUNTERS(NUM_COUNTERS),
      .NUM_LANES   (NUM_LANES)
  ) u_sbuf (
      .clk           (clk),
      .rst           (rst),
      .flush         (1'b0),
      .gate_en       (1'b1),
      .active        (sbuf_active),
      .idle          (sbuf_idle),
      .frame_start   (frame_start),
      .cfg_chroma444 (cfg_chroma444),
      .cfg_slice_log2(cfg_slice_log2),
      .cfg_interlaced(cfg_interlaced),
      .s_coef_valid  (coef_valid),
      .s_coef_ready  (coef_ready),
      .s_coef_data   (coef_data),
      .s_coef_col    (coef_col),
      .s_coef_tag    (coef_tag),
      .s_luma_valid  (luma_valid),
      .s_luma_ready  (luma_ready),
      .s_luma_data   (luma_data),
      .s_luma_col    (luma_col),
      .s_luma_tag    (luma_tag),
      .m_coarse_valid(reader_valid[0]),
      .m_coarse_ready(1'b1),
      .m_coarse_data (reader_data[0]),
      .m_coarse_tag  (reader_tag[0]),
      .m_fine_valid  (reader_valid[1]),
      .m_fine_ready  (1'b1),
      .m_fine_data   (reader_data[1]),
      .m_fine_tag    (reader_tag[1]),
      .m_code_valid  (reader_valid[2]),
      .m_code_ready  (1'b1),
      .m_code_data   (reader_data[2]),
      .m_code_tag    (reader_tag[2])
  );

  tb_fetch_mem #(
      .AXI_DATA_W(RD_DATA_W),
      .SEED      (SEED)
  ) u_mem (
      .clk             (clk),
      .rst             (rst),
      .pic_height      (pic_height),
      .planes          (planes),
      .plane_width     (plane_width),
      .plane_base      (plane_base),
      .plane_stride    (plane_stride),
      .latency         (LATENCY),
      .ar_ready_percent(100),
      .r_valid_percent (100),
      .ar_block        (1'b0),
      .inject_burst    (-1),
      .inject_alpha    (1'b0),
      .inject_beat     (0),
      .inject_resp     (2'b00),
      .clear_counts    (clear_counts),
      .bursts_accepted (bursts_accepted),
      .alpha_bursts    (alpha_bursts),
      .beats_delivered (beats_delivered),
      .errors          (memory_errors),
      .outstanding     (outstanding),
      .arvalid         (arvalid),
      .arready         (arready),
      .araddr          (araddr),
      .arlen           (arlen),
      .arsize          (arsize),
      .arburst         (arburst),
      .arid            (arid),
      .arcache         (arcache),
      .arprot          (arprot),
      .rvalid          (rvalid),
      .rready          (rready),
      .rdata           (rdata),
      .rresp           (rresp),
      .rlast           (rlast),
      .rid             (rid)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count traffic at every interface
  longint cycle;
  int     row_beats;
  int     coef_beats;
  int     reader_beats       [3];
  longint last_reader_cycle;
  int     frame_beats;
  int     mark_beat;
  longint mark_cycle;
  int     dct_stalls;
  int     fetch_gaps;
  int     alpha_lines;
  int     window_first;
  int     window_last;
  longint window_first_cycle;
  longint window_last_cycle;
  int     window_gaps;

  // Where the cycles go after the first row
  int     read_beats;
  int     read_full;
  int     read_held;
  int     address_idle;
  int     coef_held;
  int     luma_held;

  // Take alpha lines at the alpha coder's rate, one every two clocks
  always @(posedge clk) begin
    if (rst) begin
      alpha_ready <= 1'b0;
    end else begin
      alpha_ready <= !(alpha_valid && alpha_ready);
      if (alpha_valid && alpha_ready) alpha_lines++;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst) begin
      if (row_valid && row_ready) begin
        if (row_beats == mark_beat) mark_cycle = cycle;
        if (row_beats == window_first) window_first_cycle = cycle;
        if (row_beats == window_last) window_last_cycle = cycle;
        row_beats++;
      end
      if (row_beats > mark_beat && row_beats < frame_beats) begin
        if (row_valid && !row_ready) dct_stalls++;
        if (!row_valid) fetch_gaps++;
        if (rvalid && rready) read_beats++;
        if (rvalid && !rready) read_held++;
        if (outstanding >= 16) read_full++;
        else if (!arvalid) address_idle++;
        if (coef_valid && !coef_ready) coef_held++;
        if (luma_valid && !luma_ready) luma_held++;
      end
      if (row_beats > window_first && row_beats <= window_last && !row_valid) window_gaps++;
      if (coef_valid && coef_ready) coef_beats++;
      if (luma_valid && luma_ready) coef_beats++;
      for (int port = 0; port < 3; port++) begin
        if (reader_valid[port]) begin
          reader_beats[port]++;
          last_reader_cycle = cycle;
        end
      end
    end
  end

  int  passed;
  int  failed;

  // Figures of the last frame
  real block_cycles;
  real window_rate;
  int  window_row;

  // Count the words of one slice at a reader port, the last word of each component padded
  function automatic int slice_words(int slice_mbs, bit chroma444);
    int luma_pairs = 128 * slice_mbs;
    int chroma_pairs = (chroma444 ? 256 : 128) * slice_mbs;
    return (luma_pairs + READER_PAIRS - 1) / READER_PAIRS +
        (chroma_pairs + READER_PAIRS - 1) / READER_PAIRS;
  endfunction

  // Count the reader words of one macroblock row, the last slice possibly narrower
  function automatic int row_words(int mb_cols, int slice_mbs, bit chroma444);
    int last_mbs = mb_cols % slice_mbs;
    int words = (mb_cols / slice_mbs) * slice_words(slice_mbs, chroma444);
    if (last_mbs != 0) words += slice_words(last_mbs, chroma444);
    return words;
  endfunction

  // Run one frame through fetch, DCT and buffers, all readers drained at full rate
  task automatic run_frame(string name, int width, int height, bit chroma444, int slice_log2,
                           bit alpha = 0, bit interlaced = 0, bit bottom_first = 0);
    int mb_cols = (width + 15) / 16;
    int first_height = !interlaced ? height : (bottom_first ? height / 2 : (height + 1) / 2);
    int first_rows = (first_height + 15) / 16;
    int mb_rows = first_rows + (height - first_height + 15) / 16;
    int macroblocks = mb_cols * mb_rows;
    bit triple = (NUM_LANES == 3) && chroma444;
    int beat_samples = triple ? 48 : 16;
    int beats_per_mb = triple ? 16 : (chroma444 ? 48 : 32);
    int coef_per_mb = chroma444 ? 48 : 32;
    int slice_mbs = 1 << slice_log2;
    int frame_words = mb_rows * row_words(mb_cols, slice_mbs, chroma444);
    real target = chroma444 ? 24.0 : 16.0;
    bit met;
    int blocks = macroblocks * (chroma444 ? 12 : 8);
    int c_width = chroma444 ? width : (width + 1) / 2;
    longint start_cycle;
    longint row_end_cycle;
    int waited;
    bit ok;
    real row_rate;
    real steady_rate;
    string field_text;
    string boundary_text;

    pic_height = height;
    planes = alpha ? 4 : 3;
    plane_width[0] = width;
    plane_width[1] = c_width;
    plane_width[2] = c_width;
    plane_width[3] = width;
    for (int p = 0; p < 4; p++) begin
      plane_base[p]   = 40'h30_0000_0000 + PLANE_SPACING * p;
      plane_stride[p] = ((2 * plane_width[p] + PLANE_ALIGN - 1) / PLANE_ALIGN) * PLANE_ALIGN;
    end
    cfg_width <= 14'(width);
    cfg_height <= 13'(height);
    cfg_chroma444 <= chroma444;
    cfg_depth12 <= 1'b0;
    cfg_slice_log2 <= 2'(slice_log2);
    cfg_mb_cols <= 10'(mb_cols);
    cfg_mb_rows <= 9'(mb_rows);
    cfg_interlaced <= interlaced;
    cfg_bottom_first <= interlaced && bottom_first;
    cfg_field_rows <= 9'(first_rows);
    cfg_y_addr <= plane_base[0];
    cfg_cb_addr <= plane_base[1];
    cfg_cr_addr <= plane_base[2];
    cfg_y_stride <= 24'(plane_stride[0]);
    cfg_c_stride <= 24'(plane_stride[1]);
    cfg_alpha <= alpha;
    cfg_alpha_addr <= plane_base[3];
    cfg_alpha_stride <= 24'(plane_stride[3]);
    alpha_lines = 0;
    clear_counts <= 1'b1;
    row_beats = 0;
    coef_beats = 0;
    reader_beats = '{0, 0, 0};
    mark_beat = mb_cols * beats_per_mb;
    frame_beats = macroblocks * beats_per_mb;
    dct_stalls = 0;
    fetch_gaps = 0;
    read_beats = 0;
    read_full = 0;
    read_held = 0;
    address_idle = 0;
    coef_held = 0;
    luma_held = 0;
    field_text = !interlaced ? "" : (bottom_first ? " bottom field first" : " top field first");
    boundary_text = interlaced ? ", across the field boundary" : "";
    window_row = interlaced ? first_rows : mb_rows / 2;
    window_first = (mb_rows >= 2) ? mb_cols * beats_per_mb * (window_row - 1) : -1;
    window_last = (mb_rows >= 2) ? mb_cols * beats_per_mb * (window_row + 1) - 1 : -1;
    window_gaps = 0;
    @(posedge clk);
    clear_counts <= 1'b0;

    // Start and wait for the coding reader to finish the frame
    start_cycle = cycle;
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    waited = 0;
    while (waited < 200000 && !(reader_beats[2] >= frame_words && fetch_idle && sbuf_idle)) begin
      @(posedge clk);
      waited++;
      if (row_beats == macroblocks * beats_per_mb && row_end_cycle == 0) row_end_cycle = cycle;
    end
    repeat (50) @(posedge clk);

    ok = waited < 200000 && memory_errors == 0 && !read_error &&
        alpha_lines == (alpha ? macroblocks * 16 : 0) &&
        row_beats == macroblocks * beats_per_mb && coef_beats == macroblocks * coef_per_mb &&
        reader_beats[0] == frame_words && reader_beats[1] == frame_words &&
        reader_beats[2] == frame_words;

    row_rate = real'(beat_samples) * real'(row_beats) / real'(row_end_cycle - start_cycle);
    steady_rate = real'(beat_samples) * real'(row_beats - mark_beat) /
        real'(row_end_cycle - mark_cycle);
    block_cycles = real'(last_reader_cycle - start_cycle) / real'(blocks);
    if (ok) begin
      passed++;
      $display("PASS %s (%0dx%0d%0s, slice %0d, %0d macroblocks%0s)", name, width, height,
               field_text, 1 << slice_log2, macroblocks, alpha ? $sformatf(", alpha") : "");
    end else begin
      failed++;
      $display(
          "FAIL %s (%0dx%0d, slice %0d): rows %0d, coefficient beats %0d, readers %0d %0d %0d of %0d, alpha lines %0d, memory errors %0d, waited %0d",
          name, width, height, 1 << slice_log2, row_beats, coef_beats, reader_beats[0],
          reader_beats[1], reader_beats[2], frame_words, alpha_lines, memory_errors, waited);
    end
    $display("  samples per clock into the DCT: %0.2f over the frame, %0.2f after the first row",
             row_rate, steady_rate);
    $display("  cycles per 8x8 block to the last coding beat: %0.2f (%0d cycles)", block_cycles,
             last_reader_cycle - start_cycle);
    $display("  after the first row: %0d cycles with a row held by the DCT, %0d without a row",
             dct_stalls, fetch_gaps);
    $display(
        "  read bus after the first row: %0.3f beats per clock, 16 bursts outstanding for %0d cycles, a beat held for %0d, no address below 16 bursts for %0d",
        real'(read_beats) / real'(row_end_cycle - mark_cycle), read_full, read_held, address_idle);
    $display(
        "  slice buffers after the first row: a coefficient beat held for %0d cycles, a luma beat for %0d",
        coef_held, luma_held);
    window_rate = 0.0;
    if (window_first >= 0) begin
      window_rate = real'(beat_samples) * real'(window_last - window_first + 1) /
          real'(window_last_cycle - window_first_cycle + 1);
      $display(
          "  samples per clock over macroblock rows %0d and %0d%0s: %0.2f, %0d cycles without a row",
          window_row - 1, window_row, boundary_text, window_rate, window_gaps);
    end

    // Hold the three-lane build to its rate, alpha frames excepted
    if (NUM_LANES == 3 && !alpha) begin
      met = steady_rate >= target && (window_first < 0 || window_rate >= target);
      if (met) passed++;
      else failed++;
      $display(
          "%0s %s rate (%0.3f samples per clock after the first row, %0.3f over rows %0d and %0d, target %0.0f)",
          met ? "PASS" : "FAIL", name, steady_rate, window_rate, window_row - 1, window_row,
          target);
    end
  endtask

  // Run a picture progressive and then as fields, and hold the fields to the progressive rate
  task automatic run_fields(string name, int width, int height, bit chroma444, int slice_log2,
                            bit alpha = 0, bit bottom_first = 0);
    real progressive_cycles;
    real progressive_window;
    int  progressive_gaps;
    bit  ok;
    run_frame({name, " progressive"}, width, height, chroma444, slice_log2, alpha);
    progressive_cycles = block_cycles;
    progressive_window = window_rate;
    progressive_gaps   = window_gaps;
    run_frame({name, " fields"}, width, height, chroma444, slice_log2, alpha, 1, bottom_first);
    ok = block_cycles <= progressive_cycles * 1.001 && window_rate >= progressive_window * 0.999 &&
        window_gaps <= progressive_gaps;
    if (ok) passed++;
    else failed++;
    $display(
        "%0s %s fields against progressive (%0.3f cycles per block against %0.3f, %0.2f samples per clock across the field boundary against %0.2f)",
        ok ? "PASS" : "FAIL", name, block_cycles, progressive_cycles, window_rate,
        progressive_window);
  endtask

  initial begin
    void'($urandom(SEED));
    rst = 1'b1;
    frame_start = 1'b0;
    clear_counts = 1'b0;
    cycle = 0;
    passed = 0;
    failed = 0;
    pic_height = 16;
    planes = 3;
    cfg_interlaced = 1'b0;
    cfg_bottom_first = 1'b0;
    cfg_field_rows = 9'd1;
    window_first = -1;
    window_last = -1;
    cfg_alpha = 1'b0;
    cfg_alpha_addr = 40'd0;
    cfg_alpha_stride = 24'd0;
    alpha_lines = 0;
    for (int p = 0; p < 4; p++) begin
      plane_width[p]  = 16;
      plane_base[p]   = 40'd0;
      plane_stride[p] = 32;
    end
    $display("tb_front: fetch, DCT and slice buffers, read latency %0d cycles%0s", LATENCY,
             (NUM_LANES == 3) ? ", three lanes, 512-bit read bus" : "");
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    repeat (2) @(posedge clk);

    run_frame("4:2:2 slice 8", 1024, 64, 0, 3);
    run_frame("4:2:2 slice 1", 1024, 64, 0, 0);
    run_frame("4:4:4 slice 8", 512, 64, 1, 3);
    run_frame("4:2:2 slice 8 with alpha", 1024, 64, 0, 3, 1);
    run_frame("4:4:4 slice 8 with alpha", 512, 64, 1, 3, 1);

    // Interlaced frames, no bubble at the field boundary
    run_fields("4:2:2 slice 8", 1024, 64, 0, 3);
    run_fields("4:2:2 slice 1", 1024, 64, 0, 0, 0, 1);
    run_fields("4:4:4 slice 8", 512, 64, 1, 3, 0, 1);
    run_fields("4:2:2 slice 8 with alpha", 1024, 64, 0, 3, 1);
    run_fields("4:2:2 slice 2, H 96", 512, 96, 0, 1);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_front: FAIL");
    $display("tb_front: PASS");
    $finish;
  end

endmodule
