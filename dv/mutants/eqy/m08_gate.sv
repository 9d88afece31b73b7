// =============================================================================
// m08_gate.sv : loop clip of dl_foe_det, gate side of mutant M08
// =============================================================================

module m08_clip
  import dl_pkg::*;
(
    input  logic signed [PHASE_W+17:0] value,
    output logic signed [PHASE_W+15:0] result
);

  localparam int FREQ_FRAC = 16;
  localparam int LOOP_W = PHASE_W + FREQ_FRAC;
  localparam int FREQ_MAX = 8191;
  localparam logic signed [LOOP_W+1:0] LIMIT = (LOOP_W + 2)'(FREQ_MAX * (1 << FREQ_FRAC));

  function automatic logic signed [LOOP_W-1:0] clip(input logic signed [LOOP_W+1:0] value);
    if (value > LIMIT) return LOOP_W'(LIMIT);
    if (value <= -LIMIT) return LOOP_W'(-LIMIT);
    return LOOP_W'(value);
  endfunction

  assign result = clip(value);

endmodule
