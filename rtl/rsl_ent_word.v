// Rossland-VENC slice word assembly
module rsl_ent_word #(
    parameter NUM_LANES = 2,
    // Beat chunk, 32 bits for each of the CORE_LANES codes
    parameter CHUNK_W   = 32 * 8 * NUM_LANES
) (
    input wire clk,
    input wire rst,
    input wire flush,

    // Beat chunks, first bit at bit CHUNK_W-1
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [CHUNK_W-1:0] s_chunk,
    input  wire [        9:0] s_length,
    input  wire               s_comp_last,
    input  wire               s_slice_last,
    input  wire [       17:0] s_slice,

    // Slice data words, byte 0 at bits [7:0]
    output wire         m_word_valid,
    input  wire         m_word_ready,
    output wire [255:0] m_word_data,
    output wire [  5:0] m_word_bytes,
    output wire         m_word_last,
    output wire [ 17:0] m_word_slice,
    output wire         busy
);

  // A full word leaves the held bits and the chunk short of a word, so the held bits
  // never exceed one chunk
  localparam RES_W = CHUNK_W;
  localparam WORD_W = 256;
  localparam JOIN_W = WORD_W + CHUNK_W;
  localparam FILL_W = 10;
  localparam TOTAL_W = 11;
  localparam BYTES_W = 6;
  localparam SLICE_W = 18;
  localparam OUT_W = WORD_W + BYTES_W + 1 + SLICE_W;
  localparam [FILL_W-1:0] FILL_ZERO = 10'd0;
  localparam [FILL_W-1:0] FILL_WORD = 10'd256;
  localparam [TOTAL_W-1:0] TOTAL_WORD = 11'd256;
  localparam [BYTES_W-1:0] BYTES_WORD = 6'd32;

  integer i;

  // Check the header width
  generate
    if (CHUNK_W != 256 * NUM_LANES) begin : g_bad_width
      $error("rsl_ent_word: CHUNK_W must follow NUM_LANES");
    end
  endgenerate

  // Bits waiting for a word, first bit at bit 511
  reg  [  RES_W-1:0] res_reg;
  reg  [  RES_W-1:0] res_next;
  reg  [ FILL_W-1:0] fill_reg;
  reg  [ FILL_W-1:0] fill_next;
  reg                drain_reg;
  reg                drain_next;
  reg  [SLICE_W-1:0] slice_reg;
  reg  [SLICE_W-1:0] slice_next;

  reg  [ WORD_W-1:0] keep;
  reg  [ JOIN_W-1:0] joined;
  reg  [TOTAL_W-1:0] total;
  reg  [TOTAL_W-1:0] padded;

  reg                pop;
  reg                emit;
  reg  [ WORD_W-1:0] emit_bits;
  reg  [BYTES_W-1:0] emit_bytes;
  reg                emit_last;
  reg  [SLICE_W-1:0] emit_slice;
  reg  [ WORD_W-1:0] emit_data;

  wire               out_ready;
  wire               out_valid;
  wire [  OUT_W-1:0] out_data;

  // Join the waiting bits with the next chunk
  always @(*) begin
    keep = ~({WORD_W{1'b1}} >> fill_reg[7:0]);
    joined = {res_reg[RES_W-1-:WORD_W] & keep, {CHUNK_W{1'b0}}} | ({s_chunk, {WORD_W{1'b0}}} >> fill_reg[7:0]);
    total = {1'b0, fill_reg} + {1'b0, s_length};
    padded = s_comp_last ? ((total + 11'd7) & ~11'd7) : total;
  end

  // Choose between tail, full word and next chunk
  always @(*) begin
    res_next   = res_reg;
    fill_next  = fill_reg;
    drain_next = drain_reg;
    slice_next = slice_reg;
    pop        = 1'b0;
    emit       = 1'b0;
    emit_bits  = res_reg[RES_W-1-:WORD_W];
    emit_bytes = BYTES_WORD;
    emit_last  = 1'b0;
    emit_slice = slice_reg;

    if (drain_reg) begin
      if (out_ready) begin
        emit       = 1'b1;
        emit_last  = (fill_reg <= FILL_WORD);
        emit_bytes = (fill_reg >= FILL_WORD) ? BYTES_WORD : {1'b0, fill_reg[7:3]};
        res_next   = {res_reg[RES_W-WORD_W-1:0], {WORD_W{1'b0}}};
        fill_next  = (fill_reg > FILL_WORD) ? fill_reg - FILL_WORD : FILL_ZERO;
        drain_next = (fill_reg > FILL_WORD);
      end
    end else if (fill_reg >= FILL_WORD) begin
      if (out_ready) begin
        emit      = 1'b1;
        res_next  = {res_reg[RES_W-WORD_W-1:0], {WORD_W{1'b0}}};
        fill_next = fill_reg - FILL_WORD;
      end
    end else if (s_valid) begin
      emit_bits  = joined[JOIN_W-1-:WORD_W];
      emit_slice = s_slice;
      if (padded >= TOTAL_WORD) begin
        if (out_ready) begin
          pop        = 1'b1;
          emit       = 1'b1;
          emit_last  = s_slice_last && (padded == TOTAL_WORD);
          res_next   = joined[RES_W-1:0];
          fill_next  = padded[FILL_W-1:0] - FILL_WORD;
          drain_next = s_slice_last && (padded != TOTAL_WORD);
          slice_next = s_slice;
        end
      end else if (s_slice_last) begin
        if (out_ready) begin
          pop        = 1'b1;
          emit       = 1'b1;
          emit_last  = 1'b1;
          emit_bytes = {1'b0, padded[7:3]};
          fill_next  = FILL_ZERO;
          slice_next = s_slice;
        end
      end else begin
        pop        = 1'b1;
        res_next   = joined[JOIN_W-1-:RES_W];
        fill_next  = padded[FILL_W-1:0];
        slice_next = s_slice;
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
      fill_reg  <= FILL_ZERO;
      drain_reg <= 1'b0;
    end else begin
      fill_reg  <= fill_next;
      drain_reg <= drain_next;
    end
  end

  always @(posedge clk) begin
    res_reg   <= res_next;
    slice_reg <= slice_next;
  end

  // Hold words while the pack is busy
  rsl_skid #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk    (clk),
      .rst    (rst || flush),
      .s_valid(emit),
      .s_ready(out_ready),
      .s_data ({emit_slice, emit_last, emit_bytes, emit_data}),
      .m_valid(out_valid),
      .m_ready(m_word_ready),
      .m_data (out_data)
  );

  assign s_ready      = pop;
  assign m_word_valid = out_valid;
  assign m_word_data  = out_data[0+:WORD_W];
  assign m_word_bytes = out_data[WORD_W+:BYTES_W];
  assign m_word_last  = out_data[WORD_W+BYTES_W];
  assign m_word_slice = out_data[WORD_W+BYTES_W+1+:SLICE_W];
  assign busy         = (fill_reg != FILL_ZERO) || drain_reg || out_valid;

endmodule
