// =============================================================================
// m19_gate.sv : symbol power of dl_err, gate side of mutant M19
// =============================================================================

module m19_power
  import dl_pkg::*;
#(
    localparam int SQ_W = 2 * SYM_W
) (
    input  sym_t          r,
    output logic [SQ_W:0] power
);

  // The squares stay unnamed so that they are not matched as cut points
  function automatic logic [SQ_W-1:0] square(input logic signed [SYM_W-1:0] value);
    return SQ_W'(value * value);
  endfunction

  assign power = (SQ_W - 1)'(square(r.re)) + (SQ_W + 1)'(square(r.im));

endmodule
