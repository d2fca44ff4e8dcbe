// FIFO contents for the alpha ownership proof

// Reads the entries of the alpha reader's two FIFOs. For the output FIFO (slice,
// group-last, last, bytes, data from the top bit down) it counts the group-last
// words and compares the two flags, and for the slice record FIFO (group-last,
// last-word bytes, words, slice) it lists the group-last flags from the head on and
// checks the word counts. Each result is used only for the FIFO whose format it reads.
// The word count is taken with a shift because the bind also reaches narrower FIFOs
// of other units in the same proof, whose results are never used.
module rsl_alpha_fifo_lemma #(
    parameter int WIDTH = 282,
    parameter int DEPTH = 4
) (
    input logic [          WIDTH-1:0] mem       [0:DEPTH-1],
    input logic [  $clog2(DEPTH)-1:0] rd_ptr_reg,
    input logic [$clog2(DEPTH+1)-1:0] level_reg
);

  localparam int WORD_GROUP_LAST = WIDTH - 19;
  localparam int WORD_LAST = WIDTH - 20;
  localparam int RECORD_GROUP_LAST = WIDTH - 1;
  localparam int WORDS_LSB = 18;
  localparam int WORDS_W = 9;

  logic [      4:0] group_lasts;
  logic             group_last_is_last;
  logic             last_is_group_last;
  logic [      4:0] record_group_lasts;
  logic             records_have_words;
  logic             head_group_last;
  logic [DEPTH-1:0] record_flags;

  always_comb begin
    group_lasts = 5'd0;
    group_last_is_last = 1'b1;
    last_is_group_last = 1'b1;
    record_group_lasts = 5'd0;
    records_have_words = 1'b1;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if ((entry - int'(rd_ptr_reg) + DEPTH) % DEPTH < int'(level_reg)) begin
        group_lasts = group_lasts + 5'(mem[entry][WORD_GROUP_LAST]);
        if (mem[entry][WORD_GROUP_LAST] && !mem[entry][WORD_LAST]) begin
          group_last_is_last = 1'b0;
        end
        if (mem[entry][WORD_LAST] && !mem[entry][WORD_GROUP_LAST]) begin
          last_is_group_last = 1'b0;
        end
        record_group_lasts = record_group_lasts + 5'(mem[entry][RECORD_GROUP_LAST]);
        if (WORDS_W'(mem[entry] >> WORDS_LSB) == '0) begin
          records_have_words = 1'b0;
        end
      end
    end
    head_group_last = mem[rd_ptr_reg][RECORD_GROUP_LAST];
    for (int position = 0; position < DEPTH; position++) begin
      record_flags[position] = mem[(int'(rd_ptr_reg)+position)%DEPTH][RECORD_GROUP_LAST];
    end
  end

endmodule

bind rsl_fifo rsl_alpha_fifo_lemma #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_rsl_alpha_fifo_lemma (
    .mem       (mem),
    .rd_ptr_reg(rd_ptr_reg),
    .level_reg (level_reg)
);
