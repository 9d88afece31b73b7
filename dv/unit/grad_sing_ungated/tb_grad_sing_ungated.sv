// =============================================================================
// tb_grad_sing_ungated.sv : singularity guard testbench without clock gates
// =============================================================================

`timescale 1ns / 1ps

module tb_grad_sing_ungated;

  tb_grad_sing u_bench ();

endmodule
