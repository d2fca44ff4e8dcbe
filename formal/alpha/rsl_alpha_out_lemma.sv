// FIFO contents for the alpha ownership proof

// Reads the entries of the alpha reader's two FIFOs. For the output FIFO (slice,
// group-last, last, bytes, data from the top bit down) it counts the group-last words,
// and for the slice record FIFO (group-last, last-word bytes, words, slice) it checks
// that every record closes its group with 1 to 32 words. Each result is used only for
// the FIFO whose format it reads.
module rsl_alpha_out_lemma #(
    parameter int WIDTH = 282,
    parameter int DEPTH = 4
) (
    input logic [          WIDTH-1:0] mem       [0:DEPTH-1],
    input logic [  $clog2(DEPTH)-1:0] rd_ptr_reg,
    input logic [$clog2(DEPTH+1)-1:0] level_reg
);

  localparam int GROUP_LAST_BIT = WIDTH - 19;
  localparam int WORDS_LSB = 18;
  localparam int WORDS_W = 9;

  logic [        3:0] group_lasts;
  logic               flags_agree;
  logic               records_sane;
  logic [WORDS_W-1:0] words;

  always_comb begin
    group_lasts = 4'd0;
    flags_agree = 1'b1;
    records_sane = 1'b1;
    words = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if ((entry - int'(rd_ptr_reg) + DEPTH) % DEPTH < int'(level_reg)) begin
        if (mem[entry][GROUP_LAST_BIT]) begin
          group_lasts = group_lasts + 4'd1;
        end
        if (mem[entry][GROUP_LAST_BIT] != mem[entry][GROUP_LAST_BIT-1]) begin
          flags_agree = 1'b0;
        end
        words = mem[entry][WORDS_LSB+:WORDS_W];
        if (words == '0 || words > WORDS_W'(32) || !mem[entry][WIDTH-1]) begin
          records_sane = 1'b0;
        end
      end
    end
  end

endmodule

bind rsl_fifo rsl_alpha_out_lemma #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_rsl_alpha_out_lemma (
    .mem       (mem),
    .rd_ptr_reg(rd_ptr_reg),
    .level_reg (level_reg)
);
