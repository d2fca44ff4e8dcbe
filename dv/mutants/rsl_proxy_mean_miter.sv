// Proxy means against a mutant copy

module rsl_proxy_mean_miter (
    input wire             clk,
    input wire             rst,
    input wire             clear,
    input wire             s_take,
    input wire             s_unscale,
    input wire [16*12-1:0] s_data,
    input wire [     39:0] s_place
);

  wire            gold_valid;
  wire [8*12-1:0] gold_samples;
  wire [    39:0] gold_place;
  wire            mutant_valid;
  wire [8*12-1:0] mutant_samples;
  wire [    39:0] mutant_place;
  reg             started = 1'b0;
  reg             pair_open = 1'b0;

  rsl_proxy_mean u_gold (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .s_take   (s_take),
      .s_unscale(s_unscale),
      .s_data   (s_data),
      .s_place  (s_place),
      .m_valid  (gold_valid),
      .m_samples(gold_samples),
      .m_place  (gold_place)
  );

  rsl_proxy_mean_mutant u_mutant (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .s_take   (s_take),
      .s_unscale(s_unscale),
      .s_data   (s_data),
      .s_place  (s_place),
      .m_valid  (mutant_valid),
      .m_samples(mutant_samples),
      .m_place  (mutant_place)
  );

  // Start both copies from reset
  initial assume (rst);

  always @(posedge clk) begin
    if (rst) started <= 1'b1;
  end

  // Take lines in pairs, even line first, as the fetch sends them
  always @(posedge clk) begin
    if (rst || clear) begin
      pair_open <= 1'b0;
    end else if (s_take) begin
      pair_open <= !s_place[2];
    end
  end

  always @(*) begin
    if (s_take && !rst && !clear) assume (s_place[2] == pair_open);
  end

  // Compare means only while valid, as the mean registers have no reset value
  always @(*) begin
    if (started) begin
      assert (gold_valid == mutant_valid);
      if (gold_valid) begin
        assert (gold_samples == mutant_samples);
        assert (gold_place == mutant_place);
      end
    end
  end

endmodule
