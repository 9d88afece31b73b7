// =============================================================================
// tb_interp_ungated.sv : interp testbench without clock gates
// =============================================================================

module tb_interp_ungated;

  tb_interp u_bench ();

endmodule
