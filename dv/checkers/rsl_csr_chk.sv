// Register block checker

module rsl_csr_chk #(
    parameter int PLANE_ALIGN = 32
) (
    input logic          clk,
    input logic          rst,
    input logic          s_axil_awvalid,
    input logic          s_axil_awready,
    input logic [  11:0] s_axil_awaddr,
    input logic          s_axil_wvalid,
    input logic          s_axil_wready,
    input logic [  31:0] s_axil_wdata,
    input logic [   3:0] s_axil_wstrb,
    input logic          s_axil_bvalid,
    input logic          s_axil_bready,
    input logic          s_axil_arvalid,
    input logic          s_axil_arready,
    input logic [  11:0] s_axil_araddr,
    input logic          s_axil_rvalid,
    input logic          s_axil_rready,
    input logic [  31:0] s_axil_rdata,
    input logic          irq,
    input logic          frame_start,
    input logic          flush,
    input logic          units_idle,
    input logic [   3:0] count,
    input logic [   2:0] head,
    input logic [   2:0] tail,
    input logic          copy_active,
    input logic          load_issue,
    input logic          active,
    input logic          descriptor_start,
    input logic          descriptor_reject,
    input logic          frame_end,
    input logic          result_push,
    input logic          result_push_ready,
    input logic          copy_begin,
    input logic [  15:0] stage_tag,
    input logic [  15:0] result_tag,
    input logic          result_pop,
    input logic [  15:0] head_tag,
    input logic [   2:0] irq_status,
    input logic [   2:0] irq_enable,
    input logic [  13:0] cfg_width,
    input logic [  39:0] cfg_y_addr,
    input logic [  39:0] cfg_cb_addr,
    input logic [  39:0] cfg_cr_addr,
    input logic [  23:0] cfg_y_stride,
    input logic [  23:0] cfg_c_stride,
    input logic          cfg_alpha,
    input logic [  39:0] cfg_alpha_addr,
    input logic [  23:0] cfg_alpha_stride,
    input logic [  12:0] cfg_height,
    input logic [   1:0] cfg_slice_log2,
    input logic [   9:0] cfg_mb_cols,
    input logic [   8:0] cfg_mb_rows,
    input logic [  17:0] cfg_num_slices,
    input logic [  31:0] cfg_data_offset,
    input logic [  31:0] cfg_out_size,
    input logic [  31:0] cfg_target,
    input logic          cfg_interlaced,
    input logic          cfg_bottom_first,
    input logic [   8:0] cfg_field_rows,
    input logic [  17:0] cfg_first_slices,
    input logic          stop,
    input logic          done_seen,
    input logic          descriptor_ok,
    input logic          proxy_load,
    input logic          proxy_load_begin,
    input logic          proxy_start,
    input logic [  95:0] result_data,
    input logic          cfg_proxy,
    input logic          cfg_proxy_frame,
    input logic [  39:0] cfg_proxy_y_addr,
    input logic [  39:0] cfg_proxy_cb_addr,
    input logic [  39:0] cfg_proxy_cr_addr,
    input logic [  39:0] cfg_proxy_alpha_addr,
    input logic [  23:0] cfg_proxy_y_stride,
    input logic [  23:0] cfg_proxy_c_stride,
    input logic          cfg_chroma444,
    input logic [  39:0] cfg_out_addr,
    input logic [  39:0] cfg_index_addr,
    input logic [1529:0] cfg_bits,
    input logic [ 209:0] cfg_proxy_bits,
    input logic          read_error,
    input logic          write_error,
    input logic          overflow,
    input logic          frame_done,
    input logic          abort_write,
    input logic          stop_write,
    input logic          flush_begin,
    input logic [   3:0] flush_code,
    input logic          proxy_cancel_load,
    input logic          submit_write,
    input logic [   2:0] start_state,
    input logic          check_end
);

  localparam int QUEUE_DEPTH = 8;

  int unsigned        started;
  int unsigned        ended;
  logic        [15:0] queued_tags    [$];
  logic        [15:0] posted_tags    [$];
  int                 mb_cols;
  int                 top_rows;
  int                 bottom_rows;
  int                 mb_rows;
  int                 slices_per_row;
  int                 data_offset;
  int                 proxy_width;
  int                 proxy_chroma_width;
  logic               main_completed;
  logic        [ 3:0] result_code;
  logic               result_index_valid;
  logic               result_proxy_valid;
  logic               result_proxy_pass;
  logic        [31:0] result_bytes;
  logic        [31:0] result_proxy_bytes;

  function automatic int ceil_div(input int value, input int divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // Derive the geometry from the shadowed size, two fields when interlaced
  assign mb_cols = ceil_div(int'(cfg_width), 16);
  assign top_rows = ceil_div(ceil_div(int'(cfg_height), 2), 16);
  assign bottom_rows = ceil_div(int'(cfg_height) / 2, 16);
  assign mb_rows = cfg_interlaced ? top_rows + bottom_rows : ceil_div(int'(cfg_height), 16);
  assign slices_per_row = ceil_div(mb_cols, 1 << cfg_slice_log2);
  assign data_offset = 160 + 32 * ceil_div(2 * slices_per_row * mb_rows, 32);

  // Proxy line widths of the main frame
  assign proxy_width = ceil_div(int'(cfg_width), 2);
  assign proxy_chroma_width = cfg_chroma444 ? proxy_width : ceil_div(proxy_width, 2);

  // Result word fields
  assign result_code = result_data[3:0];
  assign result_index_valid = result_data[4];
  assign result_proxy_valid = result_data[5];
  assign result_proxy_pass = result_data[6];
  assign result_bytes = result_data[63:32];
  assign result_proxy_bytes = result_data[95:64];

  // Nothing is accepted or offered during reset
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                                          !s_axil_bvalid && !s_axil_rvalid);

  // Master holds its requests
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst) s_axil_awvalid && !s_axil_awready |=>
                   rst || (s_axil_awvalid && $stable(
      s_axil_awaddr
  )));
  a_w_hold :
  assert property (@(posedge clk) disable iff (rst) s_axil_wvalid && !s_axil_wready |=>
                   rst || (s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  )));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst) s_axil_arvalid && !s_axil_arready |=>
                   rst || (s_axil_arvalid && $stable(
      s_axil_araddr
  )));

  // Slave holds its responses
  a_b_hold :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid && !s_axil_bready |=>
                   rst || (s_axil_bvalid));
  a_r_hold :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid && !s_axil_rready |=>
                   rst || (s_axil_rvalid && $stable(
      s_axil_rdata
  )));

  // Queue bookkeeping
  a_count_max :
  assert property (@(posedge clk) disable iff (rst) count <= QUEUE_DEPTH);
  a_pointers :
  assert property (@(posedge clk) disable iff (rst)
                   count[2:0] == tail - head + {2'b00, copy_active});
  a_one_ram_user :
  assert property (@(posedge clk) disable iff (rst) !(copy_active && load_issue));
  a_load_nonempty :
  assert property (@(posedge clk) disable iff (rst) load_issue |-> count != 0);

  // One frame at a time, flush only inside a frame
  a_start_idle :
  assert property (@(posedge clk) disable iff (rst) descriptor_start |-> !active && !flush);
  a_start_pulse :
  assert property (@(posedge clk) disable iff (rst) frame_start |-> active);
  a_flush_active :
  assert property (@(posedge clk) disable iff (rst) flush |-> active);
  a_end_alone :
  assert property (@(posedge clk) disable iff (rst) !(frame_end && descriptor_reject));
  a_flush_settled :
  assert property (@(posedge clk) disable iff (rst) frame_end && flush |-> $past(
      flush
  ) && $past(
      flush, 2
  ));
  a_end_idle :
  assert property (@(posedge clk) disable iff (rst) frame_end |-> units_idle);

  // Shadow holds while a frame runs
  a_shadow_stable :
  assert property (@(posedge clk) disable iff (rst) active && $past(active) |-> $stable(cfg_bits));
  a_proxy_shadow_stable :
  assert property (@(posedge clk) disable iff (rst) active && $past(active) |->
      $stable(cfg_proxy_bits));

  // No frame starts while stop is set
  a_start_not_stopped :
  assert property (@(posedge clk) disable iff (rst) (descriptor_start || proxy_start) |-> !stop);

  // A proxy main pass starts only with the proxy rules met
  a_proxy_rules :
  assert property (@(posedge clk) disable iff (rst) frame_start && cfg_proxy |->
      !cfg_proxy_frame && cfg_width >= 14'd32 && cfg_height >= 13'd32 &&
      cfg_proxy_y_addr[4:0] == 5'd0 && cfg_proxy_cb_addr[4:0] == 5'd0 &&
      cfg_proxy_cr_addr[4:0] == 5'd0 && cfg_proxy_y_stride[4:0] == 5'd0 &&
      cfg_proxy_c_stride[4:0] == 5'd0 && (!cfg_alpha || cfg_proxy_alpha_addr[4:0] == 5'd0) &&
      int'(cfg_proxy_y_stride) >= 2 * proxy_width &&
      int'(cfg_proxy_c_stride) >= 2 * proxy_chroma_width);

  // The proxy pass starts only after a completed main pass, and describes the proxy planes
  always @(posedge clk) begin
    if (rst) begin
      main_completed <= 1'b0;
    end else if (frame_start) begin
      main_completed <= 1'b0;
    end else if (frame_end && done_seen && cfg_proxy && !flush) begin
      main_completed <= 1'b1;
    end
  end

  a_proxy_after_main :
  assert property (@(posedge clk) disable iff (rst) frame_start && cfg_proxy_frame |->
      main_completed && !cfg_proxy);
  a_proxy_load_after_done :
  assert property (@(posedge clk) disable iff (rst) proxy_load_begin |->
      frame_end && done_seen && !flush && cfg_proxy);
  a_proxy_start_valid :
  assert property (@(posedge clk) disable iff (rst) proxy_start |-> proxy_load && descriptor_ok);
  a_proxy_planes :
  assert property (@(posedge clk) disable iff (rst) frame_start && cfg_proxy_frame |->
      cfg_out_addr[4:0] == 5'd0 && cfg_index_addr[4:0] == 5'd0 &&
      (!cfg_alpha || cfg_alpha_stride == cfg_proxy_y_stride));

  // Result bits agree: the proxy index only with both frames complete, the proxy-pass
  // bit only with the main frame complete, and each size only with its index
  a_result_proxy_valid :
  assert property (@(posedge clk) disable iff (rst) result_push && result_proxy_valid |->
      result_index_valid && result_code == 4'd0 && !result_proxy_pass);
  a_result_proxy_pass :
  assert property (@(posedge clk) disable iff (rst) result_push && result_proxy_pass |->
      result_index_valid && result_code != 4'd0 && result_code != 4'd5);
  a_result_bytes :
  assert property (@(posedge clk) disable iff (rst) result_push |->
      (result_index_valid || result_bytes == 32'd0) &&
      (result_proxy_valid || result_proxy_bytes == 32'd0) && result_data[15:7] == 9'd0);
  a_result_plain :
  assert property (@(posedge clk) disable iff (rst) result_push && !result_proxy_valid &&
      !result_proxy_pass |-> result_index_valid == (result_code == 4'd0));

  // An alpha frame starts only with an aligned alpha plane whose stride covers the line
  a_alpha_rules :
  assert property (@(posedge clk) disable iff (rst) frame_start && cfg_alpha |->
      cfg_alpha_addr[4:0] == 5'd0 && cfg_alpha_stride[4:0] == 5'd0 &&
      cfg_alpha_stride >= {9'd0, cfg_width, 1'b0});

  // Every plane that a frame reads starts on the plane alignment of the build, and so does
  // every proxy plane of a main pass with the proxy
  a_plane_align :
  assert property (@(posedge clk) disable iff (rst) frame_start |->
      ((cfg_y_addr | cfg_cb_addr | cfg_cr_addr) & 40'(PLANE_ALIGN - 1)) == 40'd0 &&
      ((cfg_y_stride | cfg_c_stride) & 24'(PLANE_ALIGN - 1)) == 24'd0 &&
      (!cfg_alpha || ((cfg_alpha_addr & 40'(PLANE_ALIGN - 1)) == 40'd0 &&
                      (cfg_alpha_stride & 24'(PLANE_ALIGN - 1)) == 24'd0)) &&
      (!cfg_proxy ||
       (((cfg_proxy_y_addr | cfg_proxy_cb_addr | cfg_proxy_cr_addr) &
         40'(PLANE_ALIGN - 1)) == 40'd0 &&
        ((cfg_proxy_y_stride | cfg_proxy_c_stride) & 24'(PLANE_ALIGN - 1)) == 24'd0 &&
        (!cfg_alpha || (cfg_proxy_alpha_addr & 40'(PLANE_ALIGN - 1)) == 40'd0))));

  // Field order only with interlace, and a progressive frame is one field of every slice
  a_bottom_first_interlaced :
  assert property (@(posedge clk) disable iff (rst) cfg_bottom_first |-> cfg_interlaced);
  a_progressive_fields :
  assert property (@(posedge clk) disable iff (rst) frame_start && !cfg_interlaced |->
      cfg_field_rows == cfg_mb_rows && cfg_first_slices == 18'd0);

  // A started frame has the geometry of the interface document and fits its target
  a_frame_rows :
  assert property (@(posedge clk) disable iff (rst) frame_start |->
      int'(cfg_mb_cols) == mb_cols && int'(cfg_mb_rows) == mb_rows);
  a_first_field_rows :
  assert property (@(posedge clk) disable iff (rst) frame_start && cfg_interlaced |->
      int'(cfg_field_rows) == (cfg_bottom_first ? bottom_rows : top_rows));
  a_frame_slices :
  assert property (@(posedge clk) disable iff (rst) frame_start |->
      int'(cfg_num_slices) == slices_per_row * mb_rows &&
      (!cfg_interlaced || int'(cfg_first_slices) == slices_per_row * int'(cfg_field_rows)));
  a_frame_offset :
  assert property (@(posedge clk) disable iff (rst) frame_start |->
      int'(cfg_data_offset) == data_offset && cfg_target >= cfg_data_offset &&
      cfg_out_size >= cfg_data_offset);

  // Results are never dropped
  a_result_room :
  assert property (@(posedge clk) disable iff (rst) result_push |-> result_push_ready);

  // Interrupt follows status and enable
  a_irq_level :
  assert property (@(posedge clk) disable iff (rst) irq == |(irq_status & irq_enable));

  // Every started or rejected descriptor posts exactly one result
  always @(posedge clk) begin
    if (rst) begin
      started <= 0;
      ended   <= 0;
    end else begin
      started <= started + int'(descriptor_start) + int'(descriptor_reject);
      ended   <= ended + int'(result_push);
      a_result_count : assert (started == ended + int'(active) + int'(proxy_load));
    end
  end

  // Results are posted and popped in submit order, one per accepted descriptor
  always @(posedge clk) begin
    if (rst) begin
      queued_tags.delete();
      posted_tags.delete();
    end else begin
      a_in_flight : assert (queued_tags.size() == int'(count) + int'(active) + int'(proxy_load));
      if (result_pop) begin
        a_pop_known : assert (posted_tags.size() != 0);
        if (posted_tags.size() != 0) begin
          a_pop_order : assert (head_tag == posted_tags.pop_front());
        end
      end
      if (result_push) begin
        a_result_known : assert (queued_tags.size() != 0);
        if (queued_tags.size() != 0) begin
          a_result_order : assert (result_tag == queued_tags[0]);
          posted_tags.push_back(queued_tags.pop_front());
        end
      end
      if (copy_begin) begin
        queued_tags.push_back(stage_tag);
      end
    end
  end

  // Events by their cycle at the ports, each seen two cycles later: a read error two cycles
  // after its R beat and the completion two cycles after the header's B (the delays of their
  // units), a write error one cycle after its B and an overflow one cycle after its slice,
  // both delayed one more cycle here, abort in the cycle of its write while a descriptor is
  // busy, and stop in the cycle after its write
  localparam logic [2:0] START_LOAD = 3'd1;
  localparam logic [2:0] START_CHECK = 3'd2;
  localparam logic [2:0] START_PROXY_CHECK = 3'd3;

  logic [1:0] abort_past;
  logic       write_error_past;
  logic       overflow_past;
  logic       stop_past;
  logic       port_error;
  logic [3:0] port_code;
  logic       port_cancel;
  logic       running;

  always @(posedge clk) begin
    if (rst) begin
      abort_past       <= 2'b00;
      write_error_past <= 1'b0;
      overflow_past    <= 1'b0;
      stop_past        <= 1'b0;
    end else begin
      abort_past       <= {abort_past[0], abort_write && (active || proxy_load)};
      write_error_past <= write_error;
      overflow_past    <= overflow;
      stop_past        <= stop;
    end
  end

  assign port_error = read_error || write_error_past || overflow_past;
  assign port_code = read_error ? 4'd1 : write_error_past ? 4'd2 : overflow_past ? 4'd3 : 4'd4;
  assign port_cancel = abort_past[1] || stop_past;
  assign running = active && !flush && !done_seen;

  // The first event at the ports decides: an error, in the documented order, ahead of the
  // completion and of an abort or stop, and the completion ahead of an abort or stop
  a_first_error :
  assert property (@(posedge clk) disable iff (rst) running && port_error |->
      flush_begin ##1 flush && flush_code == $past(port_code));
  a_done_first :
  assert property (@(posedge clk) disable iff (rst) running && frame_done && !port_error |->
      !flush_begin);
  a_cancel_flush :
  assert property (@(posedge clk) disable iff (rst)
      running && !frame_done && !port_error && port_cancel |->
      flush_begin ##1 flush && flush_code == 4'd4);
  a_flush_cause :
  assert property (@(posedge clk) disable iff (rst) flush_begin |->
      running && (port_error || (!frame_done && port_cancel)));

  // An abort or stop from the completion of the main pass to the start of the proxy pass
  // ends the proxy pass: none in the last three cycles, and one seen two cycles late
  // during the load ends it
  a_proxy_start_clean :
  assert property (@(posedge clk) disable iff (rst) proxy_start |->
      !stop && !abort_write && !stop_write && !$past(abort_write) && !$past(stop_write) &&
      !$past(abort_write, 2) && !$past(stop_write, 2));
  a_proxy_load_cancel :
  assert property (@(posedge clk) disable iff (rst) proxy_load && port_cancel |->
      proxy_cancel_load);

  // A submit waits while the head is loaded and checked, until the cycle it leaves the queue
  a_submit_after_load :
  assert property (@(posedge clk) disable iff (rst) submit_write |->
      !(start_state == START_LOAD || start_state == START_PROXY_CHECK ||
        (start_state == START_CHECK && !check_end)));

  // A read is answered three cycles after it is accepted, and the next one is taken once
  // the answer is taken
  a_read_latency :
  assert property (@(posedge clk) disable iff (rst) s_axil_arvalid && s_axil_arready |->
      ##3 s_axil_rvalid);
  a_read_free :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid && s_axil_rready |=>
      s_axil_arready);

endmodule

bind rsl_csr rsl_csr_chk #(
    .PLANE_ALIGN(PLANE_ALIGN)
) u_rsl_csr_chk (
    .clk(clk),
    .rst(rst),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .irq(irq),
    .frame_start(frame_start),
    .flush(flush),
    .units_idle(u_frame.units_idle_reg),
    .count(queue_count),
    .head(u_queue.head_reg),
    .tail(u_queue.tail_reg),
    .copy_active(copy_active),
    .load_issue(u_queue.load_issue_reg),
    .active(active),
    .descriptor_start(descriptor_start),
    .descriptor_reject(descriptor_reject),
    .frame_end(u_frame.frame_end),
    .result_push(result_push),
    .result_push_ready(u_result.result_push_ready),
    .copy_begin(u_queue.copy_begin),
    .stage_tag(u_regs.stage_tag_reg),
    .result_tag(result_push_data[RESULT_TAG_LSB+:16]),
    .result_pop(u_result.result_pop),
    .head_tag(result_head[RESULT_TAG_LSB+:16]),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .cfg_width(cfg_width),
    .cfg_y_addr(cfg_y_addr),
    .cfg_cb_addr(cfg_cb_addr),
    .cfg_cr_addr(cfg_cr_addr),
    .cfg_y_stride(cfg_y_stride),
    .cfg_c_stride(cfg_c_stride),
    .cfg_alpha(cfg_alpha),
    .cfg_alpha_addr(cfg_alpha_addr),
    .cfg_alpha_stride(cfg_alpha_stride),
    .cfg_height(cfg_height),
    .cfg_slice_log2(cfg_slice_log2),
    .cfg_mb_cols(cfg_mb_cols),
    .cfg_mb_rows(cfg_mb_rows),
    .cfg_num_slices(cfg_num_slices),
    .cfg_data_offset(cfg_data_offset),
    .cfg_out_size(cfg_out_size),
    .cfg_target(cfg_target),
    .cfg_interlaced(cfg_interlaced),
    .cfg_bottom_first(cfg_bottom_first),
    .cfg_field_rows(cfg_field_rows),
    .cfg_first_slices(cfg_first_slices),
    .stop(stop),
    .done_seen(u_frame.done_seen_reg),
    .descriptor_ok(descriptor_ok),
    .proxy_load(proxy_loading),
    .proxy_load_begin(proxy_load_begin),
    .proxy_start(proxy_start),
    .result_data(result_push_data),
    .cfg_proxy(cfg_proxy),
    .cfg_proxy_frame(cfg_proxy_frame),
    .cfg_proxy_y_addr(cfg_proxy_y_addr),
    .cfg_proxy_cb_addr(cfg_proxy_cb_addr),
    .cfg_proxy_cr_addr(cfg_proxy_cr_addr),
    .cfg_proxy_alpha_addr(cfg_proxy_alpha_addr),
    .cfg_proxy_y_stride(cfg_proxy_y_stride),
    .cfg_proxy_c_stride(cfg_proxy_c_stride),
    .cfg_chroma444(cfg_chroma444),
    .cfg_out_addr(cfg_out_addr),
    .cfg_index_addr(cfg_index_addr),
    .read_error(read_error),
    .write_error(write_error),
    .overflow(overflow),
    .frame_done(frame_done),
    .abort_write(abort_write),
    .stop_write(stop_write),
    .flush_begin(u_frame.flush_begin),
    .flush_code(u_frame.flush_code_reg),
    .proxy_cancel_load(proxy_cancel_load),
    .submit_write(submit_write),
    .start_state(u_queue.start_state_reg),
    .check_end(u_queue.check_end),
    .cfg_proxy_bits({
      cfg_proxy,
      cfg_proxy_frame,
      cfg_proxy_y_addr,
      cfg_proxy_cb_addr,
      cfg_proxy_cr_addr,
      cfg_proxy_alpha_addr,
      cfg_proxy_y_stride,
      cfg_proxy_c_stride
    }),
    .cfg_bits({
      cfg_width,
      cfg_height,
      cfg_chroma444,
      cfg_depth12,
      cfg_slice_log2,
      cfg_mb_cols,
      cfg_mb_rows,
      cfg_num_slices,
      cfg_data_offset,
      cfg_y_addr,
      cfg_cb_addr,
      cfg_cr_addr,
      cfg_y_stride,
      cfg_c_stride,
      cfg_out_addr,
      cfg_out_size,
      cfg_index_addr,
      cfg_target,
      cfg_matrix_y,
      cfg_matrix_c,
      cfg_alpha,
      cfg_alpha_addr,
      cfg_alpha_stride,
      cfg_interlaced,
      cfg_bottom_first,
      cfg_field_rows,
      cfg_first_slices
    })
);
