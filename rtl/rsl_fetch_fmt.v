// Row beat formatting and edge replication

module rsl_fetch_fmt #(
    parameter RD_DATA_W = 256,
    parameter NUM_LANES = 2
) (
    input wire clk,
    input wire gclk,
    input wire rst,
    input wire clear,
    input wire cfg_depth12,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the three-lane build reads the chroma format here
    input wire cfg_chroma444,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire                                    s_op_valid,
    input wire                                    s_op_luma,
    input wire [                             1:0] s_op_half,
    input wire [                            15:0] s_op_mask,
    input wire [((RD_DATA_W >= 256) ? 4 : 3)-1:0] s_op_rep,
    input wire                                    s_op_left,
    input wire                                    s_op_push,
    input wire [                            31:0] s_op_tag,
    input wire [                            39:0] s_op_place,

    input wire [((RD_DATA_W == 512) ? 256 : RD_DATA_W)-1:0] y_data,
    input wire [((RD_DATA_W == 512) ? 256 : RD_DATA_W)-1:0] cb_data,
    input wire [((RD_DATA_W == 512) ? 256 : RD_DATA_W)-1:0] cr_data,

    output wire [                               1:0] pending,
    output wire                                      busy,
    output wire                                      m_push,
    output wire [((NUM_LANES == 3) ? 3 : 1)*192-1:0] m_data,
    output wire [                              31:0] m_tag,
    output wire [                              39:0] m_place
);

  localparam READ_SHIFT = (RD_DATA_W >= 256) ? 4 : 3;
  localparam WORD_W = (RD_DATA_W == 512) ? 256 : RD_DATA_W;
  localparam OP_W = 1 + 2 + 16 + READ_SHIFT + 1 + 32 + 40;
  localparam LANE_W = 8 * 12;

  reg  [           1:0] valid_reg;
  reg  [           1:0] push_reg;
  reg  [      OP_W-1:0] op_early_reg;
  reg  [      OP_W-1:0] op_late_reg;
  reg  [    LANE_W-1:0] lane0_hold_reg;

  wire [      OP_W-1:0] op_in;
  wire                  op_luma;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the 256-bit and 512-bit builds split a word into halves
  wire [           1:0] op_half;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          15:0] op_mask;
  wire [READ_SHIFT-1:0] op_rep;
  wire                  op_left;
  wire [          31:0] op_tag;
  wire [          39:0] op_place;
  wire [    WORD_W-1:0] lane_word      [0:1];
  wire [    LANE_W-1:0] lane_out       [0:1];
  wire [  2*LANE_W-1:0] line_out;

  assign op_in = {s_op_luma, s_op_half, s_op_mask, s_op_rep, s_op_left, s_op_tag, s_op_place};
  assign {op_luma, op_half, op_mask, op_rep, op_left, op_tag, op_place} = op_late_reg;

  assign pending = {1'b0, push_reg[0]} + {1'b0, push_reg[1]};
  assign busy = |valid_reg;

  // Track operations across the ring read
  always @(posedge clk) begin
    if (rst || clear) begin
      valid_reg <= 2'b00;
      push_reg  <= 2'b00;
    end else begin
      valid_reg <= {valid_reg[0], s_op_valid};
      push_reg  <= {push_reg[0], s_op_valid && s_op_push};
    end
  end

  always @(posedge gclk) begin
    if (s_op_valid) begin
      op_early_reg <= op_in;
    end
    if (valid_reg[0]) begin
      op_late_reg <= op_early_reg;
    end
  end

  assign lane_word[0] = op_luma ? y_data : cb_data;
  assign lane_word[1] = op_luma ? y_data : cr_data;

  // Pick the half, replicate the tail and scale to 12 bits
  genvar lane;
  genvar sample;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      wire [11:0] edge_sample;

      // Ignore the upper container bits
      assign edge_sample = lane_word[lane][op_rep*16+:12];

      for (sample = 0; sample < 8; sample = sample + 1) begin : g_sample
        wire [11:0] near_sample;
        wire [11:0] container;

        if (RD_DATA_W >= 256) begin : g_wide
          assign near_sample = op_half[lane] ? lane_word[lane][128+sample*16+:12] :
              lane_word[lane][sample*16+:12];
        end else begin : g_narrow
          assign near_sample = lane_word[lane][sample*16+:12];
        end

        assign container = op_mask[lane*8+sample] ? edge_sample : near_sample;
        assign lane_out[lane][sample*12+:12] = cfg_depth12 ? container : {container[9:0], 2'b00};
      end
    end
  endgenerate

  // Hold the left lane while the right word is read
  always @(posedge gclk) begin
    if (valid_reg[1] && op_left && !push_reg[1]) begin
      lane0_hold_reg <= lane_out[0];
    end
  end

  assign line_out = {lane_out[1], op_left ? lane_out[0] : lane0_hold_reg};

  // Add the Cb and Cr lines of the same macroblock line in 4:4:4 on three lanes. They share
  // the luma line's edge, because the three planes of 4:4:4 have one width.
  generate
    if (NUM_LANES == 3) begin : g_triple
      wire [  WORD_W-1:0] plane_word[1:2];
      wire [2*LANE_W-1:0] plane_line[1:2];

      assign plane_word[1] = cb_data;
      assign plane_word[2] = cr_data;

      for (lane = 1; lane < 3; lane = lane + 1) begin : g_plane
        wire [11:0] edge_sample;

        assign edge_sample = plane_word[lane][op_rep*16+:12];

        for (sample = 0; sample < 16; sample = sample + 1) begin : g_sample
          wire [11:0] container;

          assign container = op_mask[sample] ? edge_sample : plane_word[lane][sample*16+:12];
          assign plane_line[lane][sample*12+:12] = (cfg_chroma444 && op_luma) ?
              (cfg_depth12 ? container : {container[9:0], 2'b00}) : 12'd0;
        end
      end

      assign m_data = {plane_line[2], plane_line[1], line_out};

    end else begin : g_single
      assign m_data = line_out;
    end
  endgenerate

  assign m_push  = push_reg[1];
  assign m_tag   = op_tag;
  assign m_place = op_place;

endmodule
