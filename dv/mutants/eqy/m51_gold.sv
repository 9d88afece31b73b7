// =============================================================================
// m51_gold.sv : error rounding of dl_err, gold side of mutant M51
// =============================================================================

module m51_round
  import dl_pkg::*;
#(
    localparam int DEV_W     = 15,
    localparam int U_W       = SYM_W + DEV_W,
    localparam int TRIG_W    = 10,
    localparam int ROT_W     = U_W + TRIG_W,
    localparam int V_W       = ROT_W + 1,
    localparam int ERR_SHIFT = 18
) (
    input  logic [  V_W-1:0] value,
    output logic [ERR_W-1:0] result
);

  localparam logic signed [V_W-1:0] HALF = V_W'(1) <<< (ERR_SHIFT - 1);
  localparam int SCALED_W = V_W - ERR_SHIFT;
  localparam logic signed [SCALED_W-1:0] ERR_MAX = SCALED_W'((1 << (ERR_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] ERR_MIN = -SCALED_W'(1 << (ERR_W - 1));

  function automatic logic signed [ERR_W-1:0] round_sat(input logic signed [V_W-1:0] value);
    logic signed [SCALED_W-1:0] scaled;
    scaled = SCALED_W'((value + HALF) >>> ERR_SHIFT);
    if (scaled > ERR_MAX) return ERR_MAX[ERR_W-1:0];
    if (scaled < ERR_MIN) return ERR_MIN[ERR_W-1:0];
    return scaled[ERR_W-1:0];
  endfunction

  assign result = round_sat(value);

endmodule
