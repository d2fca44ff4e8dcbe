// Descriptor queue and start sequencer

module rsl_csr_queue (
    input wire clk,
    input wire rst,

    // Submit and copy of the staged descriptor
    input  wire         submit_write,
    input  wire         stage_proxy,
    input  wire [255:0] copy_data,
    output wire         copy_active,
    output wire [  2:0] copy_word,
    output wire         submit_reject,
    output wire [  3:0] queue_count,
    output wire         queue_freed,

    // Head entry for the shadow
    output wire         capture_valid,
    output wire [  2:0] capture_word,
    output wire [255:0] ram_rdata,

    // Start and check sequence
    input  wire stop,
    input  wire abort_write,
    input  wire stop_write,
    input  wire abort_aligned,
    input  wire stop_aligned,
    input  wire active,
    input  wire result_room,
    input  wire proxy_load_begin,
    input  wire shadow_proxy,
    input  wire descriptor_ok,
    input  wire proxy_size_ok,
    output wire loading,
    output wire start_idle,
    output wire proxy_loading,
    output wire check_proxy,
    output wire descriptor_start,
    output wire descriptor_reject,
    output wire proxy_start,
    output wire proxy_cancel_load,
    output wire frame_start
);

  `include "rsl_defs.vh"

  localparam WORD_W = 256;
  localparam WORDS = 6;
  localparam WORD_INDEX_W = 3;
  localparam ENTRY_W = 3;
  localparam QUEUE_RAM_DEPTH = QUEUE_DEPTH * 8;
  localparam QUEUE_ADDR_W = ENTRY_W + WORD_INDEX_W;
  localparam COUNT_W = 4;
  localparam CHECK_LATENCY = 6;
  localparam CHECK_COUNT_W = 3;
  localparam [COUNT_W-1:0] QUEUE_FULL_COUNT = QUEUE_DEPTH;
  localparam [WORD_INDEX_W-1:0] LAST_WORD = WORDS - 1;
  localparam [WORD_INDEX_W-1:0] PROXY_LAST_WORD = 3'd7;
  localparam [CHECK_COUNT_W-1:0] CHECK_LAST = CHECK_LATENCY - 1;
  localparam [CHECK_COUNT_W-1:0] SETTLE_LAST = CHECK_LATENCY;

  // Start sequencer states
  localparam START_STATE_W = 3;
  localparam [START_STATE_W-1:0] START_IDLE = 3'd0;
  localparam [START_STATE_W-1:0] START_LOAD = 3'd1;
  localparam [START_STATE_W-1:0] START_CHECK = 3'd2;
  localparam [START_STATE_W-1:0] START_PROXY_CHECK = 3'd3;
  localparam [START_STATE_W-1:0] START_PROXY_LOAD = 3'd4;

  // Descriptor queue
  reg  [      ENTRY_W-1:0] head_reg;
  reg  [      ENTRY_W-1:0] tail_reg;
  reg  [      COUNT_W-1:0] count_reg;
  reg  [      COUNT_W-1:0] count_next;
  reg                      copy_active_reg;
  reg  [ WORD_INDEX_W-1:0] copy_word_reg;
  wire [ WORD_INDEX_W-1:0] copy_last;
  wire                     queue_full;
  wire                     copy_begin;
  wire                     copy_end;
  wire                     queue_push;
  wire                     queue_pop;
  wire                     ram_ce;
  wire                     ram_we;
  wire [ QUEUE_ADDR_W-1:0] ram_addr;

  // Start sequencer
  reg  [START_STATE_W-1:0] start_state_reg;
  reg  [START_STATE_W-1:0] start_state_next;
  reg  [ WORD_INDEX_W-1:0] load_word_reg;
  reg                      load_issue_reg;
  reg                      capture_valid_reg;
  reg  [ WORD_INDEX_W-1:0] capture_word_reg;
  reg  [CHECK_COUNT_W-1:0] check_count_reg;
  reg                      frame_start_reg;
  reg                      proxy_ok_reg;
  wire                     load_begin;
  wire [ WORD_INDEX_W-1:0] load_last;
  wire                     check_counting;
  wire                     check_end;
  wire                     proxy_verdict;
  wire                     proxy_cancel;

  // Queue occupancy
  assign queue_full = (count_reg == QUEUE_FULL_COUNT) && !queue_pop;
  assign submit_reject = queue_full;
  assign copy_begin = submit_write && !submit_reject;
  assign copy_last = stage_proxy ? PROXY_LAST_WORD : LAST_WORD;
  assign copy_end = copy_active_reg && (copy_word_reg == copy_last);
  assign queue_push = copy_begin;
  assign queue_pop = descriptor_start || descriptor_reject;

  always @(*) begin
    count_next = count_reg;
    if (queue_push && !queue_pop) begin
      count_next = count_reg + 4'd1;
    end else if (queue_pop && !queue_push) begin
      count_next = count_reg - 4'd1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg        <= {ENTRY_W{1'b0}};
      tail_reg        <= {ENTRY_W{1'b0}};
      count_reg       <= {COUNT_W{1'b0}};
      copy_active_reg <= 1'b0;
      copy_word_reg   <= {WORD_INDEX_W{1'b0}};
    end else begin
      count_reg <= count_next;
      if (queue_pop) begin
        head_reg <= head_reg + 3'd1;
      end

      // Copy the staged descriptor into the tail entry, one word a cycle
      if (copy_begin) begin
        copy_active_reg <= 1'b1;
        copy_word_reg   <= {WORD_INDEX_W{1'b0}};
      end else if (copy_end) begin
        copy_active_reg <= 1'b0;
        tail_reg        <= tail_reg + 3'd1;
      end else if (copy_active_reg) begin
        copy_word_reg <= copy_word_reg + 3'd1;
      end
    end
  end

  assign queue_count = count_reg;
  assign queue_freed = (count_reg == QUEUE_FULL_COUNT) && (count_next != QUEUE_FULL_COUNT);
  assign copy_active = copy_active_reg;
  assign copy_word = copy_word_reg;

  // Queue storage, eight words an entry, the last two for proxy descriptors only
  assign ram_ce = copy_active_reg || load_issue_reg;
  assign ram_we = copy_active_reg;
  assign ram_addr = copy_active_reg ? {tail_reg, copy_word_reg} : {head_reg, load_word_reg};

  rsl_spram #(
      .WIDTH(WORD_W),
      .DEPTH(QUEUE_RAM_DEPTH)
  ) u_queue_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(copy_data),
      .rdata(ram_rdata)
  );

  // Start the head descriptor when nothing else needs the queue RAM
  assign load_begin = (start_state_reg == START_IDLE) && (count_reg != 4'd0) && !active &&
      !stop && result_room && !copy_active_reg && !copy_begin;
  assign check_end = (start_state_reg == START_CHECK) && (check_count_reg == CHECK_LAST);
  assign proxy_verdict = !shadow_proxy || proxy_ok_reg;
  assign descriptor_start = check_end && !stop && descriptor_ok && proxy_verdict;
  assign descriptor_reject = check_end && !stop && !(descriptor_ok && proxy_verdict);

  // Read two more words for a proxy descriptor, once word 1 has told which it is
  assign load_last = shadow_proxy ? PROXY_LAST_WORD : LAST_WORD;

  // Start the proxy pass after the settle time of the check, unless abort or stop ends it.
  // The load takes each in the cycle of its write, and also two cycles later as the frame
  // does, so that one written in the two cycles before the load began ends the pass too.
  assign proxy_cancel = abort_write || stop_write || stop || abort_aligned || stop_aligned;
  assign proxy_cancel_load = (start_state_reg == START_PROXY_LOAD) && proxy_cancel;
  assign proxy_start = (start_state_reg == START_PROXY_LOAD) && (check_count_reg == SETTLE_LAST) &&
      !proxy_cancel;

  assign check_counting = (start_state_reg == START_CHECK) ||
      (start_state_reg == START_PROXY_CHECK) || (start_state_reg == START_PROXY_LOAD);

  always @(*) begin
    start_state_next = start_state_reg;
    case (start_state_reg)
      START_IDLE: begin
        if (load_begin) begin
          start_state_next = START_LOAD;
        end else if (proxy_load_begin) begin
          start_state_next = START_PROXY_LOAD;
        end
      end
      START_LOAD: begin
        if (capture_valid_reg && (capture_word_reg == load_last)) begin
          start_state_next = shadow_proxy ? START_PROXY_CHECK : START_CHECK;
        end
      end
      START_PROXY_CHECK: begin
        if (check_count_reg == SETTLE_LAST) begin
          start_state_next = START_CHECK;
        end
      end
      START_PROXY_LOAD: begin
        if (proxy_start || proxy_cancel_load) begin
          start_state_next = START_IDLE;
        end
      end
      default: begin
        if (check_end) begin
          start_state_next = START_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      start_state_reg   <= START_IDLE;
      load_word_reg     <= {WORD_INDEX_W{1'b0}};
      load_issue_reg    <= 1'b0;
      capture_valid_reg <= 1'b0;
      capture_word_reg  <= {WORD_INDEX_W{1'b0}};
      check_count_reg   <= {CHECK_COUNT_W{1'b0}};
      frame_start_reg   <= 1'b0;
      proxy_ok_reg      <= 1'b0;
    end else begin
      start_state_reg   <= start_state_next;
      capture_valid_reg <= load_issue_reg;
      capture_word_reg  <= load_word_reg;
      frame_start_reg   <= descriptor_start || proxy_start;

      // Read the head entry, six words or eight with the proxy
      if (load_begin) begin
        load_issue_reg <= 1'b1;
        load_word_reg  <= {WORD_INDEX_W{1'b0}};
      end else if (load_issue_reg) begin
        load_issue_reg <= (load_word_reg != load_last);
        load_word_reg  <= load_word_reg + 3'd1;
      end

      // Count each checking state from zero
      if (!check_counting || (start_state_next != start_state_reg)) begin
        check_count_reg <= {CHECK_COUNT_W{1'b0}};
      end else begin
        check_count_reg <= check_count_reg + 3'd1;
      end

      // Keep the verdict of the proxy frame for the end of the main check
      if ((start_state_reg == START_PROXY_CHECK) && (check_count_reg == SETTLE_LAST)) begin
        proxy_ok_reg <= descriptor_ok && proxy_size_ok;
      end
    end
  end

  // Check the proxy frame with the same logic, before the main check. The inputs go back
  // to the main fields one cycle before the proxy verdict is taken, because the verdict of
  // the main check that follows depends on inputs up to six cycles old.
  assign check_proxy = (start_state_reg == START_PROXY_CHECK) && (check_count_reg != SETTLE_LAST);

  // The head is being loaded or checked, up to the cycle before it leaves the queue
  assign loading = (start_state_reg == START_LOAD) || (start_state_reg == START_PROXY_CHECK) ||
      ((start_state_reg == START_CHECK) && !check_end);
  assign start_idle = (start_state_reg == START_IDLE);
  assign proxy_loading = (start_state_reg == START_PROXY_LOAD);
  assign capture_valid = capture_valid_reg;
  assign capture_word = capture_word_reg;
  assign frame_start = frame_start_reg;

endmodule
