// Test plan cover points

module rsl_cover #(
    parameter int AXI_DATA_W = 256,
    parameter int RD_DATA_W  = 256
) (
    input logic        clk,
    input logic        rst,
    input logic        flush,
    input logic        frame_done,
    input logic [13:0] cfg_width,
    input logic [12:0] cfg_height,
    input logic        cfg_chroma444,
    input logic        cfg_depth12,
    input logic [ 1:0] cfg_slice_log2,
    input logic        qscale_valid,
    input logic        qscale_ready,
    input logic [ 6:0] qscale_data,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic [39:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [39:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen
);

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int READ_BEAT_BYTES = RD_DATA_W / 8;

  logic        frame_complete;
  logic [ 3:0] format;
  logic [39:0] ar_end;
  logic        ar_cut;
  logic [39:0] aw_end;
  logic        aw_cut;
  logic [39:0] ar_next_end;
  logic [39:0] aw_next_end;

  assign frame_complete = frame_done && !flush;
  assign format = {cfg_chroma444, cfg_depth12, cfg_slice_log2};

  // Format and depth at every slice width, each point on its own because Verilator merges
  // the points of a generate loop into one
  c_format_422_10_sw1 :
  cover property (@(posedge clk) disable iff (rst) frame_complete && format == 4'b0000);
  c_format_422_10_sw2 :
  cover property (@(posedge clk) disable iff (rst) frame_complete && format == 4'b0001);
  c_format_422_10_sw4 :
  cover property (@(posedge clk) disable iff (rst) frame_complete && format == 4'b0010);
  c_format_422_10_sw8 :
  cover property (@(posedge clk) disable iff (rst) frame_complete && format == 4'b0011);
  c_format_422_12_sw1 :
  cover property (@(posedge clk) disable iff (rst) frame_complete && format == 4'b0100);
  c_format_422_12_sw2 :
  cover property (@(posedge clk) disable iff (rst) frame_complete && format == 4'b0101);
  c_format_422_12_sw4 :
  cover property (@(posedge clk) disable iff (rst) frame_complete && format == 4'b0110);
  c_format_422_12_sw8 :
  cover property (@(posedge clk) disable iff (rst) frame_complete && format == 4'b0111);
  c_format_444_10_sw1 :
  cover property (@(posedge clk) disable iff (rst) frame_complete && format == 4'b1000);
  c_format_444_10_sw2 :
  cover property (@(posedge clk) disable iff (rst) frame_complete && format == 4'b1001);
  c_format_444_10_sw4 :
  cover property (@(posedge clk) disable iff (rst) frame_complete && format == 4'b1010);
  c_format_444_10_sw8 :
  cover property (@(posedge clk) disable iff (rst) frame_complete && format == 4'b1011);
  c_format_444_12_sw1 :
  cover property (@(posedge clk) disable iff (rst) frame_complete && format == 4'b1100);
  c_format_444_12_sw2 :
  cover property (@(posedge clk) disable iff (rst) frame_complete && format == 4'b1101);
  c_format_444_12_sw4 :
  cover property (@(posedge clk) disable iff (rst) frame_complete && format == 4'b1110);
  c_format_444_12_sw8 :
  cover property (@(posedge clk) disable iff (rst) frame_complete && format == 4'b1111);

  // Scale limits
  c_scale_1 :
  cover property (@(posedge clk) disable iff (rst)
      qscale_valid && qscale_ready && qscale_data == 7'd1);
  c_scale_64 :
  cover property (@(posedge clk) disable iff (rst)
      qscale_valid && qscale_ready && qscale_data == 7'd64);

  // Edge replication
  c_edge_width :
  cover property (@(posedge clk) disable iff (rst) frame_complete && cfg_width[3:0] != 4'd0);
  c_edge_height :
  cover property (@(posedge clk) disable iff (rst) frame_complete && cfg_height[3:0] != 4'd0);

  // Flush while a request is held by backpressure
  c_flush_ar_held :
  cover property (@(posedge clk) disable iff (rst) $rose(flush) && m_axi_arvalid && !m_axi_arready);
  c_flush_aw_held :
  cover property (@(posedge clk) disable iff (rst) $rose(flush) && m_axi_awvalid && !m_axi_awready);

  // Track the end of the last burst and whether it stopped short at a 4 KB boundary
  assign ar_next_end = m_axi_araddr + 40'(READ_BEAT_BYTES) * (40'(m_axi_arlen) + 40'd1);
  assign aw_next_end = m_axi_awaddr + 40'(BEAT_BYTES) * (40'(m_axi_awlen) + 40'd1);

  always_ff @(posedge clk) begin
    if (rst) begin
      ar_end <= '0;
      ar_cut <= 1'b0;
      aw_end <= '0;
      aw_cut <= 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        ar_end <= ar_next_end;
        ar_cut <= m_axi_arlen != 8'd15 && ar_next_end[11:0] == 12'd0;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        aw_end <= aw_next_end;
        aw_cut <= m_axi_awlen != 8'd15 && aw_next_end[11:0] == 12'd0;
      end
    end
  end

  // A burst that continues the previous one across a 4 KB boundary
  c_read_4k_split :
  cover property (@(posedge clk) disable iff (rst)
      m_axi_arvalid && m_axi_arready && ar_cut && m_axi_araddr == ar_end);
  c_write_4k_split :
  cover property (@(posedge clk) disable iff (rst)
      m_axi_awvalid && m_axi_awready && aw_cut && m_axi_awaddr == aw_end);

endmodule

// Error kinds, their meeting with an abort, and full queues
module rsl_cover_csr (
    input logic clk,
    input logic rst,
    input logic active,
    input logic queue_full,
    input logic result_full,
    input logic loading,
    input logic abort_write,
    input logic submit_full,
    input logic descriptor_reject,
    input logic flush_begin_read,
    input logic flush_begin_write,
    input logic flush_begin_overflow,
    input logic flush_begin_abort,
    input logic flushing_read,
    input logic flushing_write,
    input logic flushing_overflow,
    input logic flushing_abort,
    input logic read_error,
    input logic write_error,
    input logic overflow
);

  logic abort_in_load;

  // Remember an abort written while the head descriptor is loaded
  always_ff @(posedge clk) begin
    if (rst || !loading) abort_in_load <= 1'b0;
    else if (abort_write) abort_in_load <= 1'b1;
  end

  c_queue_full :
  cover property (@(posedge clk) disable iff (rst) queue_full);
  c_result_full :
  cover property (@(posedge clk) disable iff (rst) result_full);

  // Every error kind
  c_read_error :
  cover property (@(posedge clk) disable iff (rst) flush_begin_read);
  c_write_error :
  cover property (@(posedge clk) disable iff (rst) flush_begin_write);
  c_overflow :
  cover property (@(posedge clk) disable iff (rst) flush_begin_overflow);
  c_abort :
  cover property (@(posedge clk) disable iff (rst) flush_begin_abort);
  c_invalid :
  cover property (@(posedge clk) disable iff (rst) descriptor_reject);
  c_submit_full :
  cover property (@(posedge clk) disable iff (rst) submit_full);

  // Each error kind meets an abort, in either order
  c_read_error_abort :
  cover property (@(posedge clk) disable iff (rst)
      (abort_write && (flush_begin_read || flushing_read)) || (read_error && flushing_abort));
  c_write_error_abort :
  cover property (@(posedge clk) disable iff (rst)
      (abort_write && (flush_begin_write || flushing_write)) || (write_error && flushing_abort));
  c_overflow_abort :
  cover property (@(posedge clk) disable iff (rst)
      (abort_write && (flush_begin_overflow || flushing_overflow)) ||
      (overflow && flushing_abort));
  c_abort_abort :
  cover property (@(posedge clk) disable iff (rst) abort_write && flushing_abort);
  c_invalid_abort :
  cover property (@(posedge clk) disable iff (rst)
      descriptor_reject && (abort_in_load || abort_write));
  c_submit_full_abort :
  cover property (@(posedge clk) disable iff (rst)
      submit_full && (flushing_abort || (abort_write && active)));

endmodule

// Budgets below the base, which only an overrun carried forward can cause
module rsl_cover_qsearch (
    input logic        clk,
    input logic        rst,
    input logic        grant,
    input logic [39:0] budget,
    input logic [39:0] base
);

  c_overrun_carried :
  cover property (@(posedge clk) disable iff (rst) grant && $signed(budget) < $signed(base));
  c_budget_negative :
  cover property (@(posedge clk) disable iff (rst) grant && budget[39]);

endmodule

// The longest codes, DC and token escapes of 32 bits
module rsl_cover_code (
    input logic       clk,
    input logic       rst,
    input logic       code_valid,
    input logic       dc_escape,
    input logic       token_escape,
    input logic [5:0] length
);

  c_dc_escape :
  cover property (@(posedge clk) disable iff (rst) code_valid && dc_escape && length == 6'd32);
  c_token_escape :
  cover property (@(posedge clk) disable iff (rst) code_valid && token_escape && length == 6'd32);

endmodule

bind rsl_venc rsl_cover #(
    .AXI_DATA_W(AXI_DATA_W),
    .RD_DATA_W (RD_DATA_W)
) u_rsl_cover (
    .clk           (clk),
    .rst           (rst),
    .flush         (flush),
    .frame_done    (frame_done),
    .cfg_width     (cfg_width),
    .cfg_height    (cfg_height),
    .cfg_chroma444 (cfg_chroma444),
    .cfg_depth12   (cfg_depth12),
    .cfg_slice_log2(cfg_slice_log2),
    .qscale_valid  (qscale_valid),
    .qscale_ready  (qscale_ready),
    .qscale_data   (qscale_data),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen)
);

bind rsl_csr rsl_cover_csr u_rsl_cover_csr (
    .clk                 (clk),
    .rst                 (rst),
    .active              (active),
    .queue_full          (queue_count == QUEUE_DEPTH),
    .result_full         (!result_room),
    .loading             (!start_idle),
    .abort_write         (abort_write),
    .submit_full         (submit_write && submit_reject),
    .descriptor_reject   (descriptor_reject),
    .flush_begin_read    (u_frame.flush_begin && u_frame.flush_cause == RESULT_READ_ERROR),
    .flush_begin_write   (u_frame.flush_begin && u_frame.flush_cause == RESULT_WRITE_ERROR),
    .flush_begin_overflow(u_frame.flush_begin && u_frame.flush_cause == RESULT_OVERFLOW),
    .flush_begin_abort   (u_frame.flush_begin && u_frame.flush_cause == RESULT_ABORTED &&
                          abort_aligned),
    .flushing_read       (u_frame.flush_reg && u_frame.flush_code_reg == RESULT_READ_ERROR),
    .flushing_write      (u_frame.flush_reg && u_frame.flush_code_reg == RESULT_WRITE_ERROR),
    .flushing_overflow   (u_frame.flush_reg && u_frame.flush_code_reg == RESULT_OVERFLOW),
    .flushing_abort      (u_frame.flush_reg && u_frame.flush_code_reg == RESULT_ABORTED),
    .read_error          (read_error),
    .write_error         (write_error),
    .overflow            (overflow)
);

bind rsl_qsearch rsl_cover_qsearch u_rsl_cover_qsearch (
    .clk   (clk),
    .rst   (rst),
    .grant (coarse_pop),
    .budget(budget_reg),
    .base  (base)
);

bind rsl_code rsl_cover_code u_rsl_cover_code (
    .clk(clk),
    .rst(rst),
    .code_valid(ce && valid_reg[0]),
    .dc_escape(kind == KIND_DC && !(dc_ones_reg < DC_ONES_LIMIT && dc_length_reg <= TOKEN_LIMIT)),
    .token_escape(kind == KIND_AC && !(run_ones_reg < RUN_ONES_LIMIT &&
                  token_length <= {1'b0, TOKEN_LIMIT})),
    .length(length_next)
);
