// Register block testbench

module tb_rsl_csr #(
    parameter int NUM_LANES = 2,
    parameter int RD_DATA_W = 256
);

  localparam int MAX_WIDTH = 8192;
  localparam int MAX_SLICE_MB = 8;
  localparam int NUM_REGIONS = 26;
  localparam int NUM_REGIONS_SMALL = 17;
  localparam int HOLD_CYCLES = 16;
  localparam int ACTIVITY_WORDS = 32;

  // Plane alignment of the build, and the low bits that it clears
  localparam int PLANE_ALIGN = (NUM_LANES == 3) ? 64 : 32;
  localparam int ALIGN_BITS = $clog2(PLANE_ALIGN);

  // Register offsets and codes, from the interface document
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] STATUS = 12'h004;
  localparam logic [11:0] CONTROL = 12'h008;
  localparam logic [11:0] IRQ_STATUS = 12'h00C;
  localparam logic [11:0] IRQ_ENABLE = 12'h010;
  localparam logic [11:0] ERROR = 12'h014;
  localparam logic [11:0] SUBMIT = 12'h018;
  localparam logic [11:0] RESULT = 12'h020;
  localparam logic [11:0] RESULT_BYTES = 12'h024;
  localparam logic [11:0] RESULT_POP = 12'h028;
  localparam logic [11:0] RESULT_PROXY_BYTES = 12'h02C;
  localparam logic [11:0] CONFIG = 12'h030;
  localparam logic [11:0] Y_ADDR = 12'h100;
  localparam logic [11:0] CB_ADDR = 12'h108;
  localparam logic [11:0] CR_ADDR = 12'h110;
  localparam logic [11:0] Y_STRIDE = 12'h118;
  localparam logic [11:0] C_STRIDE = 12'h11C;
  localparam logic [11:0] OUT_ADDR = 12'h120;
  localparam logic [11:0] OUT_SIZE = 12'h128;
  localparam logic [11:0] INDEX_ADDR = 12'h12C;
  localparam logic [11:0] SIZE = 12'h134;
  localparam logic [11:0] FORMAT = 12'h138;
  localparam logic [11:0] TARGET = 12'h13C;
  localparam logic [11:0] TAG = 12'h140;
  localparam logic [11:0] ALPHA_ADDR = 12'h144;
  localparam logic [11:0] ALPHA_STRIDE = 12'h14C;
  localparam logic [11:0] PROXY_Y_ADDR = 12'h150;
  localparam logic [11:0] PROXY_CB_ADDR = 12'h158;
  localparam logic [11:0] PROXY_CR_ADDR = 12'h160;
  localparam logic [11:0] PROXY_ALPHA_ADDR = 12'h168;
  localparam logic [11:0] PROXY_Y_STRIDE = 12'h170;
  localparam logic [11:0] PROXY_C_STRIDE = 12'h174;
  localparam logic [11:0] PROXY_OUT_ADDR = 12'h178;
  localparam logic [11:0] PROXY_OUT_SIZE = 12'h180;
  localparam logic [11:0] PROXY_INDEX_ADDR = 12'h184;
  localparam logic [11:0] PROXY_TARGET = 12'h18C;
  localparam logic [11:0] MATRIX_Y = 12'h200;
  localparam logic [11:0] MATRIX_C = 12'h240;
  localparam logic [11:0] ACTIVITY = 12'h400;
  localparam logic [31:0] ID_VALUE = 32'h52560001;
  localparam logic [31:0] CONFIG_VALUE = {8'd0, 8'(PLANE_ALIGN), 8'(RD_DATA_W / 8), 4'd0, 4'(NUM_LANES)};
  localparam int CODE_OK = 0;
  localparam int CODE_READ_ERROR = 1;
  localparam int CODE_WRITE_ERROR = 2;
  localparam int CODE_OVERFLOW = 3;
  localparam int CODE_ABORTED = 4;
  localparam int CODE_INVALID = 5;

  typedef struct {
    longint unsigned y_addr;
    longint unsigned cb_addr;
    longint unsigned cr_addr;
    longint unsigned out_addr;
    longint unsigned index_addr;
    int unsigned y_stride;
    int unsigned c_stride;
    int unsigned out_size;
    int unsigned target;
    int unsigned width;
    int unsigned height;
    int unsigned chroma;
    int unsigned depth;
    int unsigned slice_mbs;
    int unsigned tag;
    logic [511:0] matrix_y;
    logic [511:0] matrix_c;
    bit alpha;
    bit write_alpha;
    longint unsigned alpha_addr;
    int unsigned alpha_stride;
    bit interlaced;
    bit bottom_first;
    bit proxy;
    bit proxy_frame;
    bit write_proxy;
    longint unsigned proxy_y_addr;
    longint unsigned proxy_cb_addr;
    longint unsigned proxy_cr_addr;
    longint unsigned proxy_alpha_addr;
    int unsigned proxy_y_stride;
    int unsigned proxy_c_stride;
    longint unsigned proxy_out_addr;
    int unsigned proxy_out_size;
    longint unsigned proxy_index_addr;
    int unsigned proxy_target;
  } descriptor_t;

  // DUT ports
  logic clk;
  logic rst;
  logic awvalid;
  logic awready;
  logic [11:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [11:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;
  logic frame_start;
  logic [13:0] cfg_width;
  logic [12:0] cfg_height;
  logic cfg_chroma444;
  logic cfg_depth12;
  logic [1:0] cfg_slice_log2;
  logic [9:0] cfg_mb_cols;
  logic [8:0] cfg_mb_rows;
  logic [17:0] cfg_num_slices;
  logic [31:0] cfg_data_offset;
  logic [39:0] cfg_y_addr;
  logic [39:0] cfg_cb_addr;
  logic [39:0] cfg_cr_addr;
  logic [23:0] cfg_y_stride;
  logic [23:0] cfg_c_stride;
  logic [39:0] cfg_out_addr;
  logic [31:0] cfg_out_size;
  logic [39:0] cfg_index_addr;
  logic [31:0] cfg_target;
  logic [511:0] cfg_matrix_y;
  logic [511:0] cfg_matrix_c;
  logic cfg_alpha;
  logic [39:0] cfg_alpha_addr;
  logic [23:0] cfg_alpha_stride;
  logic cfg_interlaced;
  logic cfg_bottom_first;
  logic [8:0] cfg_field_rows;
  logic [17:0] cfg_first_slices;
  logic cfg_proxy;
  logic cfg_proxy_frame;
  logic [39:0] cfg_proxy_y_addr;
  logic [39:0] cfg_proxy_cb_addr;
  logic [39:0] cfg_proxy_cr_addr;
  logic [39:0] cfg_proxy_alpha_addr;
  logic [23:0] cfg_proxy_y_stride;
  logic [23:0] cfg_proxy_c_stride;
  logic units_idle;
  logic frame_done;
  logic [31:0] frame_bytes;
  logic read_error;
  logic write_error;
  logic overflow;
  logic flush;
  logic [4:0] count_sel;
  logic [31:0] count_value;
  logic [31:0] fixed_value;
  int count_source;
  logic [NUM_REGIONS-1:0] region_active;
  logic [NUM_REGIONS-1:0] gate_en;
  logic [NUM_REGIONS_SMALL-1:0] gate_en_small;
  logic [31:0] pwr_value;
  logic [31:0] pwr_value_small;

  // Staged alpha fields, as software last wrote them
  longint unsigned staged_alpha_addr;
  int unsigned staged_alpha_stride;

  // Unit model controls
  int frame_cycles;
  int flush_cycles;
  int idle_lag;
  int inject_code;
  int inject_at;
  logic done_on_control;
  logic inject_proxy_only;
  logic idle_in_frame;
  logic finish_now;
  logic pulse_read;
  logic pulse_write;
  logic pulse_overflow;
  logic busy;
  int countdown;
  int flush_countdown;
  int lag_countdown;
  int frame_number;
  int frame_starts;
  int flushes;

  // Scoring
  int passed;
  int failed;
  int errors;
  int unsigned rng;

  rsl_csr #(
      .MAX_WIDTH   (MAX_WIDTH),
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .NUM_LANES   (NUM_LANES),
      .RD_DATA_W   (RD_DATA_W)
  ) u_dut (
      .clk             (clk),
      .rst             (rst),
      .s_axil_awvalid  (awvalid),
      .s_axil_awready  (awready),
      .s_axil_awaddr   (awaddr),
      .s_axil_awprot   (3'd0),
      .s_axil_wvalid   (wvalid),
      .s_axil_wready   (wready),
      .s_axil_wdata    (wdata),
      .s_axil_wstrb    (wstrb),
      .s_axil_bvalid   (bvalid),
      .s_axil_bready   (bready),
      .s_axil_bresp    (bresp),
      .s_axil_arvalid  (arvalid),
      .s_axil_arready  (arready),
      .s_axil_araddr   (araddr),
      .s_axil_arprot   (3'd0),
      .s_axil_rvalid   (rvalid),
      .s_axil_rready   (rready),
      .s_axil_rdata    (rdata),
      .s_axil_rresp    (rresp),
      .irq             (irq),
      .frame_start     (frame_start),
      .cfg_width       (cfg_width),
      .cfg_height      (cfg_height),
      .cfg_chroma444   (cfg_chroma444),
      .cfg_depth12     (cfg_depth12),
      .cfg_slice_log2  (cfg_slice_log2),
      .cfg_mb_cols     (cfg_mb_cols),
      .cfg_mb_rows     (cfg_mb_rows),
      .cfg_num_slices  (cfg_num_slices),
      .cfg_data_offset (cfg_data_offset),
      .cfg_y_addr      (cfg_y_addr),
      .cfg_cb_addr     (cfg_cb_addr),
      .cfg_cr_addr     (cfg_cr_addr),
      .cfg_y_stride    (cfg_y_stride),
      .cfg_c_stride    (cfg_c_stride),
      .cfg_out_addr    (cfg_out_addr),
      .cfg_out_size    (cfg_out_size),
      .cfg_index_addr  (cfg_index_addr),
      .cfg_target      (cfg_target),
      .cfg_matrix_y    (cfg_matrix_y),
      .cfg_matrix_c    (cfg_matrix_c),
      .cfg_alpha       (cfg_alpha),
      .cfg_alpha_addr  (cfg_alpha_addr),
      .cfg_alpha_stride(cfg_alpha_stride),
      .cfg_interlaced  (cfg_interlaced),
      .cfg_bottom_first(cfg_bottom_first),
      .cfg_field_rows  (cfg_field_rows),
      .cfg_first_slices(cfg_first_slices),
      .cfg_proxy       (cfg_proxy),
      .cfg_proxy_frame (cfg_proxy_frame),
      .cfg_proxy_y_addr(cfg_proxy_y_addr),
      .cfg_proxy_cb_addr(cfg_proxy_cb_addr),
      .cfg_proxy_cr_addr(cfg_proxy_cr_addr),
      .cfg_proxy_alpha_addr(cfg_proxy_alpha_addr),
      .cfg_proxy_y_stride(cfg_proxy_y_stride),
      .cfg_proxy_c_stride(cfg_proxy_c_stride),
      .units_idle      (units_idle),
      .frame_done      (frame_done),
      .frame_bytes     (frame_bytes),
      .read_error      (read_error),
      .write_error     (write_error),
      .overflow        (overflow),
      .flush           (flush),
      .count_sel       (count_sel),
      .count_value     (count_value)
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

  // Activity counters answer one cycle after the select, from a fixed pattern or from rsl_pwr
  always @(posedge clk) begin
    fixed_value <= 32'hA500_0000 + 32'(count_sel) * 32'h101;
  end

  assign count_value = (count_source == 1) ? pwr_value :
      (count_source == 2) ? pwr_value_small : fixed_value;

  rsl_pwr #(
      .NUM_REGIONS(NUM_REGIONS),
      .HOLD_CYCLES(HOLD_CYCLES)
  ) u_pwr (
      .clk        (clk),
      .rst        (rst),
      .flush      (flush),
      .active     (region_active),
      .gate_en    (gate_en),
      .count_sel  (count_sel),
      .count_value(pwr_value)
  );

  rsl_pwr #(
      .NUM_REGIONS(NUM_REGIONS_SMALL),
      .HOLD_CYCLES(HOLD_CYCLES)
  ) u_pwr_small (
      .clk        (clk),
      .rst        (rst),
      .flush      (flush),
      .active     (region_active[NUM_REGIONS_SMALL-1:0]),
      .gate_en    (gate_en_small),
      .count_sel  (count_sel),
      .count_value(pwr_value_small)
  );

  // Count enabled cycles as the interface document defines them: while active, for
  // HOLD_CYCLES cycles after, and while reset or flush is asserted, from the end of reset
  int unsigned region_count[NUM_REGIONS];
  int unsigned region_idle[NUM_REGIONS];
  int unsigned region_snapshot;
  logic read_taken;
  logic [4:0] read_region;

  always @(posedge clk) begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (rst) begin
        region_count[r] <= 0;
      end else if (region_active[r] || flush || (region_idle[r] >= 1 && region_idle[r] <= HOLD_CYCLES)) begin
        region_count[r] <= region_count[r] + 1;
      end
      if (rst) begin
        region_idle[r] <= HOLD_CYCLES + 1;
      end else if (region_active[r]) begin
        region_idle[r] <= 1;
      end else if (region_idle[r] <= HOLD_CYCLES) begin
        region_idle[r] <= region_idle[r] + 1;
      end
    end

    // Take the count as it stands in the cycle after the read address is accepted
    read_taken  <= !rst && arvalid && arready;
    read_region <= araddr[6:2];
    if (read_taken) begin
      region_snapshot <= (read_region < NUM_REGIONS) ? region_count[read_region] : 0;
    end
  end

  // Track the staged alpha fields through reset
  always @(posedge clk) begin
    if (rst) begin
      staged_alpha_addr   <= 0;
      staged_alpha_stride <= 0;
    end
  end

  // Units: run a frame, inject errors, drain on flush
  assign units_idle = (!busy || idle_in_frame) && (lag_countdown == 0);

  always @(posedge clk) begin
    frame_done  <= 1'b0;
    read_error  <= 1'b0;
    write_error <= 1'b0;
    overflow    <= 1'b0;
    if (rst) begin
      busy <= 1'b0;
      countdown <= 0;
      flush_countdown <= 0;
      lag_countdown <= 0;
    end else begin
      if (lag_countdown > 0) begin
        lag_countdown <= lag_countdown - 1;
      end
      if (frame_start) begin
        if (busy) begin
          $display("FAIL: frame start while the units are busy");
          errors++;
        end
        busy <= 1'b1;
        countdown <= frame_cycles;
        flush_countdown <= flush_cycles;
        frame_number <= frame_number + 1;
      end else if (busy && flush) begin
        if (flush_countdown == 0) begin
          busy <= 1'b0;
        end else begin
          flush_countdown <= flush_countdown - 1;
        end
      end else if (busy) begin
        countdown <= countdown - 1;
        if (inject_code != CODE_OK && (frame_cycles - countdown) == inject_at &&
            (!inject_proxy_only || cfg_proxy_frame)) begin
          read_error  <= (inject_code == CODE_READ_ERROR);
          write_error <= (inject_code == CODE_WRITE_ERROR);
          overflow    <= (inject_code == CODE_OVERFLOW);
        end
        if (countdown == 1 && !done_on_control) begin
          frame_done <= 1'b1;
          frame_bytes <= 32'h1000 + 32'(frame_number);
          busy <= 1'b0;
          lag_countdown <= idle_lag;
        end
      end

      // Raise an error when told, as its unit passes it on
      if (busy && pulse_read) read_error <= 1'b1;
      if (busy && pulse_write) write_error <= 1'b1;
      if (busy && pulse_overflow) overflow <= 1'b1;

      // Finish the frame when told
      if (busy && !flush && finish_now) begin
        frame_done <= 1'b1;
        frame_bytes <= 32'h3000 + 32'(frame_number);
        busy <= 1'b0;
      end

      // Finish the frame in the cycle an abort write takes effect
      if (busy && done_on_control && awvalid && awready && wvalid && wready &&
          awaddr == CONTROL) begin
        frame_done <= 1'b1;
        frame_bytes <= 32'h2000 + 32'(frame_number);
        busy <= 1'b0;
      end
    end
  end

  // Count frame starts and flushes
  logic flush_previous;
  always @(posedge clk) begin
    flush_previous <= flush;
    if (rst) begin
      flush_previous <= 1'b0;
    end else begin
      if (frame_start) frame_starts++;
      if (flush && !flush_previous) flushes++;
    end
  end

  // AXI4-Lite master
  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic axil_write_body(input logic [11:0] address, input logic [31:0] value,
                                 input logic [3:0] strobe);
    int order;
    bit aw_done;
    bit w_done;
    order   = next_random() % 3;
    aw_done = 0;
    w_done  = 0;
    awaddr  = address;
    wdata   = value;
    wstrb   = strobe;
    awvalid = (order != 2);
    wvalid  = (order != 1);
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) aw_done = 1;
      if (wvalid && wready) w_done = 1;
      #1;
      if (aw_done) awvalid = 1'b0;
      if (w_done) wvalid = 1'b0;
      if (!aw_done && !awvalid && (next_random() % 2 == 0 || w_done)) awvalid = 1'b1;
      if (!w_done && !wvalid && (next_random() % 2 == 0 || aw_done)) wvalid = 1'b1;
    end
    bready = (next_random() % 4 != 0);
    forever begin
      @(posedge clk);
      if (bvalid && bready) begin
        if (bresp != 2'b00) begin
          $display("FAIL: write %h answered %0d", address, bresp);
          errors++;
        end
        #1;
        bready = 1'b0;
        break;
      end
      #1;
      bready = (next_random() % 4 != 0);
    end
  endtask

  task automatic axil_read_body(input logic [11:0] address, output logic [31:0] value);
    araddr  = address;
    arvalid = 1'b1;
    forever begin
      @(posedge clk);
      if (arready) break;
    end
    #1;
    arvalid = 1'b0;
    rready  = (next_random() % 4 != 0);
    forever begin
      @(posedge clk);
      if (rvalid && rready) begin
        value = rdata;
        if (rresp != 2'b00) begin
          $display("FAIL: read %h answered %0d", address, rresp);
          errors++;
        end
        #1;
        rready = 1'b0;
        break;
      end
      #1;
      rready = (next_random() % 4 != 0);
    end
  endtask

  // The tests call axil_write and axil_read over two hundred times, from tasks that are
  // called many times again, and Verilator copies a task's body into each call. So these
  // two only hand their arguments to the one process below that runs each handshake, and
  // wait for it, with the same cycles and the same draws of next_random as before. A caller
  // that a disable fork ends while its access runs leaves the access to finish.
  bit          bus_write_pending = 1'b0;
  bit          bus_read_pending = 1'b0;
  logic [11:0] bus_write_address;
  logic [31:0] bus_write_value;
  logic [ 3:0] bus_write_strobe;
  logic [11:0] bus_read_address;
  logic [31:0] bus_read_value;

  initial
    forever begin
      wait (bus_write_pending);
      axil_write_body(bus_write_address, bus_write_value, bus_write_strobe);
      bus_write_pending = 1'b0;
    end

  initial
    forever begin
      wait (bus_read_pending);
      axil_read_body(bus_read_address, bus_read_value);
      bus_read_pending = 1'b0;
    end

  task automatic axil_write(input logic [11:0] address, input logic [31:0] value,
                            input logic [3:0] strobe = 4'hF);
    wait (!bus_write_pending);
    bus_write_address = address;
    bus_write_value   = value;
    bus_write_strobe  = strobe;
    bus_write_pending = 1'b1;
    wait (!bus_write_pending);
  endtask

  task automatic axil_read(input logic [11:0] address, output logic [31:0] value);
    wait (!bus_read_pending);
    bus_read_address = address;
    bus_read_pending = 1'b1;
    wait (!bus_read_pending);
    value = bus_read_value;
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected,
                             input string what);
    logic [31:0] value;
    axil_read(address, value);
    if (value !== expected) begin
      $display("FAIL: %s: read %h from %h, expected %h", what, value, address, expected);
      errors++;
    end
  endtask

  // Descriptors
  function automatic descriptor_t make_descriptor(
      input int unsigned width, input int unsigned height, input int unsigned chroma,
      input int unsigned depth, input int unsigned slice_mbs, input int unsigned tag);
    descriptor_t d;
    d.width = width;
    d.height = height;
    d.chroma = chroma;
    d.depth = depth;
    d.slice_mbs = slice_mbs;
    d.tag = tag;
    d.y_stride = ceil_div(2 * width, PLANE_ALIGN) * PLANE_ALIGN + 64 * (tag % 3);
    d.c_stride = ceil_div(2 * (chroma == 1 ? width : (width + 1) / 2), PLANE_ALIGN) * PLANE_ALIGN;
    d.y_addr = 64'h12_3400_0000 + 64'(tag) * 64'h100_0000;
    d.cb_addr = d.y_addr + 64'h40_0000;
    d.cr_addr = d.y_addr + 64'h80_0000;
    d.out_addr = 64'hAB_0000_0020 + 64'(tag) * 64'h100_0000;
    d.index_addr = 64'hCD_0000_0040 + 64'(tag) * 64'h10_0000;
    d.out_size = 32'h0100_0000 + tag;
    d.target = 32'h0080_0000 + tag;
    for (int i = 0; i < 64; i++) begin
      d.matrix_y[i*8+:8] = 8'(1 + ((i * 7 + tag) % 255));
      d.matrix_c[i*8+:8] = 8'(1 + ((i * 13 + 2 * tag) % 255));
    end
    d.alpha = 0;
    d.write_alpha = 0;
    d.alpha_addr = 0;
    d.alpha_stride = 0;
    d.interlaced = 0;
    d.bottom_first = 0;
    d.proxy = 0;
    d.proxy_frame = 0;
    d.write_proxy = 0;
    d.proxy_y_addr = 0;
    d.proxy_cb_addr = 0;
    d.proxy_cr_addr = 0;
    d.proxy_alpha_addr = 0;
    d.proxy_y_stride = 0;
    d.proxy_c_stride = 0;
    d.proxy_out_addr = 0;
    d.proxy_out_size = 0;
    d.proxy_index_addr = 0;
    d.proxy_target = 0;
    return d;
  endfunction

  function automatic int unsigned ceil_div(input int unsigned a, input int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // Field geometry after the interface document's table: the top field has ceil(H/2)
  // lines, the bottom field floor(H/2), and the bottom field is coded first only when
  // both bits are set.
  function automatic int unsigned slices_per_row(input descriptor_t d);
    return ceil_div(ceil_div(d.width, 16), d.slice_mbs);
  endfunction

  function automatic int unsigned first_field_lines(input descriptor_t d);
    return (d.interlaced && d.bottom_first) ? d.height / 2 : ceil_div(d.height, 2);
  endfunction

  function automatic int unsigned second_field_lines(input descriptor_t d);
    return d.height - first_field_lines(d);
  endfunction

  function automatic int unsigned expected_field_rows(input descriptor_t d);
    return d.interlaced ? ceil_div(first_field_lines(d), 16) : ceil_div(d.height, 16);
  endfunction

  function automatic int unsigned expected_rows(input descriptor_t d);
    if (!d.interlaced) return ceil_div(d.height, 16);
    return ceil_div(first_field_lines(d), 16) + ceil_div(second_field_lines(d), 16);
  endfunction

  function automatic int unsigned expected_first_slices(input descriptor_t d);
    return d.interlaced ? slices_per_row(d) * expected_field_rows(d) : 0;
  endfunction

  function automatic int unsigned expected_slices(input descriptor_t d);
    return slices_per_row(d) * expected_rows(d);
  endfunction

  function automatic int unsigned expected_offset(input descriptor_t d);
    return 160 + 32 * ceil_div(2 * expected_slices(d), 32);
  endfunction

  function automatic bit expected_valid(input descriptor_t d);
    int unsigned chroma_width;
    chroma_width = (d.chroma == 1) ? d.width : (d.width + 1) / 2;
    if (d.width < 16 || d.width > MAX_WIDTH || d.height < 16 || d.height > 4320) return 0;
    if (d.chroma > 1 || !(d.depth == 10 || d.depth == 12)) return 0;
    if (!(d.slice_mbs inside {1, 2, 4, 8}) || d.slice_mbs > MAX_SLICE_MB) return 0;
    for (int i = 0; i < 64; i++) begin
      if (d.matrix_y[i*8+:8] == 0 || d.matrix_c[i*8+:8] == 0) return 0;
    end
    if ((d.y_addr | d.cb_addr | d.cr_addr) % PLANE_ALIGN != 0) return 0;
    if ((d.out_addr | d.index_addr) % 32 != 0) return 0;
    if (d.y_stride % PLANE_ALIGN != 0 || d.c_stride % PLANE_ALIGN != 0) return 0;
    if (d.y_stride < 2 * d.width || d.c_stride < 2 * chroma_width) return 0;
    if (d.target < expected_offset(d) || d.out_size < expected_offset(d)) return 0;
    if (d.alpha && (d.alpha_addr % PLANE_ALIGN != 0 || d.alpha_stride % PLANE_ALIGN != 0 ||
                    d.alpha_stride < 2 * d.width)) begin
      return 0;
    end
    if (d.proxy && (d.width < 32 || d.height < 32 || !expected_valid(proxy_frame(d)))) return 0;
    return 1;
  endfunction

  // The proxy frame of a proxy descriptor, as the proxy pass must see it: half the width,
  // half of each field's lines, the proxy planes as source and the proxy buffers
  function automatic descriptor_t proxy_frame(input descriptor_t d);
    descriptor_t p;
    p = d;
    p.width = ceil_div(d.width, 2);
    p.height = d.interlaced ? ceil_div(ceil_div(d.height, 2), 2) + ceil_div(d.height / 2, 2) :
        ceil_div(d.height, 2);
    p.y_addr = d.proxy_y_addr;
    p.cb_addr = d.proxy_cb_addr;
    p.cr_addr = d.proxy_cr_addr;
    p.y_stride = d.proxy_y_stride;
    p.c_stride = d.proxy_c_stride;
    p.out_addr = d.proxy_out_addr;
    p.out_size = d.proxy_out_size;
    p.index_addr = d.proxy_index_addr;
    p.target = d.proxy_target;
    p.write_alpha = 1;
    p.alpha_addr = d.proxy_alpha_addr;
    p.alpha_stride = d.proxy_y_stride;
    p.proxy = 0;
    p.proxy_frame = 1;
    return p;
  endfunction

  task automatic write_alpha_fields(input longint unsigned address, input int unsigned stride);
    axil_write(ALPHA_ADDR, address[31:0]);
    axil_write(ALPHA_ADDR + 4, {24'd0, address[39:32]});
    axil_write(ALPHA_STRIDE, stride);
    staged_alpha_addr   = address & 64'hFF_FFFF_FFFF;
    staged_alpha_stride = stride & 32'hFF_FFFF;
  endtask

  task automatic write_proxy_fields(input descriptor_t d);
    axil_write(PROXY_Y_ADDR, d.proxy_y_addr[31:0]);
    axil_write(PROXY_Y_ADDR + 4, {24'd0, d.proxy_y_addr[39:32]});
    axil_write(PROXY_CB_ADDR, d.proxy_cb_addr[31:0]);
    axil_write(PROXY_CB_ADDR + 4, {24'd0, d.proxy_cb_addr[39:32]});
    axil_write(PROXY_CR_ADDR, d.proxy_cr_addr[31:0]);
    axil_write(PROXY_CR_ADDR + 4, {24'd0, d.proxy_cr_addr[39:32]});
    axil_write(PROXY_ALPHA_ADDR, d.proxy_alpha_addr[31:0]);
    axil_write(PROXY_ALPHA_ADDR + 4, {24'd0, d.proxy_alpha_addr[39:32]});
    axil_write(PROXY_Y_STRIDE, d.proxy_y_stride);
    axil_write(PROXY_C_STRIDE, d.proxy_c_stride);
    axil_write(PROXY_OUT_ADDR, d.proxy_out_addr[31:0]);
    axil_write(PROXY_OUT_ADDR + 4, {24'd0, d.proxy_out_addr[39:32]});
    axil_write(PROXY_OUT_SIZE, d.proxy_out_size);
    axil_write(PROXY_INDEX_ADDR, d.proxy_index_addr[31:0]);
    axil_write(PROXY_INDEX_ADDR + 4, {24'd0, d.proxy_index_addr[39:32]});
    axil_write(PROXY_TARGET, d.proxy_target);
  endtask

  task automatic program_descriptor(input descriptor_t d);
    axil_write(Y_ADDR, d.y_addr[31:0]);
    axil_write(Y_ADDR + 4, {24'd0, d.y_addr[39:32]});
    axil_write(CB_ADDR, d.cb_addr[31:0]);
    axil_write(CB_ADDR + 4, {24'd0, d.cb_addr[39:32]});
    axil_write(CR_ADDR, d.cr_addr[31:0]);
    axil_write(CR_ADDR + 4, {24'd0, d.cr_addr[39:32]});
    axil_write(Y_STRIDE, d.y_stride);
    axil_write(C_STRIDE, d.c_stride);
    axil_write(OUT_ADDR, d.out_addr[31:0]);
    axil_write(OUT_ADDR + 4, {24'd0, d.out_addr[39:32]});
    axil_write(OUT_SIZE, d.out_size);
    axil_write(INDEX_ADDR, d.index_addr[31:0]);
    axil_write(INDEX_ADDR + 4, {24'd0, d.index_addr[39:32]});
    axil_write(SIZE, {d.height[15:0], d.width[15:0]});
    axil_write(FORMAT, {
               4'd0,
               d.proxy,
               d.bottom_first,
               d.interlaced,
               d.alpha,
               4'd0,
               d.slice_mbs[3:0],
               4'd0,
               d.depth[3:0],
               6'd0,
               d.chroma[1:0]
               });
    axil_write(TARGET, d.target);
    axil_write(TAG, d.tag);
    if (d.write_alpha) begin
      write_alpha_fields(d.alpha_addr, d.alpha_stride);
    end
    if (d.write_proxy) begin
      write_proxy_fields(d);
    end
    for (int i = 0; i < 16; i++) begin
      axil_write(MATRIX_Y + 12'(4 * i), d.matrix_y[i*32+:32]);
      axil_write(MATRIX_C + 12'(4 * i), d.matrix_c[i*32+:32]);
    end
  endtask

  task automatic submit(input descriptor_t d);
    program_descriptor(d);
    axil_write(SUBMIT, 32'd1);
  endtask

  task automatic check_shadow(input descriptor_t d);
    if (cfg_width !== 14'(d.width) || cfg_height !== 13'(d.height) ||
        cfg_chroma444 !== (d.chroma == 1) || cfg_depth12 !== (d.depth == 12) ||
        (1 << cfg_slice_log2) != d.slice_mbs || cfg_mb_cols !== 10'(ceil_div(
            d.width, 16
        )) || cfg_mb_rows !== 9'(expected_rows(
            d
        )) || cfg_num_slices !== 18'(expected_slices(
            d
        )) || cfg_data_offset !== expected_offset(
            d
        )) begin
      $display("FAIL: shadow geometry for tag %0d: %0dx%0d mb %0dx%0d slices %0d offset %0d", d.tag,
               cfg_width, cfg_height, cfg_mb_cols, cfg_mb_rows, cfg_num_slices, cfg_data_offset);
      errors++;
    end
    if (cfg_y_addr !== d.y_addr[39:0] || cfg_cb_addr !== d.cb_addr[39:0] ||
        cfg_cr_addr !== d.cr_addr[39:0] || cfg_out_addr !== d.out_addr[39:0] ||
        cfg_index_addr !== d.index_addr[39:0] || cfg_y_stride !== 24'(d.y_stride) ||
        cfg_c_stride !== 24'(d.c_stride) || cfg_out_size !== d.out_size ||
        cfg_target !== d.target || cfg_matrix_y !== d.matrix_y || cfg_matrix_c !== d.matrix_c) begin
      $display("FAIL: shadow fields for tag %0d", d.tag);
      errors++;
    end
    if (cfg_interlaced !== d.interlaced || cfg_bottom_first !== (d.interlaced && d.bottom_first) ||
        cfg_field_rows !== 9'(expected_field_rows(
            d
        )) || cfg_first_slices !== 18'(expected_first_slices(
            d
        ))) begin
      $display(
          "FAIL: field outputs for tag %0d: interlaced %0d, bottom first %0d, rows %0d, slices %0d",
          d.tag, cfg_interlaced, cfg_bottom_first, cfg_field_rows, cfg_first_slices);
      errors++;
    end
    if (!d.write_alpha) begin
      d.alpha_addr   = staged_alpha_addr;
      d.alpha_stride = staged_alpha_stride;
    end
    if (cfg_alpha !== d.alpha || cfg_alpha_addr !== 40'(d.alpha_addr) ||
        cfg_alpha_stride !== 24'(d.alpha_stride)) begin
      $display("FAIL: shadow alpha fields for tag %0d: enable %0d address %h stride %h", d.tag,
               cfg_alpha, cfg_alpha_addr, cfg_alpha_stride);
      errors++;
    end
    if (cfg_proxy !== d.proxy || cfg_proxy_frame !== d.proxy_frame) begin
      $display("FAIL: proxy bits for tag %0d: proxy %0d proxy frame %0d", d.tag, cfg_proxy,
               cfg_proxy_frame);
      errors++;
    end
    if (d.proxy && (cfg_proxy_y_addr !== d.proxy_y_addr[39:0] ||
                    cfg_proxy_cb_addr !== d.proxy_cb_addr[39:0] ||
                    cfg_proxy_cr_addr !== d.proxy_cr_addr[39:0] ||
                    cfg_proxy_alpha_addr !== d.proxy_alpha_addr[39:0] ||
                    cfg_proxy_y_stride !== 24'(d.proxy_y_stride) ||
                    cfg_proxy_c_stride !== 24'(d.proxy_c_stride))) begin
      $display("FAIL: shadow proxy plane fields for tag %0d", d.tag);
      errors++;
    end
  endtask

  task automatic wait_frame_start(input int limit, output bit seen);
    seen = 0;
    for (int i = 0; i < limit; i++) begin
      @(posedge clk);
      if (frame_start) begin
        seen = 1;
        break;
      end
    end
    #1;
  endtask

  task automatic expect_result(input int unsigned tag, input int code, input bit check_bytes,
                               input logic [31:0] bytes, input string what);
    logic [31:0] value;
    logic [31:0] size;
    axil_read(RESULT, value);
    axil_read(RESULT_BYTES, size);
    if (value[3:0] != 4'(code) || value[4] != (code == CODE_OK) || value[31:16] != 16'(tag) ||
        value[15:5] != 0) begin
      $display("FAIL: %s: result %h, expected code %0d tag %0d", what, value, code, tag);
      errors++;
    end
    if (code != CODE_OK && size != 0) begin
      $display("FAIL: %s: result bytes %h for code %0d", what, size, code);
      errors++;
    end
    if (check_bytes && size != bytes) begin
      $display("FAIL: %s: result bytes %h, expected %h", what, size, bytes);
      errors++;
    end
    axil_write(RESULT_POP, 32'd1);
  endtask

  task automatic finish_test(input string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
    errors = 0;
  endtask

  task automatic reset_block();
    rst = 1'b1;
    wait_cycles(3);
    rst = 1'b0;
    check_geometry_reset();
    wait_cycles(1);
  endtask

  // Check that the frame geometry leaves reset at zero, in the first cycle after it
  task automatic check_geometry_reset();
    if ({cfg_mb_cols, cfg_mb_rows, cfg_field_rows, cfg_num_slices, cfg_first_slices,
         cfg_data_offset, cfg_interlaced, cfg_bottom_first} != '0) begin
      $display("FAIL: geometry after reset: cols %0d rows %0d field rows %0d slices %0d n0 %0d offset %0d interlaced %0d bottom first %0d",
               cfg_mb_cols, cfg_mb_rows, cfg_field_rows, cfg_num_slices, cfg_first_slices,
               cfg_data_offset, cfg_interlaced, cfg_bottom_first);
      errors++;
    end
  endtask

  // Tests

  task automatic test_reset_values();
    logic [31:0] value;
    $display("test reset values");
    expect_read(ID, ID_VALUE, "id");
    expect_read(STATUS, 32'h1, "status after reset");
    expect_read(CONTROL, 0, "control");
    expect_read(IRQ_STATUS, 0, "irq status");
    expect_read(IRQ_ENABLE, 0, "irq enable");
    expect_read(ERROR, 0, "error");
    expect_read(RESULT, 0, "empty result");
    expect_read(RESULT_BYTES, 0, "empty result bytes");
    expect_read(RESULT_PROXY_BYTES, 0, "empty result proxy bytes");
    expect_read(CONFIG, CONFIG_VALUE, "config");
    for (int offset = 'h100; offset <= 'h18C; offset += 4) begin
      expect_read(12'(offset), 0, "staging after reset");
    end
    expect_read(12'h0FC, 0, "unmapped");
    expect_read(12'h190, 0, "unmapped after the proxy target");
    axil_read(12'h7F0, value);
    if (value != 0) begin
      $display("FAIL: unmapped read %h", value);
      errors++;
    end
    finish_test("reset values");
  endtask

  task automatic test_register_access();
    $display("test register access");
    axil_write(Y_ADDR, 32'hFFFF_FFFF);
    axil_write(Y_ADDR + 4, 32'hFFFF_FFFF);
    expect_read(Y_ADDR, 32'hFFFF_FFFF, "y addr low");
    expect_read(Y_ADDR + 4, 32'h0000_00FF, "y addr high keeps bits 39:32");
    axil_write(Y_ADDR, 32'h1234_5678, 4'b0101);
    expect_read(Y_ADDR, 32'hFF34_FF78, "byte strobes");
    axil_write(Y_STRIDE, 32'hFFFF_FFFF);
    expect_read(Y_STRIDE, 32'h00FF_FFFF, "stride width");
    axil_write(FORMAT, 32'hFFFF_FFFF);
    expect_read(FORMAT, 32'h0F0F_0F03, "format fields");
    axil_write(FORMAT, 32'h0000_0000);
    expect_read(FORMAT, 32'h0000_0000, "format cleared");
    write_alpha_fields(64'hFF_FFFF_FFFF, 32'hFFFF_FFFF);
    expect_read(ALPHA_ADDR, 32'hFFFF_FFFF, "alpha addr low");
    expect_read(ALPHA_ADDR + 4, 32'h0000_00FF, "alpha addr high keeps bits 39:32");
    expect_read(ALPHA_STRIDE, 32'h00FF_FFFF, "alpha stride width");
    axil_write(12'h190, 32'hFFFF_FFFF);
    expect_read(12'h190, 32'h0, "unmapped 0x190 after a write");
    write_alpha_fields(64'h12_3456_7880, 32'h0001_2340);
    expect_read(ALPHA_ADDR, 32'h3456_7880, "alpha addr low pattern");
    expect_read(ALPHA_ADDR + 4, 32'h0000_0012, "alpha addr high pattern");
    expect_read(ALPHA_STRIDE, 32'h0001_2340, "alpha stride pattern");
    expect_read(Y_ADDR + 4, 32'h0000_00FF, "y addr high after alpha writes");
    write_alpha_fields(0, 0);
    axil_write(TAG, 32'hFFFF_FFFF);
    expect_read(TAG, 32'h0000_FFFF, "tag width");
    axil_write(SIZE, 32'h10E0_1F40);
    expect_read(SIZE, 32'h10E0_1F40, "size");
    axil_write(MATRIX_Y + 12'h3C, 32'hDEAD_BEEF);
    axil_write(MATRIX_C, 32'h0102_0304);
    expect_read(MATRIX_Y + 12'h3C, 32'hDEAD_BEEF, "matrix y word 15");
    expect_read(MATRIX_C, 32'h0102_0304, "matrix c word 0");
    axil_write(IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_read(IRQ_ENABLE, 32'h7, "irq enable width");
    axil_write(IRQ_ENABLE, 32'h0);
    axil_write(CONTROL, 32'h2);
    expect_read(CONTROL, 32'h2, "stop reads back");
    axil_write(CONTROL, 32'h1);
    expect_read(CONTROL, 32'h0, "abort reads zero, stop cleared");
    finish_test("register access");
  endtask

  task automatic test_partial_strobes();
    logic [11:0] high_words[6];
    logic [31:0] value;
    $display("test partial byte strobes");
    high_words = '{
        Y_ADDR + 4,
        CB_ADDR + 4,
        CR_ADDR + 4,
        OUT_ADDR + 4,
        INDEX_ADDR + 4,
        ALPHA_ADDR + 4
    };

    // Write the high address words without and with byte 0
    foreach (high_words[i]) begin
      axil_write(high_words[i], 32'h0000_005A);
      axil_write(high_words[i], 32'hFFFF_FFFF, 4'b1110);
      expect_read(high_words[i], 32'h0000_005A, "high address word ignores bytes 3:1");
      axil_write(high_words[i], 32'hFFFF_FFFF, 4'b0000);
      expect_read(high_words[i], 32'h0000_005A, "high address word ignores WSTRB zero");
      axil_write(high_words[i], 32'h1234_56A5, 4'b0001);
      expect_read(high_words[i], 32'h0000_00A5, "high address word takes byte 0");
      axil_write(high_words[i], 32'h0000_0000);
    end

    // Write FORMAT and Y_STRIDE one byte at a time
    axil_write(FORMAT, 32'h0000_0000);
    axil_write(FORMAT, 32'hFFFF_FFFF, 4'b1000);
    expect_read(FORMAT, 32'h0F00_0000, "format byte 3");
    axil_write(FORMAT, 32'hFFFF_FFFF, 4'b0100);
    expect_read(FORMAT, 32'h0F0F_0000, "format byte 2");
    axil_write(FORMAT, 32'hFFFF_FFFF, 4'b0010);
    expect_read(FORMAT, 32'h0F0F_0F00, "format byte 1");
    axil_write(FORMAT, 32'hFFFF_FFFF, 4'b0001);
    expect_read(FORMAT, 32'h0F0F_0F03, "format byte 0");
    axil_write(FORMAT, 32'h0000_0000, 4'b0111);
    expect_read(FORMAT, 32'h0F00_0000, "format bytes 2:0 leave the byte 3 bits");
    axil_write(FORMAT, 32'hFEFF_FFFF, 4'b1000);
    expect_read(FORMAT, 32'h0E00_0000, "format byte 3 clears the alpha bit");
    axil_write(FORMAT, 32'hF8FF_FFFF, 4'b1000);
    expect_read(FORMAT, 32'h0800_0000, "format byte 3 clears the field bits");
    axil_write(FORMAT, 32'hF0FF_FFFF, 4'b1000);
    expect_read(FORMAT, 32'h0000_0000, "format byte 3 clears the proxy bit");
    axil_write(Y_STRIDE, 32'h0000_0000);
    axil_write(Y_STRIDE, 32'hFFFF_FFFF, 4'b1000);
    expect_read(Y_STRIDE, 32'h0000_0000, "stride byte 3");
    axil_write(Y_STRIDE, 32'hFFFF_FFFF, 4'b0100);
    expect_read(Y_STRIDE, 32'h00FF_0000, "stride byte 2");
    axil_write(ALPHA_STRIDE, 32'hFFFF_FFFF, 4'b1000);
    expect_read(ALPHA_STRIDE, 32'h0000_0000, "alpha stride byte 3");
    axil_write(ALPHA_STRIDE, 32'h1234_5678, 4'b0010);
    expect_read(ALPHA_STRIDE, 32'h0000_5600, "alpha stride byte 1");
    axil_write(ALPHA_STRIDE, 32'hFFFF_FFFF, 4'b0101);
    expect_read(ALPHA_STRIDE, 32'h00FF_56FF, "alpha stride bytes 2 and 0");
    axil_write(ALPHA_ADDR, 32'h1234_5678, 4'b1010);
    expect_read(ALPHA_ADDR, 32'h1200_5600, "alpha addr bytes 3 and 1");
    write_alpha_fields(0, 0);

    // Leave CONTROL and IRQ_ENABLE alone without byte 0
    axil_write(IRQ_ENABLE, 32'hFFFF_FFFF, 4'b1110);
    expect_read(IRQ_ENABLE, 32'h0, "irq enable ignores bytes 3:1");
    axil_write(CONTROL, 32'hFFFF_FFFE, 4'b1110);
    expect_read(CONTROL, 32'h0, "stop ignores bytes 3:1");
    axil_write(CONTROL, 32'h0000_0002, 4'b0000);
    expect_read(CONTROL, 32'h0, "stop ignores WSTRB zero");

    // Pop an empty FIFO with byte 3 only, then clear without byte 0
    axil_write(RESULT_POP, 32'h0100_0000, 4'b1000);
    expect_read(ERROR, 32'h2, "pop with byte 3 only");
    expect_read(IRQ_STATUS, 32'h2, "pop error interrupt");
    axil_write(ERROR, 32'hFFFF_FFFF, 4'b1110);
    axil_write(IRQ_STATUS, 32'hFFFF_FFFF, 4'b1110);
    expect_read(ERROR, 32'h2, "error ignores bytes 3:1");
    expect_read(IRQ_STATUS, 32'h2, "irq status ignores bytes 3:1");
    axil_write(ERROR, 32'h0000_0002, 4'b0001);
    axil_write(IRQ_STATUS, 32'h0000_0002, 4'b0001);
    expect_read(ERROR, 32'h0, "error cleared by byte 0");
    expect_read(IRQ_STATUS, 32'h0, "irq status cleared by byte 0");

    // Submit an invalid descriptor with and without strobes
    axil_write(SIZE, 32'h0000_0000);
    axil_write(TAG, 32'h0000_0077);
    axil_write(SUBMIT, 32'h0000_0001, 4'b0000);
    wait_cycles(30);
    expect_read(RESULT, 32'h0, "submit with WSTRB zero queues nothing");
    axil_write(SUBMIT, 32'h0000_0000, 4'b0100);
    wait_cycles(30);
    axil_read(RESULT, value);
    if (value !== {16'h0077, 12'd0, 4'(CODE_INVALID)}) begin
      $display("FAIL: submit with byte 2 only: result %h", value);
      errors++;
    end
    axil_write(RESULT_POP, 32'h0000_0001, 4'b0000);
    expect_read(RESULT, value, "pop with WSTRB zero keeps the result");
    axil_write(RESULT_POP, 32'h0000_0000, 4'b0010);
    expect_read(RESULT, 32'h0, "pop with byte 1 only");
    expect_read(ERROR, 32'h0, "no pop error");
    axil_write(IRQ_STATUS, 32'h7);
    finish_test("partial byte strobes");
  endtask

  // Compare the shadow geometry with fixed figures, where a test gives them
  task automatic expect_geometry(input int rows, input int field_rows, input int slices,
                                 input int first_slices, input int offset, input string what);
    if (rows < 0) return;
    if (int'(cfg_mb_rows) != rows || int'(cfg_field_rows) != field_rows ||
        int'(cfg_num_slices) != slices || int'(cfg_first_slices) != first_slices ||
        int'(cfg_data_offset) != offset) begin
      $display("FAIL: %s: rows %0d first field %0d slices %0d first slices %0d offset %0d", what,
               cfg_mb_rows, cfg_field_rows, cfg_num_slices, cfg_first_slices, cfg_data_offset);
      $display("      expected %0d, %0d, %0d, %0d, %0d", rows, field_rows, slices, first_slices,
               offset);
      errors++;
    end
  endtask

  task automatic test_frame(input descriptor_t d, input string name, input int rows = -1,
                            input int field_rows = -1, input int slices = -1,
                            input int first_slices = -1, input int offset = -1);
    bit seen;
    logic [31:0] bytes;
    $display("test %s", name);
    frame_cycles = 40;
    axil_write(IRQ_ENABLE, 32'h1);
    submit(d);
    wait_frame_start(100, seen);
    if (!seen) begin
      $display("FAIL: no frame start");
      errors++;
    end
    wait_cycles(2);
    check_shadow(d);
    expect_geometry(rows, field_rows, slices, first_slices, offset, name);
    bytes = 32'h1000 + 32'(frame_number);
    for (int i = 0; i < 200 && !irq; i++) wait_cycles(1);
    if (!irq) begin
      $display("FAIL: no done interrupt");
      errors++;
    end
    expect_read(STATUS, 32'h0000_1009, "status with one result");
    expect_result(d.tag, CODE_OK, 1, bytes, name);
    expect_read(IRQ_STATUS, 32'h1, "done interrupt status");
    axil_write(IRQ_STATUS, 32'h1);
    wait_cycles(2);
    if (irq) begin
      $display("FAIL: interrupt stays after clear");
      errors++;
    end
    expect_read(STATUS, 32'h1, "status after pop");
    axil_write(IRQ_ENABLE, 32'h0);
    finish_test(name);
  endtask

  task automatic test_invalid();
    descriptor_t d;
    descriptor_t base;
    int starts;
    $display("test invalid descriptors");
    base   = make_descriptor(1920, 1080, 0, 10, 8, 40);
    starts = frame_starts;
    for (int rule = 0; rule < 22; rule++) begin
      d = base;
      d.tag = 100 + rule;
      case (rule)
        0: d.width = 15;
        1: d.width = MAX_WIDTH + 1;
        2: d.height = 15;
        3: d.height = 4321;
        4: d.chroma = 2;
        5: d.depth = 8;
        6: d.depth = 11;
        7: d.slice_mbs = 3;
        8: d.slice_mbs = 16;
        9: d.slice_mbs = 0;
        10: d.matrix_y[37*8+:8] = 0;
        11: d.matrix_c[0+:8] = 0;
        12: d.y_addr = d.y_addr + 16;
        13: d.cb_addr = d.cb_addr + 1;
        14: d.cr_addr = d.cr_addr + 8;
        15: d.out_addr = d.out_addr + 4;
        16: d.index_addr = d.index_addr + 2;
        17: d.y_stride = d.y_stride + 16;
        18: d.y_stride = 2 * 1920 - 32;
        19: d.c_stride = 1920 - 32;
        20: d.target = expected_offset(d) - 1;
        default: d.out_size = expected_offset(d) - 1;
      endcase
      if (expected_valid(d)) begin
        $display("FAIL: rule %0d left the descriptor valid", rule);
        errors++;
      end
      submit(d);
      wait_cycles(30);
      expect_result(d.tag, CODE_INVALID, 0, 0, $sformatf("invalid rule %0d", rule));
    end
    if (frame_starts != starts) begin
      $display("FAIL: an invalid descriptor started a frame");
      errors++;
    end
    expect_read(IRQ_STATUS, 32'h3, "invalid sets done and error");
    axil_write(IRQ_STATUS, 32'h7);
    finish_test("invalid descriptors");
  endtask

  task automatic test_limits();
    descriptor_t d;
    $display("test size limits");
    d = make_descriptor(16, 16, 1, 12, 1, 60);
    test_frame(d, "smallest picture");
    d = make_descriptor(8192, 4320, 0, 12, 1, 61);
    test_frame(d, "largest picture, single-macroblock slices");
    d = make_descriptor(1000, 17, 1, 10, 4, 62);
    d.target = expected_offset(d);
    d.out_size = expected_offset(d);
    test_frame(d, "target equal to the data offset");
  endtask

  task automatic test_queue_full();
    descriptor_t d;
    bit seen;
    $display("test queue full");
    axil_write(CONTROL, 32'h2);
    for (int i = 0; i < 8; i++) begin
      submit(make_descriptor(64 + 16 * i, 32, 0, 10, 2, 200 + i));
    end
    expect_read(STATUS, 32'h0000_0805, "eight queued, full, idle");
    submit(make_descriptor(64, 32, 0, 10, 2, 299));
    expect_read(ERROR, 32'h1, "submit while full");
    expect_read(IRQ_STATUS, 32'h2, "error interrupt");
    axil_write(ERROR, 32'h1);
    axil_write(IRQ_STATUS, 32'h7);
    expect_read(ERROR, 32'h0, "error cleared");
    frame_cycles = 20;
    axil_write(CONTROL, 32'h0);
    wait_frame_start(200, seen);
    wait_cycles(5);
    expect_read(IRQ_STATUS, 32'h4, "queue space interrupt");
    axil_write(IRQ_STATUS, 32'h4);

    // Results fill up while no one pops
    wait_cycles(800);
    expect_read(STATUS, 32'h0000_8009, "eight results waiting");
    for (int i = 0; i < 8; i++) begin
      expect_result(200 + i, CODE_OK, 0, 0, "queued frame");
    end
    axil_write(IRQ_STATUS, 32'h7);
    finish_test("queue full");
  endtask

  task automatic test_result_full();
    int starts;
    $display("test result FIFO full");
    frame_cycles = 10;
    for (int i = 0; i < 8; i++) begin
      submit(make_descriptor(64, 64, 0, 10, 1, 300 + i));
    end
    submit(make_descriptor(64, 64, 0, 10, 1, 308));
    submit(make_descriptor(64, 64, 0, 10, 1, 309));
    wait_cycles(400);
    starts = frame_starts;
    expect_read(STATUS, 32'h0000_8209, "results full, two queued");
    wait_cycles(200);
    if (frame_starts != starts) begin
      $display("FAIL: a frame started with the result FIFO full");
      errors++;
    end
    for (int i = 0; i < 10; i++) begin
      expect_result(300 + i, CODE_OK, 0, 0, "after result FIFO full");
      wait_cycles(50);
    end
    expect_read(STATUS, 32'h1, "drained");
    axil_write(IRQ_STATUS, 32'h7);
    finish_test("result FIFO full");
  endtask

  task automatic test_flush(input int code, input string name);
    bit seen;
    int flushes_before;
    $display("test %s", name);
    frame_cycles = 400;
    flush_cycles = 7;
    inject_code = (code == CODE_ABORTED) ? CODE_OK : code;
    inject_at = 50;
    flushes_before = flushes;
    submit(make_descriptor(256, 128, 0, 10, 4, 400 + code));
    wait_frame_start(200, seen);
    if (code == CODE_ABORTED) begin
      wait_cycles(30);
      axil_write(CONTROL, 32'h1);
    end
    wait_cycles(150);
    if (flushes != flushes_before + 1) begin
      $display("FAIL: expected one flush, saw %0d", flushes - flushes_before);
      errors++;
    end
    expect_result(400 + code, code, 1, 0, name);
    expect_read(IRQ_STATUS, 32'h3, "done and error");
    axil_write(IRQ_STATUS, 32'h7);
    inject_code = CODE_OK;
    finish_test(name);
  endtask

  task automatic test_abort_idle();
    $display("test abort with nothing active");
    axil_write(CONTROL, 32'h2);
    submit(make_descriptor(64, 64, 0, 10, 1, 500));
    axil_write(CONTROL, 32'h3);
    wait_cycles(20);
    expect_read(STATUS, 32'h0000_0101, "queue untouched");
    expect_read(ERROR, 0, "no error");
    expect_read(IRQ_STATUS, 0, "no interrupt");
    frame_cycles = 10;
    axil_write(CONTROL, 32'h0);
    wait_cycles(60);
    expect_result(500, CODE_OK, 0, 0, "runs after stop clears");
    axil_write(IRQ_STATUS, 32'h7);
    finish_test("abort with nothing active");
  endtask

  task automatic test_abort_at_done();
    bit seen;
    $display("test abort in the cycle the frame completes");
    frame_cycles = 1000;
    done_on_control = 1'b1;
    submit(make_descriptor(128, 64, 0, 10, 2, 600));
    wait_frame_start(200, seen);
    wait_cycles(20);
    awaddr  = CONTROL;
    wdata   = 32'h1;
    wstrb   = 4'hF;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    @(posedge clk);
    while (!(awready && wready)) @(posedge clk);
    #1;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b1;
    @(posedge clk);
    while (!bvalid) @(posedge clk);
    #1;
    bready = 1'b0;
    done_on_control = 1'b0;
    wait_cycles(20);
    expect_result(600, CODE_OK, 0, 0, "abort meets completion");
    axil_write(IRQ_STATUS, 32'h7);
    finish_test("abort in the cycle the frame completes");
  endtask

  // Events of the units and an abort or stop, each placed by the cycle in which it arrives
  // at the ports, against a CONTROL write that takes effect in cycle X: the frame header's B
  // (frame_done two cycles later), an R beat with SLVERR (read_error two cycles later), a B
  // with SLVERR (write_error one cycle later) and the slice that overflows (overflow one
  // cycle later). Offsets count from X, NONE leaves an event out. The first event decides,
  // in the order read error, write error, overflow, completion, abort or stop.
  localparam int NONE = -100;
  int event_rows = 0;

  task automatic test_event_order(input string name, input logic [31:0] control,
                                  input int done_at, input int read_at, input int write_at,
                                  input int overflow_at, input int code, input bit proxy = 0);
    localparam int X = 8;
    bit seen;
    bit took_effect;
    bit main_done;
    int tag;
    int main_number;
    logic [31:0] status;
    $display("test %s", name);
    tag = 3100 + event_rows;
    event_rows++;
    frame_cycles = 1_000_000;
    flush_cycles = 3;
    if (proxy) submit(make_proxy_descriptor(128, 64, 0, 2, tag));
    else submit(make_descriptor(128, 64, 0, 10, 2, tag));
    wait_frame_start(200, seen);
    main_number = frame_number;
    wait_cycles(5);

    // Park the control write behind an unanswered write, then release it into cycle X
    awaddr  = IRQ_ENABLE;
    wdata   = 0;
    wstrb   = 4'hF;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    bready  = 1'b0;
    @(posedge clk);
    while (!(awready && wready)) @(posedge clk);
    #1;
    awaddr = CONTROL;
    wdata  = control;
    @(posedge clk);
    while (!(awready && wready)) @(posedge clk);
    #1;
    awvalid = 1'b0;
    wvalid = 1'b0;
    took_effect = 0;
    for (int c = 0; c < X + 8; c++) begin
      @(negedge clk);
      if (c == X && u_dut.write_go && u_dut.write_word == CONTROL[11:2]) took_effect = 1;
      bready = (c >= X - 1) && (c <= X + 1);
      finish_now = (done_at != NONE) && (c == X + done_at + 1);
      pulse_read = (read_at != NONE) && (c == X + read_at + 1);
      pulse_write = (write_at != NONE) && (c == X + write_at);
      pulse_overflow = (overflow_at != NONE) && (c == X + overflow_at);
    end
    finish_now = 1'b0;
    pulse_read = 1'b0;
    pulse_write = 1'b0;
    pulse_overflow = 1'b0;
    bready = 1'b0;
    if (!took_effect) begin
      $display("FAIL: %s: the control write did not take effect in cycle %0d", name, X);
      errors++;
    end

    // Read the result, or give up on the descriptor
    wait_result(60);
    axil_read(STATUS, status);
    if (!status[3]) begin
      $display("FAIL: %s: no result, status %h", name, status);
      errors++;
      reset_block();
    end else if (proxy) begin
      // The main pass completed when its completion came first, or with the abort or stop,
      // and not with an error
      main_done = (done_at != NONE) && (done_at <= 0) && (code == CODE_ABORTED);
      if (main_done) begin
        expect_proxy_result(tag, code, 1, 0, 1, 32'h3000 + 32'(main_number), 0, name);
      end else begin
        expect_proxy_result(tag, code, 0, 0, 0, 0, 0, name);
      end
    end else begin
      expect_result(tag, code, code == CODE_OK, 32'h3000 + 32'(main_number), name);
    end
    if (control[1]) axil_write(CONTROL, 32'h0);
    axil_write(IRQ_STATUS, 32'h7);
    wait_cycles(5);
    expect_read(STATUS, 32'h1, "idle after the descriptor");
    finish_test(name);
  endtask

  task automatic test_stop_active();
    bit seen;
    int starts;
    $display("test stop while a frame runs");
    frame_cycles = 500;
    flush_cycles = 3;
    submit(make_descriptor(128, 64, 0, 10, 2, 700));
    submit(make_descriptor(128, 64, 0, 10, 2, 701));
    wait_frame_start(200, seen);
    axil_write(CONTROL, 32'h2);
    wait_cycles(40);
    starts = frame_starts;
    expect_result(700, CODE_ABORTED, 0, 0, "stopped frame");
    wait_cycles(100);
    if (frame_starts != starts) begin
      $display("FAIL: frame started while stopped");
      errors++;
    end
    expect_read(STATUS, 32'h0000_0101, "stopped and idle with one queued");
    frame_cycles = 20;
    axil_write(CONTROL, 32'h0);
    wait_cycles(80);
    expect_result(701, CODE_OK, 0, 0, "after stop");
    axil_write(IRQ_STATUS, 32'h7);
    finish_test("stop while a frame runs");
  endtask

  task automatic test_pop_empty();
    $display("test pop of an empty result FIFO");
    axil_write(RESULT_POP, 32'h1);
    expect_read(ERROR, 32'h2, "pop while empty");
    expect_read(IRQ_STATUS, 32'h2, "error interrupt");
    axil_write(IRQ_ENABLE, 32'h2);
    wait_cycles(2);
    if (!irq) begin
      $display("FAIL: enabled error interrupt not raised");
      errors++;
    end
    axil_write(ERROR, 32'h2);
    axil_write(IRQ_STATUS, 32'h2);
    wait_cycles(2);
    if (irq) begin
      $display("FAIL: interrupt stays after clear");
      errors++;
    end
    axil_write(IRQ_ENABLE, 32'h0);
    expect_read(ERROR, 32'h0, "error cleared");
    finish_test("pop of an empty result FIFO");
  endtask

  task automatic test_activity();
    $display("test activity counters");
    for (int region = 0; region < NUM_REGIONS; region++) begin
      expect_read(ACTIVITY + 12'(4 * region), 32'hA500_0000 + 32'(region) * 32'h101, $sformatf(
                  "activity %0d", region));
    end

    // The whole page reaches the counters, also past the last region
    for (int word = NUM_REGIONS; word < ACTIVITY_WORDS; word++) begin
      expect_read(ACTIVITY + 12'(4 * word), 32'hA500_0000 + 32'(word) * 32'h101, $sformatf(
                  "activity select %0d", word));
    end
    finish_test("activity counters");
  endtask

  // Read every ACTIVITY word of one rsl_pwr build and compare with the enable model
  task automatic read_activity_page(input int regions, input string what);
    logic [31:0] value;
    for (int word = 0; word < ACTIVITY_WORDS; word++) begin
      axil_read(ACTIVITY + 12'(4 * word), value);
      if (word < regions && value !== region_snapshot) begin
        $display("FAIL: %s: region %0d reads %0d, expected %0d", what, word, value,
                 region_snapshot);
        errors++;
      end
      if (word >= regions && value !== 0) begin
        $display("FAIL: %s: ACTIVITY %0d past the last region reads %0d", what, word, value);
        errors++;
      end
    end
  endtask

  task automatic test_activity_counters(input int source, input int regions);
    bit seen;
    string what;
    what = $sformatf("%0d regions", regions);
    $display("test activity counters of rsl_pwr with %s", what);
    count_source = source;

    // Read while every region switches at its own rate
    for (int cycle = 0; cycle < 3; cycle++) begin
      fork
        begin
          for (int i = 0; i < 2000; i++) begin
            @(posedge clk);
            #2;
            for (int r = 0; r < NUM_REGIONS; r++) begin
              if (next_random() % (r + 2) == 0) region_active[r] = ~region_active[r];
            end
          end
        end
        read_activity_page(regions, $sformatf("%s while active", what));
      join_any
      disable fork;
      #2;
      region_active = '0;
    end

    // Read during a flushed frame, which opens every gate
    frame_cycles = 400;
    flush_cycles = 60;
    submit(make_descriptor(256, 128, 0, 10, 4, 950 + regions));
    wait_frame_start(200, seen);
    axil_write(CONTROL, 32'h1);
    read_activity_page(regions, $sformatf("%s during a flush", what));
    wait_cycles(100);
    expect_result(950 + regions, CODE_ABORTED, 0, 0, "flushed frame");
    axil_write(IRQ_STATUS, 32'h7);

    // Idle past 64 cycles, then every counter holds
    wait_cycles(80);
    read_activity_page(regions, $sformatf("%s idle", what));
    for (int r = 0; r < regions; r++) begin
      logic [31:0] first;
      logic [31:0] second;
      axil_read(ACTIVITY + 12'(4 * r), first);
      wait_cycles(200);
      axil_read(ACTIVITY + 12'(4 * r), second);
      if (first !== second) begin
        $display("FAIL: %s: region %0d counted %0d cycles while idle", what, r, second - first);
        errors++;
      end
    end
    count_source = 0;
    finish_test($sformatf("activity counters of rsl_pwr with %s", what));
  endtask

  // Alpha descriptor fields

  function automatic descriptor_t make_alpha_descriptor(
      input int unsigned width, input int unsigned height, input int unsigned chroma,
      input int unsigned slice_mbs, input int unsigned tag);
    descriptor_t d;
    d = make_descriptor(width, height, chroma, 10, slice_mbs, tag);
    d.alpha = 1;
    d.write_alpha = 1;
    d.alpha_addr = 64'hE1_0000_0000 + 64'(tag) * 64'h100_0000 + 64'(PLANE_ALIGN);
    d.alpha_stride = ceil_div(2 * width, PLANE_ALIGN) * PLANE_ALIGN + PLANE_ALIGN * (tag % 2);
    return d;
  endfunction

  task automatic test_alpha_frames();
    descriptor_t d;
    $display("test alpha frames");
    d = make_alpha_descriptor(1920, 1080, 0, 8, 20);
    test_frame(d, "alpha 1080p frame, stride twice the width");
    d = make_alpha_descriptor(1917, 1079, 1, 2, 21);
    test_frame(d, "alpha odd size frame, stride rounded up and one beat over");
    d = make_alpha_descriptor(8192, 4320, 0, 1, 22);
    d.alpha_addr = 64'hFF_FFFF_FFFF & ~64'(PLANE_ALIGN - 1);
    d.alpha_stride = 24'hFF_FFFF & ~(PLANE_ALIGN - 1);
    test_frame(d, "alpha at the top of the address space, largest stride");
    d = make_alpha_descriptor(16, 16, 1, 1, 23);
    d.alpha_addr = 0;
    test_frame(d, "alpha smallest picture at address zero");
  endtask

  task automatic test_alpha_invalid();
    descriptor_t d;
    descriptor_t base;
    int starts;
    $display("test invalid alpha fields");
    base   = make_alpha_descriptor(1920, 1080, 0, 8, 30);
    starts = frame_starts;
    if (!expected_valid(base) || base.alpha_stride != 2 * 1920) begin
      $display("FAIL: the alpha base descriptor is not valid at a stride of twice the width");
      errors++;
    end
    for (int rule = 0; rule < 12; rule++) begin
      d = base;
      d.tag = 130 + rule;
      case (rule)
        0: d.alpha_addr = d.alpha_addr + 16;
        1: d.alpha_addr = d.alpha_addr + 1;
        2: d.alpha_addr = d.alpha_addr + 2;
        3: d.alpha_addr = d.alpha_addr + 4;
        4: d.alpha_addr = 64'h01_0000_0008;
        5: d.alpha_stride = d.alpha_stride + 16;
        6: d.alpha_stride = d.alpha_stride + 1;
        7: d.alpha_stride = 2 * 1920 - 32;
        8: d.alpha_stride = 0;
        9: d.alpha_stride = 1;
        10: begin
          d.alpha_addr   = d.alpha_addr + 8;
          d.alpha_stride = 32;
        end
        default: d.alpha_stride = 24'hFF_FFFF;
      endcase
      if (expected_valid(d)) begin
        $display("FAIL: alpha rule %0d left the descriptor valid", rule);
        errors++;
      end
      submit(d);
      wait_cycles(30);
      expect_result(d.tag, CODE_INVALID, 0, 0, $sformatf("invalid alpha rule %0d", rule));
    end
    if (frame_starts != starts) begin
      $display("FAIL: an invalid alpha descriptor started a frame");
      errors++;
    end
    expect_read(IRQ_STATUS, 32'h3, "invalid alpha sets done and error");
    expect_read(ERROR, 32'h0, "no sticky error for an invalid descriptor");
    axil_write(IRQ_STATUS, 32'h7);

    // An alpha descriptor that breaks a luma rule too is still one invalid result
    d = base;
    d.tag = 150;
    d.y_stride = 32;
    d.alpha_stride = 32;
    submit(d);
    wait_cycles(30);
    expect_result(d.tag, CODE_INVALID, 0, 0, "luma and alpha stride both short");
    axil_write(IRQ_STATUS, 32'h7);
    finish_test("invalid alpha fields");
  endtask

  task automatic test_alpha_ignored();
    descriptor_t d;
    string name;
    $display("test alpha fields ignored with the alpha bit clear");
    for (int rule = 0; rule < 7; rule++) begin
      d = make_alpha_descriptor(1920, 1080, 0, 8, 160 + rule);
      d.alpha = 0;
      case (rule)
        0: begin
          d.alpha_addr = d.alpha_addr + 1;
          d.alpha_stride = 2 * 1920 + 3;
          name = "misaligned address and stride";
        end
        1: begin
          d.alpha_addr = 64'hC3_0000_0010;
          d.alpha_stride = 0;
          name = "stride zero, address bits 39:32 set";
        end
        2: begin
          d.alpha_stride = 32;
          name = "stride below twice the width";
        end
        3: begin
          d.alpha_addr = 64'hFF_FFFF_FFFF;
          d.alpha_stride = 24'hFF_FFFF;
          name = "every bit set";
        end
        4: begin
          d.alpha_addr = 0;
          d.alpha_stride = 0;
          name = "both zero";
        end
        5: begin
          d.alpha_stride = 1;
          name = "stride 1";
        end
        default: begin
          name = "valid alpha fields";
        end
      endcase
      test_frame(d, $sformatf("alpha off with %s", name));
    end
    finish_test("alpha fields ignored with the alpha bit clear");
  endtask

  // A driver written for release 1.0 never touches the alpha registers
  task automatic test_release10_descriptor();
    descriptor_t d;
    longint submit_cycle;
    longint start_cycle;
    int latency[2];
    $display("test release 1.0 descriptor");
    reset_block();
    for (int pass = 0; pass < 2; pass++) begin
      d = (pass == 0) ? make_descriptor(1920, 1080, 0, 10, 8, 170) :
          make_alpha_descriptor(1920, 1080, 0, 8, 171);
      frame_cycles = 40;
      program_descriptor(d);
      submit_cycle = -1;
      start_cycle  = -1;
      fork
        axil_write(SUBMIT, 32'd1);
        for (int cycle = 0; cycle < 100 && start_cycle < 0; cycle++) begin
          @(negedge clk);
          if (u_dut.submit_write && submit_cycle < 0) submit_cycle = cycle;
          if (frame_start) start_cycle = cycle;
        end
      join
      latency[pass] = int'(start_cycle - submit_cycle);
      if (submit_cycle < 0 || start_cycle < 0) begin
        $display("FAIL: pass %0d: submit at %0d, start at %0d", pass, submit_cycle, start_cycle);
        errors++;
      end
      wait_cycles(2);
      check_shadow(d);
      if (pass == 0 && (cfg_alpha_addr !== 0 || cfg_alpha_stride !== 0)) begin
        $display("FAIL: alpha fields of a release 1.0 descriptor are not zero");
        errors++;
      end
      wait_cycles(60);
      expect_result(d.tag, CODE_OK, 0, 0, "release 1.0 and alpha descriptors");
      axil_write(IRQ_STATUS, 32'h7);
    end
    $display("  submit to frame start: %0d cycles without alpha, %0d with alpha", latency[0],
             latency[1]);
    if (latency[0] != latency[1]) begin
      $display("FAIL: the alpha fields change the start latency");
      errors++;
    end
    write_alpha_fields(0, 0);
    finish_test("release 1.0 descriptor");
  endtask

  // Queue descriptors that switch alpha on and off, then run them back to back
  task automatic test_alpha_queue();
    descriptor_t queued[8];
    descriptor_t d;
    bit seen;
    $display("test queued descriptors switching alpha");
    frame_cycles = 30;
    axil_write(CONTROL, 32'h2);
    for (int i = 0; i < 8; i++) begin
      d = make_alpha_descriptor(64 + 32 * i, 48, i % 2, 1 << (i % 4), 180 + i);
      d.alpha = (i % 3) != 1;
      if (i == 5) begin
        d.alpha_stride = 32;
      end
      if (i == 4) begin
        d.alpha_addr = d.alpha_addr + 4;
      end
      queued[i] = d;
      submit(d);
    end
    expect_read(STATUS, 32'h0000_0805, "eight queued");

    // Overwrite the staging registers so only the queue holds the descriptors
    write_alpha_fields(64'hFF_FFFF_FFFF, 32'hFFFF_FFFF);
    axil_write(FORMAT, 32'h0100_0000);
    axil_write(CONTROL, 32'h0);
    for (int i = 0; i < 8; i++) begin
      if (!expected_valid(queued[i])) begin
        continue;
      end
      wait_frame_start(300, seen);
      if (!seen) begin
        $display("FAIL: queued descriptor %0d did not start", i);
        errors++;
        break;
      end
      for (int cycle = 0; cycle < 20; cycle++) begin
        wait_cycles(1);
        check_shadow(queued[i]);
      end
    end
    wait_cycles(100);
    for (int i = 0; i < 8; i++) begin
      expect_result(queued[i].tag, expected_valid(queued[i]) ? CODE_OK : CODE_INVALID, 0, 0,
                    $sformatf("queued alpha descriptor %0d", i));
    end
    axil_write(IRQ_STATUS, 32'h7);
    write_alpha_fields(0, 0);
    finish_test("queued descriptors switching alpha");
  endtask

  task automatic test_reset_mid_frame();
    bit seen;
    int starts;
    $display("test reset in the middle of a frame");
    frame_cycles = 2000;
    submit(make_descriptor(128, 64, 0, 10, 2, 800));
    submit(make_descriptor(128, 64, 0, 10, 2, 801));
    wait_frame_start(200, seen);
    wait_cycles(10);
    starts = frame_starts;
    rst = 1'b1;
    wait_cycles(3);

    // Present a read in the last reset cycle, so the first cycle after reset takes it
    araddr  = ID;
    arvalid = 1'b1;
    rst     = 1'b0;
    @(posedge clk);
    if (!arready) begin
      $display("FAIL: read not accepted in the first cycle after reset");
      errors++;
    end
    while (!arready) @(posedge clk);
    #1;
    arvalid = 1'b0;
    rready  = 1'b1;
    @(posedge clk);
    while (!rvalid) @(posedge clk);
    if (rdata != ID_VALUE) begin
      $display("FAIL: id after reset %h", rdata);
      errors++;
    end
    #1;
    rready = 1'b0;
    expect_read(STATUS, 32'h1, "empty after reset");
    expect_read(TAG, 0, "staging cleared");
    wait_cycles(100);
    if (frame_starts != starts) begin
      $display("FAIL: a frame started after reset");
      errors++;
    end
    finish_test("reset in the middle of a frame");
  endtask

  task automatic test_abort_units_idle();
    bit seen;
    $display("test abort while every unit reports idle");
    frame_cycles  = 1000;
    flush_cycles  = 0;
    idle_in_frame = 1'b1;
    submit(make_descriptor(128, 64, 0, 10, 2, 650));
    wait_frame_start(200, seen);
    wait_cycles(10);
    axil_write(CONTROL, 32'h1);
    wait_cycles(20);
    idle_in_frame = 1'b0;
    expect_result(650, CODE_ABORTED, 0, 0, "abort with idle units");
    axil_write(IRQ_STATUS, 32'h7);
    finish_test("abort while every unit reports idle");
  endtask

  task automatic test_stop_after_submit();
    int starts;
    $display("test stop written right after a submit");
    frame_cycles = 20;
    starts = frame_starts;
    submit(make_descriptor(128, 64, 0, 10, 2, 660));
    axil_write(CONTROL, 32'h2);
    wait_cycles(100);
    if (frame_starts != starts) begin
      $display("FAIL: frame started after stop was written");
      errors++;
    end
    expect_read(STATUS, 32'h0000_0101, "descriptor held by stop");
    axil_write(CONTROL, 32'h0);
    wait_cycles(80);
    expect_result(660, CODE_OK, 0, 0, "after stop clears");
    axil_write(IRQ_STATUS, 32'h7);
    finish_test("stop written right after a submit");
  endtask

  // Line a held submit up with the start of the head of a full queue
  task automatic test_submit_at_start();
    bit seen;
    bit met;
    longint submit_cycle;
    longint start_cycle;
    logic [31:0] status;
    logic [31:0] error_bits;
    $display("test submit in the cycle a full queue starts its head");
    met = 0;
    for (int offset = 0; offset < 24; offset++) begin
      reset_block();
      frame_cycles = 1_000_000;
      submit(make_descriptor(64, 32, 0, 10, 1, 900));
      wait_frame_start(200, seen);
      for (int i = 0; i < 8; i++) begin
        submit(make_descriptor(64, 32, 0, 10, 1, 901 + i));
      end
      program_descriptor(make_descriptor(64, 32, 0, 10, 1, 909));

      // Park the submit behind an unanswered write
      awaddr  = TAG;
      wdata   = 909;
      wstrb   = 4'hF;
      awvalid = 1'b1;
      wvalid  = 1'b1;
      bready  = 1'b0;
      @(posedge clk);
      while (!(awready && wready)) @(posedge clk);
      #1;
      awaddr = SUBMIT;
      wdata  = 1;
      @(posedge clk);
      while (!(awready && wready)) @(posedge clk);
      #1;
      awvalid = 1'b0;
      wvalid = 1'b0;

      // Finish the frame, then release the response after the offset
      submit_cycle = -1;
      start_cycle = -1;
      finish_now = 1'b1;
      for (int cycle = 0; cycle < 60; cycle++) begin
        @(negedge clk);
        if (u_dut.submit_write && submit_cycle < 0) submit_cycle = cycle;
        if (u_dut.descriptor_start && start_cycle < 0) start_cycle = cycle;
        if (cycle == 1) finish_now = 1'b0;
        if (cycle == offset) bready = 1'b1;
      end
      #1;
      bready = 1'b0;
      if (submit_cycle < 0 || start_cycle < 0) begin
        $display("FAIL: offset %0d: submit at %0d, start at %0d", offset, submit_cycle,
                 start_cycle);
        errors++;
      end
      if (submit_cycle == start_cycle) met = 1;
      axil_read(STATUS, status);
      axil_read(ERROR, error_bits);
      if (submit_cycle < start_cycle) begin
        if (error_bits != 32'h1 || status[11:8] != 7) begin
          $display("FAIL: offset %0d, early submit: error %h, %0d queued", offset, error_bits,
                   status[11:8]);
          errors++;
        end
      end else begin
        if (error_bits != 32'h0 || status[11:8] != 8) begin
          $display("FAIL: offset %0d, submit at start %0d/%0d: error %h, %0d queued", offset,
                   submit_cycle, start_cycle, error_bits, status[11:8]);
          errors++;
        end
      end
    end
    if (!met) begin
      $display("FAIL: submit and start never met");
      errors++;
    end
    reset_block();
    finish_test("submit in the cycle a full queue starts its head");
  endtask

  // With stop set, fill the queue, then clear stop in cycle T so that the head loads, and
  // place a submit of a ninth descriptor so that it takes effect in cycle T + offset. A submit
  // during the load and the check waits until the head leaves the queue, and is then taken
  // with seven queued, so all nine descriptors run.
  task automatic test_submit_in_load();
    bit met_wait;
    bit queued;
    longint clear_cycle;
    longint submit_cycle;
    longint start_cycle;
    int tag;
    logic [31:0] error_bits;
    $display("test submit while the head of a full queue loads");
    met_wait = 0;
    for (int offset = 3; offset < 30; offset++) begin
      reset_block();
      frame_cycles = 10;
      tag = 3200 + 10 * offset;
      axil_write(CONTROL, 32'h2);
      for (int i = 0; i < 8; i++) begin
        submit(make_descriptor(64, 32, 0, 10, 1, tag + i));
      end
      program_descriptor(make_descriptor(64, 32, 0, 10, 1, tag + 8));

      // Clear stop with its response held, then hold the submit behind it
      awaddr  = CONTROL;
      wdata   = 0;
      wstrb   = 4'hF;
      awvalid = 1'b1;
      wvalid  = 1'b1;
      bready  = 1'b0;
      @(posedge clk);
      while (!(awready && wready)) @(posedge clk);
      #1;
      awvalid = 1'b0;
      wvalid = 1'b0;
      clear_cycle = -1;
      submit_cycle = -1;
      start_cycle = -1;
      queued = 0;
      for (int cycle = 0; cycle < 80; cycle++) begin
        @(negedge clk);
        if (u_dut.write_go && u_dut.write_word == CONTROL[11:2]) clear_cycle = cycle;
        if (u_dut.submit_write && submit_cycle < 0) submit_cycle = cycle;
        if (u_dut.descriptor_start && start_cycle < 0) start_cycle = cycle;
        if (clear_cycle >= 0 && cycle == clear_cycle + 1) begin
          awaddr  = SUBMIT;
          wdata   = 1;
          awvalid = 1'b1;
          wvalid  = 1'b1;
        end
        if (clear_cycle >= 0 && cycle == clear_cycle + 2) begin
          queued  = u_dut.u_regs.aw_held_reg && u_dut.u_regs.w_held_reg;
          awvalid = 1'b0;
          wvalid  = 1'b0;
        end
        bready = (clear_cycle >= 0 && cycle >= clear_cycle + offset - 1);
      end
      bready = 1'b0;
      if (clear_cycle < 0 || submit_cycle < 0 || start_cycle < 0 || !queued) begin
        $display("FAIL: offset %0d: clear at %0d, submit held %0d at %0d, start at %0d", offset,
                 clear_cycle, queued, submit_cycle, start_cycle);
        errors++;
      end else if (submit_cycle < start_cycle) begin
        $display("FAIL: offset %0d: submit at T+%0d took effect before the head left at T+%0d",
                 offset, submit_cycle - clear_cycle, start_cycle - clear_cycle);
        errors++;
      end
      if (submit_cycle > clear_cycle + offset) met_wait = 1;
      axil_read(ERROR, error_bits);
      if (error_bits != 32'h0) begin
        $display("FAIL: offset %0d: submit at T+%0d refused, error %h", offset,
                 submit_cycle - clear_cycle, error_bits);
        errors++;
      end
      for (int i = 0; i < 9; i++) begin
        wait_result(100);
        expect_result(tag + i, CODE_OK, 0, 0, $sformatf("offset %0d, descriptor %0d", offset, i));
      end
      axil_write(IRQ_STATUS, 32'h7);
    end
    if (!met_wait) begin
      $display("FAIL: no submit waited for the head");
      errors++;
    end
    reset_block();
    finish_test("submit while the head of a full queue loads");
  endtask

  task automatic test_random(input int descriptors, input bit alpha, input bit fields = 0,
                             input bit proxy = 0);
    descriptor_t d;
    descriptor_t p;
    int unsigned expected_tags[$];
    int expected_codes[$];
    bit expected_proxy[$];
    int proxy_frames;
    logic [31:0] value;
    logic [31:0] status;
    int submitted;
    int checked;
    int interlaced_frames;
    int short_targets;
    if (proxy) begin
      $display("test random traffic with alpha, fields and the proxy, %0d descriptors", descriptors);
    end else if (fields) begin
      $display("test random traffic with alpha and fields, %0d descriptors", descriptors);
    end else if (alpha) begin
      $display("test random traffic with alpha, %0d descriptors", descriptors);
    end else begin
      $display("test random traffic, %0d descriptors", descriptors);
    end
    submitted = 0;
    checked = 0;
    interlaced_frames = 0;
    short_targets = 0;
    proxy_frames = 0;
    while (checked < descriptors) begin
      if (submitted < descriptors && next_random() % 3 != 0) begin
        d = make_descriptor(
            16 + next_random() % 4000,
            16 + next_random() % 2000,
            next_random() % 2,
            (next_random() % 2) ? 10 : 12,
            1 << (next_random() % 4),
            1000 + submitted
        );
        if (next_random() % 4 == 0) d.y_stride = 32;
        if (alpha) begin
          d.alpha = next_random() % 2;
          d.write_alpha = next_random() % 4 != 0;
          if (d.write_alpha) begin
            d.alpha_addr   = {next_random(), next_random()} & 64'hFF_FFFF_FFFF & ~64'(PLANE_ALIGN - 1);
            d.alpha_stride = ceil_div(2 * d.width, PLANE_ALIGN) * PLANE_ALIGN +
                PLANE_ALIGN * (next_random() % 3);
            case (next_random() % 6)
              0: d.alpha_addr = d.alpha_addr | 64'(1 << (next_random() % ALIGN_BITS));
              1: d.alpha_stride = d.alpha_stride | (1 << (next_random() % ALIGN_BITS));
              2: d.alpha_stride = PLANE_ALIGN * (next_random() % 4);
              default: begin
              end
            endcase
          end else begin
            d.alpha_addr   = staged_alpha_addr;
            d.alpha_stride = staged_alpha_stride;
          end
        end

        // Pick the field bits, and put a third of the targets around the smallest valid one
        if (fields) begin
          d.interlaced   = next_random() % 2;
          d.bottom_first = next_random() % 2;
          if (next_random() % 3 == 0) begin
            d.target = expected_offset(d) + next_random() % 3 - 1;
          end
        end

        // Ask for a proxy on half of them, with a proxy field out of its rule on some
        if (proxy && next_random() % 2 == 0) begin
          p = make_proxy_descriptor(d.width, d.height, d.chroma, d.slice_mbs, d.tag);
          d.proxy = 1;
          d.write_proxy = 1;
          d.proxy_y_addr = p.proxy_y_addr;
          d.proxy_cb_addr = p.proxy_cb_addr;
          d.proxy_cr_addr = p.proxy_cr_addr;
          d.proxy_alpha_addr = p.proxy_alpha_addr;
          d.proxy_y_stride = p.proxy_y_stride;
          d.proxy_c_stride = p.proxy_c_stride;
          d.proxy_out_addr = p.proxy_out_addr;
          d.proxy_out_size = p.proxy_out_size;
          d.proxy_index_addr = p.proxy_index_addr;
          d.proxy_target = p.proxy_target;
          case (next_random() % 8)
            0: d.proxy_target = expected_offset(proxy_frame(d)) + next_random() % 3 - 1;
            1: d.proxy_y_stride = d.proxy_y_stride | (1 << (next_random() % ALIGN_BITS));
            2: d.proxy_c_stride = PLANE_ALIGN * (next_random() % 3);
            3: d.proxy_alpha_addr = d.proxy_alpha_addr | 64'(1 << (next_random() % ALIGN_BITS));
            default: begin
            end
          endcase
        end
        frame_cycles = 5 + next_random() % 60;
        idle_lag = next_random() % 4;
        axil_read(STATUS, status);
        program_descriptor(d);
        axil_read(STATUS, status);
        if (status[11:8] < 8) begin
          axil_write(SUBMIT, 1);
          expected_tags.push_back(d.tag);
          expected_codes.push_back(expected_valid(d) ? CODE_OK : CODE_INVALID);
          expected_proxy.push_back(expected_valid(d) && d.proxy);
          proxy_frames += int'(expected_valid(d) && d.proxy);
          submitted++;
          interlaced_frames += int'(d.interlaced);
          short_targets += int'(d.target < expected_offset(d));
        end
      end else begin
        axil_read(STATUS, status);
        if (status[3]) begin
          axil_read(RESULT, value);
          if (value[31:16] != 16'(expected_tags[0]) || value[3:0] != 4'(expected_codes[0]) ||
              value[5] != expected_proxy[0]) begin
            $display("FAIL: random result %h, expected tag %0d code %0d proxy %0d", value,
                     expected_tags[0], expected_codes[0], expected_proxy[0]);
            errors++;
          end
          void'(expected_tags.pop_front());
          void'(expected_codes.pop_front());
          void'(expected_proxy.pop_front());
          axil_write(RESULT_POP, 1);
          checked++;
        end else if (submitted == descriptors) begin
          wait_cycles(20);
        end
      end
    end
    idle_lag = 0;
    if (fields) begin
      $display("  %0d interlaced, %0d with a target below the data offset", interlaced_frames,
               short_targets);
    end
    if (proxy) begin
      $display("  %0d valid proxy descriptors", proxy_frames);
    end
    expect_read(ERROR, 0, "no errors in random traffic");
    axil_write(IRQ_STATUS, 32'h7);
    finish_test(
        proxy ? "random traffic with alpha, fields and the proxy" :
        fields ? "random traffic with alpha and fields" :
                alpha ? "random traffic with alpha" : "random traffic");
  endtask

  // Interlaced descriptors

  function automatic descriptor_t make_field_descriptor(
      input int unsigned width, input int unsigned height, input int unsigned slice_mbs,
      input bit bottom_first, input int unsigned tag);
    descriptor_t d;
    d = make_descriptor(width, height, 0, 10, slice_mbs, tag);
    d.interlaced = 1;
    d.bottom_first = bottom_first;
    return d;
  endfunction

  task automatic test_field_bits();
    descriptor_t d;
    bit seen;
    $display("test interlaced and bottom-field-first bits");
    axil_write(FORMAT, 32'h0200_0000);
    expect_read(FORMAT, 32'h0200_0000, "interlaced bit alone");
    axil_write(FORMAT, 32'h0400_0000);
    expect_read(FORMAT, 32'h0400_0000, "bottom-field-first bit reads back without interlace");
    axil_write(FORMAT, 32'h0600_0000);
    expect_read(FORMAT, 32'h0600_0000, "both field bits");
    axil_write(FORMAT, 32'h0000_0000, 4'b0111);
    expect_read(FORMAT, 32'h0600_0000, "field bits kept without byte 3");
    axil_write(FORMAT, 32'hF1FF_FFFF, 4'b1000);
    expect_read(FORMAT, 32'h0100_0000, "byte 3 clears the field bits and sets alpha");
    axil_write(FORMAT, 32'h0000_0000);

    // Reset in the middle of an interlaced frame clears staging and shadow
    frame_cycles = 2000;
    d = make_field_descriptor(64, 33, 1, 1, 1050);
    submit(d);
    wait_frame_start(200, seen);
    wait_cycles(2);
    check_shadow(d);
    axil_write(FORMAT, 32'h0600_0000);
    reset_block();
    expect_read(FORMAT, 32'h0, "format after reset");
    expect_read(STATUS, 32'h1, "empty after reset");
    if (cfg_interlaced !== 1'b0 || cfg_bottom_first !== 1'b0 || cfg_first_slices !== 18'd0) begin
      $display("FAIL: field outputs after reset: %0d %0d %0d", cfg_interlaced, cfg_bottom_first,
               cfg_first_slices);
      errors++;
    end
    finish_test("interlaced and bottom-field-first bits");
  endtask

  task automatic test_field_frames();
    descriptor_t d;
    $display("test interlaced frame geometry");
    d = make_field_descriptor(8192, 16, 1, 0, 1060);
    test_frame(d, "8192x16 interlaced, single-macroblock slices", 2, 1, 1024, 512, 2208);
    d = make_descriptor(8192, 16, 0, 10, 1, 1061);
    test_frame(d, "8192x16 progressive, single-macroblock slices", 1, 1, 512, 0, 1184);
    d = make_field_descriptor(64, 33, 1, 0, 1062);
    test_frame(d, "H = 33 top field first", 3, 2, 12, 8, 192);
    d = make_field_descriptor(64, 33, 1, 1, 1063);
    test_frame(d, "H = 33 bottom field first", 3, 1, 12, 4, 192);
    d = make_field_descriptor(8192, 4320, 1, 0, 1064);
    test_frame(d, "8192x4320 interlaced, single-macroblock slices", 270, 135, 138240, 69120,
               276640);
    d = make_field_descriptor(8192, 4320, 1, 1, 1065);
    test_frame(d, "8192x4320 interlaced, bottom field first", 270, 135, 138240, 69120, 276640);
    d = make_field_descriptor(8192, 4289, 1, 1, 1066);
    test_frame(d, "8192x4289 bottom field first, short first field", 269, 134, 137728, 68608,
               275616);
    d = make_field_descriptor(8192, 4289, 1, 0, 1067);
    test_frame(d, "8192x4289 top field first", 269, 135, 137728, 69120, 275616);
    d = make_field_descriptor(1920, 1072, 8, 0, 1068);
    test_frame(d, "1920x1072 interlaced, one row more than progressive", 68, 34, 1020, 510, 2208);
    d = make_descriptor(1920, 1072, 0, 10, 8, 1069);
    test_frame(d, "1920x1072 progressive", 67, 67, 1005, 0, 2176);
    d = make_field_descriptor(1917, 1079, 2, 1, 1070);
    d.chroma = 1;
    d.depth = 12;
    d.c_stride = ceil_div(2 * 1917, PLANE_ALIGN) * PLANE_ALIGN;
    test_frame(d, "odd size 4:4:4 interlaced, bottom field first", 68, 34, 4080, 2040, 8320);
    d = make_field_descriptor(16, 16, 1, 0, 1071);
    test_frame(d, "smallest interlaced picture", 2, 1, 2, 1, 192);
    d = make_field_descriptor(64, 34, 1, 0, 1072);
    test_frame(d, "H = 34, two rows per field", 4, 2, 16, 8, 192);
    d = make_field_descriptor(64, 17, 1, 1, 1073);
    test_frame(d, "H = 17 bottom field first", 2, 1, 8, 4, 192);
    finish_test("interlaced frame geometry");
  endtask

  // The interlaced data_offset decides the smallest valid TARGET and OUT_SIZE
  task automatic test_field_target();
    descriptor_t d;
    int starts;
    $display("test byte target of interlaced frames");
    d = make_field_descriptor(8192, 16, 1, 0, 1080);
    d.target = 2208;
    d.out_size = 2208;
    test_frame(d, "interlaced target and output size at 2208", 2, 1, 1024, 512, 2208);
    d = make_descriptor(8192, 16, 0, 10, 1, 1081);
    d.target = 1184;
    d.out_size = 1184;
    d.bottom_first = 1;
    test_frame(d, "bottom-field-first bit alone, target at 1184", 1, 1, 512, 0, 1184);
    d = make_descriptor(8192, 16, 0, 10, 1, 1082);
    d.target = 2207;
    d.out_size = 2207;
    test_frame(d, "progressive target at 2207", 1, 1, 512, 0, 1184);

    starts = frame_starts;
    for (int rule = 0; rule < 8; rule++) begin
      d = make_field_descriptor(8192, 16, 1, rule % 2, 1090 + rule);
      case (rule)
        0, 1: d.target = 2207;
        2, 3: d.out_size = 2207;
        4: begin
          d.height = 33;
          d.width = 64;
          d.y_stride = 128;
          d.c_stride = 64;
          d.target = 191;
        end
        5: d.height = 15;
        6: d.height = 4321;
        default: d.y_stride = 2 * 8192 - 32;
      endcase
      if (expected_valid(d)) begin
        $display("FAIL: interlaced rule %0d left the descriptor valid", rule);
        errors++;
      end
      submit(d);
      wait_cycles(30);
      expect_result(d.tag, CODE_INVALID, 0, 0, $sformatf("invalid interlaced rule %0d", rule));
    end
    if (frame_starts != starts) begin
      $display("FAIL: an invalid interlaced descriptor started a frame");
      errors++;
    end
    d = make_descriptor(8192, 16, 0, 10, 1, 1098);
    d.bottom_first = 1;
    d.target = 1183;
    submit(d);
    wait_cycles(30);
    expect_result(d.tag, CODE_INVALID, 0, 0, "bottom-field-first bit alone, target at 1183");
    axil_write(IRQ_STATUS, 32'h7);
    finish_test("byte target of interlaced frames");
  endtask

  // A descriptor with the field bits clear, or with only bit 26, starts exactly as before
  task automatic test_field_latency();
    descriptor_t d;
    longint submit_cycle;
    longint start_cycle;
    int latency[4];
    $display("test start latency of interlaced descriptors");
    reset_block();
    for (int pass = 0; pass < 4; pass++) begin
      d = make_descriptor(1920, 1080, 0, 10, 8, 1100 + pass);
      d.interlaced = (pass >= 2);
      d.bottom_first = (pass % 2 == 1);
      frame_cycles = 40;
      program_descriptor(d);
      submit_cycle = -1;
      start_cycle  = -1;
      fork
        axil_write(SUBMIT, 32'd1);
        for (int cycle = 0; cycle < 100 && start_cycle < 0; cycle++) begin
          @(negedge clk);
          if (u_dut.submit_write && submit_cycle < 0) submit_cycle = cycle;
          if (frame_start) start_cycle = cycle;
        end
      join
      latency[pass] = int'(start_cycle - submit_cycle);
      if (submit_cycle < 0 || start_cycle < 0) begin
        $display("FAIL: pass %0d: submit at %0d, start at %0d", pass, submit_cycle, start_cycle);
        errors++;
      end
      wait_cycles(2);
      check_shadow(d);
      wait_cycles(60);
      expect_result(d.tag, CODE_OK, 0, 0, "field bit combinations");
      axil_write(IRQ_STATUS, 32'h7);
    end
    $display("  submit to frame start: %0d, %0d, %0d and %0d cycles", latency[0], latency[1],
             latency[2], latency[3]);
    if (latency[1] != latency[0] || latency[2] != latency[0] || latency[3] != latency[0]) begin
      $display("FAIL: the field bits change the start latency");
      errors++;
    end
    finish_test("start latency of interlaced descriptors");
  endtask

  // Queue descriptors that switch between progressive and interlaced, then run them
  task automatic test_field_queue();
    descriptor_t queued[8];
    descriptor_t d;
    bit seen;
    $display("test queued descriptors switching between progressive and interlaced");
    frame_cycles = 30;
    axil_write(CONTROL, 32'h2);
    for (int i = 0; i < 8; i++) begin
      d = make_descriptor(64 + 32 * i, (i % 3 == 0) ? 33 : 48 + i, i % 2, 10, 1 << (i % 4),
                          1110 + i);
      d.interlaced = (i % 2 == 1);
      d.bottom_first = (i % 4 >= 2);
      d.alpha = (i == 3);
      d.write_alpha = 1;
      d.alpha_addr = 64'h20_0000_0000 + 64'(i) * 64'h100;
      d.alpha_stride = ceil_div(2 * d.width, PLANE_ALIGN) * PLANE_ALIGN;
      if (i == 5) begin
        d.target = expected_offset(d) - 1;
      end
      if (i == 6) begin
        d.target = expected_offset(d);
      end
      queued[i] = d;
      submit(d);
    end
    expect_read(STATUS, 32'h0000_0805, "eight queued");

    // Overwrite the staging registers so only the queue holds the descriptors
    axil_write(FORMAT, 32'h0600_0000);
    axil_write(SIZE, 32'h0021_0040);
    axil_write(CONTROL, 32'h0);
    for (int i = 0; i < 8; i++) begin
      if (!expected_valid(queued[i])) begin
        continue;
      end
      wait_frame_start(300, seen);
      if (!seen) begin
        $display("FAIL: queued descriptor %0d did not start", i);
        errors++;
        break;
      end
      for (int cycle = 0; cycle < 20; cycle++) begin
        wait_cycles(1);
        check_shadow(queued[i]);
      end
    end
    wait_cycles(100);
    for (int i = 0; i < 8; i++) begin
      expect_result(queued[i].tag, expected_valid(queued[i]) ? CODE_OK : CODE_INVALID, 0, 0,
                    $sformatf("queued field descriptor %0d", i));
    end
    axil_write(IRQ_STATUS, 32'h7);
    axil_write(FORMAT, 32'h0);
    write_alpha_fields(0, 0);
    finish_test("queued descriptors switching between progressive and interlaced");
  endtask

  // Proxy descriptors

  function automatic descriptor_t make_proxy_descriptor(
      input int unsigned width, input int unsigned height, input int unsigned chroma,
      input int unsigned slice_mbs, input int unsigned tag);
    descriptor_t d;
    int unsigned proxy_width;
    int unsigned proxy_chroma;
    d = make_descriptor(width, height, chroma, 10, slice_mbs, tag);
    proxy_width = ceil_div(width, 2);
    proxy_chroma = (chroma == 1) ? proxy_width : ceil_div(proxy_width, 2);
    d.proxy = 1;
    d.write_proxy = 1;
    d.proxy_y_addr = 64'h31_0000_0000 + 64'(tag) * 64'h100_0000;
    d.proxy_cb_addr = d.proxy_y_addr + 64'h20_0000;
    d.proxy_cr_addr = d.proxy_y_addr + 64'h30_0000;
    d.proxy_alpha_addr = d.proxy_y_addr + 64'h50_0000;
    d.proxy_y_stride = ceil_div(2 * proxy_width, PLANE_ALIGN) * PLANE_ALIGN + PLANE_ALIGN * (tag % 2);
    d.proxy_c_stride = ceil_div(2 * proxy_chroma, PLANE_ALIGN) * PLANE_ALIGN;
    d.proxy_out_addr = 64'h44_0000_0060 + 64'(tag) * 64'h10_0000;
    d.proxy_out_size = 32'h0040_0000 + tag;
    d.proxy_index_addr = 64'h55_0000_0020 + 64'(tag) * 64'h1_0000;
    d.proxy_target = 32'h0020_0000 + tag;
    return d;
  endfunction

  // Read the head result whole, compare every field and pop it
  task automatic expect_proxy_result(input int unsigned tag, input int code, input bit index_valid,
                                     input bit proxy_valid, input bit proxy_pass,
                                     input logic [31:0] bytes, input logic [31:0] proxy_bytes,
                                     input string what);
    logic [31:0] value;
    logic [31:0] size;
    logic [31:0] proxy_size;
    axil_read(RESULT, value);
    axil_read(RESULT_BYTES, size);
    axil_read(RESULT_PROXY_BYTES, proxy_size);
    if (value !== {16'(tag), 9'd0, proxy_pass, proxy_valid, index_valid, 4'(code)}) begin
      $display("FAIL: %s: result %h, expected tag %0d code %0d bits %0d%0d%0d", what, value, tag,
               code, proxy_pass, proxy_valid, index_valid);
      errors++;
    end
    if (size !== bytes || proxy_size !== proxy_bytes) begin
      $display("FAIL: %s: result bytes %h and %h, expected %h and %h", what, size, proxy_size,
               bytes, proxy_bytes);
      errors++;
    end
    axil_write(RESULT_POP, 32'd1);
  endtask

  task automatic wait_result(input int limit);
    logic [31:0] status;
    for (int i = 0; i < limit; i++) begin
      axil_read(STATUS, status);
      if (status[3]) break;
    end
  endtask

  task automatic test_proxy_registers();
    logic [11:0] words[16];
    logic [31:0] masks[16];
    $display("test proxy registers");
    words = '{
        PROXY_Y_ADDR,
        PROXY_Y_ADDR + 4,
        PROXY_CB_ADDR,
        PROXY_CB_ADDR + 4,
        PROXY_CR_ADDR,
        PROXY_CR_ADDR + 4,
        PROXY_ALPHA_ADDR,
        PROXY_ALPHA_ADDR + 4,
        PROXY_Y_STRIDE,
        PROXY_C_STRIDE,
        PROXY_OUT_ADDR,
        PROXY_OUT_ADDR + 4,
        PROXY_OUT_SIZE,
        PROXY_INDEX_ADDR,
        PROXY_INDEX_ADDR + 4,
        PROXY_TARGET
    };
    masks = '{
        32'hFFFF_FFFF,
        32'hFF,
        32'hFFFF_FFFF,
        32'hFF,
        32'hFFFF_FFFF,
        32'hFF,
        32'hFFFF_FFFF,
        32'hFF,
        32'hFF_FFFF,
        32'hFF_FFFF,
        32'hFFFF_FFFF,
        32'hFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFF,
        32'hFFFF_FFFF
    };

    // Write every register, then read them all back, so that no two share a bit
    foreach (words[i]) begin
      axil_write(words[i], 32'hFFFF_FFFF);
      expect_read(words[i], masks[i], $sformatf("proxy register %h width", words[i]));
      axil_write(words[i], 32'h0);
    end
    foreach (words[i]) begin
      axil_write(words[i], (32'h1111_1111 * (i + 1)) ^ 32'h0102_0304);
    end
    foreach (words[i]) begin
      expect_read(words[i], ((32'h1111_1111 * (i + 1)) ^ 32'h0102_0304) & masks[i],
                  $sformatf("proxy register %h pattern", words[i]));
    end

    // Byte strobes, and byte 0 alone for a high address word
    axil_write(PROXY_TARGET, 32'hA5A5_A5A5, 4'b1010);
    expect_read(PROXY_TARGET, (((32'h1111_1111 * 16) ^ 32'h0102_0304) & 32'h00FF_00FF) |
                32'hA500_A500, "proxy target byte strobes");
    axil_write(PROXY_OUT_ADDR + 4, 32'hFFFF_FF3C, 4'b1110);
    expect_read(PROXY_OUT_ADDR + 4, ((32'h1111_1111 * 12) ^ 32'h0102_0304) & 32'hFF,
                "proxy out address high ignores bytes 3:1");
    foreach (words[i]) begin
      axil_write(words[i], 32'h0);
    end

    // FORMAT bit 27 alone
    axil_write(FORMAT, 32'h0800_0000);
    expect_read(FORMAT, 32'h0800_0000, "proxy bit alone");
    axil_write(FORMAT, 32'h0000_0000, 4'b0111);
    expect_read(FORMAT, 32'h0800_0000, "proxy bit kept without byte 3");
    axil_write(FORMAT, 32'h0);
    expect_read(RESULT_PROXY_BYTES, 32'h0, "no result, no proxy bytes");
    finish_test("proxy registers");
  endtask

  // Run both passes of one proxy descriptor and check each shadow and the result
  task automatic test_proxy_frame(input descriptor_t d, input string name, input int rows = -1,
                                  input int field_rows = -1, input int slices = -1,
                                  input int first_slices = -1, input int offset = -1);
    bit seen;
    int starts;
    int main_number;
    logic [31:0] status;
    $display("test %s", name);
    frame_cycles = 40;
    starts = frame_starts;
    if (!expected_valid(d)) begin
      $display("FAIL: %s is not a valid descriptor", name);
      errors++;
    end
    submit(d);
    wait_frame_start(200, seen);
    if (!seen) begin
      $display("FAIL: no main pass");
      errors++;
    end
    main_number = frame_number;
    wait_cycles(2);
    check_shadow(d);
    axil_read(STATUS, status);
    if (status[1:0] != 2'b10) begin
      $display("FAIL: status %h in the main pass", status);
      errors++;
    end
    wait_frame_start(300, seen);
    if (!seen) begin
      $display("FAIL: no proxy pass");
      errors++;
    end
    wait_cycles(2);
    check_shadow(proxy_frame(d));
    expect_geometry(rows, field_rows, slices, first_slices, offset, {name, ", proxy pass"});
    axil_read(STATUS, status);
    if (status[3:0] != 4'b0010) begin
      $display("FAIL: status %h in the proxy pass", status);
      errors++;
    end
    wait_result(100);
    if (frame_starts != starts + 2) begin
      $display("FAIL: %0d frame starts, expected two", frame_starts - starts);
      errors++;
    end
    expect_proxy_result(d.tag, CODE_OK, 1, 1, 0, 32'h1000 + 32'(main_number),
                        32'h1000 + 32'(main_number + 1), name);
    expect_read(STATUS, 32'h1, "idle after the proxy result");
    expect_read(IRQ_STATUS, 32'h1, "one done interrupt");
    axil_write(IRQ_STATUS, 32'h7);
    finish_test(name);
  endtask

  task automatic test_proxy_frames();
    descriptor_t d;
    $display("test proxy frames");
    d = make_proxy_descriptor(1920, 1080, 0, 8, 2000);
    test_proxy_frame(d, "proxy of 1080p, 960x540", 34, 34, 272, 0, 704);
    d = make_proxy_descriptor(32, 32, 0, 1, 2001);
    test_proxy_frame(d, "proxy of the smallest picture, 16x16", 1, 1, 1, 0, 192);
    d = make_proxy_descriptor(33, 33, 0, 1, 2002);
    test_proxy_frame(d, "proxy of 33x33, 17x17");
    d = make_proxy_descriptor(35, 33, 1, 2, 2003);
    test_proxy_frame(d, "proxy of 35x33 4:4:4, 18x17");
    d = make_proxy_descriptor(8192, 4320, 0, 1, 2004);
    test_proxy_frame(d, "proxy of 8192x4320, 4096x2160", 135, 135, 34560, 0, 69280);
    d = make_proxy_descriptor(64, 34, 0, 1, 2005);
    d.interlaced = 1;
    test_proxy_frame(d, "interlaced H = 34, proxy fields of 9 and 9", 2, 1, 4, 2, 192);
    d = make_proxy_descriptor(64, 34, 0, 1, 2006);
    d.interlaced = 1;
    d.bottom_first = 1;
    test_proxy_frame(d, "interlaced H = 34, bottom field first", 2, 1, 4, 2, 192);
    d = make_proxy_descriptor(1920, 1082, 0, 8, 2007);
    d.interlaced = 1;
    test_proxy_frame(d, "interlaced H = 1082, proxy of 542 lines");
    for (int height = 64; height < 68; height++) begin
      for (int field = 0; field < 2; field++) begin
        d = make_proxy_descriptor(100, height, height % 2, 2, 2010 + 2 * height + field);
        d.interlaced = field;
        test_proxy_frame(d, $sformatf("proxy of 100x%0d, %s", height, field ? "interlaced" :
                                      "progressive"));
      end
    end
    d = make_proxy_descriptor(1917, 1079, 1, 4, 2008);
    d.alpha = 1;
    d.write_alpha = 1;
    d.alpha_addr = 64'hE1_0000_0000;
    d.alpha_stride = ceil_div(2 * 1917, PLANE_ALIGN) * PLANE_ALIGN;
    d.proxy_alpha_addr = 64'hE2_0000_0040;
    test_proxy_frame(d, "proxy with alpha, odd size 4:4:4");
    d.proxy_target = expected_offset(proxy_frame(d));
    d.proxy_out_size = expected_offset(proxy_frame(d));
    d.tag = 2009;
    test_proxy_frame(d, "proxy target and buffer at the proxy data offset");
    write_alpha_fields(0, 0);
  endtask

  task automatic test_proxy_invalid();
    descriptor_t d;
    descriptor_t base;
    int starts;
    $display("test invalid proxy fields");
    base = make_proxy_descriptor(1920, 1080, 0, 8, 2100);
    base.alpha_addr = 64'hE1_0000_0000;
    base.alpha_stride = 2 * 1920;
    base.write_alpha = 1;
    starts = frame_starts;
    for (int rule = 0; rule < 22; rule++) begin
      d = base;
      d.tag = 2101 + rule;
      case (rule)
        0: d.width = 31;
        1: d.height = 31;
        2: begin
          d.width = 31;
          d.height = 31;
        end
        3: d.proxy_y_addr = d.proxy_y_addr + 16;
        4: d.proxy_cb_addr = d.proxy_cb_addr + 1;
        5: d.proxy_cr_addr = d.proxy_cr_addr + 8;
        6: d.proxy_out_addr = d.proxy_out_addr + 4;
        7: d.proxy_index_addr = d.proxy_index_addr + 2;
        8: d.proxy_y_stride = d.proxy_y_stride + 16;
        9: d.proxy_c_stride = d.proxy_c_stride + 1;
        10: d.proxy_y_stride = 2 * 960 - 32;
        11: d.proxy_c_stride = 960 - 32;
        12: begin
          d.chroma = 1;
          d.c_stride = 2 * 1920;
          d.proxy_c_stride = 2 * 960 - 32;
        end
        13: d.proxy_target = expected_offset(proxy_frame(d)) - 1;
        14: d.proxy_out_size = expected_offset(proxy_frame(d)) - 1;
        15: begin
          d.alpha = 1;
          d.proxy_alpha_addr = d.proxy_alpha_addr + 16;
        end
        16: d.proxy_target = 0;
        17: d.proxy_out_size = 0;
        18: d.proxy_y_stride = 0;
        19: begin
          d.interlaced = 1;
          d.width = 8192;
          d.y_stride = 2 * 8192;
          d.c_stride = 8192;
          d.proxy_y_stride = 2 * 4096;
          d.proxy_c_stride = 4096;
          d.height = 32;
          d.slice_mbs = 1;
          d.proxy_target = 1183;
        end
        20: begin
          d.proxy_y_addr = 64'h1F;
          d.proxy_target = 0;
        end
        default: begin
          d.y_stride = 32;
          d.proxy_y_stride = 32;
        end
      endcase
      if (expected_valid(d)) begin
        $display("FAIL: proxy rule %0d left the descriptor valid", rule);
        errors++;
      end
      submit(d);
      wait_cycles(40);
      expect_proxy_result(d.tag, CODE_INVALID, 0, 0, 0, 0, 0, $sformatf("invalid proxy rule %0d",
                                                                        rule));
    end
    if (frame_starts != starts) begin
      $display("FAIL: an invalid proxy descriptor started a frame");
      errors++;
    end
    expect_read(IRQ_STATUS, 32'h3, "invalid proxy sets done and error");
    axil_write(IRQ_STATUS, 32'h7);

    // The smallest valid cases of the same rules
    d = base;
    d.tag = 2130;
    d.width = 32;
    d.height = 32;
    d.proxy_y_stride = PLANE_ALIGN;
    d.proxy_c_stride = PLANE_ALIGN;
    d.proxy_target = 192;
    d.proxy_out_size = 192;
    d.proxy_alpha_addr = d.proxy_alpha_addr + 4;
    test_proxy_frame(d, "proxy at 32x32 with the smallest strides and sizes, alpha address ignored");
    d = base;
    d.tag = 2131;
    d.interlaced = 1;
    d.width = 8192;
    d.y_stride = 2 * 8192;
    d.c_stride = 8192;
    d.proxy_y_stride = 2 * 4096;
    d.proxy_c_stride = 4096;
    d.height = 32;
    d.slice_mbs = 1;
    d.proxy_target = 1184;
    d.proxy_out_size = 1184;
    test_proxy_frame(d, "interlaced 8192x32, proxy target at 1184", 2, 1, 512, 256, 1184);
    write_alpha_fields(0, 0);
    finish_test("invalid proxy fields");
  endtask

  // With bit 27 clear every proxy field is ignored, and the descriptor runs one pass in the
  // cycles of a descriptor written before the proxy existed
  task automatic test_proxy_ignored();
    descriptor_t d;
    longint submit_cycle;
    longint start_cycle;
    longint end_cycle;
    longint push_cycle;
    longint copy_cycles;
    int latency[3];
    int result_lag[3];
    int copy_length[3];
    int starts;
    $display("test proxy fields ignored with the proxy bit clear");
    reset_block();
    for (int pass = 0; pass < 3; pass++) begin
      d = make_proxy_descriptor(1920, 1080, 0, 8, 2200 + pass);
      d.proxy = (pass == 2);
      d.write_proxy = (pass != 0);
      if (pass == 1) begin
        d.proxy_y_addr = 64'hFF_FFFF_FFFF;
        d.proxy_y_stride = 24'hFF_FFFF;
        d.proxy_c_stride = 1;
        d.proxy_target = 0;
        d.proxy_out_size = 0;
        d.proxy_index_addr = 64'h3;
      end
      frame_cycles = 40;
      starts = frame_starts;
      program_descriptor(d);
      submit_cycle = -1;
      start_cycle = -1;
      end_cycle = -1;
      push_cycle = -1;
      copy_cycles = 0;
      fork
        axil_write(SUBMIT, 32'd1);
        for (int cycle = 0; cycle < 400 && push_cycle < 0; cycle++) begin
          @(negedge clk);
          if (u_dut.submit_write && submit_cycle < 0) submit_cycle = cycle;
          if (u_dut.copy_active) copy_cycles++;
          if (frame_start && start_cycle < 0) start_cycle = cycle;
          if (u_dut.u_frame.frame_end) end_cycle = cycle;
          if (u_dut.result_push) push_cycle = cycle;
        end
      join
      latency[pass] = int'(start_cycle - submit_cycle);
      result_lag[pass] = int'(push_cycle - end_cycle);
      copy_length[pass] = int'(copy_cycles);
      if (submit_cycle < 0 || start_cycle < 0 || push_cycle < 0) begin
        $display("FAIL: pass %0d: submit at %0d, start at %0d, result at %0d", pass, submit_cycle,
                 start_cycle, push_cycle);
        errors++;
      end
      if (frame_starts != starts + (pass == 2 ? 2 : 1)) begin
        $display("FAIL: pass %0d: %0d frame starts", pass, frame_starts - starts);
        errors++;
      end
      if (pass < 2) begin
        expect_result(d.tag, CODE_OK, 0, 0, "proxy fields ignored");
      end else begin
        expect_proxy_result(d.tag, CODE_OK, 1, 1, 0, 32'h1000 + 32'(frame_number - 1),
                            32'h1000 + 32'(frame_number), "proxy descriptor");
      end
      axil_write(IRQ_STATUS, 32'h7);
    end
    $display("  submit to frame start: %0d, %0d and %0d cycles (proxy registers zero, set, proxy)",
             latency[0], latency[1], latency[2]);
    $display("  queue copy: %0d, %0d and %0d cycles", copy_length[0], copy_length[1],
             copy_length[2]);
    if (latency[1] != latency[0] || result_lag[1] != result_lag[0] ||
        copy_length[1] != copy_length[0] || result_lag[0] != 0 || copy_length[0] != 6) begin
      $display("FAIL: proxy fields change the cycles of a descriptor without the proxy bit");
      errors++;
    end
    if (copy_length[2] != 8) begin
      $display("FAIL: a proxy descriptor copies %0d words", copy_length[2]);
      errors++;
    end
    finish_test("proxy fields ignored with the proxy bit clear");
  endtask

  // An error of the main pass ends the descriptor as before, without a proxy pass
  task automatic test_proxy_main_error(input int code, input string name);
    bit seen;
    int starts;
    $display("test %s", name);
    frame_cycles = 400;
    flush_cycles = 7;
    inject_code = (code == CODE_ABORTED) ? CODE_OK : code;
    inject_at = 50;
    inject_proxy_only = 1'b0;
    starts = frame_starts;
    submit(make_proxy_descriptor(256, 128, 0, 4, 2300 + code));
    wait_frame_start(200, seen);
    if (code == CODE_ABORTED) begin
      wait_cycles(30);
      axil_write(CONTROL, 32'h1);
    end
    wait_cycles(150);
    if (frame_starts != starts + 1) begin
      $display("FAIL: %0d frame starts after an error in the main pass", frame_starts - starts);
      errors++;
    end
    expect_proxy_result(2300 + code, code, 0, 0, 0, 0, 0, name);
    expect_read(STATUS, 32'h1, "idle");
    axil_write(IRQ_STATUS, 32'h7);
    inject_code = CODE_OK;
    finish_test(name);
  endtask

  // An error, abort or stop of the proxy pass keeps the main index valid
  task automatic test_proxy_pass_error(input int code, input bit stop, input string name);
    bit seen;
    int starts;
    int main_number;
    $display("test %s", name);
    frame_cycles = 300;
    flush_cycles = 7;
    inject_code = (code == CODE_ABORTED) ? CODE_OK : code;
    inject_at = 40;
    inject_proxy_only = 1'b1;
    starts = frame_starts;
    axil_write(CONTROL, 32'h2);
    submit(make_proxy_descriptor(256, 128, 0, 4, 2310 + code + 10 * stop));
    submit(make_descriptor(256, 128, 0, 10, 4, 2330 + code + 10 * stop));
    axil_write(CONTROL, 32'h0);
    wait_frame_start(200, seen);
    main_number = frame_number;
    wait_frame_start(400, seen);
    if (!seen) begin
      $display("FAIL: no proxy pass");
      errors++;
    end
    if (code == CODE_ABORTED) begin
      wait_cycles(30);
      axil_write(CONTROL, stop ? 32'h2 : 32'h1);
    end
    wait_cycles(120);
    expect_proxy_result(2310 + code + 10 * stop, code, 1, 0, 1, 32'h1000 + 32'(main_number), 0,
                        name);
    if (stop) begin
      wait_cycles(50);
      if (frame_starts != starts + 2) begin
        $display("FAIL: a frame started while stopped");
        errors++;
      end
      expect_read(STATUS, 32'h0000_0101, "stopped and idle with one queued");
      axil_write(CONTROL, 32'h0);
    end
    inject_code = CODE_OK;
    wait_frame_start(200, seen);
    wait_result(200);
    expect_result(2330 + code + 10 * stop, CODE_OK, 0, 0, "next descriptor");
    axil_write(IRQ_STATUS, 32'h7);
    inject_proxy_only = 1'b0;
    finish_test(name);
  endtask

  // Sweep an abort or stop from the last cycles of the main pass to the first cycles of
  // the proxy pass: the main frame completes unless the event came first, and the proxy
  // pass ends with code 4 either way
  task automatic test_proxy_cancel(input bit stop, input string name);
    bit seen;
    int starts;
    int main_number;
    longint done_cycle;
    longint event_cycle;
    longint proxy_start;
    bit in_load;
    longint load_cycles[$];
    bit met[5];
    logic [31:0] status;
    $display("test %s", name);
    met = '{default: 0};
    for (int offset = 0; offset < 22; offset++) begin
      reset_block();
      frame_cycles = 30;
      idle_lag = 3;
      starts = frame_starts;
      axil_write(CONTROL, 32'h2);
      submit(make_proxy_descriptor(128, 64, 0, 2, 2400 + offset));
      submit(make_descriptor(128, 64, 0, 10, 2, 2450 + offset));
      axil_write(CONTROL, 32'h0);
      wait_frame_start(200, seen);
      main_number = frame_number;

      // Park the control write behind an unanswered write
      awaddr  = IRQ_ENABLE;
      wdata   = 0;
      wstrb   = 4'hF;
      awvalid = 1'b1;
      wvalid  = 1'b1;
      bready  = 1'b0;
      @(posedge clk);
      while (!(awready && wready)) @(posedge clk);
      #1;
      awaddr = CONTROL;
      wdata  = stop ? 32'h2 : 32'h1;
      @(posedge clk);
      while (!(awready && wready)) @(posedge clk);
      #1;
      awvalid = 1'b0;
      wvalid = 1'b0;

      // Release the response so that the control write takes effect around the main done
      done_cycle = -1;
      event_cycle = -1;
      proxy_start = -1;
      load_cycles.delete();
      for (int cycle = 0; cycle < frame_cycles + 40; cycle++) begin
        @(negedge clk);
        if (frame_done && done_cycle < 0) done_cycle = cycle;
        if (u_dut.write_go && u_dut.write_word == CONTROL[11:2]) begin
          event_cycle = cycle;
        end
        if (u_dut.proxy_loading) load_cycles.push_back(cycle);
        if (frame_start && cfg_proxy_frame && proxy_start < 0) proxy_start = cycle;
        if (cycle == frame_cycles - 8 + offset) bready = 1'b1;
      end
      #1;
      bready = 1'b0;
      wait_cycles(80);
      if (event_cycle < 0) begin
        $display("FAIL: offset %0d: the control write never took effect", offset);
        errors++;
        continue;
      end

      // Classify the event against the main pass's completion and the proxy start, by their
      // cycles at the ports: abort and stop in the cycle of their write, the completion two
      // cycles before frame_done
      if (done_cycle >= 0) done_cycle -= 2;
      in_load = 0;
      foreach (load_cycles[i]) begin
        if (load_cycles[i] == event_cycle) in_load = 1;
      end
      if (done_cycle < 0 || event_cycle < done_cycle) begin
        met[0] = 1;
        expect_proxy_result(2400 + offset, CODE_ABORTED, 0, 0, 0, 0, 0, "event before done");
      end else begin
        if (in_load) met[3] = 1;
        else if (event_cycle == done_cycle) met[1] = 1;
        else if (proxy_start < 0) met[2] = 1;
        else met[4] = 1;
        if (proxy_start >= 0 && proxy_start > event_cycle) begin
          $display("FAIL: offset %0d: proxy pass started after the event", offset);
          errors++;
        end
        expect_proxy_result(2400 + offset, CODE_ABORTED, 1, 0, 1, 32'h1000 + 32'(main_number), 0,
                            $sformatf("event %0d cycles after done", event_cycle - done_cycle));
      end

      // Stop holds the next descriptor with the idle bit up, abort lets it run
      axil_read(STATUS, status);
      if (stop) begin
        if (status !== 32'h0000_0101) begin
          $display("FAIL: offset %0d: status %h after stop", offset, status);
          errors++;
        end
        if (frame_starts != starts + 1 + int'(proxy_start >= 0)) begin
          $display("FAIL: offset %0d: a frame started while stopped", offset);
          errors++;
        end
        axil_write(CONTROL, 32'h0);
        wait_cycles(80);
      end
      expect_result(2450 + offset, CODE_OK, 0, 0, "descriptor after the event");
      axil_write(IRQ_STATUS, 32'h7);
    end
    idle_lag = 0;
    if (!met[0] || !met[1] || !met[2] || !met[3] || !met[4]) begin
      $display("FAIL: cases met: before done %0d, at done %0d, between %0d, shadow load %0d, proxy pass %0d",
               met[0], met[1], met[2], met[3], met[4]);
      errors++;
    end
    reset_block();
    finish_test(name);
  endtask

  // Busy holds from the main pass's start to the result, the load of the proxy shadow included
  task automatic test_proxy_busy();
    bit seen;
    logic [31:0] status;
    int samples;
    $display("test busy across both passes");
    frame_cycles = 30;
    idle_lag = 2;
    samples = 0;
    submit(make_proxy_descriptor(128, 64, 0, 2, 2500));
    wait_frame_start(200, seen);
    for (int i = 0; i < 200; i++) begin
      axil_read(STATUS, status);
      if (status[3]) break;
      samples++;
      if (status[1:0] != 2'b10) begin
        $display("FAIL: status %h before the result", status);
        errors++;
      end
    end
    $display("  %0d status reads before the result", samples);
    idle_lag = 0;
    expect_proxy_result(2500, CODE_OK, 1, 1, 0, 32'h1000 + 32'(frame_number - 1),
                        32'h1000 + 32'(frame_number), "busy across both passes");
    axil_write(IRQ_STATUS, 32'h7);
    finish_test("busy across both passes");
  endtask

  task automatic test_proxy_reset();
    bit seen;
    int starts;
    $display("test reset in the proxy pass");
    frame_cycles = 30;
    submit(make_proxy_descriptor(128, 64, 0, 2, 2600));
    wait_frame_start(200, seen);
    frame_cycles = 2000;
    wait_frame_start(200, seen);
    if (!seen || !cfg_proxy_frame) begin
      $display("FAIL: no proxy pass");
      errors++;
    end
    submit(make_proxy_descriptor(128, 64, 0, 2, 2601));
    wait_cycles(10);
    starts = frame_starts;
    rst = 1'b1;
    wait_cycles(3);

    // Present a read in the last reset cycle, so the first cycle after reset takes it
    araddr  = STATUS;
    arvalid = 1'b1;
    rst     = 1'b0;
    @(posedge clk);
    if (!arready) begin
      $display("FAIL: read not accepted in the first cycle after reset");
      errors++;
    end
    while (!arready) @(posedge clk);
    #1;
    arvalid = 1'b0;
    rready  = 1'b1;
    @(posedge clk);
    while (!rvalid) @(posedge clk);
    if (rdata != 32'h1) begin
      $display("FAIL: status after reset %h", rdata);
      errors++;
    end
    #1;
    rready = 1'b0;
    if (cfg_proxy !== 1'b0 || cfg_proxy_frame !== 1'b0 || cfg_proxy_y_addr !== 40'd0) begin
      $display("FAIL: proxy outputs after reset");
      errors++;
    end
    expect_read(RESULT, 0, "no result after reset");
    expect_read(RESULT_PROXY_BYTES, 0, "no proxy bytes after reset");
    expect_read(PROXY_Y_ADDR, 0, "proxy staging cleared");
    expect_read(FORMAT, 0, "format cleared");
    wait_cycles(100);
    if (frame_starts != starts) begin
      $display("FAIL: a frame started after reset");
      errors++;
    end
    frame_cycles = 40;
    finish_test("reset in the proxy pass");
  endtask

  // Queue descriptors that switch the proxy on, off and on, with interlace and alpha
  task automatic test_proxy_queue();
    descriptor_t queued[8];
    descriptor_t d;
    bit seen;
    $display("test queued descriptors switching the proxy");
    frame_cycles = 30;
    axil_write(CONTROL, 32'h2);
    for (int i = 0; i < 8; i++) begin
      d = make_proxy_descriptor(64 + 32 * i, (i % 3 == 0) ? 33 : 48 + i, i % 2, 1 << (i % 4),
                                2700 + i);
      d.proxy = (i % 3) != 1;
      d.interlaced = (i % 4) >= 2;
      d.bottom_first = (i % 2);
      d.alpha = (i == 2) || (i == 5);
      d.write_alpha = 1;
      d.alpha_addr = 64'h20_0000_0000 + 64'(i) * 64'h100;
      d.alpha_stride = ceil_div(2 * d.width, PLANE_ALIGN) * PLANE_ALIGN;
      if (i == 6) d.proxy_target = expected_offset(proxy_frame(d)) - 1;
      if (i == 7) d.proxy_y_stride = 32;
      queued[i] = d;
      submit(d);
    end
    expect_read(STATUS, 32'h0000_0805, "eight queued");

    // Overwrite the staging registers so only the queue holds the descriptors
    write_proxy_fields(make_descriptor(16, 16, 0, 10, 1, 0));
    axil_write(FORMAT, 32'h0E00_0000);
    axil_write(CONTROL, 32'h0);
    for (int i = 0; i < 8; i++) begin
      if (!expected_valid(queued[i])) begin
        continue;
      end
      wait_frame_start(300, seen);
      if (!seen) begin
        $display("FAIL: queued descriptor %0d did not start", i);
        errors++;
        break;
      end
      for (int cycle = 0; cycle < 20; cycle++) begin
        wait_cycles(1);
        check_shadow(queued[i]);
      end
      if (queued[i].proxy) begin
        wait_frame_start(300, seen);
        if (!seen) begin
          $display("FAIL: queued descriptor %0d ran no proxy pass", i);
          errors++;
          break;
        end
        for (int cycle = 0; cycle < 20; cycle++) begin
          wait_cycles(1);
          check_shadow(proxy_frame(queued[i]));
        end
      end
    end
    wait_cycles(100);
    for (int i = 0; i < 8; i++) begin
      logic [31:0] value;
      axil_read(RESULT, value);
      if (!expected_valid(queued[i])) begin
        if (value !== {16'(queued[i].tag), 12'd0, 4'(CODE_INVALID)}) begin
          $display("FAIL: queued proxy descriptor %0d: result %h", i, value);
          errors++;
        end
      end else if (value !== {16'(queued[i].tag), 9'd0, 1'b0, queued[i].proxy, 1'b1, 4'd0}) begin
        $display("FAIL: queued proxy descriptor %0d: result %h", i, value);
        errors++;
      end
      axil_write(RESULT_POP, 32'd1);
    end
    axil_write(IRQ_STATUS, 32'h7);
    axil_write(FORMAT, 32'h0);
    write_alpha_fields(0, 0);
    finish_test("queued descriptors switching the proxy");
  endtask

  // Planes 32 bytes off a 64-byte boundary: invalid on the three-lane build and valid on the
  // two-lane builds. Output buffers and index tables keep the 32-byte rule on both.
  task automatic test_plane_alignment();
    descriptor_t base;
    descriptor_t alpha_base;
    descriptor_t proxy_base;
    descriptor_t d;
    string name;
    int starts;
    $display("test plane alignment, %0d bytes on this build", PLANE_ALIGN);
    expect_read(CONFIG, CONFIG_VALUE, "config");
    axil_write(CONFIG, ~CONFIG_VALUE);
    expect_read(CONFIG, CONFIG_VALUE, "config after a write");
    finish_test("config register");

    base = make_descriptor(1920, 1080, 0, 10, 8, 3000);
    alpha_base = make_alpha_descriptor(1920, 1080, 0, 8, 3000);
    alpha_base.alpha_addr = 64'hE2_0000_0000;
    alpha_base.alpha_stride = 2 * 1920;
    proxy_base = make_proxy_descriptor(1920, 1080, 0, 8, 3000);
    proxy_base.proxy_y_stride = 2 * 960;
    for (int rule = 0; rule < 11; rule++) begin
      case (rule)
        0: begin
          d = base;
          d.y_stride = d.y_stride + 32;
          name = "Y_STRIDE";
        end
        1: begin
          d = base;
          d.c_stride = d.c_stride + 32;
          name = "C_STRIDE";
        end
        2: begin
          d = base;
          d.y_addr = d.y_addr + 32;
          name = "Y_ADDR";
        end
        3: begin
          d = base;
          d.cb_addr = d.cb_addr + 32;
          name = "CB_ADDR";
        end
        4: begin
          d = base;
          d.cr_addr = d.cr_addr + 32;
          name = "CR_ADDR";
        end
        5: begin
          d = alpha_base;
          d.alpha_stride = d.alpha_stride + 32;
          name = "ALPHA_STRIDE";
        end
        6: begin
          d = alpha_base;
          d.alpha_addr = d.alpha_addr + 32;
          name = "ALPHA_ADDR";
        end
        7: begin
          d = proxy_base;
          d.proxy_y_stride = d.proxy_y_stride + 32;
          name = "PROXY_Y_STRIDE";
        end
        8: begin
          d = proxy_base;
          d.proxy_c_stride = d.proxy_c_stride + 32;
          name = "PROXY_C_STRIDE";
        end
        9: begin
          d = proxy_base;
          d.proxy_y_addr = d.proxy_y_addr + 32;
          name = "PROXY_Y_ADDR";
        end
        default: begin
          d = proxy_base;
          d.alpha = 1;
          d.alpha_addr = alpha_base.alpha_addr;
          d.alpha_stride = alpha_base.alpha_stride;
          d.write_alpha = 1;
          d.proxy_alpha_addr = d.proxy_alpha_addr + 32;
          name = "PROXY_ALPHA_ADDR with alpha";
        end
      endcase
      d.tag = 3001 + rule;
      name = {name, " 32 bytes off a 64-byte boundary"};
      if (PLANE_ALIGN == 64) begin
        if (expected_valid(d)) begin
          $display("FAIL: %s left the descriptor valid", name);
          errors++;
        end
        starts = frame_starts;
        submit(d);
        wait_cycles(40);
        expect_proxy_result(d.tag, CODE_INVALID, 0, 0, 0, 0, 0, name);
        if (frame_starts != starts) begin
          $display("FAIL: %s started a frame", name);
          errors++;
        end
        expect_read(IRQ_STATUS, 32'h3, "invalid sets done and error");
        axil_write(IRQ_STATUS, 32'h7);
        finish_test({name, " is invalid"});
      end else if (d.proxy) begin
        test_proxy_frame(d, {name, " is valid"});
      end else begin
        test_frame(d, {name, " is valid"});
      end
    end

    // Fields that the rule does not cover, or that their enable bit leaves out
    for (int rule = 0; rule < 5; rule++) begin
      case (rule)
        0: begin
          d = base;
          d.out_addr = 64'hAB_0000_0020;
          d.index_addr = 64'hCD_0000_0060;
          name = "OUT_ADDR and INDEX_ADDR 32 bytes off a 64-byte boundary";
        end
        1: begin
          d = proxy_base;
          d.proxy_out_addr = 64'h44_0000_0020;
          d.proxy_index_addr = 64'h55_0000_0060;
          name = "PROXY_OUT_ADDR and PROXY_INDEX_ADDR 32 bytes off a 64-byte boundary";
        end
        2: begin
          d = alpha_base;
          d.alpha = 0;
          d.alpha_addr = d.alpha_addr + 32;
          d.alpha_stride = d.alpha_stride + 32;
          name = "alpha fields 32 bytes off with the alpha bit clear";
        end
        3: begin
          d = proxy_base;
          d.proxy = 0;
          d.proxy_y_addr = d.proxy_y_addr + 32;
          d.proxy_y_stride = d.proxy_y_stride + 32;
          d.proxy_c_stride = d.proxy_c_stride + 32;
          name = "proxy fields 32 bytes off with the proxy bit clear";
        end
        default: begin
          d = proxy_base;
          d.proxy_alpha_addr = d.proxy_alpha_addr + 32;
          name = "PROXY_ALPHA_ADDR 32 bytes off with the alpha bit clear";
        end
      endcase
      d.tag = 3020 + rule;
      if (d.proxy) begin
        test_proxy_frame(d, name);
      end else begin
        test_frame(d, name);
      end
    end
    write_alpha_fields(0, 0);
  endtask

  initial begin
    rng = 32'h1234_5678;
    passed = 0;
    failed = 0;
    errors = 0;
    frame_cycles = 40;
    flush_cycles = 5;
    idle_lag = 0;
    inject_code = CODE_OK;
    inject_at = 0;
    inject_proxy_only = 1'b0;
    done_on_control = 1'b0;
    idle_in_frame = 1'b0;
    finish_now = 1'b0;
    pulse_read = 1'b0;
    pulse_write = 1'b0;
    pulse_overflow = 1'b0;
    count_source = 0;
    region_active = '0;
    staged_alpha_addr = 0;
    staged_alpha_stride = 0;
    frame_number = 0;
    frame_starts = 0;
    flushes = 0;
    frame_bytes = 0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awaddr = 0;
    wdata = 0;
    wstrb = 0;
    araddr = 0;
    rst = 1'b1;
    wait_cycles(5);
    rst = 1'b0;
    wait_cycles(1);

    test_reset_values();
    test_register_access();
    test_partial_strobes();
    test_frame(make_descriptor(1920, 1080, 0, 10, 8, 7), "one 1080p frame");
    test_frame(make_descriptor(3840, 2160, 1, 12, 4, 8), "one 4K 4:4:4 frame");
    test_frame(make_descriptor(1917, 1079, 0, 10, 2, 9), "odd size frame");
    test_invalid();
    test_limits();
    test_queue_full();
    test_result_full();
    test_flush(CODE_READ_ERROR, "read error");
    test_flush(CODE_WRITE_ERROR, "write error");
    test_flush(CODE_OVERFLOW, "overflow");
    test_flush(CODE_ABORTED, "abort");
    test_abort_idle();
    test_abort_at_done();
    test_event_order("abort in the cycle the frame completes", 32'h1, 0, NONE, NONE, NONE,
                     CODE_OK);
    test_event_order("abort one cycle after the frame completes", 32'h1, -1, NONE, NONE, NONE,
                     CODE_OK);
    test_event_order("abort one cycle before the frame completes", 32'h1, 1, NONE, NONE, NONE,
                     CODE_ABORTED);
    test_event_order("stop in the cycle the frame completes", 32'h2, 0, NONE, NONE, NONE, CODE_OK);
    test_event_order("stop one cycle before the frame completes", 32'h2, 1, NONE, NONE, NONE,
                     CODE_ABORTED);
    test_event_order("abort with a read error of the same cycle", 32'h1, NONE, 0, NONE, NONE,
                     CODE_READ_ERROR);
    test_event_order("abort one cycle after a read error", 32'h1, NONE, -1, NONE, NONE,
                     CODE_READ_ERROR);
    test_event_order("abort one cycle before a read error", 32'h1, NONE, 1, NONE, NONE,
                     CODE_ABORTED);
    test_event_order("abort with a write error of the same cycle", 32'h1, NONE, NONE, 0, NONE,
                     CODE_WRITE_ERROR);
    test_event_order("stop with a write error of the same cycle", 32'h2, NONE, NONE, 0, NONE,
                     CODE_WRITE_ERROR);
    test_event_order("abort with an overflow of the same cycle", 32'h1, NONE, NONE, NONE, 0,
                     CODE_OVERFLOW);
    test_event_order("read and write error of the same cycle", 32'h0, NONE, 0, 0, NONE,
                     CODE_READ_ERROR);
    test_event_order("write error one cycle before a read error", 32'h0, NONE, 1, 0, NONE,
                     CODE_WRITE_ERROR);
    test_event_order("write error on the response of the frame header", 32'h0, 0, NONE, 0, NONE,
                     CODE_WRITE_ERROR);
    test_stop_active();
    test_pop_empty();
    test_activity();
    test_activity_counters(1, NUM_REGIONS);
    test_activity_counters(2, NUM_REGIONS_SMALL);
    test_alpha_frames();
    test_alpha_invalid();
    test_alpha_ignored();
    test_alpha_queue();
    test_abort_units_idle();
    test_stop_after_submit();
    test_random(60, 0);
    test_random(60, 1);
    test_submit_at_start();
    test_submit_in_load();
    test_release10_descriptor();
    test_reset_mid_frame();
    test_field_bits();
    test_field_frames();
    test_field_target();
    test_field_latency();
    test_field_queue();
    test_random(60, 1, 1);
    test_proxy_registers();
    test_proxy_frames();
    test_proxy_invalid();
    test_proxy_ignored();
    test_proxy_main_error(CODE_READ_ERROR, "read error in the main pass of a proxy descriptor");
    test_proxy_main_error(CODE_WRITE_ERROR, "write error in the main pass of a proxy descriptor");
    test_proxy_main_error(CODE_OVERFLOW, "overflow in the main pass of a proxy descriptor");
    test_proxy_main_error(CODE_ABORTED, "abort in the main pass of a proxy descriptor");
    test_proxy_pass_error(CODE_READ_ERROR, 0, "read error in the proxy pass");
    test_proxy_pass_error(CODE_WRITE_ERROR, 0, "write error in the proxy pass");
    test_proxy_pass_error(CODE_OVERFLOW, 0, "overflow in the proxy pass");
    test_proxy_pass_error(CODE_ABORTED, 0, "abort in the proxy pass");
    test_proxy_pass_error(CODE_ABORTED, 1, "stop in the proxy pass");
    test_event_order("abort in the cycle the main pass completes", 32'h1, 0, NONE, NONE, NONE,
                     CODE_ABORTED, 1);
    test_event_order("abort one cycle after the main pass completes", 32'h1, -1, NONE, NONE, NONE,
                     CODE_ABORTED, 1);
    test_event_order("abort one cycle before the main pass completes", 32'h1, 1, NONE, NONE, NONE,
                     CODE_ABORTED, 1);
    test_event_order("stop in the cycle the main pass completes", 32'h2, 0, NONE, NONE, NONE,
                     CODE_ABORTED, 1);
    test_event_order("write error and abort as the main pass completes", 32'h1, 0, NONE, 0, NONE,
                     CODE_WRITE_ERROR, 1);
    test_proxy_cancel(0, "abort around the end of the main pass");
    test_proxy_cancel(1, "stop around the end of the main pass");
    test_proxy_busy();
    test_proxy_queue();
    test_proxy_reset();
    test_plane_alignment();
    test_random(80, 1, 1, 1);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "FAIL");
    end
    $finish;
  end

  // Give up on a hang. Count cycles, as the testbench has no timescale and a
  // delay in ms would run for billions of cycles.
  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "FAIL: timeout");
  end

endmodule
