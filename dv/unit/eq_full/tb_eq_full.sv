// =============================================================================
// tb_eq_full.sv : equalizer loop testbench on the full build
// =============================================================================

`timescale 1ns / 1ps

module tb_eq_full;

  tb_eq u_bench ();

endmodule
