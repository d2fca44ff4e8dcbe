// Proxy picture testbench

module tb_proxy
  import tb_fetch_pkg::*;
#(
    parameter int AXI_DATA_W = 256,
    parameter int SEED = 3
);

  localparam int MAX_SLICE_MB = 8;
  localparam int GATE_HOLD = 8;
  localparam logic [39:0] PLANE_SPACING = 40'h01_0000_0000;
  localparam logic [39:0] SOURCE_BASE = 40'h12_3400_0000;
  localparam logic [39:0] PROXY_BASE = 40'h40_0000_0000;

  // Clock, reset and frame controls
  logic                  clk;
  logic                  rst;
  logic                  flush;
  logic                  frame_start;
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
  logic                  cfg_proxy;
  logic [          39:0] cfg_proxy_addr   [4];
  logic [          23:0] cfg_proxy_y_stride;
  logic [          23:0] cfg_proxy_c_stride;
  logic                  read_error;

  // Fetch and proxy handshakes
  logic                  fetch_gate_en;
  logic                  fetch_active;
  logic                  fetch_idle;
  logic                  proxy_gate_en;
  logic                  proxy_active;
  logic                  proxy_idle;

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
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic [           3:0] rid;

  logic                  fetch_row_valid;
  logic                  fetch_row_ready;
  logic [     16*12-1:0] fetch_row_data;
  logic [          31:0] fetch_row_tag;
  logic [          39:0] fetch_row_place;
  logic                  fetch_alpha_valid;
  logic                  fetch_alpha_ready;
  logic [     16*12-1:0] fetch_alpha_data;
  logic [          31:0] fetch_alpha_tag;
  logic [          39:0] fetch_alpha_place;

  logic                  row_valid;
  logic                  row_ready;
  logic [     16*12-1:0] row_data;
  logic [          31:0] row_tag;
  logic                  alpha_valid;
  logic                  alpha_ready;
  logic [     16*12-1:0] alpha_data;
  logic [          31:0] alpha_tag;

  logic                  wr_valid;
  logic                  wr_ready;
  logic [          39:0] wr_addr;
  logic [           4:0] wr_beats;
  logic [         255:0] wr_data;
  logic [          31:0] wr_strb;
  logic                  wr_last;

  rsl_fetch #(
      .MAX_WIDTH   (8192),
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .AXI_DATA_W  (AXI_DATA_W)
  ) u_fetch (
      .clk             (clk),
      .rst             (rst),
      .flush           (flush),
      .gate_en         (fetch_gate_en),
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
      .m_row_valid     (fetch_row_valid),
      .m_row_ready     (fetch_row_ready),
      .m_row_data      (fetch_row_data),
      .m_row_tag       (fetch_row_tag),
      .m_row_place     (fetch_row_place),
      .m_alpha_valid   (fetch_alpha_valid),
      .m_alpha_ready   (fetch_alpha_ready),
      .m_alpha_data    (fetch_alpha_data),
      .m_alpha_tag     (fetch_alpha_tag),
      .m_alpha_place   (fetch_alpha_place)
  );

  rsl_proxy #(
      .AXI_DATA_W(AXI_DATA_W)
  ) u_proxy (
      .clk                 (clk),
      .rst                 (rst),
      .flush               (flush),
      .gate_en             (proxy_gate_en),
      .active              (proxy_active),
      .idle                (proxy_idle),
      .frame_start         (frame_start),
      .cfg_proxy           (cfg_proxy),
      .cfg_width           (cfg_width),
      .cfg_height          (cfg_height),
      .cfg_chroma444       (cfg_chroma444),
      .cfg_depth12         (cfg_depth12),
      .cfg_interlaced      (cfg_interlaced),
      .cfg_proxy_y_addr    (cfg_proxy_addr[0]),
      .cfg_proxy_cb_addr   (cfg_proxy_addr[1]),
      .cfg_proxy_cr_addr   (cfg_proxy_addr[2]),
      .cfg_proxy_alpha_addr(cfg_proxy_addr[3]),
      .cfg_proxy_y_stride  (cfg_proxy_y_stride),
      .cfg_proxy_c_stride  (cfg_proxy_c_stride),
      .s_row_valid         (fetch_row_valid),
      .s_row_ready         (fetch_row_ready),
      .s_row_data          (fetch_row_data),
      .s_row_tag           (fetch_row_tag),
      .s_row_place         (fetch_row_place),
      .m_row_valid         (row_valid),
      .m_row_ready         (row_ready),
      .m_row_data          (row_data),
      .m_row_tag           (row_tag),
      .s_alpha_valid       (fetch_alpha_valid),
      .s_alpha_ready       (fetch_alpha_ready),
      .s_alpha_data        (fetch_alpha_data),
      .s_alpha_tag         (fetch_alpha_tag),
      .s_alpha_place       (fetch_alpha_place),
      .m_alpha_valid       (alpha_valid),
      .m_alpha_ready       (alpha_ready),
      .m_alpha_data        (alpha_data),
      .m_alpha_tag         (alpha_tag),
      .m_wr_valid          (wr_valid),
      .m_wr_ready          (wr_ready),
      .m_wr_addr           (wr_addr),
      .m_wr_beats          (wr_beats),
      .m_wr_data           (wr_data),
      .m_wr_strb           (wr_strb),
      .m_wr_last           (wr_last)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // Clock enables as the power controller gives them: on with activity, held a few cycles
  int fetch_quiet;
  int proxy_quiet;
  always @(posedge clk) begin
    if (rst) begin
      fetch_quiet <= 0;
      proxy_quiet <= GATE_HOLD;
    end else begin
      fetch_quiet <= fetch_active ? 0 : (fetch_quiet < GATE_HOLD ? fetch_quiet + 1 : fetch_quiet);
      proxy_quiet <= proxy_active ? 0 : (proxy_quiet < GATE_HOLD ? proxy_quiet + 1 : proxy_quiet);
    end
  end
  assign fetch_gate_en = fetch_active || (fetch_quiet < GATE_HOLD) || rst || flush;
  assign proxy_gate_en = proxy_active || (proxy_quiet < GATE_HOLD) || rst || flush;

  // Source picture in the read memory
  int          pic_width;
  int          pic_height;
  int          planes;
  int          plane_width  [4];
  logic [39:0] plane_base   [4];
  int          plane_stride [4];
  int          fields;
  int          field_parity [2];
  int          field_height [2];
  int          field_rows   [2];

  int          ar_ready_percent;
  int          r_valid_percent;
  logic        ar_block;
  logic        clear_counts;
  int          bursts_accepted;
  int          alpha_bursts;
  int          beats_delivered;
  int          slave_errors;
  int          outstanding;

  tb_fetch_mem #(
      .AXI_DATA_W(AXI_DATA_W),
      .SEED      (SEED)
  ) u_mem (
      .clk             (clk),
      .rst             (rst),
      .pic_height      (pic_height),
      .planes          (planes),
      .plane_width     (plane_width),
      .plane_base      (plane_base),
      .plane_stride    (plane_stride),
      .latency         (60),
      .ar_ready_percent(ar_ready_percent),
      .r_valid_percent (r_valid_percent),
      .ar_block        (ar_block),
      .inject_burst    (-1),
      .inject_alpha    (1'b0),
      .inject_beat     (0),
      .inject_resp     (2'b00),
      .clear_counts    (clear_counts),
      .bursts_accepted (bursts_accepted),
      .alpha_bursts    (alpha_bursts),
      .beats_delivered (beats_delivered),
      .errors          (slave_errors),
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

  // Consumers with random backpressure, the alpha coder at most one line in two clocks
  int row_ready_percent;
  int alpha_ready_percent;
  int wr_ready_percent;
  int rows_taken;
  int alpha_taken;

  always @(posedge clk) begin
    if (rst) begin
      row_ready   <= 1'b0;
      alpha_ready <= 1'b0;
      wr_ready    <= 1'b0;
    end else begin
      row_ready <= ($urandom_range(99) < row_ready_percent);
      alpha_ready <= !(alpha_valid && alpha_ready) && ($urandom_range(99) < alpha_ready_percent);
      wr_ready <= ($urandom_range(99) < wr_ready_percent);
      if (row_valid && row_ready) rows_taken++;
      if (alpha_valid && alpha_ready) alpha_taken++;
    end
  end

  // Write memory: every strobed byte once
  logic [7:0] written[logic [39:0]];
  int         wr_beat;
  int         double_writes;
  int         bursts_written;

  always @(posedge clk) begin
    if (rst || flush) begin
      wr_beat = 0;
    end else if (wr_valid && wr_ready) begin
      for (int b = 0; b < 32; b++) begin
        if (wr_strb[b]) begin
          logic [39:0] addr;
          addr = wr_addr + 40'(32 * wr_beat + b);
          if (written.exists(addr)) double_writes++;
          written[addr] = wr_data[8*b+:8];
        end
      end
      wr_beat = wr_last ? 0 : wr_beat + 1;
      if (wr_last) bursts_written++;
    end
  end

  // Expected proxy picture: rounded 2 x 2 means, edges replicated inside each field
  typedef struct {
    string name;
    int    width;
    int    height;
    bit    chroma444;
    bit    depth12;
    bit    alpha;
    bit    interlaced;
    bit    bottom_first;
    bit    proxy;
    logic [39:0] proxy_offset;
    int    wr_percent;
  } frame_t;

  int          proxy_width  [4];
  int          proxy_stride [4];
  logic [ 7:0] expected[logic [39:0]];

  function automatic int sample_at(int plane, int field, int x, int y, bit depth12);
    int xx = (x < plane_width[plane]) ? x : plane_width[plane] - 1;
    int yy = (y < field_height[field]) ? y : field_height[field] - 1;
    int line = (fields == 2) ? 2 * yy + field_parity[field] : yy;
    logic [15:0] c = container_at(plane_base[plane] + 40'(line * plane_stride[plane] + 2 * xx),
                                  SEED);
    return depth12 ? int'(c[11:0]) : int'(c[9:0]);
  endfunction

  task automatic build_expected(bit depth12);
    expected.delete();
    for (int plane = 0; plane < planes; plane++) begin
      for (int field = 0; field < fields; field++) begin
        int lines = (field_height[field] + 1) / 2;
        for (int y = 0; y < lines; y++) begin
          int frame_line = (fields == 2) ? 2 * y + field_parity[field] : y;
          for (int x = 0; x < proxy_width[plane]; x++) begin
            int sum = sample_at(plane, field, 2 * x, 2 * y, depth12) +
                sample_at(plane, field, 2 * x + 1, 2 * y, depth12) +
                sample_at(plane, field, 2 * x, 2 * y + 1, depth12) +
                sample_at(plane, field, 2 * x + 1, 2 * y + 1, depth12);
            logic [15:0] value = 16'((sum + 2) >> 2);
            logic [39:0] addr = cfg_proxy_addr[plane] +
                40'(frame_line * proxy_stride[plane] + 2 * x);
            expected[addr] = value[7:0];
            expected[addr+1] = value[15:8];
          end
        end
      end
    end
  endtask

  task automatic program_frame(frame_t f);
    int c_width = f.chroma444 ? f.width : (f.width + 1) / 2;
    pic_width = f.width;
    pic_height = f.height;
    planes = f.alpha ? 4 : 3;
    fields = f.interlaced ? 2 : 1;
    field_parity[0] = f.interlaced && f.bottom_first;
    field_parity[1] = !f.bottom_first;
    field_height[0] = !f.interlaced ? f.height : (f.bottom_first ? f.height / 2 : (f.height + 1) / 2);
    field_height[1] = !f.interlaced ? 0 : f.height - field_height[0];
    for (int field = 0; field < 2; field++) field_rows[field] = (field_height[field] + 15) / 16;
    plane_width[0] = f.width;
    plane_width[1] = c_width;
    plane_width[2] = c_width;
    plane_width[3] = f.width;
    for (int p = 0; p < 4; p++) begin
      plane_base[p] = SOURCE_BASE + PLANE_SPACING * p + 40'(32 * p);
      plane_stride[p] = ((2 * plane_width[p] + 31) / 32 + 1) * 32;
      proxy_width[p] = (plane_width[p] + 1) / 2;
    end
    proxy_stride[0] = ((2 * proxy_width[0] + 31) / 32 + 1) * 32;
    proxy_stride[1] = ((2 * proxy_width[1] + 31) / 32 + 2) * 32;
    proxy_stride[2] = proxy_stride[1];
    proxy_stride[3] = proxy_stride[0];
    for (int p = 0; p < 4; p++) begin
      cfg_proxy_addr[p] <= PROXY_BASE + PLANE_SPACING * p + f.proxy_offset;
    end
    cfg_proxy <= f.proxy;
    cfg_proxy_y_stride <= 24'(proxy_stride[0]);
    cfg_proxy_c_stride <= 24'(proxy_stride[1]);
    cfg_width <= 14'(f.width);
    cfg_height <= 13'(f.height);
    cfg_chroma444 <= f.chroma444;
    cfg_depth12 <= f.depth12;
    cfg_slice_log2 <= 2'd3;
    cfg_mb_cols <= 10'((f.width + 15) / 16);
    cfg_mb_rows <= 9'(field_rows[0] + field_rows[1]);
    cfg_interlaced <= f.interlaced;
    cfg_bottom_first <= f.interlaced && f.bottom_first;
    cfg_field_rows <= 9'(field_rows[0]);
    cfg_y_addr <= plane_base[0];
    cfg_cb_addr <= plane_base[1];
    cfg_cr_addr <= plane_base[2];
    cfg_y_stride <= 24'(plane_stride[0]);
    cfg_c_stride <= 24'(plane_stride[1]);
    cfg_alpha <= f.alpha;
    cfg_alpha_addr <= f.alpha ? plane_base[3] : plane_base[0];
    cfg_alpha_stride <= f.alpha ? 24'(plane_stride[3]) : 24'(plane_stride[0]);
    wr_ready_percent = f.wr_percent;
    @(posedge clk);
    if (f.proxy) build_expected(f.depth12);
    else expected.delete();
    written.delete();
    double_writes = 0;
    bursts_written = 0;
    rows_taken = 0;
    alpha_taken = 0;
    clear_counts <= 1'b1;
    @(posedge clk);
    clear_counts <= 1'b0;
  endtask

  // Start a frame and let the fetch take it before anyone waits for idle
  task automatic pulse_start();
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_idle(int limit, output bit timed_out);
    int waited = 0;
    timed_out = 0;
    while (!(fetch_idle && proxy_idle && outstanding == 0 && !rvalid)) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        timed_out = 1;
        return;
      end
    end
  endtask

  int passed;
  int failed;

  task automatic report(string name, bit ok, string detail);
    if (ok) begin
      passed++;
      $display("PASS %s %s", name, detail);
    end else begin
      failed++;
      $display("FAIL %s %s", name, detail);
    end
  endtask

  // Compare the written bytes with the expected picture, byte for byte
  function automatic int picture_errors();
    int errors = 0;
    foreach (expected[addr]) begin
      if (!written.exists(addr) || written[addr] !== expected[addr]) begin
        errors++;
        if (errors <= 4) begin
          $display("  byte %h: %0s want %h", addr,
                   written.exists(addr) ? $sformatf("%h", written[addr]) : "missing",
                   expected[addr]);
        end
      end
    end
    foreach (written[addr]) begin
      if (!expected.exists(addr)) begin
        errors++;
        if (errors <= 4) $display("  byte %h written outside the proxy picture", addr);
      end
    end
    return errors;
  endfunction

  function automatic int row_beats_expected(frame_t f);
    int mbs = ((f.width + 15) / 16) * (field_rows[0] + field_rows[1]);
    return mbs * (f.chroma444 ? 48 : 32);
  endfunction

  task automatic run_frame(frame_t f);
    bit timed_out;
    bit ok;
    int errors;
    longint start_cycle;
    program_frame(f);
    start_cycle = cycle;
    pulse_start();
    wait_idle(40000 + 200 * f.width * f.height / 16, timed_out);
    repeat (4) @(posedge clk);
    errors = picture_errors();
    ok = !timed_out && errors == 0 && double_writes == 0 && slave_errors == 0 && !read_error &&
        rows_taken == row_beats_expected(f) &&
        alpha_taken == (f.alpha ? 16 * row_beats_expected(f) / (f.chroma444 ? 48 : 32) : 0);
    report(f.name, ok, $sformatf(
           "(%0d bursts, %0d bytes, %0d byte errors, %0d rows, %0d cycles, timeout %0d)",
           bursts_written,
           written.size(),
           errors,
           rows_taken,
           cycle - start_cycle,
           timed_out
           ));
  endtask

  // Flush in mid-frame, then the same frame clean
  task automatic run_flush(frame_t f, int after_cycles);
    bit timed_out;
    bit ok;
    string name = f.name;
    program_frame(f);
    pulse_start();
    repeat (after_cycles) @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    wait_idle(40000, timed_out);
    ok = !timed_out && double_writes == 0;
    report({name, " flush"}, ok, $sformatf(
           "(flush %0d cycles in, %0d bursts written before idle)", after_cycles, bursts_written));
    f.name = {name, " after flush"};
    run_frame(f);
  endtask

  function automatic frame_t frame(string name, int width, int height, bit chroma444, bit depth12);
    frame_t f;
    f.name = name;
    f.width = width;
    f.height = height;
    f.chroma444 = chroma444;
    f.depth12 = depth12;
    f.alpha = 1'b0;
    f.interlaced = 1'b0;
    f.bottom_first = 1'b0;
    f.proxy = 1'b1;
    f.proxy_offset = 40'h0;
    f.wr_percent = 80;
    return f;
  endfunction

  initial begin
    frame_t f;
    rst = 1'b1;
    flush = 1'b0;
    frame_start = 1'b0;
    ar_block = 1'b0;
    clear_counts = 1'b0;
    ar_ready_percent = 85;
    r_valid_percent = 90;
    row_ready_percent = 90;
    alpha_ready_percent = 90;
    wr_ready_percent = 80;
    cycle = 0;
    passed = 0;
    failed = 0;
    cfg_proxy = 1'b0;
    cfg_alpha = 1'b0;
    cfg_interlaced = 1'b0;
    cfg_bottom_first = 1'b0;
    repeat (8) @(posedge clk);
    rst <= 1'b0;
    repeat (4) @(posedge clk);

    $display("tb_proxy: AXI_DATA_W %0d", AXI_DATA_W);

    f = frame("422 10-bit 64x48", 64, 48, 1'b0, 1'b0);
    run_frame(f);

    f = frame("444 12-bit 35x33", 35, 33, 1'b1, 1'b1);
    run_frame(f);

    f = frame("422 10-bit 32x32", 32, 32, 1'b0, 1'b0);
    run_frame(f);

    f = frame("422 12-bit 33x34 fields top first", 33, 34, 1'b0, 1'b1);
    f.interlaced = 1'b1;
    run_frame(f);

    f = frame("444 10-bit 48x34 fields bottom first", 48, 34, 1'b1, 1'b0);
    f.interlaced = 1'b1;
    f.bottom_first = 1'b1;
    run_frame(f);

    f = frame("422 10-bit 40x36 alpha", 40, 36, 1'b0, 1'b0);
    f.alpha = 1'b1;
    run_frame(f);

    f = frame("444 12-bit 36x33 alpha fields", 36, 33, 1'b1, 1'b1);
    f.alpha = 1'b1;
    f.interlaced = 1'b1;
    run_frame(f);

    // Several tiles a row, and lines that cross 4 KB from the first one on
    f = frame("422 10-bit 600x32 across 4 KB", 600, 32, 1'b0, 1'b0);
    f.proxy_offset = 40'hFC0;
    run_frame(f);

    f = frame("444 12-bit 530x40 across 4 KB", 530, 40, 1'b1, 1'b1);
    f.proxy_offset = 40'hF40;
    f.alpha = 1'b1;
    run_frame(f);

    // A slow write channel fills both buffers and stalls the fetch
    f = frame("422 10-bit 600x48 slow writes", 600, 48, 1'b0, 1'b0);
    f.wr_percent = 5;
    run_frame(f);

    // Without the proxy bit nothing is written and the streams pass straight through
    f = frame("422 10-bit 64x48 proxy off", 64, 48, 1'b0, 1'b0);
    f.proxy = 1'b0;
    f.alpha = 1'b1;
    run_frame(f);

    f = frame("422 10-bit 600x48", 600, 48, 1'b0, 1'b0);
    f.wr_percent = 30;
    run_flush(f, 1500);

    if (failed == 0) begin
      $display("PASS tb_proxy: %0d cases", passed);
    end else begin
      $display("FAIL tb_proxy: %0d of %0d cases failed", failed, passed + failed);
    end
    $finish;
  end

endmodule
