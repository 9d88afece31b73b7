// =============================================================================
// m19_gold.sv : symbol power of dl_err, gold side of mutant M19
// =============================================================================

module m19_power
  import dl_pkg::*;
#(
    localparam int SQ_W = 2 * SYM_W
) (
    input  sym_t          r,
    output logic [SQ_W:0] power
);

  // Stage-1 squares as dl_err writes them, unnamed so that they are not
  // matched as cut points
  function automatic logic [SQ_W-1:0] square_re(input sym_t value);
    return SQ_W'(value.re * value.re);
  endfunction

  function automatic logic [SQ_W-1:0] square_im(input sym_t value);
    return SQ_W'(value.im * value.im);
  endfunction

  assign power = (SQ_W + 1)'(square_re(r)) + (SQ_W + 1)'(square_im(r));

endmodule
