// Alpha word assembly
module rsl_alpha_word (
    input wire clk,
    input wire rst,
    input wire flush,

    // Half-line chunks, first bit at bit 255, every one taken
    input wire         s_valid,
    input wire [255:0] s_chunk,
    input wire [  8:0] s_length,
    input wire         s_last,
    input wire         s_group_last,
    input wire [ 17:0] s_slice,

    // Words for the group buffer, byte 0 at bits [7:0], one a cycle with no backpressure
    output wire         m_valid,
    output wire [255:0] m_data,
    output wire [  5:0] m_bytes,
    output wire         m_last,
    output wire         m_group_last,
    output wire [ 17:0] m_slice,

    // A word is drained or written; waiting bits of an open slice do not count
    output wire busy
);

  localparam WORD_W = 256;
  localparam JOIN_W = 2 * WORD_W;
  localparam FILL_W = 8;
  localparam TOTAL_W = 10;
  localparam BYTES_W = 6;
  localparam SLICE_W = 18;
  localparam [FILL_W-1:0] FILL_ZERO = 8'd0;
  localparam BYTE_LOG2 = 3;
  localparam [TOTAL_W-1:0] TOTAL_WORD = 10'd256;
  localparam [TOTAL_W-1:0] BYTE_ROUND = 10'd7;
  localparam [BYTES_W-1:0] BYTES_WORD = 6'd32;

  integer               i;

  // Bits waiting for a word, first bit at bit 255. While drain_reg is set they are the
  // finished slice's last word and fill_reg is zero.
  reg     [ WORD_W-1:0] res_reg;
  reg     [ WORD_W-1:0] res_next;
  reg     [ FILL_W-1:0] fill_reg;
  reg     [ FILL_W-1:0] fill_next;
  reg                   drain_reg;
  reg                   drain_next;
  reg     [BYTES_W-1:0] drain_bytes_reg;
  reg     [BYTES_W-1:0] drain_bytes_next;
  reg                   drain_group_last_reg;
  reg                   drain_group_last_next;
  reg     [SLICE_W-1:0] slice_reg;
  reg     [SLICE_W-1:0] slice_next;

  reg     [ WORD_W-1:0] keep;
  reg     [ JOIN_W-1:0] joined;
  reg     [TOTAL_W-1:0] total;
  reg     [TOTAL_W-1:0] padded;
  // Only the whole bytes of the spill past one word are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [TOTAL_W-1:0] spill;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                   pop;
  reg                   emit;
  reg     [ WORD_W-1:0] emit_bits;
  reg     [BYTES_W-1:0] emit_bytes;
  reg                   emit_last;
  reg                   emit_group_last;
  reg     [SLICE_W-1:0] emit_slice;
  reg     [ WORD_W-1:0] emit_data;

  reg                   out_valid_reg;
  reg     [ WORD_W-1:0] out_data_reg;
  reg     [BYTES_W-1:0] out_bytes_reg;
  reg                   out_last_reg;
  reg                   out_group_last_reg;
  reg     [SLICE_W-1:0] out_slice_reg;

  // Join the waiting bits with the next chunk
  always @(*) begin
    keep   = ~({WORD_W{1'b1}} >> fill_reg);
    joined = {res_reg & keep, {WORD_W{1'b0}}} | ({s_chunk, {WORD_W{1'b0}}} >> fill_reg);
    total  = {2'd0, fill_reg} + {1'b0, s_length};
    padded = s_last ? ((total + BYTE_ROUND) & ~BYTE_ROUND) : total;
    spill  = padded - TOTAL_WORD;
  end

  // Choose between the drained word, a full word and the next chunk
  always @(*) begin
    res_next              = res_reg;
    fill_next             = fill_reg;
    drain_next            = drain_reg;
    drain_bytes_next      = drain_bytes_reg;
    drain_group_last_next = drain_group_last_reg;
    slice_next            = slice_reg;
    pop                   = 1'b0;
    emit                  = 1'b0;
    emit_bits             = joined[JOIN_W-1-:WORD_W];
    emit_bytes            = BYTES_WORD;
    emit_last             = 1'b0;
    emit_group_last       = 1'b0;
    emit_slice            = s_slice;

    // The next slice starts beside the drained word. A half line codes at most 225 bits,
    // so its first chunk neither fills a word nor ends the slice.
    if (drain_reg) begin
      emit            = 1'b1;
      emit_bits       = res_reg;
      emit_bytes      = drain_bytes_reg;
      emit_last       = 1'b1;
      emit_group_last = drain_group_last_reg;
      emit_slice      = slice_reg;
      drain_next      = 1'b0;
      if (s_valid) begin
        pop        = 1'b1;
        res_next   = joined[JOIN_W-1-:WORD_W];
        fill_next  = total[FILL_W-1:0];
        slice_next = s_slice;
      end
    end else if (s_valid) begin
      pop        = 1'b1;
      slice_next = s_slice;
      if (!s_last) begin
        if (total >= TOTAL_WORD) begin
          emit      = 1'b1;
          res_next  = joined[0+:WORD_W];
          fill_next = total[FILL_W-1:0];
        end else begin
          res_next  = joined[JOIN_W-1-:WORD_W];
          fill_next = total[FILL_W-1:0];
        end
      end else if (padded <= TOTAL_WORD) begin
        emit            = 1'b1;
        emit_bytes      = padded[BYTE_LOG2+:BYTES_W];
        emit_last       = 1'b1;
        emit_group_last = s_group_last;
        fill_next       = FILL_ZERO;
      end else begin
        emit                  = 1'b1;
        res_next              = joined[0+:WORD_W];
        fill_next             = FILL_ZERO;
        drain_next            = 1'b1;
        drain_bytes_next      = spill[BYTE_LOG2+:BYTES_W];
        drain_group_last_next = s_group_last;
      end
    end
  end

  // Put byte 0 of the stream in the low byte
  always @(*) begin
    for (i = 0; i < WORD_W / 8; i = i + 1) begin
      emit_data[8*i+:8] = emit_bits[WORD_W-1-8*i-:8];
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      fill_reg      <= FILL_ZERO;
      drain_reg     <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      fill_reg      <= fill_next;
      drain_reg     <= drain_next;
      out_valid_reg <= emit;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      res_reg   <= res_next;
      slice_reg <= slice_next;
    end
    if (pop && !drain_reg) begin
      drain_bytes_reg      <= drain_bytes_next;
      drain_group_last_reg <= drain_group_last_next;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      out_data_reg       <= emit_data;
      out_bytes_reg      <= emit_bytes;
      out_last_reg       <= emit_last;
      out_group_last_reg <= emit_group_last;
      out_slice_reg      <= emit_slice;
    end
  end

  assign m_valid      = out_valid_reg;
  assign m_data       = out_data_reg;
  assign m_bytes      = out_bytes_reg;
  assign m_last       = out_last_reg;
  assign m_group_last = out_group_last_reg;
  assign m_slice      = out_slice_reg;
  assign busy         = drain_reg || out_valid_reg;

endmodule
