// =============================================================================
// tb_eq_ungated.sv : equalizer loop testbench without clock gates
// =============================================================================

`timescale 1ns / 1ps

module tb_eq_ungated;

  tb_eq u_bench ();

endmodule
