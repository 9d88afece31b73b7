// =============================================================================
// tb_mon_ungated.sv : mon testbench without clock gates
// =============================================================================

`timescale 1ns / 1ps

module tb_mon_ungated;

  tb_mon u_bench ();

endmodule
