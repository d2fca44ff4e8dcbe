// Quantizer lanes against the testbench's own quantizer model

module tb_rsl_qlane #(
    parameter int NUM_LANES = 2
);

  localparam int LANES = 8 * NUM_LANES;
  localparam int PAIRS = 4 * NUM_LANES;
  localparam int COEF_W = 16;
  localparam int RASTER_W = 6;
  localparam int MAG_W = 19;
  localparam int LEVEL_W = 15;
  localparam int RECIP_W = 17;
  localparam int LEVEL_LIMIT = 16383;
  localparam int RANDOM_BEATS = 4000;

  // Scale table of the format
  localparam int SCALE_M[64] = '{
      16, 18, 20, 22, 24, 26, 29, 32,
      35, 39, 43, 48, 53, 58, 64, 71,
      78, 86, 95, 105, 116, 128, 141, 156,
      172, 190, 210, 232, 256, 283, 312, 345,
      380, 420, 464, 512, 565, 624, 689, 761,
      840, 927, 1024, 1131, 1248, 1378, 1522, 1680,
      1855, 2048, 2261, 2497, 2756, 3043, 3360, 3710,
      4096, 4522, 4993, 5513, 6087, 6720, 7420, 8192
  };

  typedef struct {
    logic [LANES*MAG_W-1:0]   mag;
    logic [LANES-1:0]         neg;
    logic [LANES*LEVEL_W-1:0] level;
    int                       scale;
  } beat_t;

  logic                             clk;
  logic                             rst;
  logic                             ce;
  logic        [             511:0] matrix_y;
  logic        [             511:0] matrix_c;
  logic                             s_valid;
  logic        [    PAIRS*2*COEF_W-1:0] s_data;
  logic        [  PAIRS*RASTER_W-1:0] s_raster;
  logic                             s_chroma;
  logic                             pre_valid;
  logic        [     LANES*MAG_W-1:0] pre_mag;
  logic        [           LANES-1:0] pre_neg;
  logic        [         RECIP_W-1:0] mul_recip;
  logic                             mul_valid;
  logic        [   LANES*LEVEL_W-1:0] mul_level;

  beat_t                            pre_expected     [$];
  beat_t                            mul_expected     [$];
  int                               errors;
  int                               pre_checked;
  int                               mul_checked;
  int                               beats_driven;
  int                               clamped;
  int                               zeros;
  int unsigned                      rng;

  rsl_qpre #(
      .NUM_LANES(NUM_LANES)
  ) u_qpre (
      .clk         (clk),
      .rst         (rst),
      .flush       (1'b0),
      .ce          (ce),
      .cfg_matrix_y(matrix_y),
      .cfg_matrix_c(matrix_c),
      .s_valid     (s_valid),
      .s_data      (s_data),
      .s_raster    (s_raster),
      .s_chroma    (s_chroma),
      .m_valid     (pre_valid),
      .m_mag       (pre_mag),
      .m_neg       (pre_neg)
  );

  rsl_qmul #(
      .NUM_LANES(NUM_LANES)
  ) u_qmul (
      .clk    (clk),
      .rst    (rst),
      .flush  (1'b0),
      .ce     (ce),
      .s_valid(pre_valid),
      .s_mag  (pre_mag),
      .s_neg  (pre_neg),
      .s_recip(mul_recip),
      .m_valid(mul_valid),
      .m_level(mul_level)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction

  // Reciprocals and levels of the format's quantizer rule

  function automatic longint recip_w(int w);
    return (65536 + (w >> 1)) / w;
  endfunction

  function automatic longint recip_s(int scale);
    return (1048576 + (SCALE_M[scale-1] >> 1)) / SCALE_M[scale-1];
  endfunction

  // Give the multiply RS(s) of the beat that the weighting stage offers it
  always_comb begin
    mul_recip = (pre_expected.size() != 0) ? RECIP_W'(recip_s(pre_expected[0].scale)) : '0;
  end

  // Compare the weighting stage and the levels
  always @(posedge clk) begin
    if (!rst && ce && pre_valid) begin
      beat_t want;
      want = pre_expected.pop_front();
      if (pre_mag != want.mag || pre_neg != want.neg) begin
        if (errors < 10) $display("weighted beat %h %h, expected %h %h", pre_mag, pre_neg,
                                  want.mag, want.neg);
        errors++;
      end
      pre_checked++;
      mul_expected.push_back(want);
    end
    if (!rst && ce && mul_valid) begin
      beat_t want;
      want = mul_expected.pop_front();
      for (int lane = 0; lane < LANES; lane++) begin
        if (mul_level[LEVEL_W*lane+:LEVEL_W] != want.level[LEVEL_W*lane+:LEVEL_W]) begin
          if (errors < 10) begin
            $display("lane %0d at scale %0d: level %0d, expected %0d", lane, want.scale,
                     $signed(mul_level[LEVEL_W*lane+:LEVEL_W]),
                     $signed(want.level[LEVEL_W*lane+:LEVEL_W]));
          end
          errors++;
        end
      end
      mul_checked++;
    end
  end

  // Drive one beat of random or given coefficients at a scale
  task automatic drive_beat(logic [PAIRS*2*COEF_W-1:0] data, logic [PAIRS*RASTER_W-1:0] raster,
                            logic chroma, int scale);
    beat_t want;
    int coef;
    int magnitude;
    int weight;
    longint weighted;
    longint level;
    for (int lane = 0; lane < LANES; lane++) begin
      coef = $signed(data[COEF_W*lane+:COEF_W]);
      magnitude = (coef < 0) ? -coef : coef;
      weight = chroma ? int'(matrix_c[8*raster[RASTER_W*(lane/2)+:RASTER_W]+:8]) :
          int'(matrix_y[8*raster[RASTER_W*(lane/2)+:RASTER_W]+:8]);
      weighted = (longint'(magnitude) * recip_w(weight)) >> 12;
      level = (weighted * recip_s(scale) + 393216) >> 20;
      if (level > LEVEL_LIMIT) begin
        level = LEVEL_LIMIT;
        clamped++;
      end
      if (level == 0) zeros++;
      want.mag[MAG_W*lane+:MAG_W] = MAG_W'(weighted);
      want.neg[lane] = coef < 0;
      want.level[LEVEL_W*lane+:LEVEL_W] = LEVEL_W'((coef < 0) ? -level : level);
    end
    want.scale = scale;
    s_valid = 1'b1;
    s_data = data;
    s_raster = raster;
    s_chroma = chroma;
    do begin
      ce = (pick(0, 7) != 0);
      @(posedge clk);
      #1;
    end while (!ce);
    pre_expected.push_back(want);
    s_valid = 1'b0;
    beats_driven++;
    if (pick(0, 3) == 0) begin
      repeat (pick(1, 3)) begin
        ce = (pick(0, 3) != 0);
        @(posedge clk);
        #1;
      end
    end
  endtask

  function automatic logic [COEF_W-1:0] random_coef(int large_percent);
    int value;
    if (pick(0, 99) < large_percent) begin
      case (pick(0, 3))
        0: value = -16384;
        1: value = 16383;
        default: value = pick(-16384, 16383);
      endcase
    end else begin
      value = pick(-(1 << pick(0, 10)), 1 << pick(0, 10));
    end
    return COEF_W'(value);
  endfunction

  task automatic random_beat(int scale, int large_percent);
    logic [PAIRS*2*COEF_W-1:0] data;
    logic [PAIRS*RASTER_W-1:0] raster;
    for (int lane = 0; lane < LANES; lane++) data[COEF_W*lane+:COEF_W] = random_coef(large_percent);
    for (int pair = 0; pair < PAIRS; pair++) raster[RASTER_W*pair+:RASTER_W] = RASTER_W'(pick(0, 63));
    drive_beat(data, raster, pick(0, 1) != 0, scale);
  endtask

  task automatic set_matrices(int kind);
    for (int index = 0; index < 64; index++) begin
      case (kind)
        0: begin
          matrix_y[8*index+:8] = 8'(1 + ((index % 8 + index / 8) >> 1));
          matrix_c[8*index+:8] = 8'(1 + ((index % 8 + index / 8) >> 1));
        end
        1: begin
          matrix_y[8*index+:8] = 8'(pick(1, 255));
          matrix_c[8*index+:8] = 8'(pick(1, 255));
        end
        2: begin
          matrix_y[8*index+:8] = 8'd1;
          matrix_c[8*index+:8] = 8'd255;
        end
        default: begin
          matrix_y[8*index+:8] = 8'd255;
          matrix_c[8*index+:8] = 8'd1;
        end
      endcase
    end
  endtask

  task automatic drain();
    int cycles = 0;
    while ((pre_expected.size() != 0 || mul_expected.size() != 0) && cycles < 100) begin
      ce = 1'b1;
      @(posedge clk);
      #1;
      cycles++;
    end
  endtask

  initial begin
    logic [PAIRS*2*COEF_W-1:0] data;
    logic [PAIRS*RASTER_W-1:0] raster;
    rng = 32'h9a1e_0001 + NUM_LANES;
    errors = 0;
    pre_checked = 0;
    mul_checked = 0;
    beats_driven = 0;
    clamped = 0;
    zeros = 0;
    rst = 1'b1;
    ce = 1'b1;
    s_valid = 1'b0;
    s_data = '0;
    s_raster = '0;
    s_chroma = 1'b0;
    set_matrices(0);
    repeat (4) @(posedge clk);
    #1 rst = 1'b0;
    $display("quantizer lanes at %0d lanes", LANES);

    // Each matrix stays fixed while its beats are in flight
    $display("every scale, every matrix kind");
    for (int kind = 0; kind < 4; kind++) begin
      drain();
      set_matrices(kind);
      for (int scale = 1; scale <= 64; scale++) begin
        repeat (4) random_beat(scale, 20);
      end
    end

    $display("range edges at scales 1 and 64");
    drain();
    set_matrices(2);
    for (int round = 0; round < 64; round++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        case ((lane + round) % 6)
          0: data[COEF_W*lane+:COEF_W] = -16'sd16384;
          1: data[COEF_W*lane+:COEF_W] = 16'sd16383;
          2: data[COEF_W*lane+:COEF_W] = '0;
          3: data[COEF_W*lane+:COEF_W] = 16'sd1;
          4: data[COEF_W*lane+:COEF_W] = -16'sd1;
          default: data[COEF_W*lane+:COEF_W] = COEF_W'(pick(-16384, 16383));
        endcase
      end
      for (int pair = 0; pair < PAIRS; pair++) raster[RASTER_W*pair+:RASTER_W] = RASTER_W'(round);
      drive_beat(data, raster, round % 2 == 1, (round % 4 < 2) ? 1 : 64);
    end

    $display("random beats");
    drain();
    set_matrices(1);
    for (int beat = 0; beat < RANDOM_BEATS; beat++) begin
      random_beat(pick(1, 64), pick(0, 40));
      if (beat % 1000 == 999) $display("  %0d beats, %0d errors", beat + 1, errors);
    end

    drain();
    if (pre_expected.size() != 0 || mul_expected.size() != 0) begin
      $display("%0d weighted and %0d level beats never left", pre_expected.size(),
               mul_expected.size());
      errors++;
    end
    $display("%0d beats, %0d weighted and %0d level beats checked, %0d levels clamped, %0d zero",
             beats_driven, pre_checked, mul_checked, clamped, zeros);
    $display("%0d passed, %0d failed", pre_checked + mul_checked - errors, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $finish;
  end

endmodule
