// =============================================================================
// m14_gold.sv : power widening of dl_foe_det, gold side of mutant M14
// =============================================================================

module m14_widen
  import dl_pkg::*;
#(
    localparam int PAIRS = 2 * SYMBOLS,
    localparam int SQ2_W = 17,
    localparam int SUM_W = SQ2_W + 6,
    localparam int GROUP = 4,
    localparam int N1    = (PAIRS + GROUP - 1) / GROUP
) (
    input  logic [   PAIRS-1:0][SQ2_W-1:0] pow_re,
    output logic [N1*GROUP-1:0][SUM_W-1:0] wide
);

  function automatic logic [N1*GROUP-1:0][SUM_W-1:0] widen(
      input logic [PAIRS-1:0][SQ2_W-1:0] value);
    logic [N1*GROUP-1:0][SUM_W-1:0] result;
    for (int i = 0; i < N1 * GROUP; i++) begin
      result[i] = (i < PAIRS) ? SUM_W'($signed(value[i])) : '0;
    end
    return result;
  endfunction

  assign wide = widen(pow_re);

endmodule
