// =============================================================================
// tb_mon_regs_ungated.sv : mon register testbench without clock gates
// =============================================================================

`timescale 1ns / 1ps

module tb_mon_regs_ungated;

  tb_mon_regs u_bench ();

endmodule
