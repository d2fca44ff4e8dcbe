// rsl_pack unit testbench
`timescale 1ns / 1ps

module tb_pack;
  parameter int AXI_DATA_W = 256;
  localparam int STRB_W = AXI_DATA_W / 8;
  localparam int RATIO = 256 / AXI_DATA_W;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic flush = 1'b0;
  logic frame_start = 1'b0;
  logic [13:0] cfg_width = 14'd1920;
  logic [12:0] cfg_height = 13'd1080;
  logic cfg_chroma444 = 1'b0;
  logic cfg_depth12 = 1'b0;
  logic [1:0] cfg_slice_log2 = 2'd3;
  logic [17:0] cfg_num_slices;
  logic [31:0] cfg_data_offset;
  logic [39:0] cfg_out_addr;
  logic [31:0] cfg_out_size;
  logic [39:0] cfg_index_addr;
  logic [511:0] cfg_matrix_y;
  logic [511:0] cfg_matrix_c;
  logic cfg_alpha = 1'b0;
  logic cfg_interlaced = 1'b0;
  logic cfg_bottom_first = 1'b0;
  logic [17:0] cfg_first_slices = 18'd0;
  wire frame_done;
  wire [31:0] frame_bytes;
  wire write_error;
  wire overflow;
  wire active;
  wire idle;

  logic info_valid = 1'b0;
  wire info_ready;
  logic [95:0] info_data;
  logic word_valid = 1'b0;
  wire word_ready;
  logic [255:0] word_data;
  logic [5:0] word_bytes;
  logic word_last;
  logic [17:0] word_slice;
  logic alpha_valid = 1'b0;
  wire alpha_ready;
  logic [255:0] alpha_data;
  logic [5:0] alpha_bytes;
  logic alpha_last;
  logic [17:0] alpha_slice;
  logic cfg_proxy_frame = 1'b0;
  logic proxy_valid = 1'b0;
  wire proxy_ready;
  logic [39:0] proxy_addr = '0;
  logic [4:0] proxy_beats = '0;
  logic [255:0] proxy_data = '0;
  logic [31:0] proxy_strb = '0;
  logic proxy_last = 1'b0;

  wire awvalid;
  logic awready;
  wire [39:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire [3:0] awid;
  wire [3:0] awcache;
  wire [2:0] awprot;
  wire wvalid;
  logic wready;
  wire [AXI_DATA_W-1:0] wdata;
  wire [STRB_W-1:0] wstrb;
  wire wlast;
  logic bvalid = 1'b0;
  wire bready;
  logic [1:0] bresp = 2'b00;

  always #1.389 clk = ~clk;

  rsl_pack #(
      .AXI_DATA_W(AXI_DATA_W)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .flush           (flush),
      .gate_en         (active | rst | flush),
      .active          (active),
      .idle            (idle),
      .frame_start     (frame_start),
      .cfg_width       (cfg_width),
      .cfg_height      (cfg_height),
      .cfg_chroma444   (cfg_chroma444),
      .cfg_depth12     (cfg_depth12),
      .cfg_slice_log2  (cfg_slice_log2),
      .cfg_num_slices  (cfg_num_slices),
      .cfg_data_offset (cfg_data_offset),
      .cfg_out_addr    (cfg_out_addr),
      .cfg_out_size    (cfg_out_size),
      .cfg_index_addr  (cfg_index_addr),
      .cfg_matrix_y    (cfg_matrix_y),
      .cfg_matrix_c    (cfg_matrix_c),
      .cfg_alpha       (cfg_alpha),
      .cfg_interlaced  (cfg_interlaced),
      .cfg_bottom_first(cfg_bottom_first),
      .cfg_first_slices(cfg_first_slices),
      .cfg_proxy_frame (cfg_proxy_frame),
      .frame_done      (frame_done),
      .frame_bytes     (frame_bytes),
      .write_error     (write_error),
      .overflow        (overflow),
      .s_info_valid    (info_valid),
      .s_info_ready    (info_ready),
      .s_info_data     (info_data),
      .s_word_valid    (word_valid),
      .s_word_ready    (word_ready),
      .s_word_data     (word_data),
      .s_word_bytes    (word_bytes),
      .s_word_last     (word_last),
      .s_word_slice    (word_slice),
      .s_alpha_valid   (alpha_valid),
      .s_alpha_ready   (alpha_ready),
      .s_alpha_data    (alpha_data),
      .s_alpha_bytes   (alpha_bytes),
      .s_alpha_last    (alpha_last),
      .s_alpha_slice   (alpha_slice),
      .s_proxy_valid   (proxy_valid),
      .s_proxy_ready   (proxy_ready),
      .s_proxy_addr    (proxy_addr),
      .s_proxy_beats   (proxy_beats),
      .s_proxy_data    (proxy_data),
      .s_proxy_strb    (proxy_strb),
      .s_proxy_last    (proxy_last),
      .m_axi_awvalid   (awvalid),
      .m_axi_awready   (awready),
      .m_axi_awaddr    (awaddr),
      .m_axi_awlen     (awlen),
      .m_axi_awsize    (awsize),
      .m_axi_awburst   (awburst),
      .m_axi_awid      (awid),
      .m_axi_awcache   (awcache),
      .m_axi_awprot    (awprot),
      .m_axi_wvalid    (wvalid),
      .m_axi_wready    (wready),
      .m_axi_wdata     (wdata),
      .m_axi_wstrb     (wstrb),
      .m_axi_wlast     (wlast),
      .m_axi_bvalid    (bvalid),
      .m_axi_bready    (bready),
      .m_axi_bresp     (bresp),
      .m_axi_bid       (4'd0)
  );

  // Write memory
  byte unsigned mem[longint];
  longint aw_q_addr[$];
  int aw_q_len[$];
  int b_pending = 0;
  int w_beat = 0;
  longint w_addr;
  int w_len;
  bit w_active = 0;
  int errors = 0;
  int stall_pct = 10;
  logic [1:0] b_resp_q[$];
  int proxy_err_pct = 0;
  int error_responses = 0;
  int error_pulses = 0;

  // Proxy picture writes go to their own region
  function automatic bit in_proxy(longint addr);
    return addr >= 40'h30_0000_0000 && addr < 40'h40_0000_0000;
  endfunction

  always @(posedge clk) begin
    awready <= ($urandom_range(99) >= stall_pct);
    wready  <= ($urandom_range(99) >= stall_pct);
  end

  // Accept AW, W and answer B
  always @(posedge clk) begin
    if (rst) begin
      aw_q_addr.delete();
      aw_q_len.delete();
      b_pending = 0;
      w_active  = 0;
      b_resp_q.delete();
      bvalid <= 1'b0;
      bresp  <= 2'b00;
    end else begin
      if (awvalid && awready) begin
        if (awlen > 15) begin
          $display("ERROR: AWLEN %0d above 15", awlen);
          errors++;
        end
        if ((awaddr & 40'hFFF) + (awlen + 1) * STRB_W > 4096) begin
          $display("ERROR: burst at %h len %0d crosses 4 KB", awaddr, awlen);
          errors++;
        end
        if (awaddr % STRB_W != 0 || awburst != 2'b01) begin
          $display("ERROR: misaligned or non-INCR burst");
          errors++;
        end
        aw_q_addr.push_back(awaddr);
        aw_q_len.push_back(awlen + 1);
      end
      if (wvalid && wready) begin
        if (!w_active) begin
          if (aw_q_addr.size() == 0) begin
            $display("ERROR: W beat without an accepted AW");
            errors++;
          end else begin
            w_addr   = aw_q_addr.pop_front();
            w_len    = aw_q_len.pop_front();
            w_beat   = 0;
            w_active = 1;
          end
        end
        for (int i = 0; i < STRB_W; i++) begin
          if (wstrb[i]) mem[w_addr+w_beat*STRB_W+i] = wdata[8*i+:8];
        end
        if (wlast != (w_beat == w_len - 1)) begin
          $display("ERROR: WLAST wrong at beat %0d of %0d", w_beat, w_len);
          errors++;
        end
        w_beat++;
        if (wlast) begin
          w_active = 0;
          b_pending++;
          // Answer some proxy bursts with SLVERR
          if (in_proxy(w_addr) && $urandom_range(99) < proxy_err_pct) begin
            b_resp_q.push_back(2'b10);
            error_responses++;
          end else begin
            b_resp_q.push_back(2'b00);
          end
        end
      end
      if (bvalid && bready) begin
        b_pending--;
        void'(b_resp_q.pop_front());
      end

      bvalid <= (b_pending > 0);
      bresp  <= (b_resp_q.size() != 0) ? b_resp_q[0] : 2'b00;
      if (write_error) error_pulses++;
    end
  end

  // Expected frame
  byte unsigned exp_data[$];
  int slice_bytes[$];
  int slice_luma[$];
  int slice_scale[$];
  int slice_alpha[$];
  int n_slices;
  int header_bytes;

  // Field split of the next frame: interlaced, bottom field first, slices of the first field
  bit frame_interlaced = 0;
  bit frame_bottom_first = 0;
  int frame_first_slices = 0;

  // Draw the slices, with alpha sizes of 1 to max_alpha bytes when max_alpha is not zero
  function automatic void make_frame(int n, int max_bytes, int max_alpha = 0);
    n_slices = n;
    header_bytes = (max_alpha != 0) ? 6 : 4;
    exp_data.delete();
    slice_bytes.delete();
    slice_luma.delete();
    slice_scale.delete();
    slice_alpha.delete();
    for (int j = 0; j < n; j++) begin
      int luma = $urandom_range(max_bytes, 1);
      int chroma = $urandom_range(max_bytes, 1);
      int alpha = (max_alpha != 0) ? $urandom_range(max_alpha, 1) : 0;
      slice_luma.push_back(luma);
      slice_alpha.push_back(alpha);
      slice_bytes.push_back(header_bytes + luma + chroma + alpha);
      slice_scale.push_back($urandom_range(64, 1));
    end
  endfunction

  // Give one slice a new alpha size, keeping its luma and chroma
  function automatic void set_alpha(int j, int alpha);
    slice_bytes[j] += alpha - slice_alpha[j];
    slice_alpha[j] = alpha;
  endfunction

  task automatic drive_info();
    for (int j = 0; j < n_slices; j++) begin
      repeat ($urandom_range(3)) @(posedge clk);
      info_data <= '0;
      @(negedge clk);
      info_data = '0;
      info_data[17:0] = j;
      info_data[24:18] = slice_scale[j];
      info_data[40:25] = slice_luma[j];
      info_data[56:41] = slice_bytes[j] - header_bytes - slice_luma[j] - slice_alpha[j];
      info_data[72:57] = slice_bytes[j];
      info_data[73] = (j == n_slices - 1);
      info_data[88:75] = slice_alpha[j];
      info_valid = 1'b1;
      do @(posedge clk); while (!info_ready);
      @(negedge clk);
      info_valid = 1'b0;
    end
  endtask

  byte unsigned payload[$];

  task automatic drive_words();
    for (int j = 0; j < n_slices; j++) begin
      int n = slice_bytes[j] - header_bytes - slice_alpha[j];
      int pos = 0;
      while (pos < n) begin
        int take = (n - pos > 32) ? 32 : n - pos;
        repeat ($urandom_range(2) == 0 ? 1 : 0) @(posedge clk);
        @(negedge clk);
        word_data = {8{$urandom()}};
        for (int i = 0; i < 32; i++) begin
          if (i < take) payload.push_back(word_data[8*i+:8]);
        end
        word_bytes = take;
        word_last  = (pos + take == n);
        word_slice = j;
        word_valid = 1'b1;
        do @(posedge clk); while (!word_ready);
        @(negedge clk);
        word_valid = 1'b0;
        pos += take;
      end
    end
  endtask

  // Alpha words as the alpha coder offers them, back to back unless a gap is drawn
  byte unsigned alpha_payload[$];
  int alpha_gap_pct = 30;

  task automatic drive_alpha();
    for (int j = 0; j < n_slices; j++) begin
      int n = slice_alpha[j];
      int pos = 0;
      while (pos < n) begin
        int take = (n - pos > 32) ? 32 : n - pos;
        if ($urandom_range(99) < alpha_gap_pct) begin
          alpha_valid = 1'b0;
          repeat ($urandom_range(3, 1)) @(negedge clk);
        end
        alpha_data = {8{$urandom()}};
        for (int i = 0; i < take; i++) alpha_payload.push_back(alpha_data[8*i+:8]);
        alpha_bytes = take;
        alpha_last  = (pos + take == n);
        alpha_slice = j;
        alpha_valid = 1'b1;
        do @(posedge clk); while (!alpha_ready);
        @(negedge clk);
        pos += take;
      end
    end
    alpha_valid = 1'b0;
  endtask

  // Proxy picture lines as rsl_proxy writes them: bursts cut at 4 KB and at max_beats,
  // only the last beat of a line partial
  byte unsigned proxy_exp[longint];
  int proxy_gap_pct = 30;
  int proxy_max_beats = 8;
  int proxy_lines = 0;
  int proxy_bursts;
  bit proxy_running = 0;
  longint proxy_base = 40'h30_0000_0000;

  task automatic drive_proxy(int lines, longint base, int stride);
    proxy_running = 1;
    for (int y = 0; y < lines; y++) begin
      longint line_addr = base + longint'(y) * stride;
      int bytes = 2 * $urandom_range(stride / 2, 1);
      int pos = 0;
      while (pos < bytes) begin
        longint addr = line_addr + pos;
        int to_page = int'((4096 - (addr & 4095)) / 32);
        int left = (bytes - pos + 31) / 32;
        int beats = (left < proxy_max_beats) ? left : proxy_max_beats;
        if (to_page < beats) beats = to_page;
        for (int b = 0; b < beats; b++) begin
          int valid_bytes = bytes - pos - 32 * b;
          if ($urandom_range(99) < proxy_gap_pct) begin
            proxy_valid = 1'b0;
            repeat ($urandom_range(4, 1)) @(negedge clk);
          end
          proxy_addr  = 40'(addr);
          proxy_beats = 5'(beats);
          proxy_last  = (b == beats - 1);
          proxy_data  = {8{$urandom()}};
          proxy_strb  = (valid_bytes >= 32) ? '1 : (32'd1 << valid_bytes) - 32'd1;
          for (int i = 0; i < 32; i++) begin
            if (proxy_strb[i]) proxy_exp[addr+32*b+i] = proxy_data[8*i+:8];
          end
          proxy_valid = 1'b1;
          do @(posedge clk); while (!proxy_ready);
          @(negedge clk);
        end
        proxy_bursts++;
        pos += 32 * beats;
      end
    end
    proxy_valid   = 1'b0;
    proxy_running = 0;
  endtask

  // Every proxy byte written with its value, or with only_written, no byte wrong
  function automatic int check_proxy(bit only_written);
    int bad = 0;
    foreach (proxy_exp[a]) begin
      if (!mem.exists(a)) begin
        if (!only_written) begin
          if (bad < 10) $display("ERROR: proxy byte at %h not written", a);
          bad++;
        end
      end else if (mem[a] != proxy_exp[a]) begin
        if (bad < 10) $display("ERROR: proxy byte at %h is %02x, expected %02x", a, mem[a], proxy_exp[a]);
        bad++;
      end
    end
    return bad;
  endfunction

  // Alpha copy rate: clocks from the first to the last alpha word of every slice
  int alpha_words_taken;
  int alpha_copy_cycles;
  longint cycle_now = 0;
  longint alpha_first_cycle;
  bit alpha_in_slice = 0;
  int alpha_taken_slice = -1;
  bit alpha_taken_mid = 0;

  always @(posedge clk) begin
    cycle_now++;
    alpha_taken_mid <= 1'b0;
    if (alpha_valid && alpha_ready) begin
      alpha_words_taken++;
      if (!alpha_in_slice) alpha_first_cycle = cycle_now;
      alpha_in_slice = !alpha_last;
      if (alpha_last) alpha_copy_cycles += int'(cycle_now - alpha_first_cycle) + 1;
      alpha_taken_slice <= alpha_slice;
      alpha_taken_mid   <= !alpha_last;
    end
  end

  function automatic int check_frame(longint out, longint index, int fbytes);
    int data_offset = 160 + 32 * ((2 * n_slices + 31) / 32);
    int total = data_offset;
    int bad = 0;
    int p = 0;
    byte unsigned image[$];
    for (int j = 0; j < n_slices; j++) total += slice_bytes[j];
    if (fbytes != total) begin
      $display("ERROR: frame_bytes %0d expected %0d", fbytes, total);
      bad++;
    end
    image = {};
    for (int i = 0; i < total; i++) image.push_back(0);
    image[0]  = "R";
    image[1]  = "S";
    image[2]  = "L";
    image[3]  = "V";
    image[4]  = frame_interlaced ? 2 : 1;
    image[5]  = cfg_chroma444;
    image[6]  = cfg_depth12 ? 12 : 10;
    image[7]  = cfg_slice_log2;
    image[8]  = cfg_width >> 8;
    image[9]  = cfg_width[7:0];
    image[10] = cfg_height >> 8;
    image[11] = cfg_height[7:0];
    image[12] = 0;
    image[13] = n_slices >> 16;
    image[14] = n_slices >> 8;
    image[15] = n_slices;
    image[16] = total >> 24;
    image[17] = total >> 16;
    image[18] = total >> 8;
    image[19] = total;
    image[20] = data_offset >> 24;
    image[21] = data_offset >> 16;
    image[22] = data_offset >> 8;
    image[23] = data_offset;
    image[24] = (header_bytes == 6);
    image[25] = !frame_interlaced ? 0 : (frame_bottom_first ? 2 : 1);
    image[26] = cfg_proxy_frame;
    image[28] = frame_first_slices >> 24;
    image[29] = frame_first_slices >> 16;
    image[30] = frame_first_slices >> 8;
    image[31] = frame_first_slices;
    for (int i = 0; i < 64; i++) begin
      image[32+i] = cfg_matrix_y[8*i+:8];
      image[96+i] = cfg_matrix_c[8*i+:8];
    end
    for (int j = 0; j < n_slices; j++) begin
      image[160+2*j]   = slice_bytes[j] >> 8;
      image[160+2*j+1] = slice_bytes[j];
    end
    p = data_offset;
    for (int j = 0, q = 0, r = 0; j < n_slices; j++) begin
      if (mem.exists(index + 4 * j)) begin
        int v = {mem[index+4*j+3], mem[index+4*j+2], mem[index+4*j+1], mem[index+4*j]};
        if (v != p) begin
          $display("ERROR: index entry %0d is %0d, expected %0d", j, v, p);
          bad++;
        end
      end else begin
        $display("ERROR: index entry %0d not written", j);
        bad++;
      end
      image[p]   = slice_scale[j];
      image[p+1] = 0;
      image[p+2] = slice_luma[j] >> 8;
      image[p+3] = slice_luma[j];
      if (header_bytes == 6) begin
        image[p+4] = slice_alpha[j] >> 8;
        image[p+5] = slice_alpha[j];
      end
      for (int i = header_bytes; i < slice_bytes[j] - slice_alpha[j]; i++)
      image[p+i] = payload[q++];
      for (int i = slice_bytes[j] - slice_alpha[j]; i < slice_bytes[j]; i++)
      image[p+i] = alpha_payload[r++];
      p += slice_bytes[j];
    end
    for (int i = 0; i < total; i++) begin
      if (!mem.exists(out + i)) begin
        if (bad < 10) $display("ERROR: byte %0d of the frame not written", i);
        bad++;
      end else if (mem[out+i] != image[i]) begin
        if (bad < 10) $display("ERROR: byte %0d is %02x, expected %02x", i, mem[out+i], image[i]);
        bad++;
      end
    end
    foreach (mem[a]) begin
      if (!((a >= out && a < out + total) || (a >= index && a < index + 4 * n_slices) ||
            proxy_exp.exists(a))) begin
        if (bad < 10) $display("ERROR: write outside the buffers at %h", a);
        bad++;
      end
    end
    return bad;
  endfunction

  task automatic start_frame(int n, longint out, longint index, int size);
    cfg_num_slices   = n;
    cfg_data_offset  = 160 + 32 * ((2 * n + 31) / 32);
    cfg_out_addr     = out;
    cfg_index_addr   = index;
    cfg_out_size     = size;
    cfg_alpha        = (header_bytes == 6);
    cfg_interlaced   = frame_interlaced;
    cfg_bottom_first = frame_bottom_first;
    cfg_first_slices = 18'(frame_first_slices);
    for (int i = 0; i < 16; i++) begin
      cfg_matrix_y[32*i+:32] = $urandom();
      cfg_matrix_c[32*i+:32] = $urandom();
    end
    mem.delete();
    proxy_exp.delete();
    proxy_bursts = 0;
    error_responses = 0;
    error_pulses = 0;
    payload.delete();
    alpha_payload.delete();
    alpha_words_taken = 0;
    alpha_copy_cycles = 0;
    alpha_in_slice = 0;
    @(negedge clk);
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
  endtask

  int passed = 0;
  int failed = 0;

  task automatic run_frame(string name, int n, int max_bytes, longint out, longint index,
                           int max_alpha = 0);
    int bad;
    int cycles = 0;
    bit done_seen = 0;
    make_frame(n, max_bytes, max_alpha);
    start_frame(n, out, index, 32'hFFFF_FFFF);
    // Stop the drivers on the watchdog too, because a driver that waits for a ready
    // that never comes would otherwise hold the run forever
    fork
      drive_info();
      drive_words();
      drive_alpha();
      if (proxy_lines != 0) drive_proxy(proxy_lines, proxy_base, 1024);
    join_none
    while (!frame_done && cycles < 200000) begin
      @(posedge clk);
      cycles++;
    end
    done_seen = frame_done;
    // Let the proxy writes finish after the frame
    while (done_seen && (proxy_running || !idle) && cycles < 200000) begin
      @(posedge clk);
      cycles++;
    end
    disable fork;
    info_valid  = 1'b0;
    word_valid  = 1'b0;
    alpha_valid = 1'b0;
    proxy_valid = 1'b0;
    if (!done_seen || proxy_running) begin
      foreach (aw_q_addr[i]) $display("  pending AW %h len %0d", aw_q_addr[i], aw_q_len[i]);
      $display("FAIL %s: watchdog, frame_done never came", name);
      failed++;
      return;
    end
    repeat (2) @(posedge clk);
    bad = check_frame(out, index, frame_bytes) + check_proxy(0) + errors;
    errors = 0;
    if (error_pulses != error_responses) begin
      $display("ERROR: %0d write error pulses for %0d error responses", error_pulses,
               error_responses);
      bad++;
    end
    if (bad == 0 && idle) begin
      $display("PASS %s: %0d slices, %0d bytes, %0d cycles", name, n, frame_bytes, cycles);
      if (proxy_lines != 0) begin
        $display("  proxy: %0d lines in %0d bursts, %0d error responses", proxy_lines,
                 proxy_bursts, error_responses);
      end
      if (max_alpha != 0) begin
        $display("  alpha: %0d words in %0d clocks of copy", alpha_words_taken, alpha_copy_cycles);
      end
      passed++;
    end else begin
      $display("FAIL %s: %0d errors, idle %0d", name, bad, idle);
      failed++;
    end
  endtask

  task automatic run_overflow(string name, longint out, longint index);
    int cycles = 0;
    bit seen = 0;
    make_frame(40, 200);
    start_frame(40, out, index, 160 + 96 + 2000);
    fork
      drive_info();
      begin
        fork
          drive_words();
        join_none
        while (!seen && cycles < 100000) begin
          @(posedge clk);
          seen = overflow;
          cycles++;
        end
        @(negedge clk);
        flush = 1'b1;
        repeat (5) @(posedge clk);
        while (!idle) @(posedge clk);
        @(negedge clk);
        flush = 1'b0;
        disable fork;
      end
    join_any
    disable fork;
    info_valid = 1'b0;
    word_valid = 1'b0;
    foreach (mem[a]) begin
      if (!((a >= out && a < out + 160 + 96 + 2000) || (a >= index && a < index + 160))) begin
        errors++;
      end
    end
    if (seen && errors == 0) begin
      $display("PASS %s: overflow raised, nothing written outside the buffer", name);
      passed++;
    end else begin
      $display("FAIL %s: overflow %0d, errors %0d", name, seen, errors);
      failed++;
    end
    errors = 0;
  endtask

  // Copy rate with no gap on the alpha port and no AXI backpressure
  task automatic run_alpha_rate(string name, longint out, longint index);
    int failed_before = failed;
    stall_pct = 0;
    alpha_gap_pct = 0;
    run_frame({name, "_frame"}, 12, 300, out, index, 3000);
    stall_pct = 10;
    alpha_gap_pct = 30;
    if (failed != failed_before) return;
    if (alpha_copy_cycles == alpha_words_taken) begin
      $display("PASS %s: %0d alpha words in %0d clocks", name, alpha_words_taken,
               alpha_copy_cycles);
      passed++;
    end else if (AXI_DATA_W < 256) begin
      // A 128-bit bus drains one 256-bit word every two clocks, so the copy rate is the bus rate
      $display("PASS %s: %0d alpha words in %0d clocks, bound by the %0d-bit bus", name,
               alpha_words_taken, alpha_copy_cycles, AXI_DATA_W);
      passed++;
    end else begin
      $display("FAIL %s: %0d alpha words took %0d clocks", name, alpha_words_taken,
               alpha_copy_cycles);
      failed++;
    end
  endtask

  // Flush after a middle word of one slice's alpha, then check that nothing more is written
  task automatic run_alpha_flush(string name, longint out, longint index);
    int cycles = 0;
    int target;
    int limit;
    bit done_seen = 0;
    bit ready_in_flush = 0;
    make_frame(20, 300, 2000);
    target = $urandom_range(17, 2);
    set_alpha(target, 1500);
    start_frame(20, out, index, 32'hFFFF_FFFF);
    limit = cfg_data_offset;
    for (int j = 0; j < 20; j++) limit += slice_bytes[j];
    // The drivers keep offering through the flush, which drains their records and words
    fork
      drive_info();
      drive_words();
      drive_alpha();
    join_none
    while (!(alpha_taken_mid && alpha_taken_slice == target) && cycles < 100000) begin
      @(posedge clk);
      done_seen |= frame_done;
      cycles++;
    end
    repeat ($urandom_range(2)) @(posedge clk);
    @(negedge clk);
    flush = 1'b1;
    repeat (5) begin
      @(posedge clk);
      ready_in_flush |= alpha_ready;
    end
    while (!idle) begin
      @(posedge clk);
      ready_in_flush |= alpha_ready;
    end
    @(negedge clk);
    flush = 1'b0;
    disable fork;
    info_valid  = 1'b0;
    word_valid  = 1'b0;
    alpha_valid = 1'b0;
    repeat (20) begin
      @(posedge clk);
      done_seen |= frame_done;
    end
    foreach (mem[a]) begin
      if (!((a >= out && a < out + limit) || (a >= index && a < index + 4 * 20))) errors++;
    end
    if (cycles < 100000 && !done_seen && !ready_in_flush && idle && errors == 0) begin
      $display("PASS %s: flushed in the alpha of slice %0d, nothing more written", name, target);
      passed++;
    end else begin
      $display(
          "FAIL %s: cycles %0d, frame_done %0d, alpha ready in flush %0d, idle %0d, errors %0d",
          name, cycles, done_seen, ready_in_flush, idle, errors);
      failed++;
    end
    errors = 0;
  endtask

  // Flush with proxy bursts held and on the bus, then check every byte that was written
  task automatic run_proxy_flush(string name, longint out, longint index);
    int limit;
    int wait_cycles = $urandom_range(3000, 300);
    make_frame(60, 300);
    start_frame(60, out, index, 32'hFFFF_FFFF);
    limit = cfg_data_offset;
    for (int j = 0; j < 60; j++) limit += slice_bytes[j];
    fork
      drive_info();
      drive_words();
      drive_proxy(64, proxy_base, 1024);
    join_none
    repeat (wait_cycles) @(posedge clk);
    @(negedge clk);
    flush = 1'b1;
    repeat (5) @(posedge clk);
    while (!idle) @(posedge clk);
    @(negedge clk);
    flush = 1'b0;
    disable fork;
    info_valid    = 1'b0;
    word_valid    = 1'b0;
    proxy_valid   = 1'b0;
    proxy_running = 0;
    errors += check_proxy(1);
    foreach (mem[a]) begin
      if (!((a >= out && a < out + limit) || (a >= index && a < index + 4 * 60) ||
            proxy_exp.exists(a))) begin
        errors++;
      end
    end
    if (idle && errors == 0) begin
      $display("PASS %s: flushed after %0d cycles with %0d proxy bursts sent", name,
               wait_cycles, proxy_bursts);
      passed++;
    end else begin
      $display("FAIL %s: idle %0d, errors %0d", name, idle, errors);
      failed++;
    end
    errors = 0;
  endtask

  // Reset in a cycle in which a write address, or a write data beat, waits for its READY:
  // AWVALID and WVALID are low in every cycle with rst high, the first one included
  task automatic run_reset_held(string name, bit data_side, longint out, longint index);
    int cycles = 0;
    int bad = 0;
    bit found = 0;
    make_frame(40, 300);
    start_frame(40, out, index, 32'hFFFF_FFFF);
    stall_pct = 97;
    fork
      drive_info();
      drive_words();
    join_none
    while (!found && cycles < 100000) begin
      @(negedge clk);
      cycles++;
      found = data_side ? (wvalid && !wready) : (awvalid && !awready);
    end
    if (found) begin
      rst = 1'b1;
      for (int c = 0; c < 2; c++) begin
        #1;
        if (awvalid || wvalid) begin
          $display("ERROR: AWVALID %0d and WVALID %0d in cycle %0d with rst high", awvalid,
                   wvalid, c);
          bad++;
        end
        @(negedge clk);
      end
      rst = 1'b0;
    end
    disable fork;
    info_valid = 1'b0;
    word_valid = 1'b0;
    stall_pct  = 10;
    repeat (2) @(posedge clk);
    if (found && bad == 0 && idle) begin
      $display("PASS %s: reset %0d cycles into the frame", name, cycles);
      passed++;
    end else begin
      $display("FAIL %s: held %0s found %0d, %0d cycles with a VALID in reset, idle %0d", name,
               data_side ? "W" : "AW", found, bad, idle);
      failed++;
    end
  endtask

  // A frame of the given picture, progressive or interlaced, with the slice counts of the
  // interface document. A nonzero want_slices is checked against the count and data offset.
  task automatic run_geometry(string name, int width, int height, int slice_log2, bit interlaced,
                              bit bottom_first, int max_bytes, longint out, longint index,
                              int max_alpha = 0, int want_slices = 0, int want_offset = 0);
    int per_row = ((width + 15) / 16 + (1 << slice_log2) - 1) >> slice_log2;
    int top_rows = ((height + 1) / 2 + 15) / 16;
    int bottom_rows = (height / 2 + 15) / 16;
    int n;
    frame_interlaced   = interlaced;
    frame_bottom_first = interlaced && bottom_first;
    if (interlaced) begin
      n = per_row * (top_rows + bottom_rows);
      frame_first_slices = per_row * (bottom_first ? bottom_rows : top_rows);
    end else begin
      n = per_row * ((height + 15) / 16);
      frame_first_slices = 0;
    end
    cfg_width      = 14'(width);
    cfg_height     = 13'(height);
    cfg_slice_log2 = 2'(slice_log2);
    $display("%s: %0d x %0d, field mode %0d, %0d slices, %0d in the first field", name, width,
             height, !interlaced ? 0 : (bottom_first ? 2 : 1), n, frame_first_slices);
    if (want_slices != 0 && (n != want_slices || 160 + 32 * ((2 * n + 31) / 32) != want_offset))
    begin
      $display("FAIL %s: %0d slices and data offset %0d, expected %0d and %0d", name, n,
               160 + 32 * ((2 * n + 31) / 32), want_slices, want_offset);
      failed++;
    end
    run_frame(name, n, max_bytes, out, index, max_alpha);
    frame_interlaced   = 0;
    frame_bottom_first = 0;
    frame_first_slices = 0;
    cfg_width          = 14'd1920;
    cfg_height         = 13'd1080;
    cfg_slice_log2     = 2'd3;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_pack: AXI_DATA_W %0d, seed %0d", AXI_DATA_W, seed);
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    run_frame("one_slice", 1, 40, 40'h10_0000_0000, 40'h20_0000_0000);
    run_frame("small_slices", 37, 20, 40'h10_0000_0F00, 40'h20_0000_0FE0);
    run_frame("large_slices", 24, 2000, 40'h10_0001_0FA0, 40'h20_0000_0000);
    run_frame("many_slices", 300, 60, 40'h10_0002_0000, 40'h20_0001_0FC0);
    stall_pct = 50;
    run_frame("heavy_backpressure", 50, 300, 40'h10_0003_0FE0, 40'h20_0002_0000);
    stall_pct = 10;
    run_overflow("overflow", 40'h10_0004_0000, 40'h20_0003_0000);
    run_frame("after_overflow", 16, 100, 40'h10_0005_0020, 40'h20_0004_0000);
    run_frame("alpha_one_slice", 1, 40, 40'h10_0006_0000, 40'h20_0005_0000, 40);
    run_frame("alpha_small", 37, 20, 40'h10_0006_0F40, 40'h20_0005_0FE0, 64);
    run_frame("alpha_largest", 10, 2000, 40'h10_0007_0FA0, 40'h20_0006_0000,
              1024 << cfg_slice_log2);
    stall_pct = 50;
    run_frame("alpha_backpressure", 40, 300, 40'h10_0009_0FE0, 40'h20_0007_0000, 700);
    stall_pct = 10;
    run_frame("no_alpha_after_alpha", 20, 200, 40'h10_000A_0000, 40'h20_0008_0000);
    run_alpha_rate("alpha_rate", 40'h10_000B_0000, 40'h20_0009_0000);
    run_alpha_flush("alpha_flush", 40'h10_000C_0000, 40'h20_000A_0000);
    run_frame("alpha_after_flush", 16, 100, 40'h10_000D_0020, 40'h20_000B_0000, 500);
    run_geometry("interlaced_top_first", 256, 33, 0, 1, 0, 80, 40'h10_000E_0000, 40'h20_000C_0000);
    run_geometry("interlaced_bottom_first", 256, 33, 0, 1, 1, 80, 40'h10_000F_0040,
                 40'h20_000D_0000);
    run_geometry("progressive_after_interlaced", 256, 33, 0, 0, 0, 80, 40'h10_0010_0000,
                 40'h20_000E_0000);
    run_geometry("interlaced_8192x16", 8192, 16, 0, 1, 0, 12, 40'h10_0011_0000, 40'h20_000F_0000, 0,
                 1024, 2208);
    run_geometry("progressive_8192x16", 8192, 16, 0, 0, 0, 12, 40'h10_0012_0000, 40'h20_0010_0000,
                 0, 512, 1184);
    run_geometry("interlaced_alpha", 640, 48, 1, 1, 1, 200, 40'h10_0013_0FE0, 40'h20_0011_0000,
                 300);
    run_reset_held("reset_aw_held", 0, 40'h10_0013_8000, 40'h20_0011_8000);
    run_reset_held("reset_w_held", 1, 40'h10_0013_C000, 40'h20_0011_C000);
    run_frame("after_reset", 16, 100, 40'h10_0013_E000, 40'h20_0011_E000);
    // Proxy picture bursts beside the bitstream
    proxy_lines = 24;
    proxy_base  = 40'h30_0000_0F00;
    run_frame("proxy_small_slices", 37, 20, 40'h10_0014_0000, 40'h20_0012_0000);
    proxy_base = 40'h30_0001_0A00;
    run_frame("proxy_large_slices", 24, 2000, 40'h10_0015_0FA0, 40'h20_0013_0000);
    proxy_max_beats = 16;
    proxy_base = 40'h30_0002_0E00;
    run_frame("proxy_16_beats", 30, 300, 40'h10_0016_0000, 40'h20_0014_0000);
    proxy_max_beats = 8;
    stall_pct = 50;
    proxy_base = 40'h30_0003_0C20;
    run_frame("proxy_backpressure", 40, 300, 40'h10_0017_0FE0, 40'h20_0015_0000, 700);
    stall_pct = 10;
    proxy_gap_pct = 0;
    proxy_lines = 64;
    proxy_base = 40'h30_0004_0000;
    run_frame("proxy_streaming", 20, 100, 40'h10_0018_0000, 40'h20_0016_0000);
    proxy_gap_pct = 30;
    proxy_lines = 24;
    proxy_err_pct = 20;
    proxy_base = 40'h30_0005_0F80;
    run_frame("proxy_write_errors", 30, 200, 40'h10_0019_0000, 40'h20_0017_0000);
    proxy_err_pct = 0;
    proxy_base = 40'h30_0006_0000;
    run_proxy_flush("proxy_flush", 40'h10_001A_0000, 40'h20_0018_0000);
    proxy_base = 40'h30_0007_0FE0;
    run_frame("proxy_after_flush", 16, 100, 40'h10_001B_0020, 40'h20_0019_0000);
    proxy_lines = 0;
    cfg_proxy_frame = 1'b1;
    run_frame("proxy_frame_flag", 12, 100, 40'h10_001C_0000, 40'h20_001A_0000);
    cfg_proxy_frame = 1'b0;
    $display("tb_pack: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_pack failed");
    $finish;
  end

endmodule
