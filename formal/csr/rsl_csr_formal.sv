// Descriptor queue and result formal wrapper

module rsl_csr_formal #(
    parameter int RESPONSE_WAIT = 2,
    parameter int WRITE_LIMIT = 24,
    parameter int READ_LIMIT = 8
) (
    input logic        clk,
    input logic        rst,
    input logic        s_axil_awvalid,
    input logic [11:0] s_axil_awaddr,
    input logic [ 2:0] s_axil_awprot,
    input logic        s_axil_wvalid,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bready,
    input logic        s_axil_arvalid,
    input logic [11:0] s_axil_araddr,
    input logic [ 2:0] s_axil_arprot,
    input logic        s_axil_rready,
    input logic        units_idle,
    input logic        frame_done,
    input logic [31:0] frame_bytes,
    input logic        read_error,
    input logic        write_error,
    input logic        overflow,
    input logic [31:0] count_value
);

  localparam int QUEUE_DEPTH = 8;
  localparam int RESULT_DEPTH = 8;
  localparam int TAG_LSB = 16;
  localparam logic [2:0] START_IDLE = 3'd0;
  localparam logic [2:0] START_LOAD = 3'd1;
  localparam logic [2:0] START_CHECK = 3'd2;
  localparam logic [2:0] START_PROXY_CHECK = 3'd3;
  localparam logic [2:0] START_PROXY_LOAD = 3'd4;

  logic        s_axil_awready;
  logic        s_axil_wready;
  logic        s_axil_bvalid;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_arready;
  logic        s_axil_rvalid;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        irq;
  logic        flush;

  logic        started_reg = 1'b0;
  logic        aw_stalled_reg;
  logic [11:0] aw_addr_reg;
  logic        w_stalled_reg;
  logic [31:0] w_data_reg;
  logic [ 3:0] w_strb_reg;
  logic        ar_stalled_reg;
  logic [11:0] ar_addr_reg;
  logic [ 7:0] b_wait_reg;
  logic [ 7:0] r_wait_reg;
  logic [ 7:0] write_wait_reg;
  logic [ 7:0] read_wait_reg;
  logic [15:0] accepted_reg;
  logic [15:0] posted_reg;
  logic [15:0] popped_reg;
  logic [ 2:0] start_state;
  logic        proxy_load;
  logic [ 6:0] result_bits;
  logic [15:0] result_tag;
  logic [15:0] head_tag;

  rsl_csr u_dut (
      .clk             (clk),
      .rst             (rst),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .irq             (irq),
      .frame_start     (),
      .cfg_width       (),
      .cfg_height      (),
      .cfg_chroma444   (),
      .cfg_depth12     (),
      .cfg_slice_log2  (),
      .cfg_mb_cols     (),
      .cfg_mb_rows     (),
      .cfg_num_slices  (),
      .cfg_data_offset (),
      .cfg_y_addr      (),
      .cfg_cb_addr     (),
      .cfg_cr_addr     (),
      .cfg_y_stride    (),
      .cfg_c_stride    (),
      .cfg_out_addr    (),
      .cfg_out_size    (),
      .cfg_index_addr  (),
      .cfg_target      (),
      .cfg_matrix_y    (),
      .cfg_matrix_c    (),
      .cfg_alpha       (),
      .cfg_alpha_addr  (),
      .cfg_alpha_stride(),
      .cfg_interlaced  (),
      .cfg_bottom_first(),
      .cfg_field_rows  (),
      .cfg_first_slices(),
      .cfg_proxy(),
      .cfg_proxy_frame(),
      .cfg_proxy_y_addr(),
      .cfg_proxy_cb_addr(),
      .cfg_proxy_cr_addr(),
      .cfg_proxy_alpha_addr(),
      .cfg_proxy_y_stride(),
      .cfg_proxy_c_stride(),
      .units_idle      (units_idle),
      .frame_done      (frame_done),
      .frame_bytes     (frame_bytes),
      .read_error      (read_error),
      .write_error     (write_error),
      .overflow        (overflow),
      .flush           (flush),
      .count_sel       (),
      .count_value     (count_value)
  );

  assign start_state = u_dut.u_queue.start_state_reg;
  assign result_tag  = u_dut.result_push_data[TAG_LSB+:16];
  assign head_tag    = u_dut.result_head[TAG_LSB+:16];
  assign proxy_load  = (start_state == START_PROXY_LOAD);
  assign result_bits = u_dut.result_push_data[6:0];

  // Start in reset
  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // Remember stalled requests and count waits for a response to be taken
  always_ff @(posedge clk) begin
    aw_stalled_reg <= !rst && s_axil_awvalid && !s_axil_awready;
    aw_addr_reg    <= s_axil_awaddr;
    w_stalled_reg  <= !rst && s_axil_wvalid && !s_axil_wready;
    w_data_reg     <= s_axil_wdata;
    w_strb_reg     <= s_axil_wstrb;
    ar_stalled_reg <= !rst && s_axil_arvalid && !s_axil_arready;
    ar_addr_reg    <= s_axil_araddr;
    b_wait_reg     <= (!rst && s_axil_bvalid && !s_axil_bready) ? b_wait_reg + 8'd1 : 8'd0;
    r_wait_reg     <= (!rst && s_axil_rvalid && !s_axil_rready) ? r_wait_reg + 8'd1 : 8'd0;
  end

  // Software holds its requests, takes every response within RESPONSE_WAIT cycles
  // and tags every descriptor with its submit number
  always_comb begin
    if (!started_reg) begin
      assume (rst);
    end
    if (aw_stalled_reg && !rst) begin
      assume (s_axil_awvalid && s_axil_awaddr == aw_addr_reg);
    end
    if (w_stalled_reg && !rst) begin
      assume (s_axil_wvalid && s_axil_wdata == w_data_reg && s_axil_wstrb == w_strb_reg);
    end
    if (ar_stalled_reg && !rst) begin
      assume (s_axil_arvalid && s_axil_araddr == ar_addr_reg);
    end
    if (s_axil_bvalid && 32'(b_wait_reg) >= RESPONSE_WAIT) begin
      assume (s_axil_bready);
    end
    if (s_axil_rvalid && 32'(r_wait_reg) >= RESPONSE_WAIT) begin
      assume (s_axil_rready);
    end
    if (u_dut.u_queue.copy_begin) begin
      assume (u_dut.u_regs.stage_tag_reg == accepted_reg);
    end
  end

  // Count descriptors taken into the queue, results posted and results popped
  always_ff @(posedge clk) begin
    if (rst) begin
      accepted_reg <= '0;
      posted_reg   <= '0;
      popped_reg   <= '0;
    end else begin
      accepted_reg <= accepted_reg + 16'(u_dut.u_queue.copy_begin);
      posted_reg   <= posted_reg + 16'(u_dut.result_push);
      popped_reg   <= popped_reg + 16'(u_dut.u_result.result_pop);
    end
  end

  // Count cycles that a held write or an offered read waits
  always_ff @(posedge clk) begin
    if (rst) begin
      write_wait_reg <= '0;
      read_wait_reg  <= '0;
    end else begin
      write_wait_reg <= (u_dut.u_regs.aw_held_reg && u_dut.u_regs.w_held_reg && !u_dut.write_go) ?
          write_wait_reg + 8'd1 : 8'd0;
      read_wait_reg <= (s_axil_arvalid && !s_axil_arready) ? read_wait_reg + 8'd1 : 8'd0;
    end
  end

  // Results are posted and popped in submit order, one per descriptor, never dropped
  a_result_order :
  assert property (@(posedge clk) rst || !started_reg || !u_dut.result_push ||
      result_tag == posted_reg);
  a_result_room :
  assert property (@(posedge clk) rst || !started_reg || !u_dut.result_push ||
      u_dut.u_result.result_push_ready);
  a_pop_order :
  assert property (@(posedge clk) rst || !started_reg || !u_dut.u_result.result_pop ||
      head_tag == popped_reg);
  a_in_flight :
  assert property (@(posedge clk) rst || !started_reg ||
      accepted_reg - posted_reg ==
      16'(u_dut.u_queue.count_reg) + 16'(u_dut.u_frame.active_reg) + 16'(proxy_load));

  // Result bits agree: the proxy index only with both frames complete, the proxy-pass bit
  // only with the main frame complete, and each size only with its index
  a_result_proxy_valid :
  assert property (@(posedge clk) rst || !started_reg || !u_dut.result_push || !result_bits[5] ||
      (result_bits[4] && result_bits[3:0] == 4'd0 && !result_bits[6]));
  a_result_proxy_pass :
  assert property (@(posedge clk) rst || !started_reg || !u_dut.result_push || !result_bits[6] ||
      (result_bits[4] && result_bits[3:0] != 4'd0));
  a_result_bytes :
  assert property (@(posedge clk) rst || !started_reg || !u_dut.result_push ||
      ((result_bits[4] || u_dut.result_push_data[63:32] == '0) &&
       (result_bits[5] || u_dut.result_push_data[95:64] == '0)));

  // No frame starts while stop is set, and the proxy pass follows a completed main pass
  a_start_not_stopped :
  assert property (@(posedge clk) rst || !started_reg ||
      !(u_dut.descriptor_start || u_dut.proxy_start) || !u_dut.u_regs.stop_reg);
  a_proxy_load_after_done :
  assert property (@(posedge clk) rst || !started_reg || !u_dut.proxy_load_begin ||
      (u_dut.u_frame.frame_end && u_dut.u_frame.done_seen_reg && !u_dut.u_frame.flush_reg &&
       u_dut.u_frame.shadow_proxy_reg));
  a_results_held :
  assert property (@(posedge clk) rst || !started_reg ||
      posted_reg - popped_reg == 16'(u_dut.result_level));

  // Events by their cycle at the ports, each seen two cycles later: read error and completion
  // as they come, write error and overflow one cycle later, abort two cycles after its write
  // while a descriptor is busy, stop one cycle after the stop register. The first event
  // decides, errors in their order ahead of the completion, the completion ahead of an abort
  // or stop.
  logic [1:0] abort_past_reg;
  logic [1:0] control_past_reg;
  logic       write_error_past_reg;
  logic       overflow_past_reg;
  logic       stop_past_reg;
  logic       port_error;
  logic [3:0] port_code;
  logic       port_cancel;
  logic       running;
  logic       control_event;

  assign control_event = u_dut.abort_write || u_dut.stop_write;

  always_ff @(posedge clk) begin
    if (rst) begin
      abort_past_reg       <= 2'b00;
      control_past_reg     <= 2'b00;
      write_error_past_reg <= 1'b0;
      overflow_past_reg    <= 1'b0;
      stop_past_reg        <= 1'b0;
    end else begin
      abort_past_reg <= {abort_past_reg[0], u_dut.abort_write && (u_dut.active || proxy_load)};
      control_past_reg     <= {control_past_reg[0], control_event};
      write_error_past_reg <= write_error;
      overflow_past_reg    <= overflow;
      stop_past_reg        <= u_dut.u_regs.stop_reg;
    end
  end

  assign port_error = read_error || write_error_past_reg || overflow_past_reg;
  assign port_code = read_error ? 4'd1 : write_error_past_reg ? 4'd2 : overflow_past_reg ? 4'd3 :
      4'd4;
  assign port_cancel = abort_past_reg[1] || stop_past_reg;
  assign running = u_dut.u_frame.active_reg && !u_dut.u_frame.flush_reg &&
      !u_dut.u_frame.done_seen_reg;

  a_first_error :
  assert property (@(posedge clk) rst || !started_reg || !(running && port_error) ||
      (u_dut.u_frame.flush_begin && u_dut.u_frame.flush_cause == port_code));
  a_done_first :
  assert property (@(posedge clk) rst || !started_reg ||
      !(running && frame_done && !port_error) || !u_dut.u_frame.flush_begin);
  a_cancel_flush :
  assert property (@(posedge clk) rst || !started_reg ||
      !(running && !frame_done && !port_error && port_cancel) ||
      (u_dut.u_frame.flush_begin && u_dut.u_frame.flush_cause == 4'd4));
  a_flush_cause :
  assert property (@(posedge clk) rst || !started_reg || !u_dut.u_frame.flush_begin ||
      (running && (port_error || (!frame_done && port_cancel))));

  // No abort or stop in the last three cycles before the proxy pass starts, and one that
  // reaches the load two cycles late ends it
  a_proxy_start_clean :
  assert property (@(posedge clk) rst || !started_reg || !u_dut.proxy_start ||
      (!control_event && control_past_reg == 2'b00 && !u_dut.u_regs.stop_reg));
  a_proxy_load_cancel :
  assert property (@(posedge clk) rst || !started_reg || !(proxy_load && port_cancel) ||
      u_dut.proxy_cancel_load);

  // A submit waits while the head is loaded and checked, until the cycle it leaves the queue
  a_submit_after_load :
  assert property (@(posedge clk) rst || !started_reg || !u_dut.submit_write ||
      !(start_state == START_LOAD || start_state == START_PROXY_CHECK ||
        (start_state == START_CHECK && !u_dut.u_queue.check_end)));

  // Reach a completion, and a flush for each cause, in the cycle of an abort that the
  // completion or the error comes before
  c_done_with_abort :
  cover property (@(posedge clk) !rst && running && frame_done && abort_past_reg[1]);
  c_error_with_abort :
  cover property (@(posedge clk) !rst && running && read_error && write_error_past_reg &&
      abort_past_reg[1]);

  // A held write takes effect within WRITE_LIMIT cycles, a read is accepted within READ_LIMIT
`ifdef WRITE_PROGRESS
  a_write_progress :
  assert property (@(posedge clk) rst || !started_reg || 32'(write_wait_reg) < WRITE_LIMIT);

  // Reach a held write that waits behind other work
  c_write_wait :
  cover property (@(posedge clk) !rst && started_reg && u_dut.write_go && write_wait_reg >= 8'd8);
`endif  a_read_progress :
  assert property (@(posedge clk) rst || !started_reg || 32'(read_wait_reg) < READ_LIMIT);

  // Reach a frame with two descriptors queued behind it, a rejected descriptor and a popped result
  c_queue_two :
  cover property (@(posedge clk) !rst && u_dut.u_queue.count_reg == 4'd2 &&
      u_dut.u_frame.active_reg);
  c_reject :
  cover property (@(posedge clk) !rst && u_dut.descriptor_reject && posted_reg == 16'd1);
  c_pop :
  cover property (@(posedge clk) !rst && u_dut.u_result.result_pop && popped_reg == 16'd1);

  // Reach the load of a proxy shadow, and an abort or stop that ends it
  c_proxy_load :
  cover property (@(posedge clk) !rst && u_dut.proxy_load_begin);
  c_proxy_cancel :
  cover property (@(posedge clk) !rst && u_dut.proxy_cancel_load);

  // Lemmas on the queue and the start sequencer so that induction closes
  logic [2:0] tail_expected;
  logic [2:0] load_last;
  logic [2:0] copy_last;
  logic       load_phase_ok;
  logic       shadow_due;

  assign load_last = u_dut.u_frame.shadow_proxy_reg ? 3'd7 : 3'd5;
  assign copy_last = u_dut.u_regs.stage_proxy_reg ? 3'd7 : 3'd5;

  assign tail_expected = 3'(u_dut.u_queue.head_reg + 3'(u_dut.u_queue.count_reg) -
      3'(u_dut.u_queue.copy_active_reg));
  assign load_phase_ok = u_dut.u_queue.load_issue_reg ?
      (u_dut.u_queue.load_word_reg <= load_last &&
       u_dut.u_queue.capture_valid_reg == (u_dut.u_queue.load_word_reg != 3'd0) &&
       (u_dut.u_queue.load_word_reg == 3'd0 ||
        u_dut.u_queue.capture_word_reg == u_dut.u_queue.load_word_reg - 3'd1)) :
      (u_dut.u_queue.capture_valid_reg && u_dut.u_queue.capture_word_reg == load_last);
  assign shadow_due = (start_state == START_LOAD &&
      (!u_dut.u_queue.load_issue_reg || u_dut.u_queue.load_word_reg >= 3'd3)) ||
      start_state == START_CHECK || start_state == START_PROXY_CHECK || proxy_load ||
      u_dut.u_frame.active_reg;

  l_state :
  assert property (@(posedge clk) rst || !started_reg || start_state <= START_PROXY_LOAD);
  l_count :
  assert property (@(posedge clk) rst || !started_reg ||
      (u_dut.u_queue.count_reg <= 4'(QUEUE_DEPTH) &&
      u_dut.u_queue.count_reg >= 4'(u_dut.u_queue.copy_active_reg) +
      4'(start_state != START_IDLE && start_state != START_PROXY_LOAD)));
  l_tail :
  assert property (@(posedge clk) rst || !started_reg || u_dut.u_queue.tail_reg == tail_expected);
  l_copy :
  assert property (@(posedge clk) rst || !started_reg || !u_dut.u_queue.copy_active_reg ||
      (u_dut.u_queue.copy_word_reg <= copy_last && u_dut.u_queue.count_reg != '0 &&
       u_dut.u_regs.stage_tag_reg == accepted_reg - 16'd1));
  l_starting :
  assert property (@(posedge clk) rst || !started_reg || start_state == START_IDLE ||
      ((u_dut.u_queue.count_reg != '0 || proxy_load) && !u_dut.u_frame.active_reg &&
       u_dut.result_level < 4'(RESULT_DEPTH)));
  l_proxy_load :
  assert property (@(posedge clk) rst || !started_reg || !proxy_load ||
      (!u_dut.u_frame.flush_reg && !u_dut.u_frame.done_seen_reg &&
       !u_dut.u_frame.proxy_cancel_reg && !u_dut.u_queue.load_issue_reg &&
       !u_dut.u_frame.shadow_proxy_reg));
  l_flush_done :
  assert property (@(posedge clk) rst || !started_reg ||
      !(u_dut.u_frame.flush_reg && u_dut.u_frame.done_seen_reg));
  l_proxy_pass :
  assert property (@(posedge clk) rst || !started_reg ||
      !(u_dut.u_frame.shadow_proxy_reg && u_dut.u_frame.shadow_proxy_frame_reg));
  l_flush_code :
  assert property (@(posedge clk) rst || !started_reg || !u_dut.u_frame.flush_reg ||
      (u_dut.u_frame.flush_code_reg != 4'd0 && u_dut.u_frame.flush_code_reg <= 4'd4));
  l_check_main :
  assert property (@(posedge clk) rst || !started_reg ||
      !((start_state == START_CHECK || start_state == START_PROXY_CHECK ||
         (start_state == START_LOAD &&
          (!u_dut.u_queue.load_issue_reg || u_dut.u_queue.load_word_reg >= 3'd3))) &&
        u_dut.u_frame.shadow_proxy_frame_reg));
  l_proxy_active :
  assert property (@(posedge clk) rst || !started_reg || u_dut.u_frame.active_reg ||
      (!u_dut.u_frame.flush_reg && !u_dut.u_frame.done_seen_reg &&
       !u_dut.u_frame.proxy_cancel_reg));
  l_active_room :
  assert property (@(posedge clk) rst || !started_reg || !u_dut.u_frame.active_reg ||
      u_dut.result_level < 4'(RESULT_DEPTH));
  l_load :
  assert property (@(posedge clk) rst || !started_reg || start_state != START_LOAD ||
      (!u_dut.u_queue.copy_active_reg && load_phase_ok));
  l_load_idle :
  assert property (@(posedge clk) rst || !started_reg || start_state == START_LOAD ||
      (!u_dut.u_queue.load_issue_reg && !u_dut.u_queue.capture_valid_reg));
  l_check_count :
  assert property (@(posedge clk) rst || !started_reg ||
      (start_state == START_CHECK ? u_dut.u_queue.check_count_reg <= 3'd5 :
       (start_state == START_PROXY_CHECK || proxy_load) ? u_dut.u_queue.check_count_reg <= 3'd6 :
       u_dut.u_queue.check_count_reg == '0));
  l_capture_tag :
  assert property (@(posedge clk) rst || !started_reg || start_state != START_LOAD ||
      !u_dut.u_queue.capture_valid_reg || u_dut.u_queue.capture_word_reg != 3'd1 ||
      (u_dut.u_queue.u_queue_ram.tag_read_reg &&
       u_dut.u_queue.u_queue_ram.tag_rdata_reg == posted_reg));
  l_shadow_tag :
  assert property (@(posedge clk) rst || !started_reg || !shadow_due ||
      u_dut.u_frame.shadow_tag_reg == posted_reg);

  l_read_wait :
  assert property (@(posedge clk) rst || !started_reg ||
      (!u_dut.u_regs.read_busy_reg ?
           (32'(read_wait_reg) <= RESPONSE_WAIT + 3 && !u_dut.u_regs.r_valid_reg) :
       !u_dut.u_regs.r_valid_reg ?
           (u_dut.u_regs.read_step_reg <= 2'd1 && read_wait_reg <= 8'(u_dut.u_regs.read_step_reg)) :
       (read_wait_reg <= r_wait_reg + 8'd2 && 32'(r_wait_reg) <= RESPONSE_WAIT)));
  l_b_wait :
  assert property (@(posedge clk) rst || !started_reg || 32'(b_wait_reg) <= RESPONSE_WAIT);

  // The delays of the block match those of the events above, and a proxy load that goes on
  // has seen no abort or stop
  l_event_delays :
  assert property (@(posedge clk) rst || !started_reg ||
      (abort_past_reg == u_dut.u_regs.abort_delay_reg &&
       stop_past_reg == u_dut.u_regs.stop_delay_reg &&
       write_error_past_reg == u_dut.u_frame.write_error_reg &&
       overflow_past_reg == u_dut.u_frame.overflow_reg));
  l_proxy_load_quiet :
  assert property (@(posedge clk) rst || !started_reg || !proxy_load ||
      u_dut.u_queue.check_count_reg == '0 ||
      (!u_dut.u_regs.stop_reg && !control_past_reg[0] &&
       (u_dut.u_queue.check_count_reg == 3'd1 || !control_past_reg[1])));

  genvar entry;
  generate
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin : g_entry
      logic        written;
      logic [15:0] stored_tag;

      assign written = 32'(entry) + 1 < 32'(u_dut.u_queue.count_reg) ||
          (32'(entry) + 1 == 32'(u_dut.u_queue.count_reg) &&
           (!u_dut.u_queue.copy_active_reg || u_dut.u_queue.copy_word_reg >= 3'd2));

      assign stored_tag = u_dut.u_queue.u_queue_ram.tag_mem[3'(u_dut.u_queue.head_reg+3'(entry))];

      l_entry_tag :
      assert property (@(posedge clk) rst || !started_reg || !written ||
          stored_tag ==
          posted_reg + 16'(u_dut.u_frame.active_reg) + 16'(proxy_load) + 16'(entry));
    end

    for (entry = 0; entry < RESULT_DEPTH; entry = entry + 1) begin : g_result
      logic [95:0] stored_result;

      assign stored_result =
          u_dut.u_result.u_results.mem[3'(u_dut.u_result.u_results.rd_ptr_reg+3'(entry))];

      l_result_tag :
      assert property (@(posedge clk) rst || !started_reg || 32'(entry) >= 32'(u_dut.result_level) ||
          stored_result[TAG_LSB+:16] ==
          popped_reg + 16'(entry));
    end
  endgenerate

endmodule
