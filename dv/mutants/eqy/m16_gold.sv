// =============================================================================
// m16_gold.sv : FOE word update of dl_foe_det, gold side of mutant M16
// =============================================================================

module m16_word
  import dl_pkg::*;
#(
    localparam int                       FREQ_FRAC = 16,
    localparam int                       LOOP_W    = PHASE_W + FREQ_FRAC,
    localparam int                       FREQ_MAX  = 8191,
    localparam logic signed [LOOP_W+1:0] LIMIT     = (LOOP_W + 2)'(FREQ_MAX * (1 << FREQ_FRAC))
) (
    input  logic signed [LOOP_W+1:0] integ_sum,
    input  logic signed [  LOOP_W:0] word_step,
    output logic        [  LOOP_W:0] result
);

  function automatic logic signed [LOOP_W-1:0] clip(input logic signed [LOOP_W+1:0] value);
    if (value > LIMIT) return LOOP_W'(LIMIT);
    if (value < -LIMIT) return LOOP_W'(-LIMIT);
    return LOOP_W'(value);
  endfunction

  // The integrator holds 0 from reset or a clipped sum, so clip(integ_sum)
  // covers every value it can take
  function automatic logic [LOOP_W:0] word_next(input logic signed [LOOP_W+1:0] integ_in,
                                                input logic signed [LOOP_W:0] step_in);
    logic signed [LOOP_W-1:0] integ;
    logic signed [LOOP_W+1:0] word_sum;
    logic                     word_over;
    integ     = clip(integ_in);
    word_sum  = (LOOP_W + 2)'(integ) + (LOOP_W + 2)'(step_in);
    word_over = (word_sum > LIMIT) || (word_sum < -LIMIT);
    return {word_over, clip(word_sum)};
  endfunction

  assign result = word_next(integ_sum, word_step);

endmodule
