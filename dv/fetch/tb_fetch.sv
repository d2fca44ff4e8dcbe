// Tile fetch testbench

module tb_fetch
  import tb_fetch_pkg::*;
#(
    parameter int AXI_DATA_W = 256,
    parameter int MAX_SLICE_MB = 8,
    parameter int NUM_LANES = 2,
    parameter int SEED = 1
);

  localparam int RD_DATA_W = (NUM_LANES == 3) ? 512 : AXI_DATA_W;
  localparam int BEAT_SAMPLES = RD_DATA_W / 16;
  localparam int BEAT_BYTES = RD_DATA_W / 8;
  localparam int ROW_LINES = (NUM_LANES == 3) ? 3 : 1;
  localparam int LINE_W = 16 * 12;
  localparam int ROW_W = ROW_LINES * LINE_W;

  // Plane addresses and strides keep the alignment that the register block checks
  localparam int PLANE_ALIGN = (RD_DATA_W == 512) ? 64 : 32;
  localparam int GATE_HOLD = 8;
  localparam logic [39:0] PLANE_SPACING = 40'h01_0000_0000;

  // Clock, reset and frame controls
  logic                  clk;
  logic                  rst;
  logic                  flush;
  logic                  gate_en;
  logic                  active;
  logic                  idle;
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
  logic                  read_error;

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

  rsl_fetch #(
      .MAX_WIDTH   (8192),
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .AXI_DATA_W  (AXI_DATA_W),
      .NUM_LANES   (NUM_LANES)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .flush           (flush),
      .gate_en         (gate_en),
      .active          (active),
      .idle            (idle),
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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // Clock enable as the power controller gives it: open in reset and flush,
  // one cycle late on activity, closed a few cycles after the fetch goes quiet
  int   quiet_cycles;
  logic gate_reg;
  always @(posedge clk) begin
    if (rst) begin
      quiet_cycles <= 0;
      gate_reg     <= 1'b1;
    end else begin
      quiet_cycles <= active ? 0 : (quiet_cycles < GATE_HOLD ? quiet_cycles + 1 : quiet_cycles);
      gate_reg     <= active || (quiet_cycles < GATE_HOLD);
    end
  end
  assign gate_en = gate_reg || rst || flush;

  // Frame geometry seen by the slave and the expected-beat generator
  int          pic_width;
  int          pic_height;
  int          planes;
  int          plane_width      [4];
  logic [39:0] plane_base       [4];
  int          plane_stride     [4];

  // Fields in coded order, a progressive frame as one field of every line
  int          fields;
  int          line_step;
  int          field_parity     [2];
  int          field_height     [2];
  int          field_rows       [2];

  // AXI read memory
  int          slave_latency;
  int          ar_ready_percent;
  int          r_valid_percent;
  logic        ar_block;
  int          inject_burst;
  logic        inject_alpha;
  int          inject_beat;
  logic [ 1:0] inject_resp;
  logic        clear_counts;
  int          bursts_accepted;
  int          alpha_bursts;
  int          beats_delivered;
  int          slave_errors;
  int          outstanding;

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
      .latency         (slave_latency),
      .ar_ready_percent(ar_ready_percent),
      .r_valid_percent (r_valid_percent),
      .ar_block        (ar_block),
      .inject_burst    (inject_burst),
      .inject_alpha    (inject_alpha),
      .inject_beat     (inject_beat),
      .inject_resp     (inject_resp),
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

  // Expected beats, written from the format's sample and block order. On three lanes a 4:4:4
  // beat holds the luma, Cb and Cr lines of one macroblock line, and every other beat one line
  // in slot 0 with slots 1 and 2 clear.
  typedef struct {
    logic [ROW_W-1:0] data;
    logic [31:0]      tag;
    logic [39:0]      place;
  } row_beat_t;

  row_beat_t expected[$];

  // Take line y of a field from its frame line, replicating the field's own last line
  function automatic int frame_line(int field, int y);
    int yy = (y < field_height[field]) ? y : field_height[field] - 1;
    return line_step * yy + field_parity[field];
  endfunction

  function automatic logic [11:0] sample_at(int plane, int field, int x, int y, bit depth12);
    int xx = (x < plane_width[plane]) ? x : plane_width[plane] - 1;
    int yy = frame_line(field, y);
    logic [15:0] c = container_at(plane_base[plane] + 40'(yy * plane_stride[plane] + 2 * xx), SEED);
    return depth12 ? c[11:0] : {c[9:0], 2'b00};
  endfunction

  function automatic logic [31:0] tag_of(bit chroma, int pair, bit last_pair, int col, int row,
                                         int mb_cols, int mb_rows, int slice_mbs);
    int group_start = (col / MAX_SLICE_MB) * MAX_SLICE_MB;
    int group_mbs = (mb_cols - group_start < MAX_SLICE_MB) ? mb_cols - group_start : MAX_SLICE_MB;
    int slices_per_row = (mb_cols + slice_mbs - 1) / slice_mbs;
    int first_slice = row * slices_per_row + group_start / slice_mbs;
    logic [31:0] tag = 32'd0;
    tag[0] = chroma;
    tag[2:1] = 2'(pair);
    tag[5:3] = 3'(col - group_start);
    tag[6] = last_pair;
    tag[7] = (col == group_start + group_mbs - 1);
    tag[8] = (row == mb_rows - 1) && (group_start + group_mbs == mb_cols);
    tag[12:9] = 4'(group_mbs);
    tag[30:13] = 18'(first_slice);
    return tag;
  endfunction

  // Place of a beat for the proxy: plane, line, macroblock, tile end, field and the picture's
  // last line and column inside the macroblock row and proxy tile. A proxy tile is the fetch
  // tile, but at most 256 samples wide.
  localparam int PROXY_TILE_SAMPLES = (RD_DATA_W >= 256) ? 256 : 16 * BEAT_SAMPLES;
  localparam int PROXY_MBS = PROXY_TILE_SAMPLES / 16;

  function automatic logic [39:0] place_of(int plane, bit chroma444, bit half, int line, int col,
                                           int field, int field_row);
    int mb_cols = (pic_width + 15) / 16;
    int tile_mbs = (plane == 1 && !chroma444) ? 2 * PROXY_MBS : PROXY_MBS;
    int tile_start = (col / tile_mbs) * PROXY_TILE_SAMPLES;
    int lines_left = field_height[field] - 16 * field_row;
    int columns_left = plane_width[plane] - tile_start;
    bit tile_end = (line == 15) && (plane != 1 || !chroma444 || half) &&
        ((col % tile_mbs == tile_mbs - 1) || (col == mb_cols - 1));
    logic [39:0] place = 40'd0;
    place[0] = (plane == 1);
    place[1] = half;
    place[5:2] = 4'(line);
    place[15:6] = 10'(col);
    place[16] = (col == mb_cols - 1);
    place[17] = tile_end;
    place[26:18] = 9'(field_row);
    place[27] = 1'(field_parity[field]);
    place[31:28] = 4'(lines_left > 16 ? 15 : lines_left - 1);
    place[39:32] = 8'(columns_left > PROXY_TILE_SAMPLES ? PROXY_TILE_SAMPLES - 1 : columns_left - 1);
    return place;
  endfunction

  // Expected alpha lines, in the alpha scan of the bitstream format
  row_beat_t alpha_expected[$];

  function automatic logic [11:0] alpha_at(int field, int x, int y, bit depth12);
    int xx = (x < pic_width) ? x : pic_width - 1;
    int yy = frame_line(field, y);
    logic [15:0] c = container_at(plane_base[3] + 40'(yy * plane_stride[3] + 2 * xx), SEED);
    return depth12 ? c[11:0] : {2'b00, c[9:0]};
  endfunction

  function automatic logic [31:0] alpha_tag_of(int line, int col, int row, int mb_cols, int mb_rows,
                                               int slice_mbs);
    int group_start = (col / MAX_SLICE_MB) * MAX_SLICE_MB;
    int group_mbs = (mb_cols - group_start < MAX_SLICE_MB) ? mb_cols - group_start : MAX_SLICE_MB;
    int slices_per_row = (mb_cols + slice_mbs - 1) / slice_mbs;
    logic [31:0] tag = 32'd0;
    tag[3:0] = 4'(line);
    tag[4] = (col % slice_mbs == 0);
    tag[5] = (col % slice_mbs == slice_mbs - 1) || (col == mb_cols - 1);
    tag[6] = (col == group_start + group_mbs - 1);
    tag[7] = (row == mb_rows - 1) && (group_start + group_mbs == mb_cols);
    tag[25:8] = 18'(row * slices_per_row + col / slice_mbs);
    return tag;
  endfunction

  task automatic build_alpha_expected(bit depth12, int slice_mbs);
    int mb_cols = (pic_width + 15) / 16;
    int mb_rows = field_rows[0] + field_rows[1];
    int row = 0;
    row_beat_t line;
    alpha_expected.delete();
    for (int field = 0; field < fields; field++) begin
      for (int field_row = 0; field_row < field_rows[field]; field_row++) begin
        for (int col = 0; col < mb_cols; col++) begin
          for (int y = 0; y < 16; y++) begin
            line.data = '0;
            for (int i = 0; i < 16; i++) begin
              line.data[i*12+:12] = alpha_at(field, 16 * col + i, 16 * field_row + y, depth12);
            end
            line.tag = alpha_tag_of(y, col, row, mb_cols, mb_rows, slice_mbs);
            line.place = place_of(3, 1'b0, 1'b0, y, col, field, field_row);
            alpha_expected.push_back(line);
          end
        end
        row++;
      end
    end
  endtask

  task automatic build_expected(bit chroma444, bit depth12, int slice_mbs);
    int mb_cols = (pic_width + 15) / 16;
    int mb_rows = field_rows[0] + field_rows[1];
    int row = 0;
    bit triple = (NUM_LANES == 3) && chroma444;
    row_beat_t beat;
    expected.delete();
    for (int field = 0; field < fields; field++) begin
      for (int field_row = 0; field_row < field_rows[field]; field_row++) begin
        int top = 16 * field_row;
        for (int col = 0; col < mb_cols; col++) begin
          for (int y = 0; y < 16; y++) begin
            beat.data = '0;
            for (int i = 0; i < 16; i++) begin
              beat.data[i*12+:12] = sample_at(0, field, 16 * col + i, top + y, depth12);
              if (triple) begin
                beat.data[LINE_W+i*12+:12] = sample_at(1, field, 16 * col + i, top + y, depth12);
                beat.data[2*LINE_W+i*12+:12] = sample_at(2, field, 16 * col + i, top + y, depth12);
              end
            end
            beat.tag = tag_of(0, y / 8, 0, col, row, mb_cols, mb_rows, slice_mbs);
            beat.place = place_of(0, chroma444, 1'b0, y, col, field, field_row);
            expected.push_back(beat);
          end
          if (triple) begin
            continue;
          end else if (!chroma444) begin
            for (int y = 0; y < 16; y++) begin
              beat.data = '0;
              for (int i = 0; i < 8; i++) begin
                beat.data[i*12+:12] = sample_at(1, field, 8 * col + i, top + y, depth12);
                beat.data[(8+i)*12+:12] = sample_at(2, field, 8 * col + i, top + y, depth12);
              end
              beat.tag = tag_of(1, y / 8, y / 8 == 1, col, row, mb_cols, mb_rows, slice_mbs);
              beat.place = place_of(1, chroma444, 1'b0, y, col, field, field_row);
              expected.push_back(beat);
            end
          end else begin
            for (int pair = 0; pair < 4; pair++) begin
              for (int l = 0; l < 8; l++) begin
                int y = (pair / 2) * 8 + l;
                int x = 16 * col + (pair % 2) * 8;
                beat.data = '0;
                for (int i = 0; i < 8; i++) begin
                  beat.data[i*12+:12] = sample_at(1, field, x + i, top + y, depth12);
                  beat.data[(8+i)*12+:12] = sample_at(2, field, x + i, top + y, depth12);
                end
                beat.tag = tag_of(1, pair, pair == 3, col, row, mb_cols, mb_rows, slice_mbs);
                beat.place = place_of(1, chroma444, 1'(pair % 2), y, col, field, field_row);
                expected.push_back(beat);
              end
            end
          end
        end
        row++;
      end
    end
  endtask

  // Expected bursts of each plane in walk order: one per tile line, split at 4 KB
  typedef struct {
    logic [39:0] addr;
    int          len;
  } burst_want_t;

  burst_want_t bursts_wanted            [4] [$];
  int          first_field_bursts;
  int          first_field_alpha_bursts;
  int          second_field_bursts      [4];

  task automatic build_bursts();
    first_field_bursts = 0;
    first_field_alpha_bursts = 0;
    for (int p = 0; p < 4; p++) begin
      int line_beats = (plane_width[p] + BEAT_SAMPLES - 1) / BEAT_SAMPLES;
      int tiles = (line_beats + 15) / 16;
      bursts_wanted[p].delete();
      if (p >= planes) continue;
      for (int field = 0; field < fields; field++) begin
        for (int field_row = 0; field_row < field_rows[field]; field_row++) begin
          for (int tile = 0; tile < tiles; tile++) begin
            int beats = (line_beats - 16 * tile < 16) ? line_beats - 16 * tile : 16;
            for (int l = 0; l < 16 && 16 * field_row + l < field_height[field]; l++) begin
              int line = line_step * (16 * field_row + l) + field_parity[field];
              logic [39:0] addr = plane_base[p] + 40'(line * plane_stride[p]) +
                  40'(tile * 16 * BEAT_BYTES);
              int room = (4096 - int'(addr[11:0])) / BEAT_BYTES;
              if (room < beats) begin
                bursts_wanted[p].push_back('{addr, room - 1});
                bursts_wanted[p].push_back('{addr + 40'(room * BEAT_BYTES), beats - room - 1});
              end else begin
                bursts_wanted[p].push_back('{addr, beats - 1});
              end
            end
          end
        end
        if (field == 0) begin
          first_field_bursts += bursts_wanted[p].size();
          if (p == 3) first_field_alpha_bursts = bursts_wanted[p].size();
          second_field_bursts[p] = -bursts_wanted[p].size();
        end
      end
      second_field_bursts[p] += bursts_wanted[p].size();
    end
  endtask

  // Check that every plane has issued its whole first field
  function automatic bit first_field_issued();
    for (int p = 0; p < planes; p++) begin
      if (bursts_wanted[p].size() > second_field_bursts[p]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int field_of_line(int line);
    if (fields == 1) return 0;
    return (line % 2 == field_parity[0]) ? 0 : 1;
  endfunction

  // Check every address against its plane's next burst, and find the line of the failing burst
  int address_errors;
  int bursts_seen;
  int alpha_bursts_seen;
  int error_line;

  function automatic int plane_at(logic [39:0] addr);
    for (int p = 0; p < planes; p++) begin
      if (addr >= plane_base[p] && addr < plane_base[p] + PLANE_SPACING) return p;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (clear_counts) begin
      bursts_seen = 0;
      alpha_bursts_seen = 0;
    end
    if (!rst && arvalid && arready) begin
      int p;
      p = plane_at(araddr);
      if (p < 0 || bursts_wanted[p].size() == 0) begin
        address_errors++;
        if (address_errors <= 4)
          $display("  burst at %h, %0d beats, not expected", araddr, arlen + 1);
      end else begin
        burst_want_t want;
        want = bursts_wanted[p].pop_front();
        if (want.addr !== araddr || want.len != int'(arlen)) begin
          address_errors++;
          if (address_errors <= 4) begin
            $display("  plane %0d burst at %h, %0d beats, want %h, %0d beats", p, araddr,
                     arlen + 1, want.addr, want.len + 1);
          end
        end
      end
      if (p >= 0 && (inject_alpha ? (p == 3 && alpha_bursts_seen == inject_burst) :
                                    bursts_seen == inject_burst)) begin
        error_line = int'((araddr - plane_base[p]) / 40'(plane_stride[p]));
      end
      if (p == 3) alpha_bursts_seen++;
      bursts_seen++;
    end
  end

  // Output check with random backpressure, or paced to one beat every other cycle
  int     ready_percent;
  bit     row_pace;
  int     beats_checked;
  int     beat_errors;
  int     beats_unexpected;
  longint first_beat_cycle;
  longint last_beat_cycle;
  int     mark_beat;
  longint mark_cycle;
  int     window_first;
  int     window_last;
  longint window_first_cycle;
  longint window_last_cycle;

  always @(posedge clk) begin
    if (rst) begin
      row_ready <= 1'b0;
    end else begin
      if (row_pace) begin
        row_ready <= !(row_valid && row_ready);
      end else begin
        row_ready <= ($urandom_range(99) < ready_percent);
      end
      if (row_valid && row_ready) begin
        if (beats_checked == 0) first_beat_cycle = cycle;
        if (beats_checked == mark_beat) mark_cycle = cycle;
        if (beats_checked == window_first) window_first_cycle = cycle;
        if (beats_checked == window_last) window_last_cycle = cycle;
        last_beat_cycle = cycle;
        if (expected.size() == 0) begin
          beats_unexpected++;
          if (beats_unexpected <= 4) $display("  unexpected beat at cycle %0d", cycle);
        end else begin
          row_beat_t want;
          want = expected.pop_front();
          if (want.data !== row_data || want.tag !== row_tag || want.place !== row_place) begin
            beat_errors++;
            if (beat_errors <= 3) begin
              $display("  beat %0d at cycle %0d: tag %h want %h, place %h want %h", beats_checked,
                       cycle, row_tag, want.tag, row_place, want.place);
              $display("    got  %h", row_data);
              $display("    want %h", want.data);
            end
          end
        end
        beats_checked++;
      end
    end
  end

  // Alpha check, at most one line every two clocks as the alpha coder takes them
  bit     alpha_on;
  bit     alpha_hold;
  int     alpha_ready_percent;
  int     alpha_checked;
  int     alpha_errors;
  int     alpha_unexpected;
  longint last_alpha_cycle;

  always @(posedge clk) begin
    if (rst) begin
      alpha_ready <= 1'b0;
    end else begin
      if (!alpha_on) begin
        alpha_ready <= 1'b1;
      end else if (alpha_hold || (alpha_valid && alpha_ready)) begin
        alpha_ready <= 1'b0;
      end else begin
        alpha_ready <= ($urandom_range(99) < alpha_ready_percent);
      end
      if (alpha_valid && alpha_ready) begin
        last_alpha_cycle = cycle;
        if (!alpha_on || alpha_expected.size() == 0) begin
          alpha_unexpected++;
          if (alpha_unexpected <= 4) $display("  unexpected alpha line at cycle %0d", cycle);
        end else begin
          row_beat_t want;
          want = alpha_expected.pop_front();
          if (want.data !== alpha_data || want.tag !== alpha_tag || want.place !== alpha_place) begin
            alpha_errors++;
            if (alpha_errors <= 3) begin
              $display("  alpha line %0d at cycle %0d: tag %h want %h, place %h want %h",
                       alpha_checked, cycle, alpha_tag, want.tag, alpha_place, want.place);
              $display("    got  %h", alpha_data);
              $display("    want %h", want.data);
            end
          end
        end
        alpha_checked++;
      end
    end
  end

  // Test cases
  int passed;
  int failed;

  typedef struct {
    string name;
    int    width;
    int    height;
    bit    chroma444;
    bit    depth12;
    int    slice_log2;
    int    stride_pad;
    logic [39:0] base;
    int    latency;
    int    ar_percent;
    int    r_percent;
    int    ready_percent;
    bit    alpha;
    int    alpha_percent;
    bit    interlaced;
    bit    bottom_first;
    int    stride_bytes;
    bit    pace;
  } frame_t;

  function automatic frame_t frame(string name, int width, int height, bit chroma444, bit depth12,
                                   int slice_log2);
    frame_t f;
    f.name = name;
    f.width = width;
    f.height = height;
    f.chroma444 = chroma444;
    f.depth12 = depth12;
    f.slice_log2 = slice_log2;
    f.stride_pad = 1;
    f.base = 40'h12_3400_0000;
    f.latency = 200;
    f.ar_percent = 80;
    f.r_percent = 85;
    f.ready_percent = 90;
    f.alpha = 1'b0;
    f.alpha_percent = 90;
    f.interlaced = 1'b0;
    f.bottom_first = 1'b0;
    f.stride_bytes = 0;
    f.pace = 1'b0;
    return f;
  endfunction

  function automatic frame_t field_frame(string name, int width, int height, bit chroma444,
                                         bit depth12, int slice_log2, bit bottom_first);
    frame_t f = frame(name, width, height, chroma444, depth12, slice_log2);
    f.interlaced   = 1'b1;
    f.bottom_first = bottom_first;
    return f;
  endfunction

  function automatic frame_t alpha_frame(string name, int width, int height, bit chroma444,
                                         bit depth12, int slice_log2);
    frame_t f = frame(name, width, height, chroma444, depth12, slice_log2);
    f.alpha = 1'b1;
    return f;
  endfunction

  task automatic reset_dut(int cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    rst <= 1'b0;
  endtask

  task automatic program_frame(frame_t f);
    int c_width = f.chroma444 ? f.width : (f.width + 1) / 2;
    pic_width = f.width;
    pic_height = f.height;
    planes = f.alpha ? 4 : 3;
    fields = f.interlaced ? 2 : 1;
    line_step = f.interlaced ? 2 : 1;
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
      plane_base[p] = (f.base & ~40'(PLANE_ALIGN - 1)) + PLANE_SPACING * p +
          40'(PLANE_ALIGN * p * f.stride_pad);
      plane_stride[p] = (f.stride_bytes != 0) ? f.stride_bytes :
          ((2 * plane_width[p] + PLANE_ALIGN - 1) / PLANE_ALIGN + f.stride_pad) * PLANE_ALIGN;
    end
    alpha_on = f.alpha;
    alpha_hold = 1'b0;
    alpha_ready_percent = f.alpha_percent;
    slave_latency = f.latency;
    ar_ready_percent = f.ar_percent;
    r_valid_percent = f.r_percent;
    ready_percent = f.ready_percent;
    row_pace = f.pace;
    cfg_width <= 14'(f.width);
    cfg_height <= 13'(f.height);
    cfg_chroma444 <= f.chroma444;
    cfg_depth12 <= f.depth12;
    cfg_slice_log2 <= 2'(f.slice_log2);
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

    // Point the ignored alpha registers at luma when alpha is off, so a read shows as a repeat
    cfg_alpha <= f.alpha;
    cfg_alpha_addr <= f.alpha ? plane_base[3] : plane_base[0];
    cfg_alpha_stride <= f.alpha ? 24'(plane_stride[3]) : 24'(plane_stride[0]);
    build_expected(f.chroma444, f.depth12, 1 << f.slice_log2);
    if (f.alpha) begin
      build_alpha_expected(f.depth12, 1 << f.slice_log2);
    end else begin
      alpha_expected.delete();
    end
    build_bursts();
    address_errors = 0;
    error_line = -1;
    beats_checked = 0;
    beat_errors = 0;
    beats_unexpected = 0;
    alpha_checked = 0;
    alpha_errors = 0;
    alpha_unexpected = 0;
    clear_counts <= 1'b1;
    @(posedge clk);
    clear_counts <= 1'b0;
  endtask

  function automatic int bursts_left();
    int left = 0;
    for (int p = 0; p < 4; p++) left += bursts_wanted[p].size();
    return left;
  endfunction

  function automatic string field_order(frame_t f);
    if (!f.interlaced) return "";
    return f.bottom_first ? "bottom first " : "top first ";
  endfunction

  function automatic int read_beats_expected(frame_t f);
    int total = 0;
    for (int p = 0; p < planes; p++) begin
      total += f.height * ((plane_width[p] + BEAT_SAMPLES - 1) / BEAT_SAMPLES);
    end
    return total;
  endfunction

  task automatic pulse_start();
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
  endtask

  task automatic wait_idle(int limit, output bit timed_out);
    int waited = 0;
    timed_out = 0;
    while (!(idle && outstanding == 0 && !rvalid)) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        timed_out = 1;
        return;
      end
    end
  endtask

  task automatic report(string name, bit ok, string detail);
    if (ok) begin
      passed++;
      $display("PASS %s %s", name, detail);
    end else begin
      failed++;
      $display("FAIL %s %s", name, detail);
    end
  endtask

  // Rate of the last frame with print_rate, over the frame and over the two rows that meet at
  // the middle of the frame or at the field boundary
  longint frame_cycles;
  real    window_rate;
  real    row_rate;

  function automatic bit triple_of(frame_t f);
    return (NUM_LANES == 3) && f.chroma444;
  endfunction

  // Row beats per 8x8 colour block
  function automatic real beats_per_block(frame_t f);
    if (triple_of(f)) return 16.0 / 12.0;
    return f.chroma444 ? 48.0 / 12.0 : 32.0 / 8.0;
  endfunction

  // A 128-bit bus carries half a line a beat
  function automatic real bus_scale();
    return (RD_DATA_W >= 256) ? 1.0 : real'(RD_DATA_W) / 256.0;
  endfunction

  // Run one frame to the end and check every beat
  task automatic run_frame_body(frame_t f, bit print_rate = 0);
    int total;
    int limit;
    int rows;
    int row_beats;
    int window_row;
    bit timed_out;
    bit ok;
    longint start_cycle;
    program_frame(f);
    total = expected.size();
    limit = 20000 + total * 40;
    rows = field_rows[0] + field_rows[1];
    row_beats = total / rows;
    mark_beat = row_beats;
    window_row = f.interlaced ? field_rows[0] : rows / 2;
    window_first = (rows >= 2) ? row_beats * (window_row - 1) : -1;
    window_last = (rows >= 2) ? row_beats * (window_row + 1) - 1 : -1;
    @(posedge clk);
    start_cycle = cycle;
    pulse_start();
    @(posedge clk);
    wait_idle(limit, timed_out);
    ok = !timed_out && expected.size() == 0 && beat_errors == 0 && beats_unexpected == 0 &&
        alpha_expected.size() == 0 && alpha_errors == 0 && alpha_unexpected == 0 &&
        slave_errors == 0 && !read_error && beats_delivered == read_beats_expected(f) &&
        address_errors == 0 && bursts_left() == 0;
    report(f.name, ok, $sformatf(
           "(%0dx%0d %0s%0s %0d-bit, slice %0d, %0d beats, %0s%0d bursts, %0d read beats of %0d, %0d cycles, timeout %0d)",
           f.width,
           f.height,
           field_order(
               f
           ),
           f.chroma444 ? "4:4:4" : "4:2:2",
           f.depth12 ? 12 : 10,
           1 << f.slice_log2,
           beats_checked,
           f.alpha ? $sformatf(
               "%0d alpha lines, ", alpha_checked
           ) : "",
           bursts_accepted,
           beats_delivered,
           read_beats_expected(
               f
           ),
           last_beat_cycle - start_cycle,
           timed_out
           ));
    if (print_rate && ok) begin
      real frame_rate = real'(beats_checked) / real'(last_beat_cycle - start_cycle);
      real bus_use = real'(beats_delivered) / real'(last_beat_cycle - start_cycle);
      row_rate = real'(beats_checked - mark_beat) / real'(last_beat_cycle - mark_cycle + 1);
      $display("  beats per clock %0.3f over the frame, %0.3f after the first macroblock row%0s",
               frame_rate, row_rate, triple_of(f) ? " (luma, Cb and Cr lines in each)" : "");
      $display("  first beat after %0d cycles, %0d cycles in all", first_beat_cycle - start_cycle,
               last_beat_cycle - start_cycle);
      $display("  read bus busy %0.1f%% of the cycles to the last beat, %0d-bit beats",
               100.0 * bus_use, RD_DATA_W);
      frame_cycles = last_beat_cycle - start_cycle;
      window_rate  = 0.0;
      if (window_first >= 0) begin
        window_rate = real'(window_last - window_first + 1) /
            real'(window_last_cycle - window_first_cycle + 1);
        $display("  beats per clock %0.3f over macroblock rows %0d and %0d%0s", window_rate,
                 window_row - 1, window_row, f.interlaced ? ", across the field boundary" : "");
      end
    end

    // Hold the rate that the cycles per block of the target leave, scaled to a narrow bus: 4.4
    // with one line a beat, 3.6 with the three lines of a 4:4:4 beat on three lanes
    if (print_rate && ok && !f.alpha) begin
      real steady_rate = real'(beats_checked) / real'(last_beat_cycle - first_beat_cycle + 1);
      real block_target = triple_of(f) ? 3.6 : 4.4;
      real rate_floor = beats_per_block(f) / block_target * bus_scale();
      report({f.name, " rate"}, steady_rate >= rate_floor, $sformatf(
             "(%0.3f beats per clock from the first beat, at least %0.3f)", steady_rate, rate_floor
             ));
    end

    // With alpha, hold the rate that the alpha figure of cycles per colour block leaves
    if (print_rate && ok && f.alpha) begin
      real steady_rate = real'(beats_checked) / real'(last_beat_cycle - first_beat_cycle + 1);
      real block_target = triple_of(f) ? 4.8 : (f.chroma444 ? 5.87 : 6.6);
      real rate_floor = beats_per_block(f) / block_target * bus_scale();
      real block_cycles = real'(last_beat_cycle - first_beat_cycle + 1) /
          real'(beats_checked) * beats_per_block(f);
      report({f.name, " rate"}, steady_rate >= rate_floor, $sformatf(
             "(%0.3f beats per clock from the first beat, at least %0.3f, %0.2f cycles per block)",
             steady_rate,
             rate_floor,
             block_cycles
             ));
    end

    // With a sink that takes a beat every other cycle, as the three DCT lanes take 4:4:4, the
    // fetch must offer one in every such cycle once the first macroblock row is out
    if (print_rate && ok && f.pace) begin
      report({f.name, " pace"}, row_rate >= 0.5, $sformatf(
             "(%0.3f beats per clock after the first macroblock row, at least 0.500)", row_rate));
    end
  endtask

  // Alpha held back until every row beat is out, then let go
  task automatic run_alpha_stall_body(frame_t f);
    int total;
    int waited;
    bit rows_done;
    bit timed_out;
    bit ok;
    program_frame(f);
    total = expected.size();
    alpha_hold = 1'b1;
    @(posedge clk);
    pulse_start();
    waited = 0;
    while (expected.size() != 0 && waited < 20000 + total * 40) begin
      @(posedge clk);
      waited++;
    end
    rows_done  = (expected.size() == 0) && alpha_checked == 0;
    alpha_hold = 1'b0;
    wait_idle(20000 + total * 40, timed_out);
    ok = rows_done && !timed_out && beat_errors == 0 && beats_unexpected == 0 &&
        alpha_expected.size() == 0 && alpha_errors == 0 && alpha_unexpected == 0 &&
        slave_errors == 0 && !read_error && beats_delivered == read_beats_expected(f);
    report(f.name, ok, $sformatf(
           "(%0dx%0d, every row beat out with alpha held: %0d, %0d alpha lines after, timeout %0d)",
           f.width,
           f.height,
           rows_done,
           alpha_checked,
           timed_out
           ));
  endtask

  // Read error mid-frame: drain, hold the error until flush, then a clean frame
  // With second_field set, at_burst counts from the second field's first burst
  task automatic run_read_error_body(frame_t f, int at_burst, logic [1:0] resp,
                                     bit on_alpha = 0, bit second_field = 0);
    bit timed_out;
    bit ok;
    int beats_before;
    int flush_delay;
    int waited;
    program_frame(f);
    if (second_field) at_burst += on_alpha ? first_field_alpha_bursts : first_field_bursts;
    inject_burst = at_burst;
    inject_alpha = on_alpha;
    inject_beat  = at_burst % 16;
    inject_resp  = resp;
    @(posedge clk);
    pulse_start();

    // Wait for the error, and fail the case if it never comes
    waited = 0;
    while (!read_error && waited < 20000 + expected.size() * 40) begin
      @(posedge clk);
      waited++;
    end
    flush_delay = 10 + $urandom_range(300);
    repeat (flush_delay) begin
      @(posedge clk);
      if (!read_error) break;
    end
    ok = read_error;
    beats_before = beats_checked;
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    expected.delete();
    alpha_expected.delete();
    @(posedge clk);
    wait_idle(20000, timed_out);
    ok = ok && !timed_out && !read_error && beat_errors == 0 && beats_unexpected == 0 &&
        alpha_errors == 0 && alpha_unexpected == 0 && slave_errors == 0 && address_errors == 0 &&
        (!second_field || field_of_line(error_line) == 1);
    report(f.name, ok, $sformatf(
           "(error on %0sburst %0d at frame line %0d, flush %0d cycles later, %0d beats out before flush, %0d bursts drained, timeout %0d)",
           on_alpha ? $sformatf(
               "alpha "
           ) : "",
           at_burst,
           error_line,
           flush_delay,
           beats_before,
           bursts_accepted,
           timed_out
           ));
    inject_burst = -1;
    inject_alpha = 1'b0;
  endtask

  // Flush with an address held by the slave, then a clean frame
  // With second_field set, the flush also waits until every plane is into the second field
  task automatic run_abort_body(frame_t f, int after_cycles, bit second_field = 0);
    bit timed_out;
    bit ok;
    bit held_at_flush;
    int held_line;
    int p;
    int waited;
    program_frame(f);
    @(posedge clk);
    pulse_start();
    repeat (after_cycles) @(posedge clk);

    // Hold the next address, and fail the case if none comes
    waited = 0;
    while (second_field && !first_field_issued() && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    ar_block = 1'b1;
    while (!arvalid && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    repeat (3) @(posedge clk);
    held_at_flush = arvalid && !arready;
    p = plane_at(araddr);
    held_line = (p < 0) ? -1 : int'((araddr - plane_base[p]) / 40'(plane_stride[p]));
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    expected.delete();
    alpha_expected.delete();
    repeat (20) @(posedge clk);
    ar_block = 1'b0;
    wait_idle(20000, timed_out);
    ok = held_at_flush && !timed_out && beat_errors == 0 && beats_unexpected == 0 &&
        alpha_errors == 0 && alpha_unexpected == 0 && slave_errors == 0 && !read_error &&
        address_errors == 0 && (!second_field || (held_line >= 0 && field_of_line(held_line) == 1));
    report(f.name, ok, $sformatf(
           "(flush at %0d cycles with ARVALID held at frame line %0d, %0d beats out, %0d bursts drained, timeout %0d)",
           after_cycles,
           held_line,
           beats_checked,
           bursts_accepted,
           timed_out
           ));
  endtask

  // Reset in mid-traffic, then a frame started in the first cycle after reset
  task automatic run_reset_body(frame_t first, frame_t second, int after_cycles);
    int total;
    bit timed_out;
    bit ok;
    program_frame(first);
    @(posedge clk);
    pulse_start();
    repeat (after_cycles) @(posedge clk);
    ok = (outstanding != 0) && address_errors == 0;
    rst <= 1'b1;
    @(posedge clk);
    program_frame(second);
    total = expected.size();
    repeat (2) @(posedge clk);
    rst <= 1'b0;
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    wait_idle(20000 + total * 40, timed_out);
    ok = ok && !timed_out && expected.size() == 0 && beat_errors == 0 &&
        beats_unexpected == 0 && alpha_expected.size() == 0 && alpha_errors == 0 &&
        alpha_unexpected == 0 && slave_errors == 0 && !read_error && address_errors == 0 &&
        bursts_left() == 0;
    report(second.name, ok, $sformatf(
           "(reset %0d cycles into %0s with bursts outstanding, %0d beats, timeout %0d)",
           after_cycles,
           first.name,
           beats_checked,
           timed_out
           ));
  endtask

  // Run a picture progressive and then as fields, unthrottled, and compare their rates
  task automatic run_field_rate_body(frame_t f);
    string name = f.name;
    longint progressive_cycles;
    real progressive_window;
    bit ok;
    f.stride_pad = 0;
    f.base = 40'h20_0000_0000;
    f.ar_percent = 100;
    f.r_percent = 100;
    f.ready_percent = 100;
    f.alpha_percent = 100;
    f.interlaced = 1'b0;
    f.name = {name, " progressive"};
    run_frame_body(f, 1);
    progressive_cycles = frame_cycles;
    progressive_window = window_rate;
    f.interlaced = 1'b1;
    f.name = {name, " fields"};
    run_frame_body(f, 1);

    // Allow one cycle per macroblock row of difference in all, and none at the boundary
    ok = frame_cycles <= progressive_cycles + longint'(field_rows[0] + field_rows[1]) &&
        window_rate >= progressive_window * 0.999;
    report({f.name, " against progressive"}, ok, $sformatf(
           "(%0d cycles against %0d, %0.3f beats per clock across the field boundary against %0.3f)",
           frame_cycles,
           progressive_cycles,
           window_rate,
           progressive_window
           ));
  endtask

  // The test list below calls the run tasks over a hundred times, and Verilator copies a
  // task's body, with every task that it calls, into each call. So each run task only hands
  // its arguments to the one process below, which runs the body, and waits for it to end.
  // The bodies run one at a time as before, with the same cycles and the same random draws.
  localparam int RUN_FRAME = 0;
  localparam int RUN_ALPHA_STALL = 1;
  localparam int RUN_READ_ERROR = 2;
  localparam int RUN_ABORT = 3;
  localparam int RUN_RESET = 4;
  localparam int RUN_FIELD_RATE = 5;
  int          run_kind;
  bit          run_pending = 1'b0;
  frame_t      run_first;
  frame_t      run_second;
  int          run_count;
  logic  [1:0] run_resp;
  bit          run_flag_a;
  bit          run_flag_b;

  initial
    forever begin
      wait (run_pending);
      case (run_kind)
        RUN_FRAME: run_frame_body(run_first, run_flag_a);
        RUN_ALPHA_STALL: run_alpha_stall_body(run_first);
        RUN_READ_ERROR: run_read_error_body(run_first, run_count, run_resp, run_flag_a, run_flag_b);
        RUN_ABORT: run_abort_body(run_first, run_count, run_flag_a);
        RUN_RESET: run_reset_body(run_first, run_second, run_count);
        default: run_field_rate_body(run_first);
      endcase
      run_pending = 1'b0;
    end

  task automatic run_request(int kind);
    run_kind = kind;
    run_pending = 1'b1;
    wait (!run_pending);
  endtask

  task automatic run_frame(frame_t f, bit print_rate = 0);
    run_first  = f;
    run_flag_a = print_rate;
    run_request(RUN_FRAME);
  endtask

  task automatic run_alpha_stall(frame_t f);
    run_first = f;
    run_request(RUN_ALPHA_STALL);
  endtask

  task automatic run_read_error(frame_t f, int at_burst, logic [1:0] resp, bit on_alpha = 0,
                                bit second_field = 0);
    run_first  = f;
    run_count  = at_burst;
    run_resp   = resp;
    run_flag_a = on_alpha;
    run_flag_b = second_field;
    run_request(RUN_READ_ERROR);
  endtask

  task automatic run_abort(frame_t f, int after_cycles, bit second_field = 0);
    run_first  = f;
    run_count  = after_cycles;
    run_flag_a = second_field;
    run_request(RUN_ABORT);
  endtask

  task automatic run_reset(frame_t first, frame_t second, int after_cycles);
    run_first  = first;
    run_second = second;
    run_count  = after_cycles;
    run_request(RUN_RESET);
  endtask

  task automatic run_field_rate(frame_t f);
    run_first = f;
    run_request(RUN_FIELD_RATE);
  endtask

  initial begin
    frame_t f;
    int seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst = 1'b1;
    flush = 1'b0;
    frame_start = 1'b0;
    ar_block = 1'b0;
    clear_counts = 1'b0;
    inject_burst = -1;
    inject_alpha = 1'b0;
    inject_beat = 0;
    inject_resp = 2'b10;
    ready_percent = 100;
    row_pace = 1'b0;
    ar_ready_percent = 100;
    r_valid_percent = 100;
    slave_latency = 200;
    cycle = 0;
    passed = 0;
    failed = 0;
    cfg_width = 14'd16;
    cfg_height = 13'd16;
    cfg_chroma444 = 1'b0;
    cfg_depth12 = 1'b0;
    cfg_slice_log2 = 2'd0;
    cfg_mb_cols = 10'd1;
    cfg_mb_rows = 9'd1;
    cfg_interlaced = 1'b0;
    cfg_bottom_first = 1'b0;
    cfg_field_rows = 9'd1;
    cfg_y_addr = 40'd0;
    cfg_cb_addr = 40'd0;
    cfg_cr_addr = 40'd0;
    cfg_y_stride = 24'd32;
    cfg_c_stride = 24'd32;
    cfg_alpha = 1'b0;
    cfg_alpha_addr = 40'd0;
    cfg_alpha_stride = 24'd0;
    planes = 3;
    alpha_on = 1'b0;
    alpha_hold = 1'b0;
    alpha_ready_percent = 100;
    alpha_checked = 0;
    alpha_errors = 0;
    alpha_unexpected = 0;
    $display("tb_fetch: AXI_DATA_W %0d, NUM_LANES %0d, read bus %0d bits, MAX_SLICE_MB %0d, seed %0d",
             AXI_DATA_W, NUM_LANES, RD_DATA_W, MAX_SLICE_MB, seed);
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    // Sizes and formats
    run_frame(frame("small 4:2:2", 64, 32, 0, 0, 0));
    run_frame(frame("odd 4:2:2", 33, 23, 0, 0, MAX_SLICE_MB >= 2 ? 1 : 0));
    run_frame(frame("odd 4:4:4", 17, 16, 1, 1, 0));
    run_frame(frame("two tiles 4:4:4", 300, 40, 1, 0, MAX_SLICE_MB >= 4 ? 2 : 0));
    run_frame(frame("wide 4:2:2", 520, 48, 0, 1, MAX_SLICE_MB >= 8 ? 3 : 0));
    run_frame(frame("narrow last slice", 200, 33, 0, 0, MAX_SLICE_MB >= 8 ? 3 : 0));
    run_frame(frame("slice 2 4:4:4", 150, 20, 1, 1, MAX_SLICE_MB >= 2 ? 1 : 0));

    // Widest pictures
    run_frame(frame("full width 4:2:2", 8192, 20, 0, 0, MAX_SLICE_MB >= 8 ? 3 : 0));
    run_frame(frame("full width 4:4:4", 8191, 16, 1, 1, 0));

    // Lines crossing 4 KB pages
    f = frame("4 KB splits 4:2:2", 1000, 40, 0, 0, MAX_SLICE_MB >= 4 ? 2 : 0);
    f.stride_pad = 3;
    f.base = 40'h00_FFFF_F000 + 40'h0E0;
    run_frame(f);
    f = frame("4 KB splits 4:4:4", 700, 24, 1, 1, 0);
    f.stride_pad = 5;
    f.base = 40'h7F_0000_0F20;
    run_frame(f);

    // Random shapes, strides, addresses and throttling
    for (int i = 0; i < 8; i++) begin
      int slice_limit = $clog2(MAX_SLICE_MB);
      f = frame(
          $sformatf(
              "random frame %0d", i
          ),
          16 + $urandom_range(
              600
          ),
          16 + $urandom_range(
              50
          ),
          1'($urandom_range(
              1
          )),
          1'($urandom_range(
              1
          )),
          $urandom_range(
              slice_limit)
      );
      f.stride_pad = $urandom_range(6);
      f.base = {8'h40 + 8'(i), 20'($urandom), 7'($urandom), 5'd0};
      f.latency = 1 + $urandom_range(300);
      f.ar_percent = 20 + $urandom_range(80);
      f.r_percent = 20 + $urandom_range(80);
      f.ready_percent = 20 + $urandom_range(80);
      run_frame(f);
    end

    // Heavy backpressure and short latency
    f = frame("slow sink", 270, 35, 0, 1, MAX_SLICE_MB >= 8 ? 3 : 0);
    f.ready_percent = 30;
    f.latency = 20;
    run_frame(f);
    f = frame("slow memory", 100, 30, 1, 0, MAX_SLICE_MB >= 2 ? 1 : 0);
    f.r_percent = 30;
    f.ar_percent = 40;
    run_frame(f);

    // Errors, abort and reset
    run_read_error(frame("SLVERR mid-frame", 400, 64, 0, 0, 0), 21, 2'b10);
    run_frame(frame("frame after read error", 48, 48, 0, 1, 0));
    run_read_error(frame("DECERR early", 96, 40, 1, 1, 0), 5, 2'b11);
    run_abort(frame("abort at start", 640, 48, 0, 0, 0), 150);
    run_frame(frame("frame after abort", 40, 17, 1, 0, 0));
    f = frame("abort with rows queued", 640, 48, 1, 0, 0);
    f.ready_percent = 20;
    run_abort(f, 1500);
    run_frame(frame("frame after second abort", 64, 16, 0, 0, 0));
    run_reset(frame("frame cut by reset", 512, 64, 0, 0, 0), frame(
              "frame started after reset", 72, 20, 0, 1, 0), 260);

    // Throughput with no throttling
    f = frame("unthrottled 4:2:2", 1024, 64, 0, 0, MAX_SLICE_MB >= 8 ? 3 : 0);
    f.stride_pad = 0;
    f.base = 40'h20_0000_0000;
    f.ar_percent = 100;
    f.r_percent = 100;
    f.ready_percent = 100;
    run_frame(f, 1);
    f = frame("unthrottled 4:4:4", 512, 64, 1, 1, 0);
    f.stride_pad = 0;
    f.base = 40'h20_0000_0000;
    f.ar_percent = 100;
    f.r_percent = 100;
    f.ready_percent = 100;
    run_frame(f, 1);

    // Alpha plane, shapes and formats
    run_frame(alpha_frame("alpha small 4:2:2", 64, 32, 0, 0, 0));
    run_frame(alpha_frame("alpha odd 4:2:2", 33, 23, 0, 1, MAX_SLICE_MB >= 2 ? 1 : 0));
    run_frame(alpha_frame("alpha odd 4:4:4", 17, 16, 1, 0, 0));
    run_frame(alpha_frame("alpha two tiles 4:4:4", 300, 40, 1, 1, MAX_SLICE_MB >= 4 ? 2 : 0));
    run_frame(alpha_frame("alpha narrow last slice", 200, 33, 0, 0, MAX_SLICE_MB >= 8 ? 3 : 0));
    run_frame(alpha_frame("alpha slice 2 4:4:4", 150, 20, 1, 1, MAX_SLICE_MB >= 2 ? 1 : 0));
    run_frame(alpha_frame("alpha full width 4:2:2", 8192, 20, 0, 1, MAX_SLICE_MB >= 8 ? 3 : 0));
    run_frame(alpha_frame("alpha full width 4:4:4", 8191, 16, 1, 0, MAX_SLICE_MB >= 2 ? 1 : 0));
    f = alpha_frame("alpha 4 KB splits", 1000, 40, 0, 1, MAX_SLICE_MB >= 4 ? 2 : 0);
    f.stride_pad = 3;
    f.base = 40'h00_FFFF_F000 + 40'h0E0;
    run_frame(f);
    run_frame(frame("no alpha after alpha", 100, 30, 1, 0, 0));

    // Alpha with random shapes, strides, addresses and throttling
    for (int i = 0; i < 8; i++) begin
      int slice_limit = $clog2(MAX_SLICE_MB);
      f = alpha_frame(
          $sformatf(
              "alpha random frame %0d", i
          ),
          16 + $urandom_range(
              600
          ),
          16 + $urandom_range(
              50
          ),
          1'($urandom_range(
              1
          )),
          1'($urandom_range(
              1
          )),
          $urandom_range(
              slice_limit)
      );
      f.stride_pad = $urandom_range(6);
      f.base = {8'h50 + 8'(i), 20'($urandom), 7'($urandom), 5'd0};
      f.latency = 1 + $urandom_range(300);
      f.ar_percent = 20 + $urandom_range(80);
      f.r_percent = 20 + $urandom_range(80);
      f.ready_percent = 20 + $urandom_range(80);
      f.alpha_percent = 10 + $urandom_range(90);
      run_frame(f);
    end

    // Alpha sink slow or held
    f = alpha_frame("alpha slow sink", 270, 35, 0, 1, MAX_SLICE_MB >= 8 ? 3 : 0);
    f.alpha_percent = 8;
    run_frame(f);
    f = alpha_frame("alpha slow rows", 270, 35, 1, 0, 0);
    f.ready_percent = 15;
    f.latency = 20;
    run_frame(f);
    run_alpha_stall(alpha_frame("alpha held 4:2:2", 1024, 64, 0, 0, 0));
    run_alpha_stall(alpha_frame("alpha held 4:4:4", 700, 40, 1, 1, MAX_SLICE_MB >= 2 ? 1 : 0));

    // Alpha errors, abort and reset
    run_read_error(alpha_frame("SLVERR on alpha", 400, 64, 0, 0, 0), 7, 2'b10, 1);
    run_frame(alpha_frame("alpha after read error", 48, 48, 0, 1, 0));
    run_read_error(alpha_frame("DECERR on alpha, first burst", 96, 40, 1, 1, 0), 0, 2'b11, 1);
    run_read_error(alpha_frame("SLVERR on luma with alpha", 300, 48, 1, 0, 0), 25, 2'b10);
    run_abort(alpha_frame("alpha abort at start", 640, 48, 0, 0, 0), 150);
    f = alpha_frame("alpha abort with lines queued", 640, 48, 1, 0, 0);
    f.alpha_percent = 5;
    run_abort(f, 1500);
    run_frame(frame("no alpha after alpha abort", 64, 16, 0, 0, 0));
    run_reset(alpha_frame("alpha frame cut by reset", 512, 64, 0, 0, 0), alpha_frame(
              "alpha frame started after reset", 72, 20, 0, 1, 0), 300);

    // Alpha throughput with no throttling but the alpha coder's rate
    f = alpha_frame("alpha unthrottled 4:2:2", 1024, 64, 0, 0, MAX_SLICE_MB >= 8 ? 3 : 0);
    f.stride_pad = 0;
    f.base = 40'h20_0000_0000;
    f.ar_percent = 100;
    f.r_percent = 100;
    f.ready_percent = 100;
    f.alpha_percent = 100;
    run_frame(f, 1);
    f = alpha_frame("alpha unthrottled 4:4:4", 512, 64, 1, 1, 0);
    f.stride_pad = 0;
    f.base = 40'h20_0000_0000;
    f.ar_percent = 100;
    f.r_percent = 100;
    f.ready_percent = 100;
    f.alpha_percent = 100;
    run_frame(f, 1);

    // Interlaced frames in both field orders
    run_frame(field_frame("fields top first 4:2:2", 64, 64, 0, 0, 0, 0));
    run_frame(field_frame("fields bottom first 4:2:2", 64, 64, 0, 1, MAX_SLICE_MB >= 2 ? 1 : 0, 1));
    run_frame(field_frame("fields top first 4:4:4", 300, 40, 1, 1, MAX_SLICE_MB >= 4 ? 2 : 0, 0));
    run_frame(field_frame("fields bottom first 4:4:4", 150, 50, 1, 0, 0, 1));
    run_frame(frame("progressive after fields", 150, 50, 1, 0, 0));
    run_frame(field_frame("fields after progressive", 64, 48, 0, 0, 0, 1));

    // Fields of different row counts and of eight lines
    run_frame(field_frame("fields H 33 top first", 48, 33, 0, 0, 0, 0));
    run_frame(field_frame("fields H 33 bottom first", 48, 33, 1, 1, 0, 1));
    run_frame(field_frame("fields H 34 bottom first", 40, 34, 0, 1, 0, 1));
    run_frame(field_frame("fields H 17 bottom first", 24, 17, 0, 0, 0, 1));
    run_frame(field_frame("fields H 16 top first", 100, 16, 0, 0, 0, 0));
    run_frame(field_frame("fields H 16 bottom first", 100, 16, 1, 1, 0, 1));
    run_frame(field_frame("fields full width H 16", 8192, 16, 0, 0, 0, 0));
    run_frame(field_frame("fields full width 4:4:4", 8191, 33, 1, 1, 0, 1));

    // Narrow last slice column on odd widths
    run_frame(field_frame("fields narrow last slice", 201, 33, 0, 0, MAX_SLICE_MB >= 8 ? 3 : 0, 0));
    run_frame(field_frame(
              "fields narrow last slice bottom first", 33, 33, 1, 0, MAX_SLICE_MB >= 2 ? 1 : 0, 1));

    // Doubled strides across 4 KB pages
    f = field_frame("fields 4 KB splits 4:2:2", 1000, 40, 0, 0, MAX_SLICE_MB >= 4 ? 2 : 0, 1);
    f.stride_pad = 3;
    f.base = 40'h00_FFFF_F000 + 40'h0E0;
    run_frame(f);
    f = field_frame("fields 4 KB splits 4:4:4", 700, 35, 1, 1, 0, 0);
    f.stride_pad = 5;
    f.base = 40'h7F_0000_0F20;
    run_frame(f);

    // Backpressure
    f = field_frame("fields slow sink", 270, 35, 0, 1, MAX_SLICE_MB >= 8 ? 3 : 0, 1);
    f.ready_percent = 30;
    f.latency = 20;
    run_frame(f);
    f = field_frame("fields slow memory", 100, 30, 1, 0, MAX_SLICE_MB >= 2 ? 1 : 0, 0);
    f.r_percent = 30;
    f.ar_percent = 40;
    run_frame(f);

    // Alpha plane in fields
    f = field_frame("fields alpha top first", 64, 64, 0, 0, 0, 0);
    f.alpha = 1'b1;
    run_frame(f);
    f = field_frame("fields alpha H 33 bottom first", 201, 33, 1, 1, MAX_SLICE_MB >= 8 ? 3 : 0, 1);
    f.alpha = 1'b1;
    run_frame(f);
    f = field_frame("fields alpha H 33 top first", 33, 33, 0, 1, MAX_SLICE_MB >= 2 ? 1 : 0, 0);
    f.alpha = 1'b1;
    f.alpha_percent = 20;
    run_frame(f);
    run_frame(frame("no alpha after field alpha", 100, 30, 0, 0, 0));

    // Random interlaced shapes, strides, addresses and throttling
    for (int i = 0; i < 8; i++) begin
      f = field_frame(
          $sformatf(
              "fields random frame %0d", i
          ),
          16 + $urandom_range(
              600
          ),
          16 + $urandom_range(
              80
          ),
          1'($urandom_range(
              1
          )),
          1'($urandom_range(
              1
          )),
          $urandom_range(
              $clog2(MAX_SLICE_MB)
          ),
          1'($urandom_range(
              1))
      );
      f.alpha = 1'($urandom_range(1));
      f.stride_pad = $urandom_range(6);
      f.base = {8'h60 + 8'(i), 20'($urandom), 7'($urandom), 5'd0};
      f.latency = 1 + $urandom_range(300);
      f.ar_percent = 20 + $urandom_range(80);
      f.r_percent = 20 + $urandom_range(80);
      f.ready_percent = 20 + $urandom_range(80);
      f.alpha_percent = 10 + $urandom_range(90);
      run_frame(f);
    end

    // Errors, abort and reset in the second field
    run_read_error(field_frame("fields SLVERR in second field", 400, 64, 0, 0, 0, 0), 9, 2'b10, 0,
                   1);
    run_frame(frame("progressive after field read error", 48, 48, 0, 1, 0));
    run_read_error(field_frame("fields DECERR in second field", 96, 66, 1, 1, 0, 1), 3, 2'b11, 0,
                   1);
    f = field_frame("fields SLVERR on alpha in second field", 300, 48, 0, 0, 0, 1);
    f.alpha = 1'b1;
    run_read_error(f, 2, 2'b10, 1, 1);
    run_frame(field_frame("fields after alpha read error", 48, 48, 0, 1, 0, 0));
    f = field_frame("fields abort in second field", 256 * (BEAT_SAMPLES > 16 ? BEAT_SAMPLES / 16 : 1),
                    64, 0, 0, 0, 1);
    f.latency = 20;
    f.ready_percent = 100;
    run_abort(f, 1500, 1);
    run_frame(field_frame("fields after abort", 40, 17, 1, 0, 0, 0));
    run_reset(field_frame("fields cut by reset", 512, 64, 0, 0, 0, 1), frame(
              "progressive started after reset", 72, 20, 0, 1, 0), 700);
    run_reset(frame("progressive cut by reset", 512, 64, 0, 0, 0), field_frame(
              "fields started after reset", 72, 20, 0, 1, 0, 0), 260);

    // Throughput across the field boundary against the progressive frame
    run_field_rate(frame("rate 4:2:2", 1024, 64, 0, 0, MAX_SLICE_MB >= 8 ? 3 : 0));
    run_field_rate(frame("rate 4:4:4", 512, 64, 1, 1, 0));
    run_field_rate(alpha_frame("rate alpha 4:2:2", 1024, 64, 0, 0, 0));

    // Split points at every beat of a tile line: a stride one beat over 4 KB moves each line's
    // start one beat further into its page
    f = frame("4 KB split at every beat 4:2:2", 16 * BEAT_SAMPLES, 40, 0, 0, 0);
    f.stride_pad = 0;
    f.stride_bytes = 4096 + BEAT_BYTES;
    f.base = 40'h30_0000_1000 - 40'(16 * BEAT_BYTES);
    run_frame(f);
    f.name = "4 KB split at every beat 4:4:4";
    f.chroma444 = 1'b1;
    f.depth12 = 1'b1;
    run_frame(f);
    f.name = "4 KB split at every beat with alpha";
    f.alpha = 1'b1;
    f.latency = 1 + $urandom_range(300);
    f.r_percent = 50;
    run_frame(f);
    f.name = "4 KB split at every beat in fields";
    f.alpha = 1'b0;
    f.interlaced = 1'b1;
    f.bottom_first = 1'b1;
    run_frame(f);

    // The three lanes take a 4:4:4 beat every other cycle
    if (NUM_LANES == 3) begin
      f = frame("paced 4:4:4", 1024, 64, 1, 1, MAX_SLICE_MB >= 8 ? 3 : 0);
      f.stride_pad = 0;
      f.base = 40'h20_0000_0000;
      f.ar_percent = 100;
      f.r_percent = 100;
      f.ready_percent = 100;
      f.pace = 1'b1;
      run_frame(f, 1);
      f.name = "paced 4:4:4 fields";
      f.interlaced = 1'b1;
      run_frame(f, 1);
      f = alpha_frame("paced 4:4:4 with alpha", 1024, 64, 1, 0, 0);
      f.stride_pad = 0;
      f.base = 40'h20_0000_0000;
      f.ar_percent = 100;
      f.r_percent = 100;
      f.alpha_percent = 100;
      f.pace = 1'b1;
      run_frame(f, 1);

      // Full width with every fourth tile line split at 4 KB
      f = frame("paced 4:4:4 full width with 4 KB splits", 8192, 48, 1, 1, 0);
      f.stride_pad = 0;
      f.base = 40'h20_0000_0040;
      f.ar_percent = 100;
      f.r_percent = 100;
      f.pace = 1'b1;
      run_frame(f, 1);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fetch: FAIL");
    $display("tb_fetch: PASS");
    $finish;
  end

endmodule
