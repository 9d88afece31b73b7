// =============================================================================
// m37_gate.sv : LLR product and rounding of dl_demap_llr, gate side
// =============================================================================

module m37_sum
  import dl_pkg::*;
#(
    localparam int MAG_W  = SYM_W,
    localparam int RT_W   = 9,
    localparam int EXP_W  = 4,
    localparam int PROD_W = MAG_W + RT_W
) (
    input  logic signed [SYM_W-1:0] value,
    input  logic        [      5:0] frac,
    input  logic        [EXP_W-1:0] exponent,
    output logic        [ PROD_W:0] sum
);

  function automatic logic [63:0][RT_W-1:0] make_table();
    logic [63:0][RT_W-1:0] table_value;
    for (int f = 0; f < 64; f++) begin
      table_value[f] = RT_W'((2 * 16384 + 64 + f) / (2 * (64 + f)));
    end
    return table_value;
  endfunction

  localparam logic [63:0][RT_W-1:0] RECIP = make_table();

  function automatic logic [PROD_W:0] llr_sum(input logic signed [SYM_W-1:0] value,
                                              input logic [5:0] frac,
                                              input logic [EXP_W-1:0] exponent);
    logic [ MAG_W-1:0] mag;
    logic [PROD_W-1:0] prod;
    logic [  PROD_W:0] half;
    mag  = value[SYM_W-1] ? MAG_W'(-value) : MAG_W'(value);
    prod = PROD_W'(mag) * PROD_W'(RECIP[frac]);
    half = '0;
    if (exponent >= EXP_W'(2)) half = (PROD_W + 1)'(1) << (exponent - EXP_W'(2));
    return (PROD_W - 1)'(prod) + half;
  endfunction

  assign sum = llr_sum(value, frac, exponent);

endmodule
