// =============================================================================
// tb_grad_sing_full.sv : singularity guard testbench on the full build
// =============================================================================

`timescale 1ns / 1ps

module tb_grad_sing_full;

  tb_grad_sing u_bench ();

endmodule
