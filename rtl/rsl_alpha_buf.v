// Alpha group buffers
module rsl_alpha_buf #(
    parameter MAX_SLICE_MB = 8
) (
    input wire clk,
    input wire rst,
    input wire flush,
    input wire restart,

    // Claim of a free buffer by the first line of a group
    input  wire       claim,
    input  wire [1:0] claim_buffer,
    output wire [3:0] free,

    // Coded words of the group being filled, with the record of each slice at its last word
    input wire         wr_valid,
    input wire [255:0] wr_data,
    input wire         wr_last,
    input wire         wr_group_last,
    input wire [  8:0] wr_words,
    input wire [  5:0] wr_tail_bytes,
    input wire [ 17:0] wr_slice,

    // Words to the pack, group after group
    output wire         m_word_valid,
    input  wire         m_word_ready,
    output wire [255:0] m_word_data,
    output wire [  5:0] m_word_bytes,
    output wire         m_word_last,
    output wire [ 17:0] m_word_slice,

    output wire busy
);

  `include "rsl_defs.vh"

  localparam BUFFERS = 4;
  localparam BUF_W = 2;
  localparam DEPTH = ALPHA_WORDS_PER_MB * MAX_SLICE_MB;
  localparam RAM_ADDR_W = $clog2(DEPTH);
  localparam WORD_W = ALPHA_WORD_W;
  localparam WORDS_W = 9;
  localparam BYTES_W = 6;
  localparam RECORD_W = SLICE_W + WORDS_W + BYTES_W + 1;
  localparam RECORD_DEPTH = BUFFERS * MAX_SLICE_MB;
  localparam OUT_W = WORD_W + BYTES_W + 2 + SLICE_W;
  localparam OUT_DEPTH = 4;
  localparam RECORD_LEVEL_W = $clog2(RECORD_DEPTH + 1);
  localparam OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] COUNT_ZERO = 3'd0;
  localparam [COUNT_W-1:0] COUNT_ONE = 3'd1;
  localparam [COUNT_W-1:0] COUNT_FULL = 3'd4;
  localparam [WORDS_W-1:0] WORDS_ONE = 9'd1;
  localparam [BYTES_W-1:0] BYTES_WORD = 6'd32;
  localparam [RAM_ADDR_W-1:0] ADDR_ZERO = {RAM_ADDR_W{1'b0}};
  localparam [RAM_ADDR_W-1:0] ADDR_ONE = {{(RAM_ADDR_W - 1) {1'b0}}, 1'b1};
  localparam [BUF_W-1:0] BUF_ONE = 2'd1;

  // Buffer ownership
  localparam OWNER_W = 2;
  localparam [OWNER_W-1:0] STATE_FREE = 2'd0;
  localparam [OWNER_W-1:0] STATE_FILL = 2'd1;
  localparam [OWNER_W-1:0] STATE_FULL = 2'd2;
  localparam [OWNER_W-1:0] STATE_READ = 2'd3;

  genvar buffer;

  reg  [           OWNER_W-1:0] state_reg            [0:BUFFERS-1];
  reg  [             BUF_W-1:0] wr_buffer_reg;
  reg  [        RAM_ADDR_W-1:0] wr_addr_reg;

  // Reader: the slice being read, one word a cycle
  reg                           rd_group_start_reg;
  reg  [             BUF_W-1:0] rd_buffer_reg;
  reg  [        RAM_ADDR_W-1:0] rd_addr_reg;
  reg                           rd_busy_reg;
  reg  [           WORDS_W-1:0] rd_left_reg;
  reg  [           BYTES_W-1:0] rd_tail_bytes_reg;
  reg                           rd_group_last_reg;
  reg  [           SLICE_W-1:0] rd_slice_reg;
  reg  [           COUNT_W-1:0] rd_count_reg;

  // Read pipeline: macro read, then the output register
  reg                           read1_valid_reg;
  reg  [             BUF_W-1:0] read1_buffer_reg;
  reg  [           BYTES_W-1:0] read1_bytes_reg;
  reg                           read1_last_reg;
  reg                           read1_group_last_reg;
  reg  [           SLICE_W-1:0] read1_slice_reg;
  reg                           read2_valid_reg;
  reg  [            WORD_W-1:0] read2_data_reg;
  reg  [           BYTES_W-1:0] read2_bytes_reg;
  reg                           read2_last_reg;
  reg                           read2_group_last_reg;
  reg  [           SLICE_W-1:0] read2_slice_reg;

  reg  [             BUF_W-1:0] release_buffer_reg;

  wire                          record_push;
  wire                          record_valid;
  wire                          record_pop;
  wire [          RECORD_W-1:0] record_data;
  wire [           SLICE_W-1:0] record_slice;
  wire [           WORDS_W-1:0] record_words;
  wire [           BYTES_W-1:0] record_tail_bytes;
  wire                          record_group_last;

  // Room for every record and every word read is reserved ahead, so the FIFO flags are unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire                          record_room;
  wire [    RECORD_LEVEL_W-1:0] record_level;
  wire                          out_ready;
  wire [       OUT_LEVEL_W-1:0] out_level;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                          slot_free;
  wire                          group_ready;
  wire                          issue;
  wire                          issue_last;
  wire                          fill_end;
  wire                          read_start;
  wire                          release_buffer;

  wire [           BUFFERS-1:0] ram_ce;
  wire [           BUFFERS-1:0] ram_we;
  wire [BUFFERS*RAM_ADDR_W-1:0] ram_addr;
  wire [    BUFFERS*WORD_W-1:0] ram_rdata;
  reg  [            WORD_W-1:0] read_word;

  wire                          out_valid;
  wire [             OUT_W-1:0] out_data;
  wire                          out_pop;
  wire                          out_last;
  wire                          out_group_last;

  // Slice records in fill order
  assign record_push = wr_valid && wr_last;

  rsl_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .clk    (clk),
      .rst    (rst || flush),
      .s_valid(record_push),
      .s_ready(record_room),
      .s_data ({wr_group_last, wr_tail_bytes, wr_words, wr_slice}),
      .m_valid(record_valid),
      .m_ready(record_pop),
      .m_data (record_data),
      .level  (record_level)
  );

  assign record_slice = record_data[0+:SLICE_W];
  assign record_words = record_data[SLICE_W+:WORDS_W];
  assign record_tail_bytes = record_data[SLICE_W+WORDS_W+:BYTES_W];
  assign record_group_last = record_data[SLICE_W+WORDS_W+BYTES_W];

  // Take the next slice when the current one issues its last word inside the group, or at
  // the start of a group once its fill has ended
  assign issue = rd_busy_reg && (rd_count_reg != COUNT_FULL);
  assign issue_last = issue && (rd_left_reg == WORDS_ONE);
  assign slot_free = !rd_busy_reg || (issue_last && !rd_group_last_reg);
  assign group_ready = !rd_group_start_reg || (state_reg[rd_buffer_reg] == STATE_FULL);
  assign record_pop = record_valid && slot_free && group_ready;
  assign read_start = record_pop && rd_group_start_reg;

  assign fill_end = wr_valid && wr_last && wr_group_last;

  always @(posedge clk) begin
    if (rst || flush || restart) begin
      wr_buffer_reg <= {BUF_W{1'b0}};
      wr_addr_reg   <= ADDR_ZERO;
    end else if (wr_valid) begin
      if (fill_end) begin
        wr_buffer_reg <= wr_buffer_reg + BUF_ONE;
        wr_addr_reg   <= ADDR_ZERO;
      end else begin
        wr_addr_reg <= wr_addr_reg + ADDR_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (rst || flush || restart) begin
      rd_group_start_reg <= 1'b1;
      rd_buffer_reg      <= {BUF_W{1'b0}};
      rd_addr_reg        <= ADDR_ZERO;
      rd_busy_reg        <= 1'b0;
    end else begin
      if (record_pop) begin
        rd_busy_reg        <= 1'b1;
        rd_group_start_reg <= 1'b0;
      end else if (issue_last) begin
        rd_busy_reg <= 1'b0;
      end
      if (issue) begin
        if (issue_last && rd_group_last_reg) begin
          rd_group_start_reg <= 1'b1;
          rd_buffer_reg      <= rd_buffer_reg + BUF_ONE;
          rd_addr_reg        <= ADDR_ZERO;
        end else begin
          rd_addr_reg <= rd_addr_reg + ADDR_ONE;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (record_pop) begin
      rd_left_reg       <= record_words;
      rd_tail_bytes_reg <= record_tail_bytes;
      rd_group_last_reg <= record_group_last;
      rd_slice_reg      <= record_slice;
    end else if (issue) begin
      rd_left_reg <= rd_left_reg - WORDS_ONE;
    end
  end

  // Count words read and not yet taken, so the output FIFO never overflows
  always @(posedge clk) begin
    if (rst || flush) begin
      rd_count_reg <= COUNT_ZERO;
    end else if (issue && !out_pop) begin
      rd_count_reg <= rd_count_reg + COUNT_ONE;
    end else if (out_pop && !issue) begin
      rd_count_reg <= rd_count_reg - COUNT_ONE;
    end
  end

  // Advance the ownership of each buffer
  assign release_buffer = out_pop && out_last && out_group_last;

  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buffer
      localparam [BUF_W-1:0] INDEX = buffer;

      always @(posedge clk) begin
        if (rst || flush) begin
          state_reg[buffer] <= STATE_FREE;
        end else begin
          if (claim && claim_buffer == INDEX) begin
            state_reg[buffer] <= STATE_FILL;
          end
          if (fill_end && wr_buffer_reg == INDEX) begin
            state_reg[buffer] <= STATE_FULL;
          end
          if (read_start && rd_buffer_reg == INDEX) begin
            state_reg[buffer] <= STATE_READ;
          end
          if (release_buffer && release_buffer_reg == INDEX) begin
            state_reg[buffer] <= STATE_FREE;
          end
        end
      end

      assign free[buffer] = (state_reg[buffer] == STATE_FREE);

      // One port each, owned by the fill or by the reader
      assign ram_we[buffer] = wr_valid && (wr_buffer_reg == INDEX);
      assign ram_ce[buffer] = ram_we[buffer] || (issue && rd_buffer_reg == INDEX);
      assign ram_addr[RAM_ADDR_W*buffer+:RAM_ADDR_W] = ram_we[buffer] ? wr_addr_reg : rd_addr_reg;

      rsl_spram #(
          .WIDTH(WORD_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .ce   (ram_ce[buffer]),
          .we   (ram_we[buffer]),
          .addr (ram_addr[RAM_ADDR_W*buffer+:RAM_ADDR_W]),
          .wdata(wr_data),
          .rdata(ram_rdata[WORD_W*buffer+:WORD_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst || flush || restart) begin
      release_buffer_reg <= {BUF_W{1'b0}};
    end else if (release_buffer) begin
      release_buffer_reg <= release_buffer_reg + BUF_ONE;
    end
  end

  // Read each word, then register the macro output before the output FIFO
  always @(posedge clk) begin
    if (rst || flush) begin
      read1_valid_reg <= 1'b0;
      read2_valid_reg <= 1'b0;
    end else begin
      read1_valid_reg <= issue;
      read2_valid_reg <= read1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      read1_buffer_reg     <= rd_buffer_reg;
      read1_bytes_reg      <= (rd_left_reg == WORDS_ONE) ? rd_tail_bytes_reg : BYTES_WORD;
      read1_last_reg       <= (rd_left_reg == WORDS_ONE);
      read1_group_last_reg <= rd_group_last_reg && (rd_left_reg == WORDS_ONE);
      read1_slice_reg      <= rd_slice_reg;
    end
  end

  // Select the macro that was read; nothing is selected between reads
  always @(*) begin : read_select
    integer index;
    read_word = {WORD_W{1'b0}};
    for (index = 0; index < BUFFERS; index = index + 1) begin
      if (read1_valid_reg && read1_buffer_reg == index[BUF_W-1:0]) begin
        read_word = read_word | ram_rdata[WORD_W*index+:WORD_W];
      end
    end
  end

  always @(posedge clk) begin
    if (read1_valid_reg) begin
      read2_data_reg       <= read_word;
      read2_bytes_reg      <= read1_bytes_reg;
      read2_last_reg       <= read1_last_reg;
      read2_group_last_reg <= read1_group_last_reg;
      read2_slice_reg      <= read1_slice_reg;
    end
  end

  rsl_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst(rst || flush),
      .s_valid(read2_valid_reg),
      .s_ready(out_ready),
      .s_data({
        read2_slice_reg, read2_group_last_reg, read2_last_reg, read2_bytes_reg, read2_data_reg
      }),
      .m_valid(out_valid),
      .m_ready(m_word_ready && !rst && !flush),
      .m_data(out_data),
      .level(out_level)
  );

  assign out_pop = out_valid && m_word_ready && !rst && !flush;
  assign out_last = out_data[WORD_W+BYTES_W];
  assign out_group_last = out_data[WORD_W+BYTES_W+1];

  assign m_word_valid = out_valid && !rst && !flush;
  assign m_word_data = out_data[0+:WORD_W];
  assign m_word_bytes = out_data[WORD_W+:BYTES_W];
  assign m_word_last = out_last;
  assign m_word_slice = out_data[WORD_W+BYTES_W+2+:SLICE_W];

  assign busy = (state_reg[0] != STATE_FREE) || (state_reg[1] != STATE_FREE) ||
      (state_reg[2] != STATE_FREE) || (state_reg[3] != STATE_FREE) || rd_busy_reg ||
      read1_valid_reg || read2_valid_reg || out_valid || record_valid;

endmodule
