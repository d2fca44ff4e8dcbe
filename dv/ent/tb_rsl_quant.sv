// Final quantizer testbench

module tb_rsl_quant #(
    parameter int NUM_LANES = 2
);

  import "DPI-C" function void ent_tb_init(input int seed);
  import "DPI-C" function int ent_tb_random(input int n);
  import "DPI-C" function int ent_tb_coef();
  import "DPI-C" function int ent_tb_quantize(
    input int coef,
    input int w,
    input int scale
  );
  import "DPI-C" function int ent_tb_raster(
    input int field_scan_used,
    input int p
  );

  localparam int LANES = 8 * NUM_LANES;
  localparam int LEVEL_W = 15;
  localparam int TAG_TAIL = 3 * LANES;
  localparam int TAG_W = TAG_TAIL + 32;
  localparam int PAD_GROUP_LANES = 8;
  localparam int SLICE_W = 18;
  localparam int GATE_HOLD = 12;
  localparam int QUEUE_BEATS = 64;

  localparam int SCAN_SLICE_LSB = TAG_TAIL + 0;
  localparam int SCAN_COMP = TAG_TAIL + 18;
  localparam int SCAN_SLICE_FIRST = TAG_TAIL + 19;
  localparam int SCAN_SLICE_LAST = TAG_TAIL + 20;
  localparam int SCAN_COMP_FIRST = TAG_TAIL + 21;
  localparam int SCAN_COMP_LAST = TAG_TAIL + 22;
  localparam int SCAN_MBS_LSB = TAG_TAIL + 25;
  localparam int SCAN_FIELD = TAG_TAIL + 29;
  localparam int SCAN_PAD_LSB = TAG_TAIL + 30;

  typedef struct {
    logic [LANES*16-1:0] data;
    logic [TAG_W-1:0] tag;
  } beat_t;

  typedef struct {
    logic [LANES*LEVEL_W-1:0] levels;
    logic [TAG_W-1:0]         tag;
  } result_t;

  typedef struct {
    logic [6:0]         scale;
    logic [SLICE_W-1:0] slice;
  } scale_t;

  logic                        clk;
  logic                        rst;
  logic                        flush;
  logic                        gate_en;
  logic                        active;
  logic                        idle;
  logic    [            511:0] matrix_y;
  logic    [            511:0] matrix_c;
  logic                        s_scale_valid;
  logic                        s_scale_ready;
  logic    [              6:0] s_scale_data;
  logic    [             17:0] s_scale_slice;
  logic                        s_scan_valid;
  logic                        s_scan_ready;
  logic    [     LANES*16-1:0] s_scan_data;
  logic    [        TAG_W-1:0] s_scan_tag;
  logic                        m_level_valid;
  logic                        m_level_ready;
  logic    [LANES*LEVEL_W-1:0] m_level_data;
  logic    [        TAG_W-1:0] m_level_tag;

  beat_t                       beats             [$];
  scale_t                      scales            [$];
  result_t                     results           [$];
  int                          gap_percent;
  int                          scale_gap_percent;
  int                          ready_percent;
  int                          gate_timer;
  int                          passed;
  int                          failed;
  int                          beat_errors;
  int                          padded_one;
  int                          padded_two;
  int                          next_slice;
  int                          checked_beats;
  int                          offer_cycles;
  int                          accepted_beats;

  rsl_quant #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .gate_en      (gate_en),
      .active       (active),
      .idle         (idle),
      .cfg_matrix_y (matrix_y),
      .cfg_matrix_c (matrix_c),
      .s_scale_valid(s_scale_valid),
      .s_scale_ready(s_scale_ready),
      .s_scale_data (s_scale_data),
      .s_scale_slice(s_scale_slice),
      .s_scan_valid (s_scan_valid),
      .s_scan_ready (s_scan_ready),
      .s_scan_data  (s_scan_data),
      .s_scan_tag   (s_scan_tag),
      .m_level_valid(m_level_valid),
      .m_level_ready(m_level_ready),
      .m_level_data (m_level_data),
      .m_level_tag  (m_level_tag)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Open the gate like the power unit
  always @(posedge clk) begin
    if (rst || flush || active) begin
      gate_timer <= GATE_HOLD;
      gate_en    <= 1'b1;
    end else if (gate_timer != 0) begin
      gate_timer <= gate_timer - 1;
      gate_en    <= 1'b1;
    end else begin
      gate_en <= 1'b0;
    end
  end

  // Offer beats and scale records on their own random schedules
  always @(posedge clk) begin
    if (rst || flush) begin
      s_scan_valid  <= 1'b0;
      s_scale_valid <= 1'b0;
    end else begin
      if (s_scan_valid) begin
        offer_cycles++;
      end
      if (s_scan_valid && s_scan_ready) begin
        accepted_beats++;
        void'(beats.pop_front());
      end
      if (s_scan_valid && !s_scan_ready) begin
        s_scan_valid <= 1'b1;
      end else if (beats.size() != 0 && ent_tb_random(100) >= gap_percent) begin
        s_scan_valid <= 1'b1;
        s_scan_data  <= beats[0].data;
        s_scan_tag   <= beats[0].tag;
      end else begin
        s_scan_valid <= 1'b0;
      end

      if (s_scale_valid && s_scale_ready) begin
        void'(scales.pop_front());
      end
      if (s_scale_valid && !s_scale_ready) begin
        s_scale_valid <= 1'b1;
      end else if (scales.size() != 0 && ent_tb_random(100) >= scale_gap_percent) begin
        s_scale_valid <= 1'b1;
        s_scale_data  <= scales[0].scale;
        s_scale_slice <= scales[0].slice;
      end else begin
        s_scale_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    m_level_ready <= ent_tb_random(100) < ready_percent;
  end

  // Compare levels and tags in order
  always @(posedge clk) begin
    if (!rst && !flush && m_level_valid && m_level_ready) begin
      if (results.size() == 0) begin
        $display("  unexpected beat");
        beat_errors++;
      end else begin
        if (m_level_data != results[0].levels || m_level_tag != results[0].tag) begin
          if (beat_errors < 8) begin
            for (int i = 0; i < LANES; i++) begin
              if (m_level_data[LEVEL_W*i+:LEVEL_W] != results[0].levels[LEVEL_W*i+:LEVEL_W]) begin
                $display("  beat %0d lane %0d: level %0d, expected %0d", checked_beats, i,
                         $signed(m_level_data[LEVEL_W*i+:LEVEL_W]),
                         $signed(results[0].levels[LEVEL_W*i+:LEVEL_W]));
              end
            end
            if (m_level_tag != results[0].tag) $display("  beat %0d: tag differs", checked_beats);
          end
          beat_errors++;
        end
        void'(results.pop_front());
        checked_beats++;
      end
    end
  end

  function automatic int entry(input bit chroma, input int raster);
    return chroma ? int'(matrix_c[8*raster+:8]) : int'(matrix_y[8*raster+:8]);
  endfunction

  // Queue one slice of random coefficients at a random scale, in the zigzag or the field scan
  task automatic queue_slice(input int blocks_y, input int blocks_c, input int scale,
                             input bit field);
    int      slice = next_slice;
    int      blocks;
    int      count;
    int      coef;
    int      raster;
    int      levels;
    int      pad;
    int      index;
    beat_t   beat;
    result_t result;
    scale_t  record;
    while (beats.size() > QUEUE_BEATS) @(posedge clk);
    record.scale = 7'(scale);
    record.slice = SLICE_W'(slice);
    scales.push_back(record);
    for (int comp = 0; comp < 2; comp++) begin
      blocks = comp == 0 ? blocks_y : blocks_c;
      levels = 64 * blocks;
      count  = (levels + LANES - 1) / LANES;
      pad    = (LANES * count - levels) / PAD_GROUP_LANES;
      if (pad == 1) padded_one++;
      if (pad == 2) padded_two++;
      for (int b = 0; b < count; b++) begin
        beat.tag = '0;
        for (int j = 0; j < LANES / 2; j++) begin
          index  = LANES * b + 2 * j;
          raster = index < levels ? ent_tb_raster(int'(field), index / blocks) : ent_tb_random(64);
          beat.tag[6*j+:6] = 6'(raster);
          for (int h = 0; h < 2; h++) begin
            coef = ent_tb_coef();
            beat.data[32*j+16*h+:16] = 16'(coef);
            result.levels[LEVEL_W*(2*j+h)+:LEVEL_W] =
                LEVEL_W'(ent_tb_quantize(coef, entry(comp[0], raster), scale));
          end
        end
        beat.tag[SCAN_SLICE_LSB+:SLICE_W] = SLICE_W'(slice);
        beat.tag[SCAN_COMP] = comp[0];
        beat.tag[SCAN_SLICE_FIRST] = (comp == 0 && b == 0);
        beat.tag[SCAN_SLICE_LAST] = (comp == 1 && b == count - 1);
        beat.tag[SCAN_COMP_FIRST] = (b == 0);
        beat.tag[SCAN_COMP_LAST] = (b == count - 1);
        beat.tag[SCAN_MBS_LSB+:4] = 4'(blocks_y / 4);
        beat.tag[SCAN_FIELD] = field;
        if (b == count - 1) beat.tag[SCAN_PAD_LSB+:2] = 2'(pad);
        result.tag = beat.tag;
        beats.push_back(beat);
        results.push_back(result);
      end
    end
    next_slice++;
  endtask

  task automatic run_phase(input string name, input int slices, input int gaps,
                           input int scale_gaps, input int ready);
    int mbs;
    int waited = 0;
    int errors_before = beat_errors;
    int beats_before = checked_beats;
    $display("phase %s: %0d slices, gaps %0d%%, scale gaps %0d%%, ready %0d%%", name, slices, gaps,
             scale_gaps, ready);
    gap_percent       = gaps;
    scale_gap_percent = scale_gaps;
    ready_percent     = ready;
    for (int n = 0; n < slices; n++) begin
      mbs = 1 << ent_tb_random(2);
      queue_slice(4 * mbs, (ent_tb_random(2) != 0 ? 8 : 4) * mbs, 1 + ent_tb_random(64),
                  ent_tb_random(2) != 0);
    end
    while ((results.size() != 0 || beats.size() != 0) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    if (results.size() != 0) $display("  timeout with %0d beats outstanding", results.size());
    check(results.size() == 0 && beat_errors == errors_before, $sformatf(
          "%s: %0d beats compared", name, checked_beats - beats_before));
  endtask

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("  ok %s", what);
    end else begin
      failed++;
      $display("  FAIL %s", what);
    end
  endtask

  task automatic set_matrices(input int kind);
    for (int v = 0; v < 8; v++) begin
      for (int u = 0; u < 8; u++) begin
        case (kind)
          0: begin
            matrix_y[8*(8*v+u)+:8] = 8'(1 + ((u + v) >> 1));
            matrix_c[8*(8*v+u)+:8] = 8'(1 + ((u + v) >> 1));
          end
          1: begin
            matrix_y[8*(8*v+u)+:8] = 8'(1 + ent_tb_random(255));
            matrix_c[8*(8*v+u)+:8] = 8'(1 + ent_tb_random(255));
          end
          default: begin
            matrix_y[8*(8*v+u)+:8] = ((u + v) & 1) != 0 ? 8'd255 : 8'd1;
            matrix_c[8*(8*v+u)+:8] = ((u + v) & 1) != 0 ? 8'd1 : 8'd255;
          end
        endcase
      end
    end
  endtask

  initial begin
    int  seed = 1;
    real rate;
    void'($value$plusargs("seed=%d", seed));
    ent_tb_init(seed + 100);
    passed = 0;
    failed = 0;
    beat_errors = 0;
    padded_one = 0;
    padded_two = 0;
    next_slice = 0;
    checked_beats = 0;
    offer_cycles = 0;
    accepted_beats = 0;
    gate_timer = 0;
    gap_percent = 0;
    scale_gap_percent = 0;
    ready_percent = 100;
    rst = 1'b1;
    flush = 1'b0;
    gate_en = 1'b1;
    s_scan_valid = 1'b0;
    s_scale_valid = 1'b0;
    set_matrices(0);
    repeat (4) @(negedge clk);
    rst = 1'b0;

    run_phase("test matrix, full rate", 24, 0, 0, 100);
    rate = real'(accepted_beats) / real'(offer_cycles);
    $display("  %0.3f beats per clock", rate);
    check(rate >= 0.95, "full rate at 0.95 beats per clock or more");

    set_matrices(1);
    run_phase("random matrices, backpressure", 32, 20, 30, 60);
    set_matrices(2);
    run_phase("extreme matrix entries, late scales", 24, 5, 90, 80);

    // Drop everything in flight
    $display("phase flush");
    set_matrices(0);
    gap_percent   = 0;
    ready_percent = 30;
    queue_slice(8, 8, 1 + ent_tb_random(64), 1'b1);
    repeat (20) @(posedge clk);
    @(negedge clk);
    flush = 1'b1;
    beats.delete();
    scales.delete();
    results.delete();
    @(negedge clk);
    flush = 1'b0;
    @(posedge clk);
    check(idle && !m_level_valid, "idle after flush");
    run_phase("after flush", 8, 10, 10, 70);

    // Alternate the scans between single-macroblock slices, each started with the gate closed
    $display("phase scan switches with the gate closed");
    set_matrices(1);
    gap_percent = 0;
    scale_gap_percent = 0;
    ready_percent = 100;
    begin
      int errors_before = beat_errors;
      int closed = 0;
      int waited;
      for (int n = 0; n < 12; n++) begin
        queue_slice(4, (n % 4 < 2) ? 4 : 8, 1 + ent_tb_random(64), n[0]);
        waited = 0;
        while ((results.size() != 0 || gate_en) && waited < 10000) begin
          @(posedge clk);
          waited++;
        end
        if (!gate_en) closed++;
      end
      check(closed == 12 && results.size() == 0 && beat_errors == errors_before, $sformatf(
            "%0d of 12 slices followed by a closed gate, levels as expected", closed));
    end

    if (NUM_LANES == 3) begin
      $display("padding: %0d components end on one padded group, %0d on two", padded_one,
               padded_two);
      check(padded_one != 0 && padded_two != 0, "last beats with one and with two padded groups");
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $display("FAIL");
      $fatal(1, "quantizer test failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
