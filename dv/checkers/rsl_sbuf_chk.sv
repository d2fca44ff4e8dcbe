// Slice buffer checker

module rsl_sbuf_chk #(
    parameter int MACROS      = 12,
    parameter int SLICE_W     = 18,
    parameter int NUM_LANES   = 2,
    parameter int WORD_PAIRS  = 8,
    parameter int TAG_W       = 80,
    parameter int FIELD_BIT   = 77,
    parameter int WRITE_PORTS = 1,
    parameter int READ_MACROS = 8
) (
    input logic clk,
    input logic rst,
    input logic flush,
    input logic gate_en,
    input logic active,
    input logic idle,
    input logic frame_start,
    input logic cfg_chroma444,
    input logic cfg_interlaced,

    // Ports
    input logic              s_coef_valid,
    input logic              s_coef_ready,
    input logic [  8*32-1:0] s_coef_data,
    input logic [       2:0] s_coef_col,
    input logic [      31:0] s_coef_tag,
    input logic                       s_luma_valid,
    input logic                       s_luma_ready,
    input logic [             8*32-1:0] s_luma_data,
    input logic [                  2:0] s_luma_col,
    input logic [                 31:0] s_luma_tag,
    input logic [                  2:0] m_valid,
    input logic [                  2:0] m_ready,
    input logic [3*WORD_PAIRS*32-1:0] m_data,
    input logic [         3*TAG_W-1:0] m_tag,

    // Ownership and records
    input logic [          7:0] owner,
    input logic [4*SLICE_W-1:0] first_slice,
    input logic [       WRITE_PORTS-1:0] wr_valid,
    input logic [     2*WRITE_PORTS-1:0] wr_buf,
    input logic [WRITE_PORTS*MACROS-1:0] wr_ce,
    input logic                 wr_release,
    input logic [          1:0] wr_release_buf,
    input logic [          2:0] req_valid,
    input logic [          5:0] req_buf,
    input logic [ 3*MACROS-1:0] req_ce,
    input logic [          2:0] rd_release,
    input logic [          5:0] rd_release_buf
);

  typedef struct {
    int                 buffer;
    logic [SLICE_W-1:0] first_slice;
  } group_t;

  localparam int TAG_COMP = 0;

  logic         clear;
  logic   [2:0] next_col;
  logic   [2:0] next_luma_col;
  group_t       stage_queue[4] [$];
  int           stage_count[4];

  assign clear = rst || flush;

  // Producer holds its offer
  a_coef_hold :
  assert property (@(posedge clk) disable iff (clear) s_coef_valid && !s_coef_ready |=>
      s_coef_valid && $stable(
      s_coef_data
  ) && $stable(
      s_coef_col
  ) && $stable(
      s_coef_tag
  ));

  a_luma_hold :
  assert property (@(posedge clk) disable iff (clear) s_luma_valid && !s_luma_ready |=>
      s_luma_valid && $stable(
      s_luma_data
  ) && $stable(
      s_luma_col
  ) && $stable(
      s_luma_tag
  ));

  // Columns of a block pair arrive in order on each stream
  always @(posedge clk) begin
    if (clear) begin
      next_col <= 3'd0;
      next_luma_col <= 3'd0;
    end else begin
      if (s_coef_valid && s_coef_ready) begin
        a_coef_column : assert (s_coef_col == next_col);
        next_col <= s_coef_col + 3'd1;
      end
      if (s_luma_valid && s_luma_ready) begin
        a_luma_column : assert (s_luma_col == next_luma_col);
        next_luma_col <= s_luma_col + 3'd1;
      end
    end
  end

  // The luma stream carries luma pairs of 4:4:4 on three lanes only, and nothing on two
  if (NUM_LANES == 3) begin : g_luma
    a_luma_stream :
    assert property (@(posedge clk) disable iff (clear) s_luma_valid |->
        cfg_chroma444 && !s_luma_tag[TAG_COMP]);
  end else begin : g_no_luma
    a_luma_ready :
    assert property (@(posedge clk) !s_luma_ready);
  end

  // Nothing taken or offered in reset
  a_reset_ready :
  assert property (@(posedge clk) rst |-> !s_coef_ready && !s_luma_ready && m_valid == 3'b000);

  // Datapath clock runs whenever the unit is active
  a_gate_on_accept :
  assert property (@(posedge clk) disable iff (clear) (s_coef_valid && s_coef_ready) ||
      (s_luma_valid && s_luma_ready) |-> gate_en);
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (clear) idle |-> m_valid == 3'b000 && owner == 8'h00 &&
      active == (s_coef_valid || (NUM_LANES == 3 && s_luma_valid)));

  for (genvar port = 0; port < 3; port++) begin : g_port
    // Reader holds its beat until taken
    a_hold :
    assert property (@(posedge clk) disable iff (clear) m_valid[port] && !m_ready[port] |=>
        m_valid[port] && $stable(
        m_data[port*WORD_PAIRS*32+:WORD_PAIRS*32]
    ) && $stable(
        m_tag[port*TAG_W+:TAG_W]
    ));

    // Every beat carries the scan of its frame
    a_scan_frame :
    assert property (@(posedge clk) disable iff (clear) m_valid[port] && m_ready[port] |->
        m_tag[port*TAG_W+FIELD_BIT] == cfg_interlaced);

    // Reads only from a buffer the reader owns, all the RAMs of a read at a time, or none
    // on three lanes when the word takes only pairs of the row read before
    a_read_owner :
    assert property (@(posedge clk) disable iff (clear) req_valid[port] |->
        owner[2*req_buf[2*port+:2]+:2] == 2'(port + 1) && ($countones(
        req_ce[port*MACROS+:MACROS]
    ) == READ_MACROS || (NUM_LANES == 3 && req_ce[port*MACROS+:MACROS] == '0)));

    // Release only what it owns
    a_release_owner :
    assert property (@(posedge clk) disable iff (clear) rd_release[port] |->
        owner[2*rd_release_buf[2*port+:2]+:2] == 2'(port + 1));
  end

  // Writes only to a buffer in fill, each lane to its own macro
  for (genvar port = 0; port < WRITE_PORTS; port++) begin : g_write
    a_write_owner :
    assert property (@(posedge clk) disable iff (clear) wr_valid[port] |->
        owner[2*wr_buf[2*port+:2]+:2] == 2'd0 && $countones(
        wr_ce[port*MACROS+:MACROS]
    ) == 8);
  end

  // The two fill streams of three lanes never write one RAM in the same cycle
  if (WRITE_PORTS == 2) begin : g_write_pair
    a_write_apart :
    assert property (@(posedge clk) disable iff (clear) wr_valid == 2'b11 &&
        wr_buf[1:0] == wr_buf[3:2] |-> (wr_ce[0+:MACROS] & wr_ce[MACROS+:MACROS]) == '0);
  end
  a_write_release_owner :
  assert property (@(posedge clk) disable iff (clear) wr_release |->
      owner[2*wr_release_buf+:2] == 2'd0);

  for (genvar buffer = 0; buffer < 4; buffer++) begin : g_buffer
    // At most one port reaches the RAMs of a buffer in a cycle
    a_buffer_single :
    assert property (@(posedge clk) disable iff (clear) $countones(
        {
          |(wr_valid & {wr_buf[2*(WRITE_PORTS-1)+:2] == 2'(buffer), wr_buf[1:0] == 2'(buffer)}),
          req_valid[0] && req_buf[1:0] == 2'(buffer),
          req_valid[1] && req_buf[3:2] == 2'(buffer),
          req_valid[2] && req_buf[5:4] == 2'(buffer)
        }
    ) <= 1);

    // Stages take a buffer in order: fill, coarse, fine, coding
    a_owner_step :
    assert property (@(posedge clk) disable iff (clear) !$past(
        clear
    ) && owner[2*buffer+:2] != $past(
        owner[2*buffer+:2]
    ) |-> owner[2*buffer+:2] == $past(
        owner[2*buffer+:2]
    ) + 2'd1);
  end

  // A frame starts only on an idle unit and restarts every stage at buffer 0
  a_start_idle :
  assert property (@(posedge clk) disable iff (clear) frame_start |-> idle && !s_coef_ready &&
      !s_luma_ready);

  // Every group passes each stage once, in order, and group g of a frame uses buffer g mod 4
  always @(posedge clk) begin
    if (frame_start && !clear) begin
      for (int stage = 0; stage < 4; stage++) begin
        a_start_empty : assert (stage_queue[stage].size() == 0);
      end
    end
    if (clear || frame_start) begin
      for (int stage = 0; stage < 4; stage++) begin
        stage_queue[stage].delete();
        stage_count[stage] = 0;
      end
    end else begin
      if (wr_release) begin
        group_t group;
        a_fill_order : assert (wr_release_buf == 2'(stage_count[0]));
        group.buffer = wr_release_buf;
        group.first_slice = first_slice[SLICE_W*wr_release_buf+:SLICE_W];
        stage_queue[1].push_back(group);
        stage_count[0]++;
      end
      for (int stage = 1; stage < 4; stage++) begin
        if (rd_release[stage-1]) begin
          group_t group;
          a_group_known : assert (stage_queue[stage].size() != 0);
          if (stage_queue[stage].size() != 0) begin
            group = stage_queue[stage].pop_front();
            a_group_buffer : assert (group.buffer == int'(rd_release_buf[2*(stage-1)+:2]));
            a_group_record :
            assert (group.first_slice == first_slice[SLICE_W*group.buffer+:SLICE_W]);
            if (stage < 3) stage_queue[stage+1].push_back(group);
          end
          a_stage_order : assert (rd_release_buf[2*(stage-1)+:2] == 2'(stage_count[stage]));
          stage_count[stage]++;
        end
      end
    end
  end

endmodule

bind rsl_sbuf rsl_sbuf_chk #(
    .MACROS     (MACROS),
    .SLICE_W    (SLICE_W),
    .NUM_LANES  (NUM_LANES),
    .WORD_PAIRS (CORE_PAIRS),
    .TAG_W      (CORE_SCAN_TAG_W),
    .FIELD_BIT  (CORE_SCAN_FIELD),
    .WRITE_PORTS(WRITE_PORTS),
    .READ_MACROS((NUM_LANES == 3) ? 16 : 8)
) u_rsl_sbuf_chk (
    .clk(clk),
    .rst(rst),
    .flush(flush),
    .gate_en(gate_en),
    .active(active),
    .idle(idle),
    .frame_start(frame_start),
    .cfg_chroma444(cfg_chroma444),
    .cfg_interlaced(cfg_interlaced),
    .s_coef_valid(s_coef_valid),
    .s_coef_ready(s_coef_ready),
    .s_coef_data(s_coef_data),
    .s_coef_col(s_coef_col),
    .s_coef_tag(s_coef_tag),
    .s_luma_valid(s_luma_valid),
    .s_luma_ready(s_luma_ready),
    .s_luma_data(s_luma_data),
    .s_luma_col(s_luma_col),
    .s_luma_tag(s_luma_tag),
    .m_valid(rd_valid),
    .m_ready(rd_ready),
    .m_data(rd_data),
    .m_tag(rd_tag),
    .owner({owner_reg[3], owner_reg[2], owner_reg[1], owner_reg[0]}),
    .first_slice({first_slice_reg[3], first_slice_reg[2], first_slice_reg[1], first_slice_reg[0]}),
    .wr_valid(wr_valid),
    .wr_buf(wr_buf),
    .wr_ce(wr_ce),
    .wr_release(wr_release),
    .wr_release_buf(wr_release_buf),
    .req_valid(req_valid),
    .req_buf(req_buf),
    .req_ce(req_ce),
    .rd_release(rd_release),
    .rd_release_buf(rd_release_buf)
);
