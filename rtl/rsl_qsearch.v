// Rossland-VENC scale search and rate control
module rsl_qsearch #(
    parameter NUM_COUNTERS = 8
) (
    input  wire clk,
    input  wire rst,
    input  wire flush,
    output wire idle,

    // Frame
    input wire        frame_start,
    input wire [31:0] cfg_target,
    input wire [31:0] cfg_data_offset,
    input wire [17:0] cfg_num_slices,
    input wire        cfg_alpha,

    // Coarse bank
    output wire                       m_cscale_valid,
    input  wire                       m_cscale_ready,
    output wire [ NUM_COUNTERS*7-1:0] m_cscale_data,
    input  wire                       s_csize_valid,
    output wire                       s_csize_ready,
    input  wire [NUM_COUNTERS*32-1:0] s_csize_data,
    input  wire [               17:0] s_csize_slice,
    input  wire                       s_csize_round,
    input  wire                       s_csize_frame_last,

    // Fine bank
    output wire                       m_fscale_valid,
    input  wire                       m_fscale_ready,
    output wire [ NUM_COUNTERS*7-1:0] m_fscale_data,
    input  wire                       s_fsize_valid,
    output wire                       s_fsize_ready,
    input  wire [NUM_COUNTERS*32-1:0] s_fsize_data,
    input  wire [               17:0] s_fsize_slice,
    input  wire                       s_fsize_round,
    input  wire                       s_fsize_frame_last,

    // Alpha size of every slice
    input  wire        s_asize_valid,
    output wire        s_asize_ready,
    input  wire [13:0] s_asize_bytes,
    input  wire [17:0] s_asize_slice,

    // Chosen scale to the quantizer
    output wire        m_qscale_valid,
    input  wire        m_qscale_ready,
    output wire [ 6:0] m_qscale_data,
    output wire [17:0] m_qscale_slice,

    // Slice information to the pack
    output wire        m_info_valid,
    input  wire        m_info_ready,
    output wire [95:0] m_info_data
);

  // Latency 7 cycles from the last fine record of slice j-2 to the fine scales of slice j

  `include "rsl_defs.vh"

  localparam BRACKET = 8;
  localparam ROUNDS = BRACKET / NUM_COUNTERS;
  localparam BUDGET_W = 40;
  localparam BYTES_W = SLICE_BYTES_W;
  localparam HALF_W = 16;
  localparam DIVIDEND_W = 32;
  localparam STEP_W = 6;
  localparam COUNT_W = SLICE_W + 1;
  localparam BRACKET_BYTES_W = BRACKET * BYTES_W;
  localparam SCALES_W = NUM_COUNTERS * SCALE_W;
  localparam COARSE_DEPTH = 16;
  localparam EXTRA_W = ALPHA_BYTES_W + 1;
  localparam CONTEXT_W = BUDGET_W + SCALE_W + BYTES_W + SLICE_W + ALPHA_BYTES_W + EXTRA_W;
  localparam CONTEXT_DEPTH = 2;
  localparam SIZE_DEPTH = 2;
  localparam OUT_DEPTH = 16;
  localparam QSCALE_W = SCALE_W + SLICE_W;
  localparam INDEX_W = 3;
  localparam [SCALE_W-1:0] COARSE_STEP = 7'd8;
  localparam [BYTES_W-1:0] HEADER_BYTES = SLICE_HDR_BYTES;
  localparam [EXTRA_W-1:0] ALPHA_HEADER_BYTES = ALPHA_HDR_BYTES;
  localparam [STEP_W-1:0] DIVIDE_STEPS = DIVIDEND_W;

  // Issue states
  localparam [3:0] ISSUE_IDLE = 4'd0;
  localparam [3:0] ISSUE_RATE = 4'd1;
  localparam [3:0] ISSUE_TOTAL = 4'd2;
  localparam [3:0] ISSUE_CARRY = 4'd3;
  localparam [3:0] ISSUE_WAIT = 4'd4;
  localparam [3:0] ISSUE_SUM = 4'd5;
  localparam [3:0] ISSUE_REMAIN = 4'd6;
  localparam [3:0] ISSUE_EXCESS = 4'd7;
  localparam [3:0] ISSUE_GRANT = 4'd8;
  localparam [3:0] ISSUE_BRACKET = 4'd9;
  localparam [3:0] ISSUE_EMIT = 4'd10;
  localparam [3:0] ISSUE_DONE = 4'd11;

  // FIFO levels, records' slice tags and the coarse count at the bracket top
  // are seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                4:0] coarse_level;
  wire [                1:0] context_level;
  wire [                1:0] size_level;
  wire [                4:0] qscale_level;
  wire [                4:0] info_level;
  wire [        SLICE_W-1:0] csize_slice;
  wire                       csize_round;
  wire                       csize_frame_last;
  wire [        SLICE_W-1:0] fsize_slice;
  wire                       fsize_round;
  wire                       fsize_frame_last;
  wire [        BYTES_W-1:0] context_coarse;
  wire [        SLICE_W-1:0] asize_slice;
  /* verilator lint_on UNUSEDSIGNAL */

  // Frame
  reg                        start_reg;
  reg                        frame_active_reg;
  reg  [        SLICE_W-1:0] num_slices_reg;
  reg  [        COUNT_W-1:0] qscale_sent_reg;
  reg  [        COUNT_W-1:0] info_sent_reg;
  reg                        alpha_frame_reg;
  wire                       frame_clear;

  // Alpha size of the slice being issued
  reg                        alpha_held_reg;
  reg  [  ALPHA_BYTES_W-1:0] alpha_bytes_reg;
  reg  [        EXTRA_W-1:0] alpha_extra_reg;
  wire                       alpha_take;
  wire                       alpha_pop;

  // Base budget divider
  reg                        divide_busy_reg;
  reg  [         STEP_W-1:0] divide_step_reg;
  reg  [     DIVIDEND_W-1:0] quotient_reg;
  reg  [        SLICE_W-1:0] remainder_reg;
  reg                        base_ready_reg;

  // Coarse records
  reg  [        COUNT_W-1:0] cscale_left_reg;
  reg                        cscale_round_reg;
  wire                       coarse_push;
  wire                       coarse_s_ready;
  wire                       coarse_valid;
  wire                       coarse_pop;
  wire [BRACKET_BYTES_W-1:0] coarse_bytes;

  // Issue of fine records
  reg  [                3:0] issue_state_reg;
  reg  [        SLICE_W-1:0] issue_slice_reg;
  reg  [       BUDGET_W-1:0] total_reg;
  reg  [       BUDGET_W-1:0] sum_reg;
  reg  [       BUDGET_W-1:0] last_budget_reg;
  reg  [       BUDGET_W-1:0] carry_reg;
  reg  [       BUDGET_W-1:0] remain_reg;
  reg  [       BUDGET_W-1:0] excess_reg;
  reg  [       BUDGET_W-1:0] budget_reg;
  // The alpha bytes and the longer header are taken off the budget instead of
  // being added to every count, which keeps an adder off the compare paths
  reg  [       BUDGET_W-1:0] base_fit_reg;
  reg  [       BUDGET_W-1:0] remain_fit_reg;
  reg  [       BUDGET_W-1:0] fit_budget_reg;
  reg  [        SCALE_W-1:0] bracket_top_reg;
  reg                        fscale_round_reg;
  wire                       context_push;
  wire                       context_s_ready;
  wire                       context_valid;
  wire                       context_pop;
  wire [      CONTEXT_W-1:0] context_data;
  wire                       size_push;
  wire                       size_s_ready;
  wire                       size_valid;
  wire                       size_pop;
  wire [        BYTES_W-1:0] size_head;

  // Decision
  reg  [        BRACKET-1:0] fine_fits_reg;
  reg  [BRACKET_BYTES_W-1:0] fine_bytes_reg;
  reg  [BRACKET_BYTES_W-1:0] fine_luma_reg;
  reg  [BRACKET_BYTES_W-1:0] fine_chroma_reg;
  reg                        fine_full_reg;
  wire                       fine_take;
  wire                       decide;
  wire                       qscale_s_ready;
  wire                       info_s_ready;
  wire [       QSCALE_W-1:0] qscale_out;

  assign frame_clear = rst || flush || start_reg;
  assign csize_slice = s_csize_slice;
  assign csize_round = s_csize_round;
  assign csize_frame_last = s_csize_frame_last;
  assign fsize_slice = s_fsize_slice;
  assign fsize_round = s_fsize_round;
  assign fsize_frame_last = s_fsize_frame_last;
  assign asize_slice = s_asize_slice;

  // Latch the frame one cycle after its start, when the shadow is settled
  always @(posedge clk) begin
    if (rst || flush) begin
      start_reg        <= 1'b0;
      frame_active_reg <= 1'b0;
    end else begin
      start_reg <= frame_start;
      if (frame_start) begin
        frame_active_reg <= 1'b1;
      end else if (frame_active_reg && !start_reg && qscale_sent_reg == {1'b0, num_slices_reg} &&
                   info_sent_reg == {1'b0, num_slices_reg}) begin
        frame_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start_reg) begin
      num_slices_reg <= cfg_num_slices;
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      alpha_frame_reg <= 1'b0;
    end else if (start_reg) begin
      alpha_frame_reg <= cfg_alpha;
    end
  end

  always @(posedge clk) begin
    if (frame_clear) begin
      qscale_sent_reg <= {COUNT_W{1'b0}};
      info_sent_reg   <= {COUNT_W{1'b0}};
    end else begin
      if (m_qscale_valid && m_qscale_ready) begin
        qscale_sent_reg <= qscale_sent_reg + 1'b1;
      end
      if (m_info_valid && m_info_ready) begin
        info_sent_reg <= info_sent_reg + 1'b1;
      end
    end
  end

  assign idle = !frame_active_reg && !frame_start && !start_reg && !alpha_held_reg;

  // Hold one alpha size until its slice is issued
  assign s_asize_ready = alpha_frame_reg && frame_active_reg && !frame_clear && !alpha_held_reg;
  assign alpha_take = s_asize_valid && s_asize_ready;

  always @(posedge clk) begin
    if (frame_clear) begin
      alpha_held_reg <= 1'b0;
    end else if (alpha_take) begin
      alpha_held_reg <= 1'b1;
    end else if (alpha_pop) begin
      alpha_held_reg <= 1'b0;
    end
  end

  // Clear the size at every frame start, so a frame without alpha adds zero
  always @(posedge clk) begin
    if (frame_clear) begin
      alpha_bytes_reg <= {ALPHA_BYTES_W{1'b0}};
      alpha_extra_reg <= {EXTRA_W{1'b0}};
    end else if (alpha_take) begin
      alpha_bytes_reg <= s_asize_bytes;
      alpha_extra_reg <= {1'b0, s_asize_bytes} + ALPHA_HEADER_BYTES;
    end
  end

  // Divide the frame's data bytes by the slice count, one bit a cycle
  reg [SLICE_W:0] trial;
  reg [SLICE_W:0] difference;
  always @(*) begin
    trial = {remainder_reg, quotient_reg[DIVIDEND_W-1]};
    difference = trial - {1'b0, num_slices_reg};
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      divide_busy_reg <= 1'b0;
      base_ready_reg  <= 1'b0;
    end else if (start_reg) begin
      divide_busy_reg <= 1'b1;
      base_ready_reg  <= 1'b0;
      divide_step_reg <= DIVIDE_STEPS;
      remainder_reg   <= {SLICE_W{1'b0}};
      if (cfg_target > cfg_data_offset) begin
        quotient_reg <= cfg_target - cfg_data_offset;
      end else begin
        quotient_reg <= {DIVIDEND_W{1'b0}};
      end
    end else if (divide_busy_reg) begin
      if (!difference[SLICE_W]) begin
        remainder_reg <= difference[SLICE_W-1:0];
        quotient_reg  <= {quotient_reg[DIVIDEND_W-2:0], 1'b1};
      end else begin
        remainder_reg <= trial[SLICE_W-1:0];
        quotient_reg  <= {quotient_reg[DIVIDEND_W-2:0], 1'b0};
      end
      divide_step_reg <= divide_step_reg - 1'b1;
      if (divide_step_reg == {{(STEP_W - 1) {1'b0}}, 1'b1}) begin
        divide_busy_reg <= 1'b0;
        base_ready_reg  <= 1'b1;
      end
    end
  end

  // Send the coarse scales of every slice and round
  always @(posedge clk) begin
    if (rst || flush) begin
      cscale_left_reg  <= {COUNT_W{1'b0}};
      cscale_round_reg <= 1'b0;
    end else if (start_reg) begin
      cscale_left_reg  <= ROUNDS == 2 ? {cfg_num_slices, 1'b0} : {1'b0, cfg_num_slices};
      cscale_round_reg <= 1'b0;
    end else if (m_cscale_valid && m_cscale_ready) begin
      cscale_left_reg <= cscale_left_reg - 1'b1;
      if (ROUNDS == 2) begin
        cscale_round_reg <= !cscale_round_reg;
      end
    end
  end

  reg [SCALES_W-1:0] cscale_data;
  always @(*) begin : coarse_scales
    integer counter;
    // Entries are 0 to 7, so only the low bits are kept
    /* verilator lint_off UNUSEDSIGNAL */
    integer entry;
    /* verilator lint_on UNUSEDSIGNAL */
    for (counter = 0; counter < NUM_COUNTERS; counter = counter + 1) begin
      entry = cscale_round_reg ? counter + NUM_COUNTERS : counter;
      cscale_data[SCALE_W*counter+:SCALE_W] = COARSE_STEP * (entry[SCALE_W-1:0] + 1'b1);
    end
  end

  assign m_cscale_valid = cscale_left_reg != {COUNT_W{1'b0}};
  assign m_cscale_data  = cscale_data;

  // Slice bytes of a size record
  function automatic [NUM_COUNTERS*BYTES_W-1:0] record_bytes;
    input [NUM_COUNTERS*SIZE_W-1:0] sizes;
    integer index;
    begin
      record_bytes = {NUM_COUNTERS * BYTES_W{1'b0}};
      for (index = 0; index < NUM_COUNTERS; index = index + 1) begin
        record_bytes[BYTES_W*index+:BYTES_W] = HEADER_BYTES +
            sizes[SIZE_W*index+SIZE_LUMA_LSB+:HALF_W] + sizes[SIZE_W*index+SIZE_CHROMA_LSB+:HALF_W];
      end
    end
  endfunction

  // Queue the coarse slice bytes, both rounds of a slice together
  wire [NUM_COUNTERS*BYTES_W-1:0] csize_bytes;
  wire [BRACKET_BYTES_W-1:0] coarse_entry;

  assign csize_bytes = record_bytes(s_csize_data);

  generate
    if (ROUNDS == 2) begin : g_coarse_rounds
      reg [NUM_COUNTERS*BYTES_W-1:0] coarse_hold_reg;

      always @(posedge clk) begin
        if (s_csize_valid && s_csize_ready && !s_csize_round) begin
          coarse_hold_reg <= csize_bytes;
        end
      end

      assign coarse_entry = {csize_bytes, coarse_hold_reg};
      assign coarse_push  = s_csize_valid && s_csize_ready && s_csize_round && frame_active_reg;
    end else begin : g_coarse_whole
      assign coarse_entry = csize_bytes;
      assign coarse_push  = s_csize_valid && s_csize_ready && frame_active_reg;
    end
  endgenerate

  assign s_csize_ready = coarse_s_ready && !frame_clear;

  rsl_fifo #(
      .WIDTH(BRACKET_BYTES_W),
      .DEPTH(COARSE_DEPTH)
  ) u_coarse (
      .clk    (clk),
      .rst    (frame_clear),
      .s_valid(coarse_push),
      .s_ready(coarse_s_ready),
      .s_data (coarse_entry),
      .m_valid(coarse_valid),
      .m_ready(coarse_pop),
      .m_data (coarse_bytes),
      .level  (coarse_level)
  );

  // Smallest index whose bytes fit a budget, or the top one
  function automatic [INDEX_W:0] first_fit;
    input [BRACKET-1:0] fits;
    integer index;
    begin
      first_fit = {1'b0, {INDEX_W{1'b1}}};
      for (index = BRACKET - 1; index >= 0; index = index - 1) begin
        if (fits[index]) begin
          first_fit = {1'b1, index[INDEX_W-1:0]};
        end
      end
    end
  endfunction

  function automatic fits_budget;
    input [BYTES_W-1:0] bytes;
    input [BUDGET_W-1:0] budget;
    begin
      fits_budget = !budget[BUDGET_W-1] &&
          (|budget[BUDGET_W-2:BYTES_W] || budget[BYTES_W-1:0] >= bytes);
    end
  endfunction

  // Budget of each slice, then its bracket from the coarse counts
  reg [3:0] issue_state_next;
  reg [BRACKET-1:0] coarse_fits;
  // Nothing fitting leaves the top coarse scale, so the found flag is spare
  /* verilator lint_off UNUSEDSIGNAL */
  reg [INDEX_W:0] coarse_choice;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SCALES_W-1:0] fscale_data;
  reg [SCALE_W-1:0] bracket_base;
  wire [BUDGET_W-1:0] base;
  wire slice_last_issued;

  assign base = {{(BUDGET_W - DIVIDEND_W) {1'b0}}, quotient_reg};
  assign slice_last_issued = issue_slice_reg == num_slices_reg - 1'b1;

  always @(*) begin : bracket_scales
    integer counter;
    integer entry;
    for (entry = 0; entry < BRACKET; entry = entry + 1) begin
      coarse_fits[entry] = fits_budget(coarse_bytes[BYTES_W*entry+:BYTES_W], fit_budget_reg);
    end
    coarse_choice = first_fit(coarse_fits);
    bracket_base  = bracket_top_reg - 7'd7;
    for (counter = 0; counter < NUM_COUNTERS; counter = counter + 1) begin
      entry = fscale_round_reg ? counter + NUM_COUNTERS : counter;
      fscale_data[SCALE_W*counter+:SCALE_W] = bracket_base + entry[SCALE_W-1:0];
    end
  end

  always @(*) begin
    issue_state_next = issue_state_reg;
    case (issue_state_reg)
      ISSUE_IDLE: issue_state_next = ISSUE_IDLE;
      ISSUE_RATE: begin
        if (base_ready_reg) begin
          issue_state_next = ISSUE_TOTAL;
        end
      end
      ISSUE_TOTAL: issue_state_next = ISSUE_CARRY;
      ISSUE_CARRY: issue_state_next = ISSUE_WAIT;
      ISSUE_WAIT: begin
        if (coarse_valid && context_s_ready && (issue_slice_reg < 2 || size_valid) &&
            (!alpha_frame_reg || alpha_held_reg)) begin
          issue_state_next = ISSUE_SUM;
        end
      end
      ISSUE_SUM: issue_state_next = ISSUE_REMAIN;
      ISSUE_REMAIN: issue_state_next = ISSUE_EXCESS;
      ISSUE_EXCESS: issue_state_next = ISSUE_GRANT;
      ISSUE_GRANT: issue_state_next = ISSUE_BRACKET;
      ISSUE_BRACKET: issue_state_next = ISSUE_EMIT;
      ISSUE_EMIT: begin
        if (m_fscale_ready && (ROUNDS == 1 || fscale_round_reg)) begin
          issue_state_next = slice_last_issued ? ISSUE_DONE : ISSUE_TOTAL;
        end
      end
      default: issue_state_next = ISSUE_DONE;
    endcase
    if (start_reg) begin
      issue_state_next = ISSUE_RATE;
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      issue_state_reg <= ISSUE_IDLE;
    end else begin
      issue_state_reg <= issue_state_next;
    end
  end

  always @(posedge clk) begin
    if (start_reg) begin
      issue_slice_reg  <= {SLICE_W{1'b0}};
      total_reg        <= {BUDGET_W{1'b0}};
      sum_reg          <= {BUDGET_W{1'b0}};
      last_budget_reg  <= {BUDGET_W{1'b0}};
      fscale_round_reg <= 1'b0;
    end else begin
      case (issue_state_reg)
        ISSUE_TOTAL:  total_reg <= total_reg + base;
        ISSUE_CARRY: begin
          carry_reg <= last_budget_reg[BUDGET_W-1] ? total_reg : total_reg - last_budget_reg;
        end
        ISSUE_SUM: begin
          if (issue_slice_reg >= 2) begin
            sum_reg <= sum_reg + {{(BUDGET_W - BYTES_W) {1'b0}}, size_head};
          end
          base_fit_reg <= base - {{(BUDGET_W - EXTRA_W) {1'b0}}, alpha_extra_reg};
        end
        ISSUE_REMAIN: remain_reg <= carry_reg - sum_reg;
        ISSUE_EXCESS: begin
          excess_reg <= remain_reg - base;
          remain_fit_reg <= remain_reg - {{(BUDGET_W - EXTRA_W) {1'b0}}, alpha_extra_reg};
        end
        ISSUE_GRANT: begin
          if (excess_reg[BUDGET_W-1] || excess_reg == {BUDGET_W{1'b0}}) begin
            budget_reg <= remain_reg;
            fit_budget_reg <= remain_fit_reg;
          end else begin
            budget_reg <= base + {1'b0, excess_reg[BUDGET_W-1:1]};
            fit_budget_reg <= base_fit_reg + {1'b0, excess_reg[BUDGET_W-1:1]};
          end
        end
        ISSUE_BRACKET: begin
          bracket_top_reg <= COARSE_STEP * ({4'd0, coarse_choice[INDEX_W-1:0]} + 1'b1);
          last_budget_reg <= budget_reg;
        end
        ISSUE_EMIT: begin
          if (m_fscale_ready) begin
            if (ROUNDS == 2) begin
              fscale_round_reg <= !fscale_round_reg;
            end
            if (ROUNDS == 1 || fscale_round_reg) begin
              issue_slice_reg <= issue_slice_reg + 1'b1;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign coarse_pop = issue_state_reg == ISSUE_BRACKET;
  assign alpha_pop = coarse_pop && alpha_frame_reg;
  assign size_pop = issue_state_reg == ISSUE_SUM && issue_slice_reg >= 2;
  assign context_push = coarse_pop;
  assign m_fscale_valid = issue_state_reg == ISSUE_EMIT;
  assign m_fscale_data = fscale_data;

  // Budget, bracket and coarse bytes of every slice between issue and decision
  rsl_fifo #(
      .WIDTH(CONTEXT_W),
      .DEPTH(CONTEXT_DEPTH)
  ) u_context (
      .clk(clk),
      .rst(frame_clear),
      .s_valid(context_push),
      .s_ready(context_s_ready),
      .s_data({
        alpha_extra_reg,
        alpha_bytes_reg,
        issue_slice_reg,
        coarse_bytes[BYTES_W*coarse_choice[INDEX_W-1:0]+:BYTES_W],
        COARSE_STEP * ({4'd0, coarse_choice[INDEX_W-1:0]} + 1'b1),
        fit_budget_reg
      }),
      .m_valid(context_valid),
      .m_ready(context_pop),
      .m_data(context_data),
      .level(context_level)
  );

  // Gather the fine counts and compare them with the slice's budget
  wire [BUDGET_W-1:0] context_budget;
  wire [SCALE_W-1:0] context_top;
  wire [SLICE_W-1:0] context_slice;
  wire [ALPHA_BYTES_W-1:0] context_alpha;
  wire [EXTRA_W-1:0] context_extra;
  wire [NUM_COUNTERS*BYTES_W-1:0] fsize_bytes;
  reg [BRACKET_BYTES_W-1:0] fine_bytes_next;
  reg [BRACKET_BYTES_W-1:0] fine_luma_next;
  reg [BRACKET_BYTES_W-1:0] fine_chroma_next;
  reg [BRACKET-1:0] fine_fits_next;

  assign {context_extra, context_alpha, context_slice, context_coarse, context_top, context_budget} =
      context_data;
  assign fsize_bytes = record_bytes(s_fsize_data);
  assign fine_take = s_fsize_valid && s_fsize_ready;
  assign s_fsize_ready = !frame_clear && !fine_full_reg && context_valid;

  always @(*) begin : fine_gather
    integer counter;
    integer entry;
    fine_bytes_next  = fine_bytes_reg;
    fine_luma_next   = fine_luma_reg;
    fine_chroma_next = fine_chroma_reg;
    fine_fits_next   = fine_fits_reg;
    for (counter = 0; counter < NUM_COUNTERS; counter = counter + 1) begin
      entry = (ROUNDS == 2 && s_fsize_round) ? counter + NUM_COUNTERS : counter;
      fine_bytes_next[BYTES_W*entry+:BYTES_W] = fsize_bytes[BYTES_W*counter+:BYTES_W];
      fine_luma_next[BYTES_W*entry+:BYTES_W] = s_fsize_data[SIZE_W*counter+SIZE_LUMA_LSB+:HALF_W];
      fine_chroma_next[BYTES_W*entry+:BYTES_W] =
          s_fsize_data[SIZE_W*counter+SIZE_CHROMA_LSB+:HALF_W];
      fine_fits_next[entry] = fits_budget(fsize_bytes[BYTES_W*counter+:BYTES_W], context_budget);
    end
  end

  always @(posedge clk) begin
    if (frame_clear) begin
      fine_full_reg <= 1'b0;
    end else if (fine_take) begin
      fine_full_reg <= ROUNDS == 1 || s_fsize_round;
    end else if (decide) begin
      fine_full_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fine_take) begin
      fine_bytes_reg  <= fine_bytes_next;
      fine_luma_reg   <= fine_luma_next;
      fine_chroma_reg <= fine_chroma_next;
      fine_fits_reg   <= fine_fits_next;
    end
  end

  // Choose the smallest fitting scale of the bracket, else its top
  reg [  INDEX_W:0] fine_choice;
  reg [INDEX_W-1:0] chosen_index;
  reg [SCALE_W-1:0] chosen_scale;
  reg [BYTES_W-1:0] chosen_bytes;
  reg [BYTES_W-1:0] slice_bytes;
  reg [BYTES_W-1:0] chosen_luma;
  reg [BYTES_W-1:0] chosen_chroma;
  reg [ INFO_W-1:0] info;
  always @(*) begin
    fine_choice = first_fit(fine_fits_reg);
    chosen_index = fine_choice[INDEX_W-1:0];
    chosen_scale = context_top - 7'd7 + {4'd0, chosen_index};
    chosen_bytes = fine_bytes_reg[BYTES_W*chosen_index+:BYTES_W];
    chosen_luma = fine_luma_reg[BYTES_W*chosen_index+:BYTES_W];
    chosen_chroma = fine_chroma_reg[BYTES_W*chosen_index+:BYTES_W];
    slice_bytes = chosen_bytes + {{(BYTES_W - EXTRA_W) {1'b0}}, context_extra};
    info = {INFO_W{1'b0}};
    info[INFO_SLICE_LSB+:SLICE_W] = context_slice;
    info[INFO_SCALE_LSB+:SCALE_W] = chosen_scale;
    info[INFO_LUMA_LSB+:HALF_W] = chosen_luma;
    info[INFO_CHROMA_LSB+:HALF_W] = chosen_chroma;
    info[INFO_BYTES_LSB+:BYTES_W] = slice_bytes;
    info[INFO_FRAME_LAST] = context_slice == num_slices_reg - 1'b1;
    info[INFO_OVERRUN] = !fine_choice[INDEX_W];
    info[INFO_ALPHA_LSB+:ALPHA_BYTES_W] = context_alpha;
  end

  assign decide = fine_full_reg && qscale_s_ready && info_s_ready && size_s_ready;
  assign context_pop = decide;
  assign size_push = decide;

  rsl_fifo #(
      .WIDTH(BYTES_W),
      .DEPTH(SIZE_DEPTH)
  ) u_size (
      .clk    (clk),
      .rst    (frame_clear),
      .s_valid(size_push),
      .s_ready(size_s_ready),
      .s_data (slice_bytes),
      .m_valid(size_valid),
      .m_ready(size_pop),
      .m_data (size_head),
      .level  (size_level)
  );

  rsl_fifo #(
      .WIDTH(QSCALE_W),
      .DEPTH(OUT_DEPTH)
  ) u_qscale (
      .clk    (clk),
      .rst    (rst || flush),
      .s_valid(decide),
      .s_ready(qscale_s_ready),
      .s_data ({context_slice, chosen_scale}),
      .m_valid(m_qscale_valid),
      .m_ready(m_qscale_ready),
      .m_data (qscale_out),
      .level  (qscale_level)
  );

  assign m_qscale_data  = qscale_out[SCALE_W-1:0];
  assign m_qscale_slice = qscale_out[SCALE_W+:SLICE_W];

  rsl_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(OUT_DEPTH)
  ) u_info (
      .clk    (clk),
      .rst    (rst || flush),
      .s_valid(decide),
      .s_ready(info_s_ready),
      .s_data (info),
      .m_valid(m_info_valid),
      .m_ready(m_info_ready),
      .m_data (m_info_data),
      .level  (info_level)
  );

endmodule
