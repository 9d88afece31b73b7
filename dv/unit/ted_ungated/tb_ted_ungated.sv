// =============================================================================
// tb_ted_ungated.sv : ted testbench without clock gates
// =============================================================================

module tb_ted_ungated;

  tb_ted u_bench ();

endmodule
