// =============================================================================
// tb_err_ungated.sv : err testbench without clock gates
// =============================================================================

`timescale 1ns / 1ps

module tb_err_ungated;

  tb_err u_bench ();

endmodule
