// Three-lane slice buffer ownership formal wrapper

module rsl_sbuf3_formal #(
    parameter int MAX_SLICE_MB = 1,
    parameter int NUM_COUNTERS = 8
) (
    input logic            clk,
    input logic            rst,
    input logic            flush,
    input logic            gate_en,
    input logic            frame_start,
    input logic            cfg_chroma444,
    input logic [     1:0] cfg_slice_log2,
    input logic            cfg_interlaced,
    input logic            s_coef_valid,
    input logic [8*32-1:0] s_coef_data,
    input logic [     2:0] s_coef_col,
    input logic [    31:0] s_coef_tag,
    input logic            s_luma_valid,
    input logic [8*32-1:0] s_luma_data,
    input logic [     2:0] s_luma_col,
    input logic [    31:0] s_luma_tag,
    input logic            m_coarse_ready,
    input logic            m_fine_ready,
    input logic            m_code_ready,
    input logic            pick
);

  localparam int BUFFERS = 4;
  localparam int READERS = 3;
  localparam int SLICE_W = 18;
  localparam int MACROS = 16;
  localparam int TAG_COMP = 0;
  localparam logic [1:0] FILL = 2'd0;
  localparam logic [1:0] CODING = 2'd3;

  logic                            active;
  logic                            idle;
  logic                            s_coef_ready;
  logic                            s_luma_ready;
  logic                            m_coarse_valid;
  logic [  12*32-1:0]              m_coarse_data;
  logic [      103:0]              m_coarse_tag;
  logic                            m_fine_valid;
  logic [  12*32-1:0]              m_fine_data;
  logic [      103:0]              m_fine_tag;
  logic                            m_code_valid;
  logic [  12*32-1:0]              m_code_data;
  logic [      103:0]              m_code_tag;

  logic                            started_reg = 1'b0;
  logic                            clear;
  logic                            restarted_reg;
  logic                            cleared_reg;
  logic [BUFFERS-1:0][        1:0] owner;
  logic [BUFFERS-1:0][        1:0] owner_prev_reg;
  logic [BUFFERS-1:0][SLICE_W-1:0] first_slice;
  logic [BUFFERS-1:0]              field;
  logic                            chroma444_reg;
  logic                            coef_stalled_reg;
  logic                            luma_stalled_reg;
  logic [        2:0]              next_col_reg;
  logic [        2:0]              next_luma_col_reg;
  logic [   8*32-1:0]              coef_data_reg;
  logic [        2:0]              coef_col_reg;
  logic [       31:0]              coef_tag_reg;
  logic [   8*32-1:0]              luma_data_reg;
  logic [        2:0]              luma_col_reg;
  logic [       31:0]              luma_tag_reg;
  logic [        1:0]              fill_count_reg;
  logic [READERS-1:0][        1:0] read_count_reg;
  logic                            tracking_reg;
  logic [        1:0]              tracked_buf_reg;
  logic [        1:0]              tracked_stage_reg;
  logic [SLICE_W-1:0]              tracked_slice_reg;
  logic                            tracked_field_reg;
  logic [        1:0]              wr_valid;
  logic [        3:0]              wr_buf;
  logic [ 2*MACROS-1:0]            wr_ce;
  logic                            wr_release;
  logic [        1:0]              wr_release_buf;
  logic                            record_write;
  logic [        1:0]              record_buf;
  logic [READERS-1:0]              req_valid;
  logic [READERS-1:0][        1:0] req_buf;
  logic [READERS-1:0]              rd_release;
  logic [READERS-1:0][        1:0] rd_release_buf;
  logic                            tracked_release;

  rsl_sbuf #(
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .NUM_COUNTERS(NUM_COUNTERS),
      .NUM_LANES   (3)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .flush         (flush),
      .gate_en       (gate_en),
      .active        (active),
      .idle          (idle),
      .frame_start   (frame_start),
      .cfg_chroma444 (cfg_chroma444),
      .cfg_slice_log2(cfg_slice_log2),
      .cfg_interlaced(cfg_interlaced),
      .s_coef_valid  (s_coef_valid),
      .s_coef_ready  (s_coef_ready),
      .s_coef_data   (s_coef_data),
      .s_coef_col    (s_coef_col),
      .s_coef_tag    (s_coef_tag),
      .s_luma_valid  (s_luma_valid),
      .s_luma_ready  (s_luma_ready),
      .s_luma_data   (s_luma_data),
      .s_luma_col    (s_luma_col),
      .s_luma_tag    (s_luma_tag),
      .m_coarse_valid(m_coarse_valid),
      .m_coarse_ready(m_coarse_ready),
      .m_coarse_data (m_coarse_data),
      .m_coarse_tag  (m_coarse_tag),
      .m_fine_valid  (m_fine_valid),
      .m_fine_ready  (m_fine_ready),
      .m_fine_data   (m_fine_data),
      .m_fine_tag    (m_fine_tag),
      .m_code_valid  (m_code_valid),
      .m_code_ready  (m_code_ready),
      .m_code_data   (m_code_data),
      .m_code_tag    (m_code_tag)
  );

  // Look at the owners, the requests and the releases
  assign clear          = rst || flush;
  assign wr_valid       = u_dut.wr_valid;
  assign wr_buf         = u_dut.wr_buf;
  assign wr_ce          = u_dut.wr_ce;
  assign wr_release     = u_dut.wr_release;
  assign wr_release_buf = u_dut.wr_release_buf;
  assign record_write   = u_dut.record_write;
  assign record_buf     = u_dut.record_buf;
  assign req_valid      = u_dut.req_valid;
  assign req_buf        = u_dut.req_buf;
  assign rd_release     = u_dut.rd_release;
  assign rd_release_buf = u_dut.rd_release_buf;

  genvar buffer;
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_look
      assign owner[buffer]       = u_dut.owner_reg[buffer];
      assign first_slice[buffer] = u_dut.first_slice_reg[buffer];
      assign field[buffer]       = u_dut.field_reg[buffer];
    end
  endgenerate

  // Start in reset with one frame format, and keep each DCT stream's offer until taken
  always_ff @(posedge clk) begin
    started_reg      <= 1'b1;
    chroma444_reg    <= cfg_chroma444;
    coef_stalled_reg <= !clear && s_coef_valid && !s_coef_ready;
    luma_stalled_reg <= !clear && s_luma_valid && !s_luma_ready;
    coef_data_reg    <= s_coef_data;
    coef_col_reg     <= s_coef_col;
    coef_tag_reg     <= s_coef_tag;
    luma_data_reg    <= s_luma_data;
    luma_col_reg     <= s_luma_col;
    luma_tag_reg     <= s_luma_tag;
  end

  always_comb begin
    if (!started_reg) begin
      assume (rst);
    end else begin
      assume (cfg_chroma444 == chroma444_reg);
    end
    assume (cfg_slice_log2 == 2'd0);
    assume (gate_en);
    if (frame_start) begin
      assume (idle);
    end
    if (s_coef_valid) begin
      assume (s_coef_col == next_col_reg);
    end
    if (s_luma_valid) begin
      assume (s_luma_col == next_luma_col_reg && cfg_chroma444 && !s_luma_tag[TAG_COMP]);
    end
    if (coef_stalled_reg && !clear) begin
      assume (s_coef_valid && s_coef_data == coef_data_reg && s_coef_col == coef_col_reg &&
              s_coef_tag == coef_tag_reg);
    end
    if (luma_stalled_reg && !clear) begin
      assume (s_luma_valid && s_luma_data == luma_data_reg && s_luma_col == luma_col_reg &&
              s_luma_tag == luma_tag_reg);
    end
  end

  // Columns of a block pair arrive in order on each stream
  always_ff @(posedge clk) begin
    if (clear) begin
      next_col_reg      <= 3'd0;
      next_luma_col_reg <= 3'd0;
    end else begin
      if (s_coef_valid && s_coef_ready) begin
        next_col_reg <= s_coef_col + 3'd1;
      end
      if (s_luma_valid && s_luma_ready) begin
        next_luma_col_reg <= s_luma_col + 3'd1;
      end
    end
  end

  // Count the releases of every stage and remember the owners
  always_ff @(posedge clk) begin
    cleared_reg    <= clear;
    restarted_reg  <= frame_start;
    owner_prev_reg <= owner;
    if (clear || frame_start) begin
      fill_count_reg <= 2'd0;
      read_count_reg <= '0;
    end else begin
      fill_count_reg <= fill_count_reg + 2'(wr_release);
      for (int reader = 0; reader < READERS; reader++) begin
        read_count_reg[reader] <= read_count_reg[reader] + 2'(rd_release[reader]);
      end
    end
  end

  // Follow one group from its fill to its coding
  assign tracked_release = tracking_reg && rd_release[tracked_stage_reg-2'd1] &&
      rd_release_buf[tracked_stage_reg-2'd1] == tracked_buf_reg;

  always_ff @(posedge clk) begin
    if (clear) begin
      tracking_reg <= 1'b0;
    end else if (tracking_reg) begin
      if (tracked_release) begin
        tracking_reg      <= (tracked_stage_reg != CODING);
        tracked_stage_reg <= tracked_stage_reg + 2'd1;
      end
    end else if (wr_release && pick) begin
      tracking_reg      <= 1'b1;
      tracked_buf_reg   <= wr_release_buf;
      tracked_stage_reg <= 2'd1;
      tracked_slice_reg <= first_slice[wr_release_buf];
      tracked_field_reg <= field[wr_release_buf];
    end
  end

  // A frame start takes no column and puts both fill streams and every reader back at buffer 0
  a_start_ready :
  assert property (@(posedge clk) !started_reg || !frame_start || (!s_coef_ready && !s_luma_ready));
  a_start_buffer :
  assert property (@(posedge clk) clear || !started_reg || !restarted_reg ||
      (u_dut.g_three.u_wr.coef_buf_reg == 2'd0 && u_dut.g_three.u_wr.luma_buf_reg == 2'd0 &&
       u_dut.g_three.g_reader[0].u_rd.read_buf_reg == 2'd0 &&
       u_dut.g_three.g_reader[1].u_rd.read_buf_reg == 2'd0 &&
       u_dut.g_three.g_reader[2].u_rd.read_buf_reg == 2'd0));

  // Only the owner writes, reads or releases a buffer, and the two streams share no RAM
  a_write_owner_coef :
  assert property (@(posedge clk) clear || !started_reg || !wr_valid[0] || owner[wr_buf[1:0]] == FILL);
  a_write_owner_luma :
  assert property (@(posedge clk) clear || !started_reg || !wr_valid[1] || owner[wr_buf[3:2]] == FILL);
  a_write_apart :
  assert property (@(posedge clk) clear || !started_reg || wr_valid != 2'b11 ||
      wr_buf[1:0] != wr_buf[3:2] || (wr_ce[MACROS-1:0] & wr_ce[2*MACROS-1:MACROS]) == '0);
  a_record_owner :
  assert property (@(posedge clk) clear || !started_reg || !record_write || owner[record_buf] == FILL);
  a_write_release_owner :
  assert property (@(posedge clk) clear || !started_reg || !wr_release ||
      owner[wr_release_buf] == FILL);
  a_fill_order :
  assert property (@(posedge clk) clear || !started_reg || !wr_release ||
      wr_release_buf == fill_count_reg);

  genvar reader;
  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_reader
      a_read_owner :
      assert property (@(posedge clk) clear || !started_reg || !req_valid[reader] ||
          owner[req_buf[reader]] == 2'(reader + 1));
      a_release_owner :
      assert property (@(posedge clk) clear || !started_reg || !rd_release[reader] ||
          owner[rd_release_buf[reader]] == 2'(reader + 1));
      a_read_order :
      assert property (@(posedge clk) clear || !started_reg || !rd_release[reader] ||
          rd_release_buf[reader] == read_count_reg[reader]);
      a_scan_record :
      assert property (@(posedge clk) clear || !started_reg ||
          !u_dut.g_three.g_reader[reader].u_rd.scan_valid ||
          u_dut.g_three.g_reader[reader].u_rd.u_address_scan.field_reg ==
          field[u_dut.g_three.g_reader[reader].u_rd.read_buf_reg]);
    end

    // Owners step fill, coarse, fine, coding and back
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buffer
      a_owner_step :
      assert property (@(posedge clk) clear || !started_reg || cleared_reg ||
          owner[buffer] == owner_prev_reg[buffer] || owner[buffer] == owner_prev_reg[buffer] + 2'd1);
    end
  endgenerate

  // A tracked group keeps its record and owner until its coding ends
  a_tracked_owner :
  assert property (@(posedge clk) clear || !tracking_reg || owner[tracked_buf_reg] == tracked_stage_reg);
  a_tracked_record :
  assert property (@(posedge clk) clear || !tracking_reg ||
      first_slice[tracked_buf_reg] == tracked_slice_reg);
  a_tracked_scan :
  assert property (@(posedge clk) clear || !tracking_reg || field[tracked_buf_reg] == tracked_field_reg);

  // Reach a handover from fill to the coarse pass, and sixteen pairs written in one cycle
  c_fill_release :
  cover property (@(posedge clk) !clear && wr_release && tracking_reg == 1'b0 && pick);
  c_write_peak :
  cover property (@(posedge clk) !clear && wr_valid == 2'b11);

  // Lemmas on both fill pipelines and the luma skid so that the proof closes
  localparam int SKID_COL_LSB = 9;
  localparam int SKID_DEPTH = 8;

  logic [1:0][3:0]      lane_valid;
  logic [1:0][3:0]      lane_last;
  logic [1:0][3:0][1:0] lane_buf;
  logic [1:0][3:0][2:0] lane_col_reg;
  logic [1:0][3:0][2:0] lane_lasts;
  logic [1:0][1:0]      stream_buf;
  logic [1:0]           stream_started;
  logic [1:0][3:0]      done;
  logic [1:0][2:0]      done_count;
  logic [1:0]           lane_issue;
  logic [1:0][2:0]      lane_issue_col;
  logic [1:0][2:0]      next_issue_col_reg;
  logic [3:0]           skid_level;
  logic [2:0]           skid_rd_ptr;
  logic [SKID_DEPTH-1:0][2:0] skid_col_reg;

  assign lane_valid[0] = {
    u_dut.g_three.u_wr.u_coef_lane.d_valid_reg, u_dut.g_three.u_wr.u_coef_lane.c_valid_reg,
    u_dut.g_three.u_wr.u_coef_lane.b_valid_reg, u_dut.g_three.u_wr.u_coef_lane.a_valid_reg
  };
  assign lane_valid[1] = {
    u_dut.g_three.u_wr.u_luma_lane.d_valid_reg, u_dut.g_three.u_wr.u_luma_lane.c_valid_reg,
    u_dut.g_three.u_wr.u_luma_lane.b_valid_reg, u_dut.g_three.u_wr.u_luma_lane.a_valid_reg
  };
  assign lane_last[0] = {
    u_dut.g_three.u_wr.u_coef_lane.d_last_reg, u_dut.g_three.u_wr.u_coef_lane.c_last_reg,
    u_dut.g_three.u_wr.u_coef_lane.b_last_reg, u_dut.g_three.u_wr.u_coef_lane.a_last_reg
  };
  assign lane_last[1] = {
    u_dut.g_three.u_wr.u_luma_lane.d_last_reg, u_dut.g_three.u_wr.u_luma_lane.c_last_reg,
    u_dut.g_three.u_wr.u_luma_lane.b_last_reg, u_dut.g_three.u_wr.u_luma_lane.a_last_reg
  };
  assign lane_buf[0] = {
    u_dut.g_three.u_wr.u_coef_lane.d_buf_reg, u_dut.g_three.u_wr.u_coef_lane.c_buf_reg,
    u_dut.g_three.u_wr.u_coef_lane.b_buf_reg, u_dut.g_three.u_wr.u_coef_lane.a_buf_reg
  };
  assign lane_buf[1] = {
    u_dut.g_three.u_wr.u_luma_lane.d_buf_reg, u_dut.g_three.u_wr.u_luma_lane.c_buf_reg,
    u_dut.g_three.u_wr.u_luma_lane.b_buf_reg, u_dut.g_three.u_wr.u_luma_lane.a_buf_reg
  };
  assign stream_buf = {u_dut.g_three.u_wr.luma_buf_reg, u_dut.g_three.u_wr.coef_buf_reg};
  assign stream_started = {
    u_dut.g_three.u_wr.luma_started_reg, u_dut.g_three.u_wr.coef_started_reg
  };
  assign done = {u_dut.g_three.u_wr.luma_done_reg, u_dut.g_three.u_wr.coef_done_reg};
  assign lane_issue = {u_dut.g_three.u_wr.luma_issue, u_dut.g_three.u_wr.coef_accept};
  assign lane_issue_col = {
    u_dut.g_three.u_wr.skid_out[SKID_COL_LSB+:3], s_coef_col
  };
  assign skid_level = u_dut.g_three.u_wr.u_skid.level_reg;
  assign skid_rd_ptr = u_dut.g_three.u_wr.u_skid.rd_ptr_reg;

  // Follow the column of every pipeline stage
  always_ff @(posedge clk) begin
    for (int stream = 0; stream < 2; stream++) begin
      if (clear) begin
        next_issue_col_reg[stream] <= 3'd0;
      end else if (lane_issue[stream]) begin
        next_issue_col_reg[stream] <= lane_issue_col[stream] + 3'd1;
      end
      if (lane_issue[stream]) begin
        lane_col_reg[stream][0] <= lane_issue_col[stream];
      end
      for (int stage = 1; stage < 4; stage++) begin
        if (lane_valid[stream][stage-1]) begin
          lane_col_reg[stream][stage] <= lane_col_reg[stream][stage-1];
        end
      end
    end
  end

  // Count group ends from each stage to the newest, and finished groups
  always_comb begin
    for (int stream = 0; stream < 2; stream++) begin
      logic [2:0] count;
      count = 3'd0;
      for (int stage = 0; stage < 4; stage++) begin
        count = count + 3'(lane_valid[stream][stage] && lane_last[stream][stage]);
        lane_lasts[stream][stage] = count;
      end
      done_count[stream] = 3'(done[stream][0]) + 3'(done[stream][1]) + 3'(done[stream][2]) +
          3'(done[stream][3]);
    end
  end

  l_done_apart :
  assert property (@(posedge clk) clear || !started_reg || done[0] == 4'd0 || done[1] == 4'd0);

  genvar stream;
  generate
    for (stream = 0; stream < 2; stream = stream + 1) begin : g_stream
      l_issue_col :
      assert property (@(posedge clk) clear || !started_reg || !lane_issue[stream] ||
          lane_issue_col[stream] == next_issue_col_reg[stream]);
      // The luma stream keeps count only in 4:4:4, where every group passes through it
      l_stream_count :
      assert property (@(posedge clk) clear || !started_reg || (stream == 1 && !cfg_chroma444) ||
          stream_buf[stream] == fill_count_reg + 2'(done_count[stream]) + 2'(lane_lasts[stream][3]));
      l_stream_started :
      assert property (@(posedge clk) clear || !started_reg || !stream_started[stream] ||
          (owner[stream_buf[stream]] == FILL && !done[stream][stream_buf[stream]]));

      for (genvar buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_done
        l_done_owner :
        assert property (@(posedge clk) clear || !started_reg || !done[stream][buffer] ||
            owner[buffer] == FILL);
        l_done_run :
        assert property (@(posedge clk) clear || !started_reg ||
            done[stream][buffer] == (3'(2'(buffer) - fill_count_reg) < done_count[stream]));
      end

      for (genvar stage = 0; stage < 4; stage = stage + 1) begin : g_stage
        localparam logic [3:0] NEWER = 4'((1 << stage) - 1);

        l_stage_owner :
        assert property (@(posedge clk) clear || !started_reg || !lane_valid[stream][stage] ||
            (owner[lane_buf[stream][stage]] == FILL && !done[stream][lane_buf[stream][stage]]));
        l_stage_buf :
        assert property (@(posedge clk) clear || !started_reg || !lane_valid[stream][stage] ||
            stream_buf[stream] == lane_buf[stream][stage] + 2'(lane_lasts[stream][stage]));
        l_stage_started :
        assert property (@(posedge clk) clear || !started_reg || !lane_valid[stream][stage] ||
            lane_lasts[stream][stage] != 3'd0 || stream_started[stream]);
        l_stage_last_col :
        assert property (@(posedge clk) clear || !started_reg || !lane_valid[stream][stage] ||
            !lane_last[stream][stage] || lane_col_reg[stream][stage] == 3'd7);
        l_stage_newest :
        assert property (@(posedge clk) clear || !started_reg || !lane_valid[stream][stage] ||
            (lane_valid[stream] & NEWER) != 4'd0 ||
            lane_col_reg[stream][stage] + 3'd1 == next_issue_col_reg[stream]);

        for (genvar older = stage + 1; older < 4; older = older + 1) begin : g_older
          localparam logic [3:0] BETWEEN = 4'(((1 << older) - 1) & ~((1 << (stage + 1)) - 1));

          l_stage_cols :
          assert property (@(posedge clk) clear || !started_reg || !lane_valid[stream][stage] ||
              !lane_valid[stream][older] || (lane_valid[stream] & BETWEEN) != 4'd0 ||
              lane_col_reg[stream][stage] == lane_col_reg[stream][older] + 3'd1);
        end
      end
    end

  endgenerate

  // Columns wait in the skid in order, after the last one issued. The harness keeps the column
  // of every skid entry at the entry's own slot, and the head of the skid is taken to be the
  // entry at the read pointer, which the rsl_fifo proof (formal/fifo) shows.
  always_ff @(posedge clk) begin
    if (u_dut.g_three.u_wr.luma_push) begin
      skid_col_reg[u_dut.g_three.u_wr.u_skid.wr_ptr_reg] <= s_luma_col;
    end
  end

  always_comb begin
    if (started_reg && !clear && skid_level != 4'd0) begin
      assume (lane_issue_col[1] == skid_col_reg[skid_rd_ptr]);
    end
  end

  generate
    for (genvar slot = 0; slot < SKID_DEPTH; slot = slot + 1) begin : g_skid
      l_skid_col :
      assert property (@(posedge clk) clear || !started_reg ||
          4'(3'(slot) - skid_rd_ptr) >= skid_level ||
          skid_col_reg[slot] == next_issue_col_reg[1] + (3'(slot) - skid_rd_ptr));
    end
  endgenerate

  l_skid_accepted :
  assert property (@(posedge clk) clear || !started_reg ||
      next_luma_col_reg == next_issue_col_reg[1] + 3'(skid_level));

endmodule
