// =============================================================================
// tb_foe_full.sv : dl_foe test on the full build
// =============================================================================

`timescale 1ns / 1ps

module tb_foe_full;

  // Two pilots in every payload block of 32 symbols
  tb_foe #(
      .BLOCKS(4400),
      .PERIOD(16),
      .GROUPS(12)
  ) u_bench ();

endmodule
