// Slice and alpha buffer pairing formal wrapper

module rsl_sbuf_pair_formal #(
    parameter int MAX_SLICE_MB = 1
) (
    input logic            clk,
    input logic            rst,
    input logic            flush,
    input logic            frame_start,
    input logic            cfg_alpha,
    input logic            gate_en,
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
    input logic            pick,
    input logic            claim,
    input logic            wr_valid,
    input logic [   255:0] wr_data,
    input logic            wr_last,
    input logic            wr_group_last,
    input logic [     8:0] wr_words,
    input logic [     5:0] wr_tail_bytes,
    input logic [    17:0] wr_slice,
    input logic            m_word_ready
);

  localparam int BUFFERS = 4;
  localparam int READERS = 3;
  localparam int GROUP_W = 4;
  localparam logic [1:0] FILL = 2'd0;
  localparam logic [1:0] ALPHA_FREE = 2'd0;

  logic                            started_reg = 1'b0;
  logic                            clear;
  logic                            restart;
  logic                            alpha_frame_reg;
  logic [BUFFERS-1:0][        1:0] owner;
  logic [BUFFERS-1:0][        1:0] alpha_owner;
  logic [BUFFERS-1:0]              sbuf_held_reg;
  logic [BUFFERS-1:0][GROUP_W-1:0] sbuf_group_reg;
  logic [BUFFERS-1:0][GROUP_W-1:0] alpha_group_reg;
  logic [GROUP_W-1:0]              fill_groups_reg;
  logic [READERS-1:0][GROUP_W-1:0] read_groups_reg;
  logic [GROUP_W-1:0]              alpha_claims_reg;
  logic [GROUP_W-1:0]              alpha_fills_reg;
  logic [GROUP_W-1:0]              alpha_starts_reg;
  logic [GROUP_W-1:0]              alpha_releases_reg;
  logic [BUFFERS-1:0]              fill_busy;
  logic                            record_write;
  logic [        1:0]              record_buf;
  logic [READERS-1:0]              take_load;
  logic [READERS-1:0][        1:0] take_buf;
  logic                            code_release;
  logic [        1:0]              code_release_buf;
  logic                            mixed_reg;

  // Both units side by side, each under its own harness, with one reset, flush and frame start
  rsl_sbuf_formal #(
      .MAX_SLICE_MB(MAX_SLICE_MB),
      .NUM_COUNTERS(8)
  ) u_sbuf (
      .clk           (clk),
      .rst           (rst),
      .flush         (flush),
      .gate_en       (gate_en),
      .frame_start   (frame_start),
      .cfg_chroma444 (cfg_chroma444),
      .cfg_slice_log2(cfg_slice_log2),
      .cfg_interlaced(cfg_interlaced),
      .s_coef_valid  (s_coef_valid),
      .s_coef_data   (s_coef_data),
      .s_coef_col    (s_coef_col),
      .s_coef_tag    (s_coef_tag),
      .m_coarse_ready(m_coarse_ready),
      .m_fine_ready  (m_fine_ready),
      .m_code_ready  (m_code_ready),
      .pick          (pick)
  );

  rsl_alpha_buf_formal #(
      .MAX_SLICE_MB(MAX_SLICE_MB)
  ) u_alpha (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .restart      (restart),
      .claim        (claim),
      .wr_valid     (wr_valid),
      .wr_data      (wr_data),
      .wr_last      (wr_last),
      .wr_group_last(wr_group_last),
      .wr_words     (wr_words),
      .wr_tail_bytes(wr_tail_bytes),
      .wr_slice     (wr_slice),
      .m_word_ready (m_word_ready)
  );

  // Restart the alpha buffers only in a frame with alpha, as rsl_alpha does
  assign clear   = rst || flush;
  assign restart = frame_start && cfg_alpha;

  genvar buffer;
  genvar reader;
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_look
      assign owner[buffer]       = u_sbuf.u_dut.owner_reg[buffer];
      assign alpha_owner[buffer] = u_alpha.u_dut.state_reg[buffer];
    end
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_take
      assign take_load[reader] = u_sbuf.u_dut.g_two.g_reader[reader].u_rd.take_load;
      assign take_buf[reader]  = u_sbuf.u_dut.g_two.g_reader[reader].u_rd.take_buf;
    end
  endgenerate

  assign record_write     = u_sbuf.u_dut.record_write;
  assign record_buf       = u_sbuf.u_dut.record_buf;
  assign code_release     = u_sbuf.u_dut.rd_release[2];
  assign code_release_buf = u_sbuf.u_dut.rd_release_buf[5:4];

  // A frame starts only while both units are idle, and the alpha coder stays quiet in a frame
  // without alpha
  always_ff @(posedge clk) begin
    if (rst) begin
      alpha_frame_reg <= 1'b1;
    end else if (frame_start) begin
      alpha_frame_reg <= cfg_alpha;
    end
  end

  always_comb begin
    if (frame_start) begin
      assume (!u_alpha.busy && !claim && !wr_valid);
    end
    if (!alpha_frame_reg) begin
      assume (!claim && !wr_valid);
    end
  end

  // Number the groups of each unit from the last frame start, flush or reset
  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
    if (clear || frame_start) begin
      fill_groups_reg    <= '0;
      read_groups_reg    <= '0;
      alpha_claims_reg   <= '0;
      alpha_fills_reg    <= '0;
      alpha_starts_reg   <= '0;
      alpha_releases_reg <= '0;
    end else begin
      fill_groups_reg    <= fill_groups_reg + GROUP_W'(record_write);
      alpha_claims_reg   <= alpha_claims_reg + GROUP_W'(claim);
      alpha_fills_reg    <= alpha_fills_reg + GROUP_W'(u_alpha.u_dut.fill_end);
      alpha_starts_reg   <= alpha_starts_reg + GROUP_W'(u_alpha.u_dut.read_start);
      alpha_releases_reg <= alpha_releases_reg + GROUP_W'(u_alpha.u_dut.release_buffer);
      for (int index = 0; index < READERS; index++) begin
        read_groups_reg[index] <= read_groups_reg[index] + GROUP_W'(take_load[index]);
      end
    end
  end

  // Give every buffer the number of the group it holds
  always_ff @(posedge clk) begin
    if (clear) begin
      sbuf_held_reg <= '0;
    end else begin
      for (int index = 0; index < BUFFERS; index++) begin
        if (record_write && record_buf == 2'(index)) begin
          sbuf_held_reg[index]  <= 1'b1;
          sbuf_group_reg[index] <= fill_groups_reg;
        end else if (code_release && code_release_buf == 2'(index)) begin
          sbuf_held_reg[index] <= 1'b0;
        end
        if (claim && u_alpha.claims_reg[1:0] == 2'(index)) begin
          alpha_group_reg[index] <= alpha_claims_reg;
        end
      end
    end
  end

  // Group g of a frame takes buffer g mod 4 in every stage of both units
  a_fill_buffer :
  assert property (@(posedge clk) clear || !started_reg || !record_write ||
      record_buf == fill_groups_reg[1:0]);
  a_claim_buffer :
  assert property (@(posedge clk) clear || !started_reg || !claim ||
      u_alpha.claims_reg[1:0] == alpha_claims_reg[1:0]);
  a_alpha_write_buffer :
  assert property (@(posedge clk) clear || !started_reg || !wr_valid ||
      u_alpha.u_dut.wr_buffer_reg == alpha_fills_reg[1:0]);
  a_alpha_read_buffer :
  assert property (@(posedge clk) clear || !started_reg || !u_alpha.u_dut.read_start ||
      u_alpha.u_dut.rd_buffer_reg == alpha_starts_reg[1:0]);
  a_alpha_release_buffer :
  assert property (@(posedge clk) clear || !started_reg || !u_alpha.u_dut.release_buffer ||
      u_alpha.u_dut.release_buffer_reg == alpha_releases_reg[1:0]);
  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_reader
      a_take_buffer :
      assert property (@(posedge clk) clear || !started_reg || !take_load[reader] ||
          take_buf[reader] == read_groups_reg[reader][1:0]);
    end

    // Buffer i of either unit holds only groups i, i+4, ..., so the two units pair the same
    // groups on every index
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_pair
      a_sbuf_group :
      assert property (@(posedge clk) clear || !started_reg || !sbuf_held_reg[buffer] ||
          sbuf_group_reg[buffer][1:0] == 2'(buffer));
      a_alpha_group :
      assert property (@(posedge clk) clear || !started_reg ||
          alpha_owner[buffer] == ALPHA_FREE || alpha_group_reg[buffer][1:0] == 2'(buffer));
      a_pair_group :
      assert property (@(posedge clk) clear || !started_reg || !sbuf_held_reg[buffer] ||
          alpha_owner[buffer] == ALPHA_FREE ||
          sbuf_group_reg[buffer][1:0] == alpha_group_reg[buffer][1:0]);
      l_sbuf_held :
      assert property (@(posedge clk) clear || !started_reg ||
          sbuf_held_reg[buffer] == (owner[buffer] != FILL || fill_busy[buffer]));
    end
  endgenerate

  // Lemmas so that induction closes: pointers follow the counts, and the alpha counts are the
  // alpha harness's own, or zero in a frame without alpha
  always_comb begin
    for (int index = 0; index < BUFFERS; index++) begin
      fill_busy[index] = u_sbuf.u_dut.g_two.u_wr.started_reg &&
          u_sbuf.u_dut.g_two.u_wr.fill_buf_reg == 2'(index);
      for (int stage = 0; stage < 4; stage++) begin
        if (u_sbuf.stage_valid[stage] && u_sbuf.stage_buf[stage] == 2'(index)) begin
          fill_busy[index] = 1'b1;
        end
      end
    end
  end

  l_fill_groups :
  assert property (@(posedge clk) clear || !started_reg ||
      fill_groups_reg[1:0] == u_sbuf.u_dut.g_two.u_wr.fill_buf_reg + 2'(u_sbuf.u_dut.g_two.u_wr.started_reg));
  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_lemma
      l_read_groups :
      assert property (@(posedge clk) clear || !started_reg ||
          read_groups_reg[reader][1:0] == u_sbuf.u_dut.g_two.g_reader[reader].u_rd.read_buf_reg +
          2'(u_sbuf.u_dut.g_two.g_reader[reader].u_rd.scan_valid));
    end
  endgenerate
  l_alpha_counts :
  assert property (@(posedge clk) clear || !started_reg || (alpha_frame_reg ?
      (alpha_claims_reg[2:0] == u_alpha.claims_reg && alpha_fills_reg[2:0] == u_alpha.fills_reg &&
       alpha_starts_reg[2:0] == u_alpha.starts_reg &&
       alpha_releases_reg[2:0] == u_alpha.releases_reg) :
      (!u_alpha.busy && alpha_claims_reg == '0 && alpha_fills_reg == '0 &&
       alpha_starts_reg == '0 && alpha_releases_reg == '0)));

  // Reach a frame with alpha after one without, then a group held in both units on one index
  always_ff @(posedge clk) begin
    if (clear) begin
      mixed_reg <= 1'b0;
    end else if (frame_start) begin
      mixed_reg <= cfg_alpha && !alpha_frame_reg;
    end
  end

  c_pair_after_mixed :
  cover property (@(posedge clk) !clear && started_reg && mixed_reg && record_write &&
      alpha_owner[record_buf] != ALPHA_FREE);

endmodule
