// Tokenizer against a mutant copy

module rsl_tokenize_miter (
    input wire             clk,
    input wire             rst,
    input wire             flush,
    input wire             ce,
    input wire             s_valid,
    input wire [16*15-1:0] s_level,
    input wire [     15:0] s_dc,
    input wire             s_first,
    input wire             s_last
);

  wire             gold_valid;
  wire [16*29-1:0] gold_token;
  wire             gold_first;
  wire             gold_last;
  wire             mutant_valid;
  wire [16*29-1:0] mutant_token;
  wire             mutant_first;
  wire             mutant_last;
  reg              started = 1'b0;

  rsl_tokenize u_gold (
      .clk    (clk),
      .rst    (rst),
      .flush  (flush),
      .ce     (ce),
      .s_valid(s_valid),
      .s_level(s_level),
      .s_dc   (s_dc),
      .s_first(s_first),
      .s_last (s_last),
      .s_pad  (2'b00),
      .m_valid(gold_valid),
      .m_token(gold_token),
      .m_first(gold_first),
      .m_last (gold_last)
  );

  rsl_tokenize_mutant u_mutant (
      .clk    (clk),
      .rst    (rst),
      .flush  (flush),
      .ce     (ce),
      .s_valid(s_valid),
      .s_level(s_level),
      .s_dc   (s_dc),
      .s_first(s_first),
      .s_last (s_last),
      .s_pad  (2'b00),
      .m_valid(mutant_valid),
      .m_token(mutant_token),
      .m_first(mutant_first),
      .m_last (mutant_last)
  );

  // Start both copies from reset
  initial assume (rst);

  always @(posedge clk) begin
    if (rst) started <= 1'b1;
  end

  // Compare tokens only while valid, as the token registers have no reset value
  always @(*) begin
    if (started) begin
      assert (gold_valid == mutant_valid);
      if (gold_valid) begin
        assert (gold_token == mutant_token);
        assert (gold_first == mutant_first);
        assert (gold_last == mutant_last);
      end
    end
  end

endmodule
