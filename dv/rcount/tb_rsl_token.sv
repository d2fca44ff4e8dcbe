// Token path and counter against the testbench's own coding model

module tb_rsl_token #(
    parameter int NUM_LANES = 2
);

  `include "rsl_token.vh"

  localparam int LANES = 8 * NUM_LANES;
  localparam int LEVEL_W = 15;
  localparam int LENGTH_W = 6;
  localparam int PAD_LANES = 8;
  localparam int MAX_BLOCKS = 64;
  localparam int MAX_COEFS = 64 * MAX_BLOCKS;
  localparam int LEVEL_LIMIT = 16383;
  localparam int RANDOM_SLICES = 400;
  // RS(s) that makes a weighted magnitude of 16 |L| quantize to L
  localparam logic [16:0] UNIT_RECIP = 17'd65536;
  localparam logic [STATES_W-1:0] START_STATES = {3'd0, 3'd0, 3'd3};

  import "DPI-C" function void tb_token_set(
    input int index,
    input int level
  );
  import "DPI-C" function int tb_token_get(input int index);
  import "DPI-C" function int tb_token_bits(input int n_blocks);
  import "DPI-C" function void tb_token_checker(
    input int n_blocks,
    input int block,
    input int square,
    input int phase,
    input int low,
    input int high
  );

  typedef struct {
    logic [LANES*TOKEN_W-1:0]  token;
    logic [LANES*STATES_W-1:0] state;
    logic                      first;
    logic                      last;
  } chain_beat_t;

  typedef struct {
    int luma_bytes;
    int chroma_bytes;
  } slice_bytes_t;

  typedef struct {
    logic [LANES*LENGTH_W-1:0]    length;
    logic [LANES*CODE_BITS_W-1:0] bits;
    logic                         last;
    int                           component_bits;
  } code_beat_t;

  logic                                  clk;
  logic                                  rst;
  logic                                  flush;
  logic                                  ce;
  logic                                  s_valid;
  logic        [    LANES*LEVEL_W-1:0]   s_level;
  logic        [            LANES-1:0]   s_dc;
  logic                                  s_first;
  logic                                  s_last;
  logic        [                  1:0]   s_pad;
  logic                                  s_chroma;
  logic                                  s_slice_last;
  logic        [      LANES*MAG_W-1:0]   counter_mag;
  logic        [            LANES-1:0]   counter_neg;
  logic                                  counter_valid;
  logic        [                 15:0]   counter_luma;
  logic        [                 15:0]   counter_chroma;

  logic                                  token_valid;
  logic        [    LANES*TOKEN_W-1:0]   token;
  logic                                  token_first;
  logic                                  token_last;
  logic                                  chain_valid;
  logic        [    LANES*TOKEN_W-1:0]   chain_token;
  logic        [   LANES*STATES_W-1:0]   chain_state;
  logic                                  chain_first;
  logic                                  chain_last;
  logic        [            LANES-1:0]   code_valid;
  logic        [   LANES*LENGTH_W-1:0]   code_length;
  logic        [LANES*CODE_BITS_W-1:0]   code_bits;

  // Model of the component being driven, by scan index
  int                                    comp_level        [MAX_COEFS];
  logic        [          TOKEN_W-1:0]   model_token       [MAX_COEFS];
  logic        [         STATES_W-1:0]   model_state       [MAX_COEFS];
  int                                    model_length      [MAX_COEFS];
  logic        [      CODE_BITS_W-1:0]   model_bits        [MAX_COEFS];
  logic        [         STATES_W-1:0]   model_end_states;
  int                                    model_total;

  chain_beat_t                           chain_expected    [$];
  code_beat_t                            code_expected     [$];
  slice_bytes_t                          slice_expected    [$];
  int                                    slices_checked;
  int                                    component_sum;
  int                                    errors;
  int                                    chain_checked;
  int                                    code_checked;
  int                                    components_checked;
  int                                    beats_driven;
  int                                    kind_count        [4];
  int                                    dc_escapes;
  int                                    token_escapes;
  int                                    end_escapes;
  int                                    longest_code;
  int                                    pad_beats         [3];
  int unsigned                           rng;

  rsl_tokenize #(
      .NUM_LANES(NUM_LANES)
  ) u_tokenize (
      .clk    (clk),
      .rst    (rst),
      .flush  (flush),
      .ce     (ce),
      .s_valid(s_valid),
      .s_level(s_level),
      .s_dc   (s_dc),
      .s_first(s_first),
      .s_last (s_last),
      .s_pad  (s_pad),
      .m_valid(token_valid),
      .m_token(token),
      .m_first(token_first),
      .m_last (token_last)
  );

  rsl_chain #(
      .NUM_LANES(NUM_LANES)
  ) u_chain (
      .clk    (clk),
      .rst    (rst),
      .flush  (flush),
      .ce     (ce),
      .s_valid(token_valid),
      .s_token(token),
      .s_first(token_first),
      .s_last (token_last),
      .m_valid(chain_valid),
      .m_token(chain_token),
      .m_state(chain_state),
      .m_first(chain_first),
      .m_last (chain_last)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_code
    rsl_code u_code (
        .clk     (clk),
        .rst     (rst),
        .flush   (flush),
        .ce      (ce),
        .s_valid (chain_valid),
        .s_token (chain_token[TOKEN_W*lane+:TOKEN_W]),
        .s_state (chain_state[STATES_W*lane+:STATES_W]),
        .m_valid (code_valid[lane]),
        .m_length(code_length[LENGTH_W*lane+:LENGTH_W]),
        .m_bits  (code_bits[CODE_BITS_W*lane+:CODE_BITS_W])
    );
  end

  // Counter fed with the same levels as weighted magnitudes of 16 |L|
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [LEVEL_W-1:0] level;
      level = s_level[LEVEL_W*lane+:LEVEL_W];
      counter_mag[MAG_W*lane+:MAG_W] = MAG_W'(16 * ((level < 0) ? -int'(level) : int'(level)));
      counter_neg[lane] = level < 0;
    end
  end

  rsl_rcount_counter #(
      .NUM_LANES(NUM_LANES)
  ) u_counter (
      .clk           (clk),
      .rst           (rst),
      .flush         (flush),
      .s_valid       (s_valid && ce),
      .s_operand_en  (4'b1111),
      .s_mag         (counter_mag),
      .s_neg         (counter_neg),
      .s_recip       (UNIT_RECIP),
      .s_dc          (s_dc),
      .s_chroma      (s_chroma),
      .s_first       (s_first),
      .s_last        (s_last),
      .s_slice_last  (s_slice_last),
      .s_pad         (s_pad),
      .m_valid       (counter_valid),
      .m_luma_bytes  (counter_luma),
      .m_chroma_bytes(counter_chroma)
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

  // Coding rules of the bitstream format

  function automatic int bitlen(int value);
    int bits = 0;
    while (value >> bits != 0) bits++;
    return bits;
  endfunction

  function automatic logic [2:0] adapt(logic [2:0] state, int value);
    int bits = bitlen(value);
    if (bits > 8) bits = 8;
    return 3'((int'(state) + bits) >> 1);
  endfunction

  // H(v; k, R): length, leading ones and bits of the hybrid code
  function automatic void hybrid(input int value, input int k, input int limit, output int length,
                                 output int ones, output longint unsigned bits);
    int quotient = value >> k;
    int excess;
    int t;
    int n;
    if (quotient < limit) begin
      length = quotient + 1 + k;
      ones = quotient;
      bits = (((64'd1 << quotient) - 1) << (k + 1)) | (64'(value) & ((64'd1 << k) - 1));
    end else begin
      excess = value - (limit << k);
      t = (excess >> k) + 1;
      n = bitlen(t) - 1;
      length = limit + 2 * n + 1 + k;
      ones = limit + n;
      bits = (((64'd1 << ones) - 1) << (n + 1 + k)) | ((64'(t) & ((64'd1 << n) - 1)) << k) |
          (64'(excess) & ((64'd1 << k) - 1));
    end
  endfunction

  // Code of one token at the states in force before it
  function automatic void code_of(input logic [TOKEN_W-1:0] tok, input logic [STATES_W-1:0] states,
                                  output int length, output logic [31:0] bits);
    int kind = int'(tok[TOKEN_KIND_LSB+:TOKEN_KIND_W]);
    int value = int'(tok[TOKEN_DC_LSB+:TOKEN_DC_W]);
    int run = int'(tok[TOKEN_RUN_LSB+:TOKEN_RUN_W]);
    int level = int'(tok[TOKEN_LEVEL_LSB+:TOKEN_LEVEL_W]);
    int sign = int'(tok[TOKEN_SIGN]);
    int run_length, run_ones, level_length, level_ones, dc_length, dc_ones;
    longint unsigned run_bits, level_bits, dc_bits;
    length = 0;
    bits   = '0;
    case (kind)
      1: begin
        hybrid(value, int'(states[STATE_DC_LSB+:3]), 3, dc_length, dc_ones, dc_bits);
        if (dc_ones < 16 && dc_length <= 32) begin
          length = dc_length;
          bits   = 32'(dc_bits);
        end else begin
          length = 32;
          bits   = {16'hffff, value[15:0]};
          dc_escapes++;
        end
      end
      2: begin
        hybrid(run, int'(states[STATE_RUN_LSB+:3]), 2, run_length, run_ones, run_bits);
        hybrid(level, int'(states[STATE_LEVEL_LSB+:3]), 3, level_length, level_ones, level_bits);
        if (run_ones < 5 && run_length + level_length + 1 <= 32) begin
          length = run_length + level_length + 1;
          bits   = 32'((run_bits << (level_length + 1)) | (level_bits << 1) | 64'(sign));
        end else begin
          length = 32;
          bits   = {5'b11111, run[11:0], level[13:0], sign[0]};
          token_escapes++;
        end
      end
      3: begin
        hybrid(run, int'(states[STATE_RUN_LSB+:3]), 2, run_length, run_ones, run_bits);
        if (run_ones < 5) begin
          length = run_length;
          bits   = 32'(run_bits);
        end else begin
          length = 17;
          bits   = {15'd0, 5'b11111, run[11:0]};
          end_escapes++;
        end
      end
      default: ;
    endcase
    if (length > longest_code) longest_code = length;
  endfunction

  // Tokens, states and codes of the component in comp_level
  task automatic model_component(int n_blocks);
    int total = 64 * n_blocks;
    int run = 0;
    int level;
    int pred;
    int diff;
    int magnitude;
    logic [2:0] dc_state = START_STATES[2:0];
    logic [2:0] run_state = START_STATES[5:3];
    logic [2:0] level_state = START_STATES[8:6];
    logic [TOKEN_W-1:0] tok;
    model_total = 0;
    for (int index = 0; index < total; index++) begin
      level = comp_level[index];
      tok = '0;
      model_state[index] = {level_state, run_state, dc_state};
      if (index < n_blocks) begin
        pred = (index >= 2) ? comp_level[index-2] : 0;
        diff = level - pred;
        tok[TOKEN_KIND_LSB+:TOKEN_KIND_W] = KIND_DC;
        tok[TOKEN_DC_LSB+:TOKEN_DC_W] = 16'((diff >= 0) ? 2 * diff : -2 * diff - 1);
        dc_state = adapt(dc_state, int'(tok[TOKEN_DC_LSB+:TOKEN_DC_W]));
      end else if (level != 0) begin
        magnitude = (level < 0) ? -level : level;
        tok[TOKEN_KIND_LSB+:TOKEN_KIND_W] = KIND_AC;
        tok[TOKEN_SIGN] = level < 0;
        tok[TOKEN_LEVEL_LSB+:TOKEN_LEVEL_W] = 14'(magnitude - 1);
        tok[TOKEN_RUN_LSB+:TOKEN_RUN_W] = 12'(run);
        run_state = adapt(run_state, run);
        level_state = adapt(level_state, magnitude - 1);
        run = 0;
      end else begin
        run++;
        if (index == total - 1) begin
          tok[TOKEN_KIND_LSB+:TOKEN_KIND_W] = KIND_END;
          tok[TOKEN_RUN_LSB+:TOKEN_RUN_W] = 12'(run);
          run_state = adapt(run_state, run);
        end
      end
      model_token[index] = tok;
      code_of(tok, model_state[index], model_length[index], model_bits[index]);
      kind_count[tok[TOKEN_KIND_LSB+:TOKEN_KIND_W]]++;
      model_total += model_length[index];
    end
    model_end_states = {level_state, run_state, dc_state};
  endtask

  // Compare the chain's tokens and states lane by lane
  always @(posedge clk) begin
    if (!rst && !flush && ce && chain_valid) begin
      chain_beat_t want;
      if (chain_expected.size() == 0) begin
        $display("chain beat with none expected");
        errors++;
      end else begin
        want = chain_expected.pop_front();
        for (int lane = 0; lane < LANES; lane++) begin
          if (chain_token[TOKEN_W*lane+:TOKEN_W] != want.token[TOKEN_W*lane+:TOKEN_W] ||
              chain_state[STATES_W*lane+:STATES_W] != want.state[STATES_W*lane+:STATES_W]) begin
            if (errors < 10) begin
              $display("lane %0d: token %h states %o, expected %h %o", lane,
                       chain_token[TOKEN_W*lane+:TOKEN_W], chain_state[STATES_W*lane+:STATES_W],
                       want.token[TOKEN_W*lane+:TOKEN_W], want.state[STATES_W*lane+:STATES_W]);
            end
            errors++;
          end
        end
        if (chain_first != want.first || chain_last != want.last) begin
          $display("chain flags first %b last %b, expected %b %b", chain_first, chain_last,
                   want.first, want.last);
          errors++;
        end
        chain_checked++;
      end
    end
  end

  // Compare every lane's code and each component's sum
  always @(posedge clk) begin
    if (!rst && !flush && ce && code_valid[0]) begin
      code_beat_t want;
      int length;
      logic [31:0] mask;
      if (code_valid != '1) begin
        $display("code lanes disagree on valid: %b", code_valid);
        errors++;
      end
      if (code_expected.size() == 0) begin
        $display("code beat with none expected");
        errors++;
      end else begin
        want = code_expected.pop_front();
        for (int lane = 0; lane < LANES; lane++) begin
          length = int'(code_length[LENGTH_W*lane+:LENGTH_W]);
          mask   = (length >= 32) ? '1 : (32'd1 << length) - 1;
          if (code_length[LENGTH_W*lane+:LENGTH_W] != want.length[LENGTH_W*lane+:LENGTH_W] ||
              (code_bits[CODE_BITS_W*lane+:CODE_BITS_W] & mask) !=
              want.bits[CODE_BITS_W*lane+:CODE_BITS_W]) begin
            if (errors < 10) begin
              $display("lane %0d: code %0d bits %h, expected %0d %h", lane, length,
                       code_bits[CODE_BITS_W*lane+:CODE_BITS_W],
                       want.length[LENGTH_W*lane+:LENGTH_W],
                       want.bits[CODE_BITS_W*lane+:CODE_BITS_W]);
            end
            errors++;
          end
          component_sum += length;
        end
        code_checked++;
        if (want.last) begin
          if (component_sum != want.component_bits) begin
            $display("component of %0d bits, the reference model gives %0d", component_sum,
                     want.component_bits);
            errors++;
          end
          component_sum = 0;
          components_checked++;
        end
      end
    end
  end

  // Compare the counter's bytes of every slice
  always @(posedge clk) begin
    if (!rst && !flush && counter_valid) begin
      slice_bytes_t want;
      if (slice_expected.size() == 0) begin
        $display("counter result with no slice expected");
        errors++;
      end else begin
        want = slice_expected.pop_front();
        if (int'(counter_luma) != want.luma_bytes || int'(counter_chroma) != want.chroma_bytes) begin
          $display("counter bytes %0d luma %0d chroma, expected %0d %0d", counter_luma,
                   counter_chroma, want.luma_bytes, want.chroma_bytes);
          errors++;
        end
        slices_checked++;
      end
    end
  end

  // Offer a beat until a cycle with ce takes it
  task automatic offer(logic [LANES*LEVEL_W-1:0] levels, logic [LANES-1:0] dc, logic first,
                       logic last, logic [1:0] pad, logic chroma, logic slice_last);
    s_chroma = chroma;
    s_slice_last = slice_last;
    s_valid = 1'b1;
    s_level = levels;
    s_dc = dc;
    s_first = first;
    s_last = last;
    s_pad = pad;
    do begin
      ce = (pick(0, 7) != 0);
      @(posedge clk);
      #1;
    end while (!ce);
    s_valid = 1'b0;
    s_level = '0;
    s_dc = '0;
    s_first = 1'b0;
    s_last = 1'b0;
    s_pad = '0;
    s_chroma = 1'b0;
    s_slice_last = 1'b0;
    beats_driven++;
  endtask

  task automatic idle_cycles(int count);
    repeat (count) begin
      ce = (pick(0, 3) != 0);
      @(posedge clk);
      #1;
    end
  endtask

  // Drive the component in comp_level, or its first word_limit words, and queue what each
  // stage must give
  task automatic drive_component(int n_blocks, int gap_percent, logic chroma, logic slice_last,
                                 int word_limit = MAX_COEFS);
    int total = 64 * n_blocks;
    int words = (total + LANES - 1) / LANES;
    int pad = (words * LANES - total) / PAD_LANES;
    int reference_bits;
    chain_beat_t chain_beat;
    code_beat_t code_beat;
    logic [LANES*LEVEL_W-1:0] levels;
    logic [LANES-1:0] dc;
    int index;

    model_component(n_blocks);
    for (index = 0; index < total; index++) tb_token_set(index, comp_level[index]);
    reference_bits = tb_token_bits(n_blocks);
    if (reference_bits != model_total) begin
      $display("model gives %0d bits and the reference model %0d for %0d blocks", model_total,
               reference_bits, n_blocks);
      errors++;
    end

    for (int word = 0; word < words && word < word_limit; word++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        index = word * LANES + lane;
        if (index < total) begin
          levels[LEVEL_W*lane+:LEVEL_W] = LEVEL_W'(comp_level[index]);
          dc[lane] = index < n_blocks;
          chain_beat.token[TOKEN_W*lane+:TOKEN_W] = model_token[index];
          chain_beat.state[STATES_W*lane+:STATES_W] = model_state[index];
          code_beat.length[LENGTH_W*lane+:LENGTH_W] = LENGTH_W'(model_length[index]);
          code_beat.bits[CODE_BITS_W*lane+:CODE_BITS_W] = model_bits[index];
        end else begin
          // Padding holds any level and must give nothing
          levels[LEVEL_W*lane+:LEVEL_W] = LEVEL_W'(pick(0, 32767));
          dc[lane] = 1'b0;
          chain_beat.token[TOKEN_W*lane+:TOKEN_W] = '0;
          chain_beat.state[STATES_W*lane+:STATES_W] = model_end_states;
          code_beat.length[LENGTH_W*lane+:LENGTH_W] = '0;
          code_beat.bits[CODE_BITS_W*lane+:CODE_BITS_W] = '0;
        end
      end
      chain_beat.first = word == 0;
      chain_beat.last = word == words - 1;
      code_beat.last = chain_beat.last;
      code_beat.component_bits = reference_bits;
      offer(levels, dc, chain_beat.first, chain_beat.last, (word == words - 1) ? 2'(pad) : 2'd0,
            chroma, slice_last && chain_beat.last);
      chain_expected.push_back(chain_beat);
      code_expected.push_back(code_beat);
      if (word == words - 1) pad_beats[pad]++;
      if (pick(0, 99) < gap_percent) idle_cycles(pick(1, 3));
    end
  endtask

  // Fillers of comp_level

  task automatic fill_zero(int n_blocks);
    for (int index = 0; index < 64 * n_blocks; index++) comp_level[index] = 0;
  endtask

  function automatic int random_level(int large_percent);
    int magnitude;
    if (pick(0, 99) < large_percent) begin
      magnitude = (pick(0, 3) == 0) ? LEVEL_LIMIT : pick(1, LEVEL_LIMIT);
    end else begin
      magnitude = pick(1, 1 << pick(1, 6));
    end
    return (pick(0, 1) != 0) ? -magnitude : magnitude;
  endfunction

  task automatic fill_random(int n_blocks, int density_percent, int large_percent);
    for (int index = 0; index < 64 * n_blocks; index++) begin
      comp_level[index] = (pick(0, 99) < density_percent) ? random_level(large_percent) : 0;
    end
  endtask

  task automatic fill_checker(int n_blocks);
    for (int block = 0; block < n_blocks; block++) begin
      if (pick(0, 1) != 0) begin
        tb_token_checker(n_blocks, block, 1 << pick(0, 3), pick(0, 1), 0, 4095);
      end else begin
        tb_token_checker(n_blocks, block, 1 << pick(0, 3), pick(0, 1), 4095, 0);
      end
    end
    for (int index = 0; index < 64 * n_blocks; index++) comp_level[index] = tb_token_get(index);
  endtask

  // Nonzero levels on both sides of every word boundary, and runs longer than a word
  task automatic fill_boundaries(int n_blocks, int variant);
    int total = 64 * n_blocks;
    fill_zero(n_blocks);
    for (int index = 0; index < n_blocks; index++) comp_level[index] = random_level(20);
    for (int index = n_blocks; index < total; index++) begin
      case (variant)
        0: if (index % LANES == LANES - 1 || index % LANES == 0) comp_level[index] = random_level(10);
        1: if (index % (3 * LANES + 5) == 0) comp_level[index] = random_level(10);
        2: if (index % LANES == pick(0, LANES - 1)) comp_level[index] = random_level(10);
        default: if (index == n_blocks || index == total - 2) comp_level[index] = random_level(10);
      endcase
    end
    if (variant == 1) comp_level[total-1] = random_level(10);
  endtask

  // Two components of one slice, luma and then chroma
  task automatic drive_slice(int mbs, bit chroma444, int kind, int gap_percent);
    int blocks[2];
    slice_bytes_t bytes;
    blocks[0] = 4 * mbs;
    blocks[1] = chroma444 ? 8 * mbs : 4 * mbs;
    for (int component = 0; component < 2; component++) begin
      case (kind)
        0: fill_checker(blocks[component]);
        1: fill_boundaries(blocks[component], pick(0, 3));
        2: fill_zero(blocks[component]);
        3: begin
          fill_zero(blocks[component]);
          for (int index = 0; index < blocks[component]; index++) begin
            comp_level[index] = random_level(30);
          end
        end
        default: fill_random(blocks[component], pick(0, 100), pick(0, 30));
      endcase
      drive_component(blocks[component], gap_percent, component == 1, component == 1);
      if (component == 0) begin
        bytes.luma_bytes = (model_total + 7) / 8;
      end else begin
        bytes.chroma_bytes = (model_total + 7) / 8;
      end
    end
    slice_expected.push_back(bytes);
  endtask

  // Wait for every queued beat to leave
  task automatic drain();
    int cycles = 0;
    while ((chain_expected.size() != 0 || code_expected.size() != 0 ||
            slice_expected.size() != 0) && cycles < 200) begin
      ce = 1'b1;
      @(posedge clk);
      #1;
      cycles++;
    end
  endtask

  initial begin
    int pads_before[3];
    rng = 32'h70ce_0003 + NUM_LANES;
    errors = 0;
    chain_checked = 0;
    code_checked = 0;
    components_checked = 0;
    slices_checked = 0;
    component_sum = 0;
    beats_driven = 0;
    dc_escapes = 0;
    token_escapes = 0;
    end_escapes = 0;
    longest_code = 0;
    kind_count = '{default: 0};
    pad_beats = '{default: 0};
    rst = 1'b1;
    flush = 1'b0;
    ce = 1'b1;
    s_valid = 1'b0;
    s_level = '0;
    s_dc = '0;
    s_first = 1'b0;
    s_last = 1'b0;
    s_pad = '0;
    s_chroma = 1'b0;
    s_slice_last = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst = 1'b0;
    $display("token path at %0d lanes", LANES);

    $display("scale-1 checkerboards, full-range 12-bit");
    for (int mbs = 1; mbs <= 8; mbs++) begin
      drive_slice(mbs, 1'b0, 0, 0);
      drive_slice(mbs, 1'b1, 0, 30);
    end
    $display("  %0d DC escapes, %0d token escapes, longest code %0d bits", dc_escapes,
             token_escapes, longest_code);

    $display("runs across the clock boundary and across words");
    for (int round = 0; round < 24; round++) drive_slice(pick(1, 8), pick(0, 1), 1, 20);

    $display("padding words of every size");
    pads_before = pad_beats;
    for (int mbs = 1; mbs <= 8; mbs++) begin
      drive_slice(mbs, 1'b1, 1, 0);
      drive_slice(mbs, 1'b0, 4, 10);
      drive_slice(mbs, 1'b1, 4, 10);
    end
    $display("  last words with 0, 8 and 16 padded lanes: %0d, %0d, %0d",
             pad_beats[0] - pads_before[0], pad_beats[1] - pads_before[1],
             pad_beats[2] - pads_before[2]);

    $display("all-zero words");
    for (int mbs = 1; mbs <= 8; mbs++) begin
      drive_slice(mbs, pick(0, 1), 2, 0);
      drive_slice(mbs, pick(0, 1), 3, 50);
    end
    $display("  %0d end-run escapes", end_escapes);

    $display("random slices");
    for (int slice = 0; slice < RANDOM_SLICES; slice++) begin
      drive_slice(pick(1, 8), pick(0, 1), 4, pick(0, 40));
      if (slice % 100 == 99) $display("  %0d slices, %0d errors", slice + 1, errors);
    end

    // Flush in mid-component, then code a whole slice again
    $display("flush in mid-component");
    drain();
    fill_random(16, 50, 10);
    drive_component(16, 0, 1'b0, 1'b0, 5);
    flush = 1'b1;
    ce = 1'b1;
    @(posedge clk);
    #1 flush = 1'b0;
    chain_expected.delete();
    code_expected.delete();
    slice_expected.delete();
    component_sum = 0;
    drive_slice(2, 1'b1, 4, 10);

    drain();
    if (chain_expected.size() != 0 || code_expected.size() != 0 || slice_expected.size() != 0)
        begin
      $display("%0d chain beats, %0d code beats and %0d slices never left",
               chain_expected.size(), code_expected.size(), slice_expected.size());
      errors++;
    end
    $display("%0d beats, %0d components, %0d chain beats, %0d code beats, %0d slice counts checked",
             beats_driven, components_checked, chain_checked, code_checked, slices_checked);
    $display("tokens: %0d DC, %0d AC, %0d end runs; escapes: %0d DC, %0d token, %0d end run",
             kind_count[1], kind_count[2], kind_count[3], dc_escapes, token_escapes, end_escapes);
    $display("last words with 0, 8 and 16 padded lanes: %0d, %0d, %0d; longest code %0d bits",
             pad_beats[0], pad_beats[1], pad_beats[2], longest_code);
    $display("%0d passed, %0d failed", code_checked + slices_checked - errors, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $finish;
  end

endmodule
