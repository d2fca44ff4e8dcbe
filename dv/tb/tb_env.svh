// Testbench environment, descriptors and scoreboard

`include "rsl_defs.vh"

localparam int RATE_LOW = 0;
localparam int RATE_MIDDLE = 1;
localparam int RATE_HIGH = 2;
localparam int EXPECT_MODEL = -1;

// Directed alpha cases, named in the outcome of each descriptor for the cover points
typedef enum int {
  CASE_NONE,
  CASE_ALPHA_OPAQUE,
  CASE_ALPHA_TRANSPARENT,
  CASE_ALPHA_MATTE,
  CASE_ALPHA_LONGEST,
  CASE_ALPHA_OVERRUN,
  CASE_ALPHA_NARROW,
  CASE_ALPHA_READ_ERROR,
  CASE_ALPHA_ABORT,
  CASE_ALPHA_QUEUE,
  CASE_ALPHA_STRIDE_ZERO,
  CASE_ALPHA_INVALID,
  CASE_ALPHA_IGNORED,
  CASE_ALPHA_LARGE,
  CASE_ALPHA_STEPS,
  CASE_ALPHA_RESET,
  CASE_ALPHA_REGIONS,
  CASE_FIELD_ODD,
  CASE_FIELD_WIDE,
  CASE_FIELD_NARROW,
  CASE_FIELD_PATTERN,
  CASE_FIELD_NOISE,
  CASE_FIELD_ALPHA,
  CASE_FIELD_READ_ERROR,
  CASE_FIELD_ABORT,
  CASE_FIELD_QUEUE,
  CASE_FIELD_GATED,
  CASE_FIELD_RESET,
  CASE_FIELD_ORDER_ALONE,
  CASE_PROXY_SMALL,
  CASE_PROXY_NARROW,
  CASE_PROXY_FIELDS,
  CASE_PROXY_ALPHA,
  CASE_PROXY_OVERFLOW,
  CASE_PROXY_READ_ERROR,
  CASE_PROXY_WRITE_ERROR,
  CASE_PROXY_ABORT_MAIN,
  CASE_PROXY_ABORT_BETWEEN,
  CASE_PROXY_ABORT_PASS,
  CASE_PROXY_STOP_BETWEEN,
  CASE_PROXY_STOP_PASS,
  CASE_PROXY_QUEUE,
  CASE_PROXY_RESET,
  CASE_PROXY_INVALID,
  CASE_PROXY_IGNORED,
  CASE_PROXY_ZERO,
  CASE_PROXY_CHECKER
} test_case_e;

// Field mode of a job, as in the frame header
localparam int FIELDS_NONE = 0;
localparam int FIELDS_TOP_FIRST = 1;
localparam int FIELDS_BOTTOM_FIRST = 2;

// Proxy geometry of a source picture: half width, and half height field by field
function automatic int proxy_width(int width);
  return (width + 1) / 2;
endfunction

function automatic int proxy_height(int height, bit interlaced);
  if (!interlaced) return (height + 1) / 2;
  return ((height + 1) / 2 + 1) / 2 + (height / 2 + 1) / 2;
endfunction

function automatic int proxy_chroma_width(int width, bit chroma444);
  int luma = proxy_width(width);
  return chroma444 ? luma : (luma + 1) / 2;
endfunction

// A proxy tile line holds proxy columns 128k to 128k + 127 of one line of its plane
localparam int PROXY_TILE_LINE_BYTES = 256;
localparam int PAGE_BYTES = 4096;

// One descriptor as software writes it
class tb_desc;
  longint unsigned        y_addr;
  longint unsigned        cb_addr;
  longint unsigned        cr_addr;
  longint unsigned        out_addr;
  longint unsigned        index_addr;
  bit              [31:0] y_stride;
  bit              [31:0] c_stride;
  bit              [31:0] out_size;
  bit              [31:0] size;
  bit              [31:0] format;
  bit              [31:0] target;
  bit              [31:0] tag;
  bit              [31:0] matrix_y   [16];
  bit              [31:0] matrix_c   [16];
  longint unsigned        alpha_addr;
  bit              [31:0] alpha_stride;
  // The alpha registers are written only when set, so a descriptor without
  // alpha makes the same AXI4-Lite writes as a driver without alpha support
  bit                     write_alpha;
  // The proxy registers, likewise, are written only when set
  longint unsigned        proxy_y_addr;
  longint unsigned        proxy_cb_addr;
  longint unsigned        proxy_cr_addr;
  longint unsigned        proxy_alpha_addr;
  bit              [31:0] proxy_y_stride;
  bit              [31:0] proxy_c_stride;
  longint unsigned        proxy_out_addr;
  bit              [31:0] proxy_out_size;
  longint unsigned        proxy_index_addr;
  bit              [31:0] proxy_target;
  bit                     write_proxy;

  function string describe();
    string chroma = format[1:0] == 0 ? "4:2:2" : format[1:0] == 1 ? "4:4:4" : "bad-chroma";
    string alpha = "";
    string fields = "";
    if (format[FORMAT_INTERLACED]) begin
      fields = format[FORMAT_BOTTOM_FIRST] ? ", interlaced bottom first" : ", interlaced top first";
    end else if (format[FORMAT_BOTTOM_FIRST]) begin
      fields = ", bottom-first bit without interlace";
    end
    if (format[FORMAT_ALPHA]) begin
      alpha = $sformatf(", alpha 0x%010h stride %0d", alpha_addr, alpha_stride);
    end else if (write_alpha) begin
      alpha = $sformatf(", alpha off with 0x%010h stride %0d", alpha_addr, alpha_stride);
    end
    if (format[FORMAT_PROXY]) begin
      alpha = {alpha, $sformatf(
               ", proxy target %0d, out 0x%010h size %0d, index 0x%010h, strides %0d and %0d",
               proxy_target, proxy_out_addr, proxy_out_size, proxy_index_addr, proxy_y_stride,
               proxy_c_stride)};
    end else if (write_proxy) begin
      alpha = {alpha, ", proxy registers written with the proxy bit clear"};
    end
    return $sformatf(
        "%0dx%0d %s %0d-bit slice %0d%s, target %0d, out 0x%010h size %0d, index 0x%010h, tag 0x%04h%s",
        size[15:0],
        size[31:16],
        chroma,
        format[11:8],
        format[19:16],
        fields,
        target,
        out_addr,
        out_size,
        index_addr,
        tag[15:0],
        alpha
    );
  endfunction
endclass

typedef struct {
  bit              seen;
  bit [31:0]       word;
  bit [31:0]       bytes;
  bit [31:0]       proxy_bytes;
  longint unsigned cycle;
  bit              irq;
} tb_result_t;

class tb_env;

  virtual tb_axil_if axil;
  virtual tb_ctl_if  ctl;
  tb_axil_driver     driver;

  int                max_width;
  int                max_slice_mb;
  int                data_w;
  // Lane count, read master width, bytes of a read unit of tb_job_read_beats and plane alignment
  int                num_lanes;
  int                read_data_w;
  int                read_unit;
  int                plane_align;
  int                seed;
  string             clip_dir;
  string             test_name;
  int unsigned       passed;
  int unsigned       failed;
  int unsigned       frame_count;
  bit                last_hang;
  real               block_cycles_sum;
  longint unsigned   blocks_sum;
  test_case_e        job_case          [int];
  // Read RESULT_PROXY_BYTES with every result, as the proxy tests do
  bit                proxy_results;

  function new(virtual tb_axil_if axil, virtual tb_ctl_if ctl, int max_width, int max_slice_mb,
               int data_w, int num_lanes = 2);
    this.axil         = axil;
    this.ctl          = ctl;
    this.max_width    = max_width;
    this.max_slice_mb = max_slice_mb;
    this.data_w       = data_w;
    this.num_lanes    = num_lanes;
    read_data_w       = num_lanes == 3 ? 512 : data_w;
    read_unit         = num_lanes == 3 ? 64 : 32;
    plane_align       = num_lanes == 3 ? 64 : 32;
    driver            = new(axil);
    passed            = 0;
    failed            = 0;
    frame_count       = 0;
    block_cycles_sum  = 0.0;
    blocks_sum        = 0;
    proxy_results     = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("clipdir=%s", clip_dir)) clip_dir = "build/clips";
    tb_setup(seed, max_width, max_slice_mb, $test$plusargs("nostat") ? 0 : 1);
    tb_setup_lanes(num_lanes);
    mem_defaults();
    ctl.result_count = 0;
    ctl.result_code = '0;
    ctl.result_alpha = 1'b0;
    ctl.result_field_mode = '0;
    ctl.result_format = '0;
    ctl.result_case = CASE_NONE;
    ctl.result_proxy = 1'b0;
    ctl.result_proxy_bits = '0;
    ctl.rst = 1'b1;
  endfunction

  // Results

  function void pass(string what);
    passed++;
    $display("[%0d] ok   %s", ctl.cycle, what);
  endfunction

  function void fail(string what);
    failed++;
    $display("[%0d] FAIL %s (test %s, seed %0d)", ctl.cycle, what, test_name, seed);
  endfunction

  function void check(bit condition, string what);
    if (condition) pass(what);
    else fail(what);
  endfunction

  // Memory behaviour

  function void mem_defaults();
    int unsigned value;
    ctl.rd_latency       = $value$plusargs("latency=%d", value) ? value : 200;
    ctl.rd_gap_percent   = $value$plusargs("rgap=%d", value) ? value : 0;
    ctl.ar_ready_percent = 100;
    ctl.ar_hold          = 1'b0;
    ctl.rd_error_burst   = -1;
    ctl.rd_error_beat    = 0;
    ctl.rd_error_resp    = 2'b10;
    ctl.rd_error_alpha_burst = -1;
    ctl.rd_error_second_burst = -1;
    ctl.rd_error_proxy_burst = -1;
    ctl.aw_ready_percent = $value$plusargs("wready=%d", value) ? value : 90;
    ctl.w_ready_percent  = ctl.aw_ready_percent;
    ctl.aw_hold          = 1'b0;
    ctl.w_hold           = 1'b0;
    ctl.b_hold           = 1'b0;
    ctl.wr_error_burst   = -1;
    ctl.wr_error_proxy_burst = -1;
    ctl.wr_error_resp    = 2'b10;
    ctl.b_latency        = 4;
    ctl.b_watch_addr     = 0;
    ctl.b_release        = 0;
    ctl.rd_error_release = 0;
  endfunction

  task cycles(int unsigned count);
    repeat (count) @(negedge ctl.clk);
  endtask

  // Reset the block, optionally presenting a request in the first cycle after
  task reset_block(int unsigned length = 4);
    @(negedge ctl.clk);
    ctl.rst = 1'b1;
    repeat (length) @(negedge ctl.clk);
    ctl.rst = 1'b0;
  endtask

  task reset_then_write(int unsigned length, bit [11:0] addr, bit [31:0] data,
                        output bit first_cycle, output access_status_e status);
    int unsigned posted;
    @(negedge ctl.clk);
    ctl.rst = 1'b1;
    repeat (length) @(negedge ctl.clk);
    ctl.rst = 1'b0;
    driver.post_write(addr, data);
    posted = axil.write_posted;
    @(negedge ctl.clk);
    first_cycle = axil.aw_done == posted && axil.w_done == posted;
    driver.wait_write(status);
  endtask

  task reset_then_read(int unsigned length, bit [11:0] addr, output bit [31:0] data,
                       output bit first_cycle, output access_status_e status);
    int unsigned posted;
    @(negedge ctl.clk);
    ctl.rst = 1'b1;
    repeat (length) @(negedge ctl.clk);
    ctl.rst = 1'b0;
    driver.post_read(addr);
    posted = axil.read_posted;
    @(negedge ctl.clk);
    first_cycle = axil.ar_done == posted;
    driver.wait_read(data, status);
  endtask

  // Register access; a hung access is a failure and resets the block
  task reg_write(bit [11:0] addr, bit [31:0] data);
    access_status_e status;
    driver.write(addr, data, status);
    if (status == ACCESS_TIMEOUT) begin
      fail($sformatf(
           "AXI4-Lite write 0x%03h got no response in %0d cycles", addr, driver.timeout_cycles));
      reset_block();
    end else if (status == ACCESS_SLAVE_ERROR) begin
      fail($sformatf("AXI4-Lite write 0x%03h answered %0d, expected OKAY", addr, axil.last_bresp));
    end
  endtask

  task reg_read(bit [11:0] addr, output bit [31:0] data);
    access_status_e status;
    driver.read(addr, data, status);
    if (status == ACCESS_TIMEOUT) begin
      fail($sformatf(
           "AXI4-Lite read 0x%03h got no response in %0d cycles", addr, driver.timeout_cycles));
      reset_block();
    end else if (status == ACCESS_SLAVE_ERROR) begin
      fail($sformatf("AXI4-Lite read 0x%03h answered %0d, expected OKAY", addr, axil.last_rresp));
    end
  endtask

  task reg_expect(bit [11:0] addr, bit [31:0] mask, bit [31:0] expected, string what);
    bit [31:0] data;
    reg_read(addr, data);
    check((data & mask) == (expected & mask), $sformatf(
          "%s: 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h",
          what,
          addr,
          data,
          expected,
          mask
          ));
  endtask

  // Frames and descriptors

  function longint unsigned rate_target(int width, int height, bit chroma444, int rate);
    longint unsigned pixels = longint'(width) * longint'(height);
    // Rates in bits per luma pixel over 8 bits per byte
    if (!chroma444) begin
      case (rate)
        RATE_LOW: return pixels * 3 / 16;
        RATE_MIDDLE: return pixels * 3 / 8;
        default: return pixels * 3 / 4;
      endcase
    end else begin
      case (rate)
        RATE_LOW: return pixels * 9 / 32;
        RATE_MIDDLE: return pixels * 9 / 16;
        default: return pixels * 9 / 8;
      endcase
    end
  endfunction

  // Largest frame the format allows, used for buffers that must never overflow
  function longint unsigned max_frame_bytes(int id, int width, int height, bit chroma444);
    longint unsigned mbs = longint'(tb_job_mbs(id));
    longint unsigned bytes = longint'(tb_job_data_offset(
        id
    )) + 4 * longint'(tb_job_num_slices(
        id
    )) + mbs * (chroma444 ? 3072 : 2048);
    if (tb_job_param(id, 7) != 0) bytes += 2 * longint'(tb_job_num_slices(id)) + mbs * 1024;
    return bytes;
  endfunction

  // An interlaced clip is one frame woven from two, and serves either field order
  function string clip_path(string source, int width, int height, bit chroma444,
                            bit woven = 1'b0);
    string suffix = "";
    if (woven) suffix = "_tff";
    return $sformatf("%s/%s_%0dx%0d_%s%s.yuv", clip_dir, source, width, height,
                     chroma444 ? "444p12" : "422p10", suffix);
  endfunction

  // Make a job; target 0 picks the rate, out_size 0 a buffer that cannot overflow, a
  // named alpha kind adds an alpha plane, and a field mode codes the frame interlaced
  function int new_job(string source, int width, int height, bit chroma444, int slice_mbs, int rate,
                       longint unsigned target = 0, longint unsigned out_size = 0,
                       int picture_seed = 1, string alpha = "", int alpha_pad = -1,
                       int field_mode = FIELDS_NONE);
    int id = tb_job_create(width, height, int'(chroma444), chroma444 ? 12 : 10, slice_mbs);
    string kind = source;
    string path = "";
    if (field_mode != FIELDS_NONE) tb_job_fields(id, 1, int'(field_mode == FIELDS_BOTTOM_FIRST));
    if (source == "testsrc2" || source == "mandelbrot" || source == "noise") begin
      kind = "clip";
      path = clip_path(source, width, height, chroma444, field_mode != FIELDS_NONE);
    end
    if (tb_job_picture(id, kind, path, picture_seed) != 0) begin
      fail($sformatf("picture %s for %0dx%0d cannot be loaded", source, width, height));
      tb_job_free(id);
      return -1;
    end
    if (alpha != "") void'(tb_job_alpha(id, alpha, picture_seed, alpha_pad));
    if (target == 0) target = rate_target(width, height, chroma444, rate);
    if (out_size == 0) out_size = max_frame_bytes(id, width, height, chroma444);
    tb_job_buffers(id, int'(target), int'(out_size));
    return id;
  endfunction

  function tb_desc job_desc(int id, int tag);
    tb_desc d = new;
    bit [15:0] width = 16'(tb_job_param(id, 0));
    bit [15:0] height = 16'(tb_job_param(id, 1));
    bit [1:0] chroma = 2'(tb_job_param(id, 2));
    bit [3:0] depth = 4'(tb_job_param(id, 3));
    bit [3:0] slice_mbs = 4'(tb_job_param(id, 4));
    d.y_addr     = tb_job_addr(id, 0);
    d.cb_addr    = tb_job_addr(id, 1);
    d.cr_addr    = tb_job_addr(id, 2);
    d.out_addr   = tb_job_addr(id, 3);
    d.index_addr = tb_job_addr(id, 4);
    d.y_stride   = tb_job_stride(id, 0);
    d.c_stride   = tb_job_stride(id, 1);
    d.out_size   = tb_job_param(id, 6);
    d.target     = tb_job_param(id, 5);
    d.size       = {height, width};
    d.format     = {12'd0, slice_mbs, 4'd0, depth, 6'd0, chroma};
    for (int i = 0; i < 16; i++) begin
      d.matrix_y[i] = tb_job_matrix_word(id, 0, i);
      d.matrix_c[i] = tb_job_matrix_word(id, 1, i);
    end
    if (tb_job_param(id, 7) != 0) begin
      d.format[FORMAT_ALPHA] = 1'b1;
      d.alpha_addr = tb_job_addr(id, 5);
      d.alpha_stride = tb_job_stride(id, 2);
      d.write_alpha = 1'b1;
    end
    d.format[FORMAT_INTERLACED] = tb_job_param(id, 8) != 0;
    d.format[FORMAT_BOTTOM_FIRST] = tb_job_param(id, 9) != 0;
    if (tb_job_param(id, 11) != 0) begin
      d.format[FORMAT_PROXY] = 1'b1;
      d.proxy_y_addr = tb_job_addr(id, 6);
      d.proxy_cb_addr = tb_job_addr(id, 7);
      d.proxy_cr_addr = tb_job_addr(id, 8);
      d.proxy_alpha_addr = tb_job_addr(id, 9);
      d.proxy_out_addr = tb_job_addr(id, 10);
      d.proxy_index_addr = tb_job_addr(id, 11);
      d.proxy_y_stride = tb_job_stride(id, 3);
      d.proxy_c_stride = tb_job_stride(id, 4);
      d.proxy_out_size = tb_job_param(id, 12);
      d.proxy_target = tb_job_param(id, 13);
      d.write_proxy = 1'b1;
    end
    d.tag = tag;
    return d;
  endfunction

  // Staging registers, in a shuffled order so that no register depends on another
  task write_desc(tb_desc d, bit with_matrices = 1);
    bit [11:0] addr [$];
    bit [31:0] data [$];
    int        order[$];
    addr = '{
        REG_Y_ADDR_LO,
        REG_Y_ADDR_HI,
        REG_CB_ADDR_LO,
        REG_CB_ADDR_HI,
        REG_CR_ADDR_LO,
        REG_CR_ADDR_HI,
        REG_Y_STRIDE,
        REG_C_STRIDE,
        REG_OUT_ADDR_LO,
        REG_OUT_ADDR_HI,
        REG_OUT_SIZE,
        REG_INDEX_ADDR_LO,
        REG_INDEX_ADDR_HI,
        REG_SIZE,
        REG_FORMAT,
        REG_TARGET,
        REG_TAG
    };
    data = '{
        d.y_addr[31:0],
        {24'd0, d.y_addr[39:32]},
        d.cb_addr[31:0],
        {24'd0, d.cb_addr[39:32]},
        d.cr_addr[31:0],
        {24'd0, d.cr_addr[39:32]},
        d.y_stride,
        d.c_stride,
        d.out_addr[31:0],
        {24'd0, d.out_addr[39:32]},
        d.out_size,
        d.index_addr[31:0],
        {24'd0, d.index_addr[39:32]},
        d.size,
        d.format,
        d.target,
        d.tag
    };
    if (d.write_alpha) begin
      addr.push_back(REG_ALPHA_ADDR_LO);
      data.push_back(d.alpha_addr[31:0]);
      addr.push_back(REG_ALPHA_ADDR_HI);
      data.push_back({24'd0, d.alpha_addr[39:32]});
      addr.push_back(REG_ALPHA_STRIDE);
      data.push_back(d.alpha_stride);
    end
    if (d.write_proxy) begin
      bit [11:0] proxy_addr[$];
      bit [31:0] proxy_data[$];
      proxy_addr = '{
          REG_PROXY_Y_ADDR_LO,
          REG_PROXY_Y_ADDR_HI,
          REG_PROXY_CB_ADDR_LO,
          REG_PROXY_CB_ADDR_HI,
          REG_PROXY_CR_ADDR_LO,
          REG_PROXY_CR_ADDR_HI,
          REG_PROXY_ALPHA_ADDR_LO,
          REG_PROXY_ALPHA_ADDR_HI,
          REG_PROXY_Y_STRIDE,
          REG_PROXY_C_STRIDE,
          REG_PROXY_OUT_ADDR_LO,
          REG_PROXY_OUT_ADDR_HI,
          REG_PROXY_OUT_SIZE,
          REG_PROXY_INDEX_ADDR_LO,
          REG_PROXY_INDEX_ADDR_HI,
          REG_PROXY_TARGET
      };
      proxy_data = '{
          d.proxy_y_addr[31:0],
          {24'd0, d.proxy_y_addr[39:32]},
          d.proxy_cb_addr[31:0],
          {24'd0, d.proxy_cb_addr[39:32]},
          d.proxy_cr_addr[31:0],
          {24'd0, d.proxy_cr_addr[39:32]},
          d.proxy_alpha_addr[31:0],
          {24'd0, d.proxy_alpha_addr[39:32]},
          d.proxy_y_stride,
          d.proxy_c_stride,
          d.proxy_out_addr[31:0],
          {24'd0, d.proxy_out_addr[39:32]},
          d.proxy_out_size,
          d.proxy_index_addr[31:0],
          {24'd0, d.proxy_index_addr[39:32]},
          d.proxy_target
      };
      foreach (proxy_addr[i]) begin
        addr.push_back(proxy_addr[i]);
        data.push_back(proxy_data[i]);
      end
    end
    if (with_matrices) begin
      for (int i = 0; i < 16; i++) begin
        addr.push_back(REG_MATRIX_Y + 12'(4 * i));
        data.push_back(d.matrix_y[i]);
        addr.push_back(REG_MATRIX_C + 12'(4 * i));
        data.push_back(d.matrix_c[i]);
      end
    end
    for (int i = 0; i < addr.size(); i++) order.push_back(i);
    order.shuffle();
    foreach (order[i]) reg_write(addr[order[i]], data[order[i]]);
  endtask

  task submit(output longint unsigned cycle);
    reg_write(REG_SUBMIT, 32'h1);
    cycle = ctl.cycle;
  endtask

  // Wait for a result by interrupt, with a status poll as a fallback
  task wait_result(int unsigned limit, output tb_result_t result);
    bit [31:0] status;
    int unsigned waited = 0;
    result.seen = 1'b0;
    result.irq  = 1'b0;
    while (waited < limit) begin
      if (ctl.irq) begin
        result.irq = 1'b1;
        break;
      end
      if (waited % 256 == 255) begin
        reg_read(REG_STATUS, status);
        if (status[STATUS_RESULT_VALID]) begin
          result.irq = ctl.irq;
          break;
        end
      end
      @(negedge ctl.clk);
      waited++;
    end
    if (waited >= limit) return;
    result.cycle = ctl.cycle;
    reg_read(REG_STATUS, status);
    if (!status[STATUS_RESULT_VALID]) begin
      fail($sformatf("interrupt is high but STATUS 0x%08h shows no result", status));
      return;
    end
    reg_read(REG_RESULT, result.word);
    reg_read(REG_RESULT_BYTES, result.bytes);
    result.proxy_bytes = '0;
    if (proxy_results) reg_read(REG_RESULT_PROXY_BYTES, result.proxy_bytes);
    reg_write(REG_RESULT_POP, 32'h1);
    reg_write(REG_IRQ_STATUS, 32'h7);
    result.seen = 1'b1;
  endtask

  function int unsigned frame_limit(int id);
    int unsigned per_block;
    if (!$value$plusargs("watchdog=%d", per_block)) per_block = 64;
    return 30000 + per_block * job_blocks(id);
  endfunction

  // Run one descriptor from staging registers to the memory compare
  task run_job(int id, int tag, int expect_code = EXPECT_MODEL, bit middle_rate = 0,
               tb_desc d = null);
    longint unsigned start;
    tb_result_t result;
    if (id < 0) return;
    if (d == null) d = job_desc(id, tag);
    $display("[%0d] frame: %s", ctl.cycle, d.describe());
    reg_write(REG_IRQ_ENABLE, 32'h3);
    write_desc(d);
    submit(start);
    tb_job_submitted(id);
    wait_result(frame_limit(id), result);
    finish_job(id, tag, expect_code, middle_rate, start, result);
  endtask

  task finish_job(int id, int tag, int expect_code, bit middle_rate, longint unsigned start,
                  tb_result_t result, bit timed = 1'b1);
    int failures;
    if (!result.seen) begin
      last_hang = 1'b1;
      fail($sformatf(
           "tag 0x%04h: no result within %0d cycles (hang), %0d read bursts, %0d R beats, %0d write bursts, %0d W beats, %0d B",
           tag,
           frame_limit(
               id
           ),
           ctl.ar_count,
           ctl.r_beats,
           ctl.aw_count,
           ctl.w_beats,
           ctl.b_count
           ));
      reset_block();
      job_case.delete(id);
      tb_job_free(id);
      return;
    end
    failures = tb_job_check(id, tag, int'(result.word), int'(result.bytes), expect_code,
                            int'(middle_rate));
    failures += check_read_once(id, result.word);
    publish_result(id, result.word, failures == 0);
    if (!result.irq) begin
      $display("  FAIL irq stayed low with the done interrupt enabled");
      failures++;
    end
    if (ctl.wr_outside != 0) begin
      $display("  FAIL %0d bytes written outside the output buffer and index table",
               ctl.wr_outside);
      failures++;
    end
    if ((result.word & 32'hF) == 0 && failures == 0 && timed)
      report_speed(id, result.cycle - start);
    check(failures == 0, $sformatf(
          "tag 0x%04h: result 0x%08h, %0d bytes", tag, result.word, result.bytes));
    tb_job_free(id);
  endtask

  // Check that a frame that ran to its end read each beat of its planes once. The reads are
  // counted by burst against the luma address, so the count is left unchecked, and says so,
  // when another descriptor of the same planes was submitted since the last result.
  function int check_read_once(int id, bit [31:0] word);
    longint unsigned key = longint'(tb_job_addr(id, 0));
    int failures = 0;
    if (!ctl.read_submits.exists(key)) return 0;
    if (word[3:0] == 4'd0 && ctl.read_submits[key] == 1) begin
      if (ctl.read_beats[key] != ctl.read_expected[key]) begin
        $display("  FAIL %0d read beats for the %0d beats of the planes", ctl.read_beats[key],
                 ctl.read_expected[key]);
        failures++;
      end
    end else if (word[3:0] == 4'd0) begin
      $display("  read beats not counted: %0d descriptors of these planes submitted",
               ctl.read_submits[key]);
    end
    ctl.read_beats.delete(key);
    ctl.read_expected.delete(key);
    ctl.read_submits.delete(key);
    return failures;
  endfunction

  // Mark a job as a directed case for the cover points
  function void mark_case(int id, test_case_e which);
    if (id >= 0) job_case[id] = which;
  endfunction

  // Publish a checked result to the cover points; a failed check publishes code 15
  function void publish_result(int id, bit [31:0] word, bit clean);
    ctl.result_code = clean ? word[3:0] : 4'hF;
    ctl.result_alpha = tb_job_param(id, 7) != 0;
    ctl.result_field_mode = tb_job_param(id, 8) == 0 ? 2'(FIELDS_NONE) :
        tb_job_param(id, 9) != 0 ? 2'(FIELDS_BOTTOM_FIRST) : 2'(FIELDS_TOP_FIRST);
    ctl.result_format = {
      tb_job_param(id, 2) == 1, tb_job_param(id, 3) == 12, 2'($clog2(tb_job_param(id, 4)))
    };
    ctl.result_case = job_case.exists(id) ? job_case[id] : CASE_NONE;
    ctl.result_proxy = tb_job_param(id, 11) != 0;
    ctl.result_proxy_bits = clean ? word[6:4] : 3'b000;
    ctl.result_count++;
    job_case.delete(id);
  endfunction

  // Blocks of a job, over both frames of a proxy job
  function int job_blocks(int id);
    if (tb_job_param(id, 11) == 0) return tb_job_blocks(id);
    return tb_job_blocks(id) + tb_job_proxy_blocks(id);
  endfunction

  function void report_speed(int id, longint unsigned frame_cycles);
    int blocks = job_blocks(id);
    real per_block = real'(frame_cycles) / real'(blocks);
    string remark = blocks < 20000 ? " (small frame, early figure)" : "";
    $display("  speed: %0d cycles for %0d blocks, %.2f cycles per 8x8 block%s", frame_cycles,
             blocks, per_block, remark);
    frame_count++;
    block_cycles_sum += real'(frame_cycles);
    blocks_sum += longint'(blocks);
  endfunction

  function int finish();
    tb_fill_summary();
    if (blocks_sum != 0) begin
      $display("cycles per 8x8 block over %0d frames: %.2f", frame_count,
               block_cycles_sum / real'(blocks_sum));
    end
    if (ctl.protocol_errors != 0) begin
      fail($sformatf("%0d write bursts with WLAST on the wrong beat", ctl.protocol_errors));
    end
    if (ctl.proxy_tile_crossings != 0) begin
      fail($sformatf("%0d proxy bursts hold samples of two tile lines", ctl.proxy_tile_crossings));
    end
    $display("%0d passed, %0d failed", passed, failed);
    return failed;
  endfunction

endclass
