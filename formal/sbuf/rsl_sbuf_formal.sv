// Slice buffer ownership formal wrapper

module rsl_sbuf_formal #(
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
    input logic            m_coarse_ready,
    input logic            m_fine_ready,
    input logic            m_code_ready,
    input logic            pick
);

  localparam int BUFFERS = 4;
  localparam int READERS = 3;
  localparam int SLICE_W = 18;
  localparam logic [1:0] FILL = 2'd0;
  localparam logic [1:0] CODING = 2'd3;

  logic                            active;
  logic                            idle;
  logic                            s_coef_ready;
  logic                            s_luma_ready;
  logic                            m_coarse_valid;
  logic [   8*32-1:0]              m_coarse_data;
  logic [       79:0]              m_coarse_tag;
  logic                            m_fine_valid;
  logic [   8*32-1:0]              m_fine_data;
  logic [       79:0]              m_fine_tag;
  logic                            m_code_valid;
  logic [   8*32-1:0]              m_code_data;
  logic [       79:0]              m_code_tag;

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
  logic [        3:0]              stage_valid;
  logic [        3:0]              stage_last;
  logic [        3:0][        1:0] stage_buf;
  logic [        3:0][        2:0] stage_col_reg;
  logic [        3:0][        1:0] stage_lasts;
  logic [        2:0]              next_col_reg;
  logic [   8*32-1:0]              coef_data_reg;
  logic [        2:0]              coef_col_reg;
  logic [       31:0]              coef_tag_reg;
  logic [        1:0]              fill_count_reg;
  logic [READERS-1:0][        1:0] read_count_reg;
  logic                            tracking_reg;
  logic [        1:0]              tracked_buf_reg;
  logic [        1:0]              tracked_stage_reg;
  logic [SLICE_W-1:0]              tracked_slice_reg;
  logic                            tracked_field_reg;
  logic                            wr_valid;
  logic [        1:0]              wr_buf;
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
      .NUM_COUNTERS(NUM_COUNTERS)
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
      .s_luma_valid  (1'b0),
      .s_luma_ready  (s_luma_ready),
      .s_luma_data   ('0),
      .s_luma_col    (3'd0),
      .s_luma_tag    (32'd0),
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

  // Start in reset with one frame format, and keep the DCT's offer until taken
  always_ff @(posedge clk) begin
    started_reg      <= 1'b1;
    chroma444_reg    <= cfg_chroma444;
    coef_stalled_reg <= !clear && s_coef_valid && !s_coef_ready;
    coef_data_reg    <= s_coef_data;
    coef_col_reg     <= s_coef_col;
    coef_tag_reg     <= s_coef_tag;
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
    if (coef_stalled_reg && !clear) begin
      assume (s_coef_valid && s_coef_data == coef_data_reg && s_coef_col == coef_col_reg &&
              s_coef_tag == coef_tag_reg);
    end
  end

  // Columns of a block pair arrive in order
  always_ff @(posedge clk) begin
    if (clear) begin
      next_col_reg <= 3'd0;
    end else if (s_coef_valid && s_coef_ready) begin
      next_col_reg <= s_coef_col + 3'd1;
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

  // A frame start takes no beat and puts the fill and every reader back at buffer 0
  a_start_ready :
  assert property (@(posedge clk) !started_reg || !frame_start || !s_coef_ready);
  a_start_buffer :
  assert property (@(posedge clk) clear || !started_reg || !restarted_reg ||
      (u_dut.g_two.u_wr.fill_buf_reg == 2'd0 && u_dut.g_two.g_reader[0].u_rd.read_buf_reg == 2'd0 &&
       u_dut.g_two.g_reader[1].u_rd.read_buf_reg == 2'd0 && u_dut.g_two.g_reader[2].u_rd.read_buf_reg == 2'd0));

  // Only the owner writes, reads or releases a buffer
  a_write_owner :
  assert property (@(posedge clk) clear || !started_reg || !wr_valid || owner[wr_buf] == FILL);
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
      l_read_pointer :
      assert property (@(posedge clk) clear || !started_reg ||
          ((u_dut.g_two.g_reader[reader].u_rd.req_valid_reg && u_dut.g_two.g_reader[reader].u_rd.req_last_reg) ?
           (read_count_reg[reader] == u_dut.g_two.g_reader[reader].u_rd.req_buf_reg &&
            u_dut.g_two.g_reader[reader].u_rd.read_buf_reg == u_dut.g_two.g_reader[reader].u_rd.req_buf_reg + 2'd1) :
           read_count_reg[reader] == u_dut.g_two.g_reader[reader].u_rd.read_buf_reg));
      l_scan_owner :
      assert property (@(posedge clk) clear || !started_reg || !u_dut.g_two.g_reader[reader].u_rd.scan_valid ||
          owner[u_dut.g_two.g_reader[reader].u_rd.read_buf_reg] == 2'(reader + 1));
      l_request_owner :
      assert property (@(posedge clk) clear || !started_reg ||
          !u_dut.g_two.g_reader[reader].u_rd.req_valid_reg ||
          owner[u_dut.g_two.g_reader[reader].u_rd.req_buf_reg] == 2'(reader + 1));
      a_read_order :
      assert property (@(posedge clk) clear || !started_reg || !rd_release[reader] ||
          rd_release_buf[reader] == read_count_reg[reader]);
      a_scan_record :
      assert property (@(posedge clk) clear || !started_reg || !u_dut.g_two.g_reader[reader].u_rd.scan_valid ||
          u_dut.g_two.g_reader[reader].u_rd.u_address_scan.field_reg ==
          field[u_dut.g_two.g_reader[reader].u_rd.read_buf_reg]);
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
  l_tracked_stage :
  assert property (@(posedge clk) clear || !tracking_reg || tracked_stage_reg != FILL);
  a_tracked_record :
  assert property (@(posedge clk) clear || !tracking_reg ||
      first_slice[tracked_buf_reg] == tracked_slice_reg);
  a_tracked_scan :
  assert property (@(posedge clk) clear || !tracking_reg || field[tracked_buf_reg] == tracked_field_reg);

  // Reach a handover from fill to the coarse pass
  c_fill_release :
  cover property (@(posedge clk) !clear && wr_release && tracking_reg == 1'b0 && pick);

  // Lemmas on the fill pipeline so that induction closes
  assign stage_valid = {
    u_dut.g_two.u_wr.d_valid_reg, u_dut.g_two.u_wr.c_valid_reg, u_dut.g_two.u_wr.b_valid_reg, u_dut.g_two.u_wr.a_valid_reg
  };
  assign stage_last = {
    u_dut.g_two.u_wr.d_last_reg, u_dut.g_two.u_wr.c_last_reg, u_dut.g_two.u_wr.b_last_reg, u_dut.g_two.u_wr.a_last_reg
  };
  assign stage_buf = {
    u_dut.g_two.u_wr.d_buf_reg, u_dut.g_two.u_wr.c_buf_reg, u_dut.g_two.u_wr.b_buf_reg, u_dut.g_two.u_wr.a_buf_reg
  };

  always_ff @(posedge clk) begin
    if (s_coef_valid && s_coef_ready) begin
      stage_col_reg[0] <= s_coef_col;
    end
    for (int stage = 1; stage < 4; stage++) begin
      if (stage_valid[stage-1]) begin
        stage_col_reg[stage] <= stage_col_reg[stage-1];
      end
    end
  end

  // Count group ends from each stage to the newest
  always_comb begin
    logic [1:0] count;
    count = 2'd0;
    for (int stage = 0; stage < 4; stage++) begin
      count = count + 2'(stage_valid[stage] && stage_last[stage]);
      stage_lasts[stage] = count;
    end
  end

  l_fill_count :
  assert property (@(posedge clk) clear || !started_reg ||
      fill_count_reg + stage_lasts[3] == u_dut.g_two.u_wr.fill_buf_reg);
  l_fill_started :
  assert property (@(posedge clk) clear || !started_reg || !u_dut.g_two.u_wr.started_reg ||
      owner[u_dut.g_two.u_wr.fill_buf_reg] == FILL);

  generate
    for (genvar stage = 0; stage < 4; stage = stage + 1) begin : g_stage
      localparam logic [3:0] NEWER = 4'((1 << stage) - 1);

      l_stage_owner :
      assert property (@(posedge clk) clear || !started_reg || !stage_valid[stage] ||
          owner[stage_buf[stage]] == FILL);
      l_stage_buf :
      assert property (@(posedge clk) clear || !started_reg || !stage_valid[stage] ||
          u_dut.g_two.u_wr.fill_buf_reg == stage_buf[stage] + stage_lasts[stage]);
      l_stage_started :
      assert property (@(posedge clk) clear || !started_reg || !stage_valid[stage] ||
          stage_lasts[stage] != 2'd0 || u_dut.g_two.u_wr.started_reg);
      l_stage_last_col :
      assert property (@(posedge clk) clear || !started_reg || !stage_valid[stage] ||
          !stage_last[stage] || stage_col_reg[stage] == 3'd7);
      l_stage_newest :
      assert property (@(posedge clk) clear || !started_reg || !stage_valid[stage] ||
          (stage_valid & NEWER) != 4'd0 || stage_col_reg[stage] + 3'd1 == next_col_reg);

      for (genvar older = stage + 1; older < 4; older = older + 1) begin : g_older
        localparam logic [3:0] BETWEEN = 4'(((1 << older) - 1) & ~((1 << (stage + 1)) - 1));

        l_stage_cols :
        assert property (@(posedge clk) clear || !started_reg || !stage_valid[stage] ||
            !stage_valid[older] || (stage_valid & BETWEEN) != 4'd0 ||
            stage_col_reg[stage] == stage_col_reg[older] + 3'd1);
      end
    end
  endgenerate

endmodule
