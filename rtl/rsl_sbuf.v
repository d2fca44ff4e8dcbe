// Rossland-VENC slice coefficient buffers
module rsl_sbuf #(
    parameter MAX_SLICE_MB = 8,
    parameter NUM_COUNTERS = 8,
    parameter NUM_LANES = 2
) (
    input  wire clk,
    input  wire rst,
    input  wire flush,
    input  wire gate_en,
    output wire active,
    output wire idle,

    // Frame
    input wire       frame_start,
    input wire       cfg_chroma444,
    input wire [1:0] cfg_slice_log2,
    input wire       cfg_interlaced,

    // Coefficient pairs from the DCT
    input  wire            s_coef_valid,
    output wire            s_coef_ready,
    input  wire [8*32-1:0] s_coef_data,
    input  wire [     2:0] s_coef_col,
    input  wire [    31:0] s_coef_tag,

    // Luma pairs from the DCT, 4:4:4 on three lanes only
    /* verilator lint_off UNUSEDSIGNAL */
    // Two lanes ignore the luma stream
    input  wire            s_luma_valid,
    output wire            s_luma_ready,
    input  wire [8*32-1:0] s_luma_data,
    input  wire [     2:0] s_luma_col,
    input  wire [    31:0] s_luma_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    // Coarse pass reader
    output wire                        m_coarse_valid,
    input  wire                        m_coarse_ready,
    output wire [  4*NUM_LANES*32-1:0] m_coarse_data,
    output wire [6*4*NUM_LANES+32-1:0] m_coarse_tag,

    // Fine pass reader
    output wire                        m_fine_valid,
    input  wire                        m_fine_ready,
    output wire [  4*NUM_LANES*32-1:0] m_fine_data,
    output wire [6*4*NUM_LANES+32-1:0] m_fine_tag,

    // Coding reader
    output wire                        m_code_valid,
    input  wire                        m_code_ready,
    output wire [  4*NUM_LANES*32-1:0] m_code_data,
    output wire [6*4*NUM_LANES+32-1:0] m_code_tag
);

  `include "rsl_defs.vh"
  `include "rsl_lanes.vh"

  // Buffer RAMs: twelve of 32 x MAX_SLICE_MB words on two lanes, two halves of eight
  // of 24 x MAX_SLICE_MB words on three
  localparam RAM_ADDR_W = (NUM_LANES == 3) ? $clog2(24 * MAX_SLICE_MB) : $clog2(32 * MAX_SLICE_MB);
  localparam MACROS = (NUM_LANES == 3) ? 16 : 12;
  localparam WRITE_PORTS = NUM_LANES - 1;
  localparam BUFFERS = 4;
  localparam READERS = 3;
  localparam PASS_ROUNDS = (NUM_COUNTERS == 4) ? 2 : 1;
  localparam AHEAD_ROWS = 64;
  localparam [1:0] OWNER_FILL = 2'd0;

  integer                               owner_buffer;
  integer                               record_buffer;
  integer                               offer_index;

  wire                                  gclk;

  // Buffer owners and group records
  reg     [                        1:0] owner_reg          [0:BUFFERS-1];
  reg                                   chroma444_reg      [0:BUFFERS-1];
  reg     [                        1:0] slice_log2_reg     [0:BUFFERS-1];
  reg     [                        3:0] group_mbs_reg      [0:BUFFERS-1];
  reg     [                SLICE_W-1:0] first_slice_reg    [0:BUFFERS-1];
  reg                                   frame_last_reg     [0:BUFFERS-1];
  reg                                   field_reg          [0:BUFFERS-1];
  reg     [                BUFFERS-1:0] fill_granted;

  // Fill writes
  wire                                  wr_idle;
  wire                                  record_write;
  wire    [                        1:0] record_buf;
  wire                                  record_chroma444;
  wire    [                        1:0] record_slice_log2;
  wire    [                        3:0] record_group_mbs;
  wire    [                SLICE_W-1:0] record_first_slice;
  wire                                  record_frame_last;
  wire                                  record_field;
  wire    [            WRITE_PORTS-1:0] wr_valid;
  wire    [          2*WRITE_PORTS-1:0] wr_buf;
  wire    [     WRITE_PORTS*MACROS-1:0] wr_ce;
  wire    [      MACROS*RAM_ADDR_W-1:0] wr_addr;
  wire    [              MACROS*32-1:0] wr_data;
  wire                                  wr_release;
  wire    [                        1:0] wr_release_buf;

  // Readers, indexed coarse, fine, coding
  wire    [                READERS-1:0] rd_idle;
  wire    [              2*READERS-1:0] take_buf;
  reg     [                READERS-1:0] take_granted;
  reg     [                READERS-1:0] take_chroma444;
  reg     [              2*READERS-1:0] take_slice_log2;
  reg     [              4*READERS-1:0] take_group_mbs;
  reg     [        SLICE_W*READERS-1:0] take_first_slice;
  reg     [                READERS-1:0] take_frame_last;
  reg     [                READERS-1:0] take_field;
  wire    [                READERS-1:0] rd_release;
  wire    [              2*READERS-1:0] rd_release_buf;
  wire    [                READERS-1:0] req_valid;
  wire    [              2*READERS-1:0] req_buf;
  wire    [         MACROS*READERS-1:0] req_ce;
  wire    [      BUFFERS*MACROS*32-1:0] bank_rdata;
  wire    [                READERS-1:0] rd_valid;
  wire    [                READERS-1:0] rd_ready;
  wire    [  READERS*CORE_PAIRS*32-1:0] rd_data;
  wire    [READERS*CORE_SCAN_TAG_W-1:0] rd_tag;

  rsl_clkgate u_gate (
      .clk (clk),
      .en  (gate_en),
      .gclk(gclk)
  );

  // Hand every buffer to the next stage when its owner releases it
  always @(posedge clk) begin
    if (rst || flush) begin
      for (owner_buffer = 0; owner_buffer < BUFFERS; owner_buffer = owner_buffer + 1) begin
        owner_reg[owner_buffer] <= OWNER_FILL;
      end
    end else begin
      for (owner_buffer = 0; owner_buffer < BUFFERS; owner_buffer = owner_buffer + 1) begin
        case (owner_reg[owner_buffer])
          2'd0: begin
            if (wr_release && (wr_release_buf == owner_buffer[1:0])) begin
              owner_reg[owner_buffer] <= 2'd1;
            end
          end
          2'd1: begin
            if (rd_release[0] && (rd_release_buf[1:0] == owner_buffer[1:0])) begin
              owner_reg[owner_buffer] <= 2'd2;
            end
          end
          2'd2: begin
            if (rd_release[1] && (rd_release_buf[3:2] == owner_buffer[1:0])) begin
              owner_reg[owner_buffer] <= 2'd3;
            end
          end
          default: begin
            if (rd_release[2] && (rd_release_buf[5:4] == owner_buffer[1:0])) begin
              owner_reg[owner_buffer] <= 2'd0;
            end
          end
        endcase
      end
    end
  end

  // Keep the geometry and scan of every group for its readers
  always @(posedge clk) begin
    if (rst) begin
      for (record_buffer = 0; record_buffer < BUFFERS; record_buffer = record_buffer + 1) begin
        chroma444_reg[record_buffer]   <= 1'b0;
        slice_log2_reg[record_buffer]  <= 2'd0;
        group_mbs_reg[record_buffer]   <= 4'd0;
        first_slice_reg[record_buffer] <= {SLICE_W{1'b0}};
        frame_last_reg[record_buffer]  <= 1'b0;
        field_reg[record_buffer]       <= 1'b0;
      end
    end else if (record_write) begin
      chroma444_reg[record_buf]   <= record_chroma444;
      slice_log2_reg[record_buf]  <= record_slice_log2;
      group_mbs_reg[record_buf]   <= record_group_mbs;
      first_slice_reg[record_buf] <= record_first_slice;
      frame_last_reg[record_buf]  <= record_frame_last;
      field_reg[record_buf]       <= record_field;
    end
  end

  // Offer each reader its next buffer and that buffer's record
  always @(*) begin
    for (offer_index = 0; offer_index < BUFFERS; offer_index = offer_index + 1) begin
      fill_granted[offer_index] = (owner_reg[offer_index] == OWNER_FILL);
    end
    for (offer_index = 0; offer_index < READERS; offer_index = offer_index + 1) begin
      take_granted[offer_index] = (owner_reg[take_buf[2*offer_index+:2]] == offer_index[1:0] + 2'd1);
      take_chroma444[offer_index] = chroma444_reg[take_buf[2*offer_index+:2]];
      take_slice_log2[2*offer_index+:2] = slice_log2_reg[take_buf[2*offer_index+:2]];
      take_group_mbs[4*offer_index+:4] = group_mbs_reg[take_buf[2*offer_index+:2]];
      take_first_slice[SLICE_W*offer_index+:SLICE_W] = first_slice_reg[take_buf[2*offer_index+:2]];
      take_frame_last[offer_index] = frame_last_reg[take_buf[2*offer_index+:2]];
      take_field[offer_index] = field_reg[take_buf[2*offer_index+:2]];
    end
  end

  genvar index;
  generate
    if (NUM_LANES == 3) begin : g_three
      wire    [RAM_ADDR_W*READERS-1:0] req_addr;
      wire    [           READERS-1:0] finish_valid;
      wire    [         2*READERS-1:0] finish_buf;
      reg     [           READERS-1:0] reader_granted;
      integer                          reader;

      // Grant each reader its next buffer early
      // The coarse reader takes its buffer in the cycle that the fill releases it, and the fine
      // and coding readers in the cycle before the reader ahead releases it. The first request
      // still reaches the RAMs only once the owner has changed.
      always @(*) begin
        reader_granted[0] = take_granted[0] || (wr_release && (wr_release_buf == take_buf[1:0]));
        for (reader = 1; reader < READERS; reader = reader + 1) begin
          reader_granted[reader] = take_granted[reader] ||
              (rd_release[reader-1] &&
               (rd_release_buf[2*(reader-1)+:2] == take_buf[2*reader+:2])) ||
              (finish_valid[reader-1] && (finish_buf[2*(reader-1)+:2] == take_buf[2*reader+:2]));
        end
      end

      rsl_sbuf_wr3 #(
          .MAX_SLICE_MB(MAX_SLICE_MB)
      ) u_wr (
          .clk               (clk),
          .gclk              (gclk),
          .rst               (rst),
          .flush             (flush),
          .restart           (frame_start),
          .gate_en           (gate_en),
          .granted           (fill_granted),
          .cfg_chroma444     (cfg_chroma444),
          .cfg_slice_log2    (cfg_slice_log2),
          .cfg_interlaced    (cfg_interlaced),
          .idle              (wr_idle),
          .s_coef_valid      (s_coef_valid),
          .s_coef_ready      (s_coef_ready),
          .s_coef_data       (s_coef_data),
          .s_coef_col        (s_coef_col),
          .s_coef_tag        (s_coef_tag),
          .s_luma_valid      (s_luma_valid),
          .s_luma_ready      (s_luma_ready),
          .s_luma_data       (s_luma_data),
          .s_luma_col        (s_luma_col),
          .s_luma_tag        (s_luma_tag),
          .record_write      (record_write),
          .record_buf        (record_buf),
          .record_chroma444  (record_chroma444),
          .record_slice_log2 (record_slice_log2),
          .record_group_mbs  (record_group_mbs),
          .record_first_slice(record_first_slice),
          .record_frame_last (record_frame_last),
          .record_field      (record_field),
          .wr_valid          (wr_valid),
          .wr_buf            (wr_buf),
          .wr_ce             (wr_ce),
          .wr_addr           (wr_addr),
          .wr_data           (wr_data),
          .release_valid     (wr_release),
          .release_buf       (wr_release_buf)
      );

      for (index = 0; index < BUFFERS; index = index + 1) begin : g_bank
        localparam [1:0] BUF_INDEX = index;

        reg [WRITE_PORTS*MACROS-1:0] bank_wr_ce;
        reg [MACROS*READERS-1:0] bank_rd_ce;
        integer port;

        // Pass on the requests aimed at this buffer
        always @(*) begin
          for (port = 0; port < WRITE_PORTS; port = port + 1) begin
            bank_wr_ce[port*MACROS+:MACROS] =
                (wr_valid[port] && (wr_buf[2*port+:2] == BUF_INDEX)) ?
                wr_ce[port*MACROS+:MACROS] : {MACROS{1'b0}};
          end
          for (port = 0; port < READERS; port = port + 1) begin
            bank_rd_ce[port*MACROS+:MACROS] =
                (req_valid[port] && (req_buf[2*port+:2] == BUF_INDEX)) ?
                req_ce[port*MACROS+:MACROS] : {MACROS{1'b0}};
          end
        end

        rsl_sbuf_bank3 #(
            .MAX_SLICE_MB(MAX_SLICE_MB)
        ) u_bank (
            .clk    (clk),
            .gclk   (gclk),
            .rst    (rst),
            .owner  (owner_reg[index]),
            .wr_ce  (bank_wr_ce),
            .wr_addr(wr_addr),
            .wr_data(wr_data),
            .rd_ce  (bank_rd_ce),
            .rd_addr(req_addr),
            .rdata  (bank_rdata[index*MACROS*32+:MACROS*32])
        );
      end

      for (index = 0; index < READERS; index = index + 1) begin : g_reader
        rsl_sbuf_rd3 #(
            .MAX_SLICE_MB(MAX_SLICE_MB),
            .ROUNDS      ((index < 2) ? PASS_ROUNDS : 1),
            .AHEAD_ROWS  ((index > 0) ? AHEAD_ROWS : 0)
        ) u_rd (
            .clk             (clk),
            .gclk            (gclk),
            .rst             (rst),
            .flush           (flush),
            .restart         (frame_start),
            .gate_en         (gate_en),
            .idle            (rd_idle[index]),
            .take_buf        (take_buf[2*index+:2]),
            .take_granted    (reader_granted[index]),
            .take_chroma444  (take_chroma444[index]),
            .take_slice_log2 (take_slice_log2[2*index+:2]),
            .take_group_mbs  (take_group_mbs[4*index+:4]),
            .take_first_slice(take_first_slice[SLICE_W*index+:SLICE_W]),
            .take_frame_last (take_frame_last[index]),
            .take_field      (take_field[index]),
            .release_valid   (rd_release[index]),
            .release_buf     (rd_release_buf[2*index+:2]),
            .finish_valid    (finish_valid[index]),
            .finish_buf      (finish_buf[2*index+:2]),
            .req_valid       (req_valid[index]),
            .req_buf         (req_buf[2*index+:2]),
            .req_ce          (req_ce[MACROS*index+:MACROS]),
            .req_addr        (req_addr[RAM_ADDR_W*index+:RAM_ADDR_W]),
            .bank_rdata      (bank_rdata),
            .m_valid         (rd_valid[index]),
            .m_ready         (rd_ready[index]),
            .m_data          (rd_data[CORE_PAIRS*32*index+:CORE_PAIRS*32]),
            .m_tag           (rd_tag[CORE_SCAN_TAG_W*index+:CORE_SCAN_TAG_W])
        );
      end

    end else begin : g_two
      wire [RAM_ADDR_W*READERS-1:0] req_addr_low;
      wire [RAM_ADDR_W*READERS-1:0] req_addr_high;

      assign s_luma_ready = 1'b0;

      rsl_sbuf_wr #(
          .MAX_SLICE_MB(MAX_SLICE_MB)
      ) u_wr (
          .clk               (clk),
          .gclk              (gclk),
          .rst               (rst),
          .flush             (flush),
          .restart           (frame_start),
          .gate_en           (gate_en),
          .granted           (fill_granted),
          .cfg_chroma444     (cfg_chroma444),
          .cfg_slice_log2    (cfg_slice_log2),
          .cfg_interlaced    (cfg_interlaced),
          .idle              (wr_idle),
          .s_coef_valid      (s_coef_valid),
          .s_coef_ready      (s_coef_ready),
          .s_coef_data       (s_coef_data),
          .s_coef_col        (s_coef_col),
          .s_coef_tag        (s_coef_tag),
          .record_write      (record_write),
          .record_buf        (record_buf),
          .record_chroma444  (record_chroma444),
          .record_slice_log2 (record_slice_log2),
          .record_group_mbs  (record_group_mbs),
          .record_first_slice(record_first_slice),
          .record_frame_last (record_frame_last),
          .record_field      (record_field),
          .wr_valid          (wr_valid),
          .wr_buf            (wr_buf),
          .wr_ce             (wr_ce),
          .wr_addr           (wr_addr),
          .wr_data           (wr_data),
          .release_valid     (wr_release),
          .release_buf       (wr_release_buf)
      );

      for (index = 0; index < BUFFERS; index = index + 1) begin : g_bank
        localparam [1:0] BUF_INDEX = index;

        reg [MACROS-1:0] bank_wr_ce;
        reg [MACROS*READERS-1:0] bank_rd_ce;
        integer reader;

        // Pass on the requests aimed at this buffer
        always @(*) begin
          bank_wr_ce = (wr_valid && (wr_buf == BUF_INDEX)) ? wr_ce : {MACROS{1'b0}};
          for (reader = 0; reader < READERS; reader = reader + 1) begin
            bank_rd_ce[reader*MACROS+:MACROS] =
                (req_valid[reader] && (req_buf[2*reader+:2] == BUF_INDEX)) ?
                req_ce[reader*MACROS+:MACROS] : {MACROS{1'b0}};
          end
        end

        rsl_sbuf_bank #(
            .MAX_SLICE_MB(MAX_SLICE_MB)
        ) u_bank (
            .clk         (clk),
            .gclk        (gclk),
            .rst         (rst),
            .owner       (owner_reg[index]),
            .wr_ce       (bank_wr_ce),
            .wr_addr     (wr_addr),
            .wr_data     (wr_data),
            .rd_ce       (bank_rd_ce),
            .rd_addr_low (req_addr_low),
            .rd_addr_high(req_addr_high),
            .rdata       (bank_rdata[index*MACROS*32+:MACROS*32])
        );
      end

      for (index = 0; index < READERS; index = index + 1) begin : g_reader
        rsl_sbuf_rd #(
            .MAX_SLICE_MB(MAX_SLICE_MB),
            .ROUNDS      ((index < 2) ? PASS_ROUNDS : 1),
            .AHEAD_ROWS  ((index > 0) ? AHEAD_ROWS : 0)
        ) u_rd (
            .clk             (clk),
            .gclk            (gclk),
            .rst             (rst),
            .flush           (flush),
            .restart         (frame_start),
            .gate_en         (gate_en),
            .idle            (rd_idle[index]),
            .take_buf        (take_buf[2*index+:2]),
            .take_granted    (take_granted[index]),
            .take_chroma444  (take_chroma444[index]),
            .take_slice_log2 (take_slice_log2[2*index+:2]),
            .take_group_mbs  (take_group_mbs[4*index+:4]),
            .take_first_slice(take_first_slice[SLICE_W*index+:SLICE_W]),
            .take_frame_last (take_frame_last[index]),
            .take_field      (take_field[index]),
            .release_valid   (rd_release[index]),
            .release_buf     (rd_release_buf[2*index+:2]),
            .req_valid       (req_valid[index]),
            .req_buf         (req_buf[2*index+:2]),
            .req_ce          (req_ce[MACROS*index+:MACROS]),
            .req_addr_low    (req_addr_low[RAM_ADDR_W*index+:RAM_ADDR_W]),
            .req_addr_high   (req_addr_high[RAM_ADDR_W*index+:RAM_ADDR_W]),
            .bank_rdata      (bank_rdata),
            .m_valid         (rd_valid[index]),
            .m_ready         (rd_ready[index]),
            .m_data          (rd_data[8*32*index+:8*32]),
            .m_tag           (rd_tag[SCAN_TAG_W*index+:SCAN_TAG_W])
        );
      end
    end
  endgenerate

  // Reader ports
  assign m_coarse_valid = rd_valid[0];
  assign m_coarse_data = rd_data[0+:CORE_PAIRS*32];
  assign m_coarse_tag = rd_tag[0+:CORE_SCAN_TAG_W];
  assign m_fine_valid = rd_valid[1];
  assign m_fine_data = rd_data[CORE_PAIRS*32+:CORE_PAIRS*32];
  assign m_fine_tag = rd_tag[CORE_SCAN_TAG_W+:CORE_SCAN_TAG_W];
  assign m_code_valid = rd_valid[2];
  assign m_code_data = rd_data[2*CORE_PAIRS*32+:CORE_PAIRS*32];
  assign m_code_tag = rd_tag[2*CORE_SCAN_TAG_W+:CORE_SCAN_TAG_W];
  assign rd_ready = {m_code_ready, m_fine_ready, m_coarse_ready};

  // Idle once every buffer is free and nothing is in flight
  assign idle = wr_idle && (&rd_idle) && (owner_reg[0] == OWNER_FILL) &&
      (owner_reg[1] == OWNER_FILL) && (owner_reg[2] == OWNER_FILL) && (owner_reg[3] == OWNER_FILL);
  assign active = !idle || s_coef_valid || ((NUM_LANES == 3) && s_luma_valid);

endmodule
