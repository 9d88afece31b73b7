// =============================================================================
// m47_gold.sv : tap count clamp of dl_mimo, gold side of mutant M47
// =============================================================================

module m47_clamp
  import dl_pkg::*;
#(
    localparam int TAP_IDX_W = $clog2(MAX_TAPS + 1),
    localparam int TAPS_MIN  = 8
) (
    input  logic [          4:0] requested,
    output logic [TAP_IDX_W-1:0] num_taps
);

  function automatic logic [TAP_IDX_W-1:0] clamp(input logic [4:0] value);
    if (value >= 5'(MAX_TAPS)) return TAP_IDX_W'(MAX_TAPS);
    else if (value < 5'(TAPS_MIN)) return TAP_IDX_W'(TAPS_MIN);
    else return TAP_IDX_W'({value[4:2], 2'b00});
  endfunction

  assign num_taps = clamp(requested);

endmodule
