// DCT column pass

module rsl_dct_col (
    input  wire            clk,
    input  wire [8*18-1:0] rows,
    output wire [8*16-1:0] coefs
);

  localparam SAMPLES = 8;
  localparam IN_W = 18;
  localparam OUT_W = 16;
  localparam KEEP_W = 15;
  localparam SUM_W = 34;
  localparam SHIFT = 19;
  localparam [SUM_W-1:0] ROUND = 34'd262144;

  // Column constants as signed-power-of-two terms, head of up to four and tail
  function [SUM_W-1:0] k1_head;
    input [SUM_W-1:0] value;
    begin
      k1_head = ((value << 15) - (value << 13)) - ((value << 11) + (value << 9));
    end
  endfunction

  function [SUM_W-1:0] k1_tail;
    input [SUM_W-1:0] value;
    begin
      k1_tail = value << 4;
    end
  endfunction

  function [SUM_W-1:0] k2_head;
    input [SUM_W-1:0] value;
    begin
      k2_head = ((value << 14) + (value << 12)) + ((value << 8) + (value << 4));
    end
  endfunction

  function [SUM_W-1:0] k2_tail;
    input [SUM_W-1:0] value;
    begin
      k2_tail = value << 1;
    end
  endfunction

  function [SUM_W-1:0] k3_head;
    input [SUM_W-1:0] value;
    begin
      k3_head = ((value << 14) + (value << 11)) + ((value << 8) - (value << 3));
    end
  endfunction

  function [SUM_W-1:0] k3_tail;
    input [SUM_W-1:0] value;
    begin
      k3_tail = -(value << 1);
    end
  endfunction

  function [SUM_W-1:0] k4_full;
    input [SUM_W-1:0] value;
    begin
      k4_full = ((value << 14) - (value << 9)) + ((value << 4) - (value << 2));
    end
  endfunction

  function [SUM_W-1:0] k5_full;
    input [SUM_W-1:0] value;
    begin
      k5_full = ((value << 14) - (value << 12)) + ((value << 8) - (value << 6));
    end
  endfunction

  function [SUM_W-1:0] k6_head;
    input [SUM_W-1:0] value;
    begin
      k6_head = ((value << 13) + (value << 9)) - ((value << 7) - (value << 4));
    end
  endfunction

  function [SUM_W-1:0] k6_tail;
    input [SUM_W-1:0] value;
    begin
      k6_tail = value << 2;
    end
  endfunction

  function [SUM_W-1:0] k7_full;
    input [SUM_W-1:0] value;
    begin
      k7_full = ((value << 12) + (value << 8)) + ((value << 5) - (value << 1));
    end
  endfunction

  // Butterfly
  wire [IN_W-1:0] y[0:SAMPLES-1];

  genvar n;
  generate
    for (n = 0; n < SAMPLES; n = n + 1) begin : g_in
      assign y[n] = rows[IN_W*n+:IN_W];
    end
  endgenerate

  wire [  IN_W:0] s0 = {y[0][IN_W-1], y[0]} + {y[7][IN_W-1], y[7]};
  wire [  IN_W:0] s1 = {y[1][IN_W-1], y[1]} + {y[6][IN_W-1], y[6]};
  wire [  IN_W:0] s2 = {y[2][IN_W-1], y[2]} + {y[5][IN_W-1], y[5]};
  wire [  IN_W:0] s3 = {y[3][IN_W-1], y[3]} + {y[4][IN_W-1], y[4]};

  wire [  IN_W:0] d0_next = {y[0][IN_W-1], y[0]} - {y[7][IN_W-1], y[7]};
  wire [  IN_W:0] d1_next = {y[1][IN_W-1], y[1]} - {y[6][IN_W-1], y[6]};
  wire [  IN_W:0] d2_next = {y[2][IN_W-1], y[2]} - {y[5][IN_W-1], y[5]};
  wire [  IN_W:0] d3_next = {y[3][IN_W-1], y[3]} - {y[4][IN_W-1], y[4]};

  wire [IN_W+1:0] p0_next = {s0[IN_W], s0} + {s3[IN_W], s3};
  wire [IN_W+1:0] p1_next = {s1[IN_W], s1} + {s2[IN_W], s2};
  wire [IN_W+1:0] q0_next = {s0[IN_W], s0} - {s3[IN_W], s3};
  wire [IN_W+1:0] q1_next = {s1[IN_W], s1} - {s2[IN_W], s2};

  reg  [  IN_W:0] d0_reg;
  reg  [  IN_W:0] d1_reg;
  reg  [  IN_W:0] d2_reg;
  reg  [  IN_W:0] d3_reg;
  reg  [IN_W+1:0] p0_reg;
  reg  [IN_W+1:0] p1_reg;
  reg  [IN_W+1:0] q0_reg;
  reg  [IN_W+1:0] q1_reg;

  always @(posedge clk) begin
    d0_reg <= d0_next;
    d1_reg <= d1_next;
    d2_reg <= d2_next;
    d3_reg <= d3_next;
    p0_reg <= p0_next;
    p1_reg <= p1_next;
    q0_reg <= q0_next;
    q1_reg <= q1_next;
  end

  // Widen operands to the sum width
  wire [SUM_W-1:0] d0 = {{(SUM_W - IN_W - 1) {d0_reg[IN_W]}}, d0_reg};
  wire [SUM_W-1:0] d1 = {{(SUM_W - IN_W - 1) {d1_reg[IN_W]}}, d1_reg};
  wire [SUM_W-1:0] d2 = {{(SUM_W - IN_W - 1) {d2_reg[IN_W]}}, d2_reg};
  wire [SUM_W-1:0] d3 = {{(SUM_W - IN_W - 1) {d3_reg[IN_W]}}, d3_reg};
  wire [SUM_W-1:0] q0 = {{(SUM_W - IN_W - 2) {q0_reg[IN_W+1]}}, q0_reg};
  wire [SUM_W-1:0] q1 = {{(SUM_W - IN_W - 2) {q1_reg[IN_W+1]}}, q1_reg};

  // First tree stage, heads of every product and the tails of each output
  wire [ IN_W+2:0] e0_next = {p0_reg[IN_W+1], p0_reg} + {p1_reg[IN_W+1], p1_reg};
  wire [ IN_W+2:0] e4_next = {p0_reg[IN_W+1], p0_reg} - {p1_reg[IN_W+1], p1_reg};

  wire [SUM_W-1:0] tail1_next = k1_tail(d0) + k3_tail(d1);
  wire [SUM_W-1:0] tail3_next = k3_tail(d0) - k1_tail(d2);
  wire [SUM_W-1:0] tail5_next = k3_tail(d3) - k1_tail(d1);
  wire [SUM_W-1:0] tail7_next = k3_tail(d2) - k1_tail(d3);
  wire [SUM_W-1:0] tail2_next = k2_tail(q0) + k6_tail(q1);
  wire [SUM_W-1:0] tail6_next = k6_tail(q0) - k2_tail(q1);

  reg  [ IN_W+2:0] e0_reg;
  reg  [ IN_W+2:0] e4_reg;
  reg  [SUM_W-1:0] k1_d0_reg;
  reg  [SUM_W-1:0] k1_d1_reg;
  reg  [SUM_W-1:0] k1_d2_reg;
  reg  [SUM_W-1:0] k1_d3_reg;
  reg  [SUM_W-1:0] k3_d0_reg;
  reg  [SUM_W-1:0] k3_d1_reg;
  reg  [SUM_W-1:0] k3_d2_reg;
  reg  [SUM_W-1:0] k3_d3_reg;
  reg  [SUM_W-1:0] k5_d0_reg;
  reg  [SUM_W-1:0] k5_d1_reg;
  reg  [SUM_W-1:0] k5_d2_reg;
  reg  [SUM_W-1:0] k5_d3_reg;
  reg  [SUM_W-1:0] k7_d0_reg;
  reg  [SUM_W-1:0] k7_d1_reg;
  reg  [SUM_W-1:0] k7_d2_reg;
  reg  [SUM_W-1:0] k7_d3_reg;
  reg  [SUM_W-1:0] k2_q0_reg;
  reg  [SUM_W-1:0] k2_q1_reg;
  reg  [SUM_W-1:0] k6_q0_reg;
  reg  [SUM_W-1:0] k6_q1_reg;
  reg  [SUM_W-1:0] tail1_reg;
  reg  [SUM_W-1:0] tail3_reg;
  reg  [SUM_W-1:0] tail5_reg;
  reg  [SUM_W-1:0] tail7_reg;
  reg  [SUM_W-1:0] tail2_reg;
  reg  [SUM_W-1:0] tail6_reg;

  always @(posedge clk) begin
    e0_reg    <= e0_next;
    e4_reg    <= e4_next;
    k1_d0_reg <= k1_head(d0);
    k1_d1_reg <= k1_head(d1);
    k1_d2_reg <= k1_head(d2);
    k1_d3_reg <= k1_head(d3);
    k3_d0_reg <= k3_head(d0);
    k3_d1_reg <= k3_head(d1);
    k3_d2_reg <= k3_head(d2);
    k3_d3_reg <= k3_head(d3);
    k5_d0_reg <= k5_full(d0);
    k5_d1_reg <= k5_full(d1);
    k5_d2_reg <= k5_full(d2);
    k5_d3_reg <= k5_full(d3);
    k7_d0_reg <= k7_full(d0);
    k7_d1_reg <= k7_full(d1);
    k7_d2_reg <= k7_full(d2);
    k7_d3_reg <= k7_full(d3);
    k2_q0_reg <= k2_head(q0);
    k2_q1_reg <= k2_head(q1);
    k6_q0_reg <= k6_head(q0);
    k6_q1_reg <= k6_head(q1);
    tail1_reg <= tail1_next;
    tail3_reg <= tail3_next;
    tail5_reg <= tail5_next;
    tail7_reg <= tail7_next;
    tail2_reg <= tail2_next;
    tail6_reg <= tail6_next;
  end

  // Second tree stage, signed sums of heads and rounded tails
  wire [SUM_W-1:0] e0 = {{(SUM_W - IN_W - 3) {e0_reg[IN_W+2]}}, e0_reg};
  wire [SUM_W-1:0] e4 = {{(SUM_W - IN_W - 3) {e4_reg[IN_W+2]}}, e4_reg};

  reg  [SUM_W-1:0] head0_reg;
  reg  [SUM_W-1:0] head1_reg;
  reg  [SUM_W-1:0] head2_reg;
  reg  [SUM_W-1:0] head3_reg;
  reg  [SUM_W-1:0] head4_reg;
  reg  [SUM_W-1:0] head5_reg;
  reg  [SUM_W-1:0] head6_reg;
  reg  [SUM_W-1:0] head7_reg;
  reg  [SUM_W-1:0] rest1_reg;
  reg  [SUM_W-1:0] rest2_reg;
  reg  [SUM_W-1:0] rest3_reg;
  reg  [SUM_W-1:0] rest5_reg;
  reg  [SUM_W-1:0] rest6_reg;
  reg  [SUM_W-1:0] rest7_reg;

  always @(posedge clk) begin
    head0_reg <= k4_full(e0);
    head4_reg <= k4_full(e4);
    head2_reg <= k2_q0_reg + k6_q1_reg;
    head6_reg <= k6_q0_reg - k2_q1_reg;
    head1_reg <= (k1_d0_reg + k3_d1_reg) + (k5_d2_reg + k7_d3_reg);
    head3_reg <= (k3_d0_reg - k7_d1_reg) - (k1_d2_reg + k5_d3_reg);
    head5_reg <= (k5_d0_reg - k1_d1_reg) + (k7_d2_reg + k3_d3_reg);
    head7_reg <= (k7_d0_reg - k5_d1_reg) + (k3_d2_reg - k1_d3_reg);
    rest1_reg <= tail1_reg + ROUND;
    rest2_reg <= tail2_reg + ROUND;
    rest3_reg <= tail3_reg + ROUND;
    rest5_reg <= tail5_reg + ROUND;
    rest6_reg <= tail6_reg + ROUND;
    rest7_reg <= tail7_reg + ROUND;
  end

  // Final add and rounding shift, the result always fits 15 bits
  wire [SUM_W-1:0] total[0:SAMPLES-1];

  assign total[0] = head0_reg + ROUND;
  assign total[1] = head1_reg + rest1_reg;
  assign total[2] = head2_reg + rest2_reg;
  assign total[3] = head3_reg + rest3_reg;
  assign total[4] = head4_reg + ROUND;
  assign total[5] = head5_reg + rest5_reg;
  assign total[6] = head6_reg + rest6_reg;
  assign total[7] = head7_reg + rest7_reg;

  genvar v;
  generate
    for (v = 0; v < SAMPLES; v = v + 1) begin : g_out
      assign coefs[OUT_W*v+:OUT_W] = {total[v][SUM_W-1], total[v][SHIFT+:KEEP_W]};
    end
  endgenerate

endmodule
