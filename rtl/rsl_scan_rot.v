// Bank rotation of a scan position

module rsl_scan_rot (
    input  wire [5:0] position,
    input  wire [2:0] pairs_low,
    output reg  [2:0] rotation
);

  localparam [2:0] PAIRS_MOD_0 = 3'd0;
  localparam [2:0] PAIRS_MOD_2 = 3'd2;
  localparam [2:0] PAIRS_MOD_4 = 3'd4;

  reg [2:0] row;
  reg [2:0] quad_rotation;
  reg [2:0] pair_rotation;

  // Look up the row of the position
  always @(*) begin
    case (position)
      6'd0: row = 3'd0;
      6'd1: row = 3'd0;
      6'd2: row = 3'd1;
      6'd3: row = 3'd2;
      6'd4: row = 3'd1;
      6'd5: row = 3'd0;
      6'd6: row = 3'd0;
      6'd7: row = 3'd1;
      6'd8: row = 3'd2;
      6'd9: row = 3'd3;
      6'd10: row = 3'd4;
      6'd11: row = 3'd3;
      6'd12: row = 3'd2;
      6'd13: row = 3'd1;
      6'd14: row = 3'd0;
      6'd15: row = 3'd0;
      6'd16: row = 3'd1;
      6'd17: row = 3'd2;
      6'd18: row = 3'd3;
      6'd19: row = 3'd4;
      6'd20: row = 3'd5;
      6'd21: row = 3'd6;
      6'd22: row = 3'd5;
      6'd23: row = 3'd4;
      6'd24: row = 3'd3;
      6'd25: row = 3'd2;
      6'd26: row = 3'd1;
      6'd27: row = 3'd0;
      6'd28: row = 3'd0;
      6'd29: row = 3'd1;
      6'd30: row = 3'd2;
      6'd31: row = 3'd3;
      6'd32: row = 3'd4;
      6'd33: row = 3'd5;
      6'd34: row = 3'd6;
      6'd35: row = 3'd7;
      6'd36: row = 3'd7;
      6'd37: row = 3'd6;
      6'd38: row = 3'd5;
      6'd39: row = 3'd4;
      6'd40: row = 3'd3;
      6'd41: row = 3'd2;
      6'd42: row = 3'd1;
      6'd43: row = 3'd2;
      6'd44: row = 3'd3;
      6'd45: row = 3'd4;
      6'd46: row = 3'd5;
      6'd47: row = 3'd6;
      6'd48: row = 3'd7;
      6'd49: row = 3'd7;
      6'd50: row = 3'd6;
      6'd51: row = 3'd5;
      6'd52: row = 3'd4;
      6'd53: row = 3'd3;
      6'd54: row = 3'd4;
      6'd55: row = 3'd5;
      6'd56: row = 3'd6;
      6'd57: row = 3'd7;
      6'd58: row = 3'd7;
      6'd59: row = 3'd6;
      6'd60: row = 3'd5;
      6'd61: row = 3'd6;
      6'd62: row = 3'd7;
      6'd63: row = 3'd7;
      default: row = 3'd0;
    endcase
  end

  // Look up the rotation of a run of four positions
  always @(*) begin
    case (position[5:2])
      4'd0: quad_rotation = 3'd0;
      4'd1: quad_rotation = 3'd3;
      4'd2: quad_rotation = 3'd7;
      4'd3: quad_rotation = 3'd4;
      4'd4: quad_rotation = 3'd6;
      4'd5: quad_rotation = 3'd5;
      4'd6: quad_rotation = 3'd5;
      4'd7: quad_rotation = 3'd7;
      4'd8: quad_rotation = 3'd4;
      4'd9: quad_rotation = 3'd6;
      4'd10: quad_rotation = 3'd6;
      4'd11: quad_rotation = 3'd5;
      4'd12: quad_rotation = 3'd7;
      4'd13: quad_rotation = 3'd4;
      4'd14: quad_rotation = 3'd0;
      4'd15: quad_rotation = 3'd3;
      default: quad_rotation = 3'd0;
    endcase
  end

  // Look up the rotation of a run of two positions
  always @(*) begin
    case (position[5:1])
      5'd0: pair_rotation = 3'd0;
      5'd1: pair_rotation = 3'd2;
      5'd2: pair_rotation = 3'd6;
      5'd3: pair_rotation = 3'd0;
      5'd4: pair_rotation = 3'd7;
      5'd5: pair_rotation = 3'd4;
      5'd6: pair_rotation = 3'd7;
      5'd7: pair_rotation = 3'd7;
      5'd8: pair_rotation = 3'd2;
      5'd9: pair_rotation = 3'd6;
      5'd10: pair_rotation = 3'd1;
      5'd11: pair_rotation = 3'd1;
      5'd12: pair_rotation = 3'd5;
      5'd13: pair_rotation = 3'd6;
      5'd14: pair_rotation = 3'd4;
      5'd15: pair_rotation = 3'd4;
      5'd16: pair_rotation = 3'd4;
      5'd17: pair_rotation = 3'd3;
      5'd18: pair_rotation = 3'd5;
      5'd19: pair_rotation = 3'd1;
      5'd20: pair_rotation = 3'd2;
      5'd21: pair_rotation = 3'd5;
      5'd22: pair_rotation = 3'd5;
      5'd23: pair_rotation = 3'd6;
      5'd24: pair_rotation = 3'd3;
      5'd25: pair_rotation = 3'd4;
      5'd26: pair_rotation = 3'd4;
      5'd27: pair_rotation = 3'd3;
      5'd28: pair_rotation = 3'd7;
      5'd29: pair_rotation = 3'd5;
      5'd30: pair_rotation = 3'd2;
      5'd31: pair_rotation = 3'd3;
      default: pair_rotation = 3'd0;
    endcase
  end

  // Pick the table for the pairs per position, modulo 8
  always @(*) begin
    case (pairs_low)
      PAIRS_MOD_0: rotation = row;
      PAIRS_MOD_2: rotation = quad_rotation;
      PAIRS_MOD_4: rotation = pair_rotation;
      default: rotation = 3'd0 - quad_rotation;
    endcase
  end

endmodule
