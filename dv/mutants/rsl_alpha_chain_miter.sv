// Alpha chains against a mutant copy

module rsl_alpha_chain_miter (
    input wire            clk,
    input wire            rst,
    input wire            flush,
    input wire            s_valid,
    input wire [     7:0] s_token,
    input wire            s_end,
    input wire [8*12-1:0] s_run,
    input wire [8*12-1:0] s_value,
    input wire            s_first,
    input wire [    19:0] s_side
);

  wire            gold_valid;
  wire [     7:0] gold_token;
  wire            gold_end;
  wire [8*12-1:0] gold_run;
  wire [8*12-1:0] gold_value;
  wire [ 8*3-1:0] gold_run_state;
  wire [ 8*3-1:0] gold_value_state;
  wire [    19:0] gold_side;
  wire            mutant_valid;
  wire [     7:0] mutant_token;
  wire            mutant_end;
  wire [8*12-1:0] mutant_run;
  wire [8*12-1:0] mutant_value;
  wire [ 8*3-1:0] mutant_run_state;
  wire [ 8*3-1:0] mutant_value_state;
  wire [    19:0] mutant_side;
  reg             started = 1'b0;
  reg             slice_open = 1'b0;

  rsl_alpha_chain u_gold (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .s_valid      (s_valid),
      .s_token      (s_token),
      .s_end        (s_end),
      .s_run        (s_run),
      .s_value      (s_value),
      .s_first      (s_first),
      .s_side       (s_side),
      .m_valid      (gold_valid),
      .m_token      (gold_token),
      .m_end        (gold_end),
      .m_run        (gold_run),
      .m_value      (gold_value),
      .m_run_state  (gold_run_state),
      .m_value_state(gold_value_state),
      .m_side       (gold_side)
  );

  rsl_alpha_chain_mutant u_mutant (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .s_valid      (s_valid),
      .s_token      (s_token),
      .s_end        (s_end),
      .s_run        (s_run),
      .s_value      (s_value),
      .s_first      (s_first),
      .s_side       (s_side),
      .m_valid      (mutant_valid),
      .m_token      (mutant_token),
      .m_end        (mutant_end),
      .m_run        (mutant_run),
      .m_value      (mutant_value),
      .m_run_state  (mutant_run_state),
      .m_value_state(mutant_value_state),
      .m_side       (mutant_side)
  );

  // Start both copies from reset
  initial assume (rst);

  always @(posedge clk) begin
    if (rst) started <= 1'b1;
  end

  // Track whether a slice has begun since the last reset or flush
  always @(posedge clk) begin
    if (rst || flush) begin
      slice_open <= 1'b0;
    end else if (s_valid) begin
      slice_open <= 1'b1;
    end
  end

  // The first half line after a reset or flush starts a slice, as every slice
  // begins with its slice-first half line and a flush drops the slice in flight
  always @(*) begin
    if (!rst && !flush && s_valid && !slice_open) assume (s_first);
  end

  // Compare the beats only while valid, as the data registers have no reset value
  always @(*) begin
    if (started) begin
      assert (gold_valid == mutant_valid);
      if (gold_valid) begin
        assert (gold_token == mutant_token);
        assert (gold_end == mutant_end);
        assert (gold_run == mutant_run);
        assert (gold_value == mutant_value);
        assert (gold_run_state == mutant_run_state);
        assert (gold_value_state == mutant_value_state);
        assert (gold_side == mutant_side);
      end
    end
  end

endmodule
