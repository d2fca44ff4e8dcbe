// Zigzag position of a raster index

module rsl_scan_pos (
    input  wire [5:0] raster,
    output reg  [5:0] position
);

  // Invert the zigzag order of the bitstream format
  always @(*) begin
    case (raster)
      6'd0: position = 6'd0;
      6'd1: position = 6'd1;
      6'd2: position = 6'd5;
      6'd3: position = 6'd6;
      6'd4: position = 6'd14;
      6'd5: position = 6'd15;
      6'd6: position = 6'd27;
      6'd7: position = 6'd28;
      6'd8: position = 6'd2;
      6'd9: position = 6'd4;
      6'd10: position = 6'd7;
      6'd11: position = 6'd13;
      6'd12: position = 6'd16;
      6'd13: position = 6'd26;
      6'd14: position = 6'd29;
      6'd15: position = 6'd42;
      6'd16: position = 6'd3;
      6'd17: position = 6'd8;
      6'd18: position = 6'd12;
      6'd19: position = 6'd17;
      6'd20: position = 6'd25;
      6'd21: position = 6'd30;
      6'd22: position = 6'd41;
      6'd23: position = 6'd43;
      6'd24: position = 6'd9;
      6'd25: position = 6'd11;
      6'd26: position = 6'd18;
      6'd27: position = 6'd24;
      6'd28: position = 6'd31;
      6'd29: position = 6'd40;
      6'd30: position = 6'd44;
      6'd31: position = 6'd53;
      6'd32: position = 6'd10;
      6'd33: position = 6'd19;
      6'd34: position = 6'd23;
      6'd35: position = 6'd32;
      6'd36: position = 6'd39;
      6'd37: position = 6'd45;
      6'd38: position = 6'd52;
      6'd39: position = 6'd54;
      6'd40: position = 6'd20;
      6'd41: position = 6'd22;
      6'd42: position = 6'd33;
      6'd43: position = 6'd38;
      6'd44: position = 6'd46;
      6'd45: position = 6'd51;
      6'd46: position = 6'd55;
      6'd47: position = 6'd60;
      6'd48: position = 6'd21;
      6'd49: position = 6'd34;
      6'd50: position = 6'd37;
      6'd51: position = 6'd47;
      6'd52: position = 6'd50;
      6'd53: position = 6'd56;
      6'd54: position = 6'd59;
      6'd55: position = 6'd61;
      6'd56: position = 6'd35;
      6'd57: position = 6'd36;
      6'd58: position = 6'd48;
      6'd59: position = 6'd49;
      6'd60: position = 6'd57;
      6'd61: position = 6'd58;
      6'd62: position = 6'd62;
      6'd63: position = 6'd63;
      default: position = 6'd0;
    endcase
  end

endmodule
