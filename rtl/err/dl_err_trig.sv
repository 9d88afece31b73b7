// =============================================================================
// dl_err_trig.sv : cosine and sine of a phase index
// =============================================================================

module dl_err_trig (
    input  logic        [7:0] index,
    output logic signed [9:0] cosine,
    output logic signed [9:0] sine
);

  // ===========================================================================
  // Quarter-wave table, round(256 * sin(2*pi*k/256)) for k = 0..64
  // ===========================================================================
  function automatic logic signed [9:0] quarter_sine(input logic [6:0] k);
    unique case (k)
      7'd0: quarter_sine = 10'sd0;
      7'd1: quarter_sine = 10'sd6;
      7'd2: quarter_sine = 10'sd13;
      7'd3: quarter_sine = 10'sd19;
      7'd4: quarter_sine = 10'sd25;
      7'd5: quarter_sine = 10'sd31;
      7'd6: quarter_sine = 10'sd38;
      7'd7: quarter_sine = 10'sd44;
      7'd8: quarter_sine = 10'sd50;
      7'd9: quarter_sine = 10'sd56;
      7'd10: quarter_sine = 10'sd62;
      7'd11: quarter_sine = 10'sd68;
      7'd12: quarter_sine = 10'sd74;
      7'd13: quarter_sine = 10'sd80;
      7'd14: quarter_sine = 10'sd86;
      7'd15: quarter_sine = 10'sd92;
      7'd16: quarter_sine = 10'sd98;
      7'd17: quarter_sine = 10'sd104;
      7'd18: quarter_sine = 10'sd109;
      7'd19: quarter_sine = 10'sd115;
      7'd20: quarter_sine = 10'sd121;
      7'd21: quarter_sine = 10'sd126;
      7'd22: quarter_sine = 10'sd132;
      7'd23: quarter_sine = 10'sd137;
      7'd24: quarter_sine = 10'sd142;
      7'd25: quarter_sine = 10'sd147;
      7'd26: quarter_sine = 10'sd152;
      7'd27: quarter_sine = 10'sd157;
      7'd28: quarter_sine = 10'sd162;
      7'd29: quarter_sine = 10'sd167;
      7'd30: quarter_sine = 10'sd172;
      7'd31: quarter_sine = 10'sd177;
      7'd32: quarter_sine = 10'sd181;
      7'd33: quarter_sine = 10'sd185;
      7'd34: quarter_sine = 10'sd190;
      7'd35: quarter_sine = 10'sd194;
      7'd36: quarter_sine = 10'sd198;
      7'd37: quarter_sine = 10'sd202;
      7'd38: quarter_sine = 10'sd206;
      7'd39: quarter_sine = 10'sd209;
      7'd40: quarter_sine = 10'sd213;
      7'd41: quarter_sine = 10'sd216;
      7'd42: quarter_sine = 10'sd220;
      7'd43: quarter_sine = 10'sd223;
      7'd44: quarter_sine = 10'sd226;
      7'd45: quarter_sine = 10'sd229;
      7'd46: quarter_sine = 10'sd231;
      7'd47: quarter_sine = 10'sd234;
      7'd48: quarter_sine = 10'sd237;
      7'd49: quarter_sine = 10'sd239;
      7'd50: quarter_sine = 10'sd241;
      7'd51: quarter_sine = 10'sd243;
      7'd52: quarter_sine = 10'sd245;
      7'd53: quarter_sine = 10'sd247;
      7'd54: quarter_sine = 10'sd248;
      7'd55: quarter_sine = 10'sd250;
      7'd56: quarter_sine = 10'sd251;
      7'd57: quarter_sine = 10'sd252;
      7'd58: quarter_sine = 10'sd253;
      7'd59: quarter_sine = 10'sd254;
      7'd60: quarter_sine = 10'sd255;
      7'd61: quarter_sine = 10'sd255;
      7'd62: quarter_sine = 10'sd256;
      7'd63: quarter_sine = 10'sd256;
      7'd64: quarter_sine = 10'sd256;
      default: quarter_sine = 10'sd0;
    endcase
  endfunction

  // Sine over the full turn from quadrant symmetry
  function automatic logic signed [9:0] full_sine(input logic [7:0] k);
    logic [6:0] offset;
    offset = {1'b0, k[5:0]};
    unique case (k[7:6])
      2'd0: full_sine = quarter_sine(offset);
      2'd1: full_sine = quarter_sine(7'd64 - offset);
      2'd2: full_sine = -quarter_sine(offset);
      default: full_sine = -quarter_sine(7'd64 - offset);
    endcase
  endfunction

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign sine   = full_sine(index);
  assign cosine = full_sine(index + 8'd64);

endmodule
