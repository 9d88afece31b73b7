// =============================================================================
// tb_foe_ungated.sv : foe testbench without clock gates
// =============================================================================

`timescale 1ns / 1ps

module tb_foe_ungated;

  tb_foe u_bench ();

endmodule
