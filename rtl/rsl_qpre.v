// Quantizer weighting, one beat of 16 coefficients
module rsl_qpre (
    input wire         clk,
    input wire         rst,
    input wire         flush,
    input wire         ce,
    input wire [511:0] cfg_matrix_y,
    input wire [511:0] cfg_matrix_c,

    // Coefficient pairs, lane l at bits [16*l +: 16], zigzag position of pair i at [6*i +: 6]
    input wire            s_valid,
    input wire [8*32-1:0] s_data,
    input wire [ 8*6-1:0] s_pos,
    input wire            s_chroma,

    // Weighted magnitude p of lane l at bits [19*l +: 19], sign in m_neg[l]
    output wire             m_valid,
    output wire [16*19-1:0] m_mag,
    output wire [     15:0] m_neg
);

  // Latency 3 cycles of ce

  localparam LANE_N = 16;
  localparam PAIR_N = 8;
  localparam COEF_W = 16;
  localparam ABS_W = 15;
  localparam WEIGHT_W = 8;
  localparam POS_W = 6;
  localparam MAG_W = 19;
  localparam RECIP_W = 17;
  localparam PRODUCT_W = ABS_W + RECIP_W;
  localparam WEIGHT_SHIFT = 12;

  reg  [                2:0] valid_reg;
  reg  [PAIR_N*WEIGHT_W-1:0] weight_reg;
  reg  [   LANE_N*ABS_W-1:0] abs1_reg;
  reg  [         LANE_N-1:0] neg1_reg;
  reg  [ PAIR_N*RECIP_W-1:0] recip_reg;
  reg  [   LANE_N*ABS_W-1:0] abs2_reg;
  reg  [         LANE_N-1:0] neg2_reg;
  reg  [   LANE_N*MAG_W-1:0] mag_reg;
  reg  [         LANE_N-1:0] neg3_reg;
  wire [ PAIR_N*RECIP_W-1:0] recip;

  // Raster index of a zigzag position
  function automatic [POS_W-1:0] zigzag_raster;
    input [POS_W-1:0] pos;
    begin
      case (pos)
        6'd0: zigzag_raster = 6'd0;
        6'd1: zigzag_raster = 6'd1;
        6'd2: zigzag_raster = 6'd8;
        6'd3: zigzag_raster = 6'd16;
        6'd4: zigzag_raster = 6'd9;
        6'd5: zigzag_raster = 6'd2;
        6'd6: zigzag_raster = 6'd3;
        6'd7: zigzag_raster = 6'd10;
        6'd8: zigzag_raster = 6'd17;
        6'd9: zigzag_raster = 6'd24;
        6'd10: zigzag_raster = 6'd32;
        6'd11: zigzag_raster = 6'd25;
        6'd12: zigzag_raster = 6'd18;
        6'd13: zigzag_raster = 6'd11;
        6'd14: zigzag_raster = 6'd4;
        6'd15: zigzag_raster = 6'd5;
        6'd16: zigzag_raster = 6'd12;
        6'd17: zigzag_raster = 6'd19;
        6'd18: zigzag_raster = 6'd26;
        6'd19: zigzag_raster = 6'd33;
        6'd20: zigzag_raster = 6'd40;
        6'd21: zigzag_raster = 6'd48;
        6'd22: zigzag_raster = 6'd41;
        6'd23: zigzag_raster = 6'd34;
        6'd24: zigzag_raster = 6'd27;
        6'd25: zigzag_raster = 6'd20;
        6'd26: zigzag_raster = 6'd13;
        6'd27: zigzag_raster = 6'd6;
        6'd28: zigzag_raster = 6'd7;
        6'd29: zigzag_raster = 6'd14;
        6'd30: zigzag_raster = 6'd21;
        6'd31: zigzag_raster = 6'd28;
        6'd32: zigzag_raster = 6'd35;
        6'd33: zigzag_raster = 6'd42;
        6'd34: zigzag_raster = 6'd49;
        6'd35: zigzag_raster = 6'd56;
        6'd36: zigzag_raster = 6'd57;
        6'd37: zigzag_raster = 6'd50;
        6'd38: zigzag_raster = 6'd43;
        6'd39: zigzag_raster = 6'd36;
        6'd40: zigzag_raster = 6'd29;
        6'd41: zigzag_raster = 6'd22;
        6'd42: zigzag_raster = 6'd15;
        6'd43: zigzag_raster = 6'd23;
        6'd44: zigzag_raster = 6'd30;
        6'd45: zigzag_raster = 6'd37;
        6'd46: zigzag_raster = 6'd44;
        6'd47: zigzag_raster = 6'd51;
        6'd48: zigzag_raster = 6'd58;
        6'd49: zigzag_raster = 6'd59;
        6'd50: zigzag_raster = 6'd52;
        6'd51: zigzag_raster = 6'd45;
        6'd52: zigzag_raster = 6'd38;
        6'd53: zigzag_raster = 6'd31;
        6'd54: zigzag_raster = 6'd39;
        6'd55: zigzag_raster = 6'd46;
        6'd56: zigzag_raster = 6'd53;
        6'd57: zigzag_raster = 6'd60;
        6'd58: zigzag_raster = 6'd61;
        6'd59: zigzag_raster = 6'd54;
        6'd60: zigzag_raster = 6'd47;
        6'd61: zigzag_raster = 6'd55;
        6'd62: zigzag_raster = 6'd62;
        default: zigzag_raster = 6'd63;
      endcase
    end
  endfunction

  // Track beats through the three stages
  always @(posedge clk) begin
    if (rst || flush) begin
      valid_reg <= 3'b000;
    end else if (ce) begin
      valid_reg <= {valid_reg[1:0], s_valid};
    end
  end

  // Select matrix entries and take magnitudes
  reg [PAIR_N*WEIGHT_W-1:0] weight_next;
  reg [LANE_N*ABS_W-1:0] abs_next;
  reg [LANE_N-1:0] neg_next;
  reg [POS_W-1:0] raster;
  reg [COEF_W-1:0] coef;
  // The magnitude of a coefficient in range needs 15 bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [COEF_W-1:0] coef_abs;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin : select_weights
    integer pair;
    integer lane;
    for (pair = 0; pair < PAIR_N; pair = pair + 1) begin
      raster = zigzag_raster(s_pos[POS_W*pair+:POS_W]);
      if (s_chroma) begin
        weight_next[WEIGHT_W*pair+:WEIGHT_W] = cfg_matrix_c[WEIGHT_W*raster+:WEIGHT_W];
      end else begin
        weight_next[WEIGHT_W*pair+:WEIGHT_W] = cfg_matrix_y[WEIGHT_W*raster+:WEIGHT_W];
      end
    end
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      coef = s_data[COEF_W*lane+:COEF_W];
      coef_abs = coef[COEF_W-1] ? -coef : coef;
      neg_next[lane] = coef[COEF_W-1];
      abs_next[ABS_W*lane+:ABS_W] = coef_abs[ABS_W-1:0];
    end
  end

  // Load the first two stages on every advance because valid_reg marks the beats
  always @(posedge clk) begin
    if (ce) begin
      weight_reg <= weight_next;
      abs1_reg   <= abs_next;
      neg1_reg   <= neg_next;
    end
  end

  // Look up the entry reciprocals
  genvar gpair;
  generate
    for (gpair = 0; gpair < PAIR_N; gpair = gpair + 1) begin : g_rom
      rsl_rw_rom u_rw_rom (
          .weight(weight_reg[WEIGHT_W*gpair+:WEIGHT_W]),
          .recip (recip[RECIP_W*gpair+:RECIP_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (ce) begin
      recip_reg <= recip;
      abs2_reg  <= abs1_reg;
      neg2_reg  <= neg1_reg;
    end
  end

  // Multiply by the entry reciprocal
  reg [LANE_N*MAG_W-1:0] mag_next;
  // The fraction bits and the always-zero top bit are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin : weigh
    integer lane;
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin
      product = abs2_reg[ABS_W*lane+:ABS_W] * recip_reg[RECIP_W*(lane/2)+:RECIP_W];
      mag_next[MAG_W*lane+:MAG_W] = product[WEIGHT_SHIFT+:MAG_W];
    end
  end

  // Hold the output between beats, because every multiplier behind it sees it
  always @(posedge clk) begin
    if (ce && valid_reg[1]) begin
      mag_reg  <= mag_next;
      neg3_reg <= neg2_reg;
    end
  end

  assign m_valid = valid_reg[2];
  assign m_mag   = mag_reg;
  assign m_neg   = neg3_reg;

endmodule
