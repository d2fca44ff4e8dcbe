// Alpha group buffer ownership formal wrapper

module rsl_alpha_buf_formal #(
    parameter int MAX_SLICE_MB = 1
) (
    input logic         clk,
    input logic         rst,
    input logic         flush,
    input logic         restart,
    input logic         claim,
    input logic         wr_valid,
    input logic [255:0] wr_data,
    input logic         wr_last,
    input logic         wr_group_last,
    input logic [  8:0] wr_words,
    input logic [  5:0] wr_tail_bytes,
    input logic [ 17:0] wr_slice,
    input logic         m_word_ready
);

  localparam int BUFFERS = 4;
  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] FILL = 2'd1;
  localparam logic [1:0] FULL = 2'd2;
  localparam logic [1:0] READ = 2'd3;

  logic                    started_reg = 1'b0;
  logic                    clear;
  logic [BUFFERS-1:0]      free;
  logic                    m_word_valid;
  logic [      255:0]      m_word_data;
  logic [        5:0]      m_word_bytes;
  logic                    m_word_last;
  logic [       17:0]      m_word_slice;
  logic                    busy;

  logic [BUFFERS-1:0][1:0] owner;
  logic [BUFFERS-1:0][1:0] owner_prev_reg;
  logic                    restarted_reg;
  logic [        2:0]      claims_reg;
  logic [        2:0]      fills_reg;
  logic [        2:0]      starts_reg;
  logic [        2:0]      releases_reg;
  logic [        2:0]      open;
  logic [        2:0]      full;
  logic [        2:0]      reading;
  logic [        2:0]      last_in_flight;
  logic [        2:0]      out_last_count;
  logic [        1:0]      expected_owner     [BUFFERS];
  logic                    fill_slices_reg;
  logic [BUFFERS-1:0]      two_slices_reg;
  logic                    reading_first;
  logic [        7:0]      expected_flags;
  logic [        3:0]      expected_records;
  logic                    flags_match;

  rsl_alpha_buf #(
      .MAX_SLICE_MB(MAX_SLICE_MB)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .restart      (restart),
      .claim        (claim),
      .claim_buffer (claims_reg[1:0]),
      .free         (free),
      .wr_valid     (wr_valid),
      .wr_data      (wr_data),
      .wr_last      (wr_last),
      .wr_group_last(wr_group_last),
      .wr_words     (wr_words),
      .wr_tail_bytes(wr_tail_bytes),
      .wr_slice     (wr_slice),
      .m_word_valid (m_word_valid),
      .m_word_ready (m_word_ready),
      .m_word_data  (m_word_data),
      .m_word_bytes (m_word_bytes),
      .m_word_last  (m_word_last),
      .m_word_slice (m_word_slice),
      .busy         (busy)
  );

  assign clear = rst || flush;

  genvar buffer;
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_look
      assign owner[buffer] = u_dut.state_reg[buffer];
    end
  endgenerate

  // Count groups claimed, filled, started and released, as the coder and the pack see them,
  // and the slices of every group
  always_ff @(posedge clk) begin
    if (clear || restart) begin
      fill_slices_reg <= 1'b0;
    end else if (wr_valid && wr_last) begin
      fill_slices_reg <= !wr_group_last;
    end
    if (u_dut.fill_end) begin
      two_slices_reg[u_dut.wr_buffer_reg] <= fill_slices_reg;
    end
  end

  always_ff @(posedge clk) begin
    started_reg    <= 1'b1;
    owner_prev_reg <= owner;
    restarted_reg  <= clear || restart;
    if (clear || restart) begin
      claims_reg   <= 3'd0;
      fills_reg    <= 3'd0;
      starts_reg   <= 3'd0;
      releases_reg <= 3'd0;
    end else begin
      claims_reg   <= claims_reg + 3'(claim);
      fills_reg    <= fills_reg + 3'(u_dut.fill_end);
      starts_reg   <= starts_reg + 3'(u_dut.read_start);
      releases_reg <= releases_reg + 3'(u_dut.release_buffer);
    end
  end

  assign open    = claims_reg - fills_reg;
  assign full    = fills_reg - starts_reg;
  assign reading = starts_reg - releases_reg;

  // The coder claims only a free buffer, writes only a claimed group, closes every group
  // after at most MAX_SLICE_MB slices (1 or 2), and restarts only an idle unit
  always_comb begin
    if (!started_reg) begin
      assume (rst);
    end
    if (claim) begin
      assume (free[claims_reg[1:0]] && claims_reg - releases_reg < 3'd4);
    end
    if (wr_valid) begin
      assume (open != 3'd0 && (!wr_group_last || wr_last));
      assume (MAX_SLICE_MB == 2 || wr_group_last == wr_last);
      assume (!wr_last || wr_group_last || !fill_slices_reg);
    end
    if (wr_valid && wr_last) begin
      assume (wr_words != 9'd0);
    end
    if (restart) begin
      assume (!busy && !claim && !wr_valid);
    end
  end

  // Only the owner writes, reads or releases a buffer, never both ports at once
  a_write_owner :
  assert property (@(posedge clk) clear || !started_reg || !wr_valid ||
      owner[u_dut.wr_buffer_reg] == FILL);
  a_read_owner :
  assert property (@(posedge clk) clear || !started_reg || !u_dut.issue ||
      owner[u_dut.rd_buffer_reg] == READ);
  a_release_owner :
  assert property (@(posedge clk) clear || !started_reg || !u_dut.release_buffer ||
      owner[u_dut.release_buffer_reg] == READ);
  a_claim_free :
  assert property (@(posedge clk) clear || !started_reg || !claim || owner[claims_reg[1:0]] == FREE);

  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buffer
      a_one_port :
      assert property (@(posedge clk) clear || !started_reg ||
          !(u_dut.ram_we[buffer] && u_dut.issue && u_dut.rd_buffer_reg == buffer));

      // Owners step free, fill, full, read and back
      a_owner_step :
      assert property (@(posedge clk) !started_reg || restarted_reg ||
          owner[buffer] == owner_prev_reg[buffer] || owner[buffer] == owner_prev_reg[buffer] + 2'd1);
    end
  endgenerate

  // Queues never overflow
  a_record_room :
  assert property (@(posedge clk) clear || !started_reg || !u_dut.record_push ||
      int'(u_dut.record_level) < 4 * MAX_SLICE_MB);
  a_out_room :
  assert property (@(posedge clk) clear || !started_reg || !u_dut.read2_valid_reg ||
      u_dut.out_level < 3'd4);
  a_idle_free :
  assert property (@(posedge clk) clear || !started_reg || busy || free == 4'b1111);

  // Reach the second use of a buffer and the reading of a group of two slices
  c_reuse :
  cover property (@(posedge clk) !clear && started_reg && claim && claims_reg == 3'd4);
  // A group of two slices exists only at MAX_SLICE_MB = 2, so the slice buffer pairing proof at
  // MAX_SLICE_MB = 1 leaves the cover out
  generate
    if (MAX_SLICE_MB == 2) begin : g_two_slices
      c_two_slices :
      cover property (@(posedge clk) !clear && started_reg && u_dut.read_start &&
          two_slices_reg[u_dut.rd_buffer_reg]);
    end
  endgenerate

  // Lemmas so that induction closes: the owner of every buffer follows from the counts
  always_comb begin
    for (int index = 0; index < BUFFERS; index++) begin
      logic [2:0] age;
      age = {1'b0, 2'(index) - releases_reg[1:0]};
      if (age < reading) begin
        expected_owner[index] = READ;
      end else if (age < reading + full) begin
        expected_owner[index] = FULL;
      end else if (age < reading + full + open) begin
        expected_owner[index] = FILL;
      end else begin
        expected_owner[index] = FREE;
      end
    end
  end

  assign out_last_count = 3'(u_dut.u_out.u_rsl_alpha_fifo_lemma.group_lasts);

  assign last_in_flight = 3'(u_dut.read1_valid_reg && u_dut.read1_group_last_reg) +
      3'(u_dut.read2_valid_reg && u_dut.read2_group_last_reg) + out_last_count;

  l_counts :
  assert property (@(posedge clk) clear || !started_reg ||
      (claims_reg - releases_reg <= 3'd4 && open <= claims_reg - releases_reg &&
       full <= claims_reg - releases_reg && reading <= claims_reg - releases_reg &&
       {1'b0, open} + {1'b0, full} + {1'b0, reading} == {1'b0, claims_reg - releases_reg}));
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_lemma
      l_owner :
      assert property (@(posedge clk) clear || !started_reg || owner[buffer] == expected_owner[buffer]);
    end
  endgenerate
  l_pointers :
  assert property (@(posedge clk) clear || !started_reg ||
      (u_dut.wr_buffer_reg == fills_reg[1:0] && u_dut.release_buffer_reg == releases_reg[1:0] &&
       u_dut.rd_buffer_reg == starts_reg[1:0] - 2'(!u_dut.rd_group_start_reg)));
  l_reader_busy :
  assert property (@(posedge clk) clear || !started_reg ||
      u_dut.rd_busy_reg == !u_dut.rd_group_start_reg);
  l_reader_groups :
  assert property (@(posedge clk) clear || !started_reg ||
      reading == 3'(!u_dut.rd_group_start_reg) + last_in_flight);
  assign reading_first = u_dut.rd_busy_reg && !u_dut.rd_group_last_reg;

  // List the group-last flags that the slice records must hold, oldest first
  always_comb begin
    logic [1:0] index;
    expected_flags   = 8'd0;
    expected_records = 4'd0;
    if (reading_first) begin
      expected_flags[expected_records[2:0]] = 1'b1;
      expected_records = expected_records + 4'd1;
    end
    for (int group = 0; group < BUFFERS; group++) begin
      index = starts_reg[1:0] + 2'(group);
      if (3'(group) < full) begin
        if (two_slices_reg[index]) begin
          expected_records = expected_records + 4'd1;
        end
        expected_flags[expected_records[2:0]] = 1'b1;
        expected_records = expected_records + 4'd1;
      end
    end
    if (fill_slices_reg) begin
      expected_records = expected_records + 4'd1;
    end
    flags_match = 1'b1;
    for (int position = 0; position < 4 * MAX_SLICE_MB; position++) begin
      if (4'(position) < expected_records &&
          u_dut.u_records.u_rsl_alpha_fifo_lemma.record_flags[position] != expected_flags[position]) begin
        flags_match = 1'b0;
      end
    end
  end

  l_reader_records :
  assert property (@(posedge clk) clear || !started_reg ||
      (int'(u_dut.record_level) == int'(expected_records) && flags_match &&
       u_dut.u_records.u_rsl_alpha_fifo_lemma.records_have_words));
  l_group_slices :
  assert property (@(posedge clk) clear || !started_reg || MAX_SLICE_MB == 2 || !fill_slices_reg);
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_slices
      l_two_slices :
      assert property (@(posedge clk) clear || !started_reg || MAX_SLICE_MB == 2 ||
          owner[buffer] != FULL || !two_slices_reg[buffer]);
    end
  endgenerate
  l_fill_slices :
  assert property (@(posedge clk) clear || !started_reg || !fill_slices_reg || open != 3'd0);
  l_reader_count :
  assert property (@(posedge clk) clear || !started_reg ||
      (u_dut.rd_count_reg <= 3'd4 && u_dut.rd_count_reg == 3'(u_dut.read1_valid_reg) +
       3'(u_dut.read2_valid_reg) + 3'(u_dut.out_level)));
  l_read1 :
  assert property (@(posedge clk) clear || !started_reg || !u_dut.read1_valid_reg ||
      ((!u_dut.read1_group_last_reg || u_dut.read1_last_reg) &&
       (MAX_SLICE_MB == 2 || u_dut.read1_last_reg == u_dut.read1_group_last_reg)));
  l_read2 :
  assert property (@(posedge clk) clear || !started_reg || !u_dut.read2_valid_reg ||
      ((!u_dut.read2_group_last_reg || u_dut.read2_last_reg) &&
       (MAX_SLICE_MB == 2 || u_dut.read2_last_reg == u_dut.read2_group_last_reg)));
  l_left :
  assert property (@(posedge clk) clear || !started_reg || !u_dut.rd_busy_reg ||
      (u_dut.rd_left_reg != 9'd0 && (MAX_SLICE_MB == 2 || u_dut.rd_group_last_reg)));
  l_out_flags :
  assert property (@(posedge clk) clear || !started_reg ||
      (u_dut.u_out.u_rsl_alpha_fifo_lemma.group_last_is_last &&
       (MAX_SLICE_MB == 2 || u_dut.u_out.u_rsl_alpha_fifo_lemma.last_is_group_last)));

endmodule
