// =============================================================================
// tb_cpr_ungated.sv : cpr testbench without clock gates
// =============================================================================

`timescale 1ns / 1ps

module tb_cpr_ungated;

  tb_cpr u_bench ();

endmodule
