// =============================================================================
// tb_ingress_ungated.sv : ingress testbench without clock gates
// =============================================================================

module tb_ingress_ungated;

  tb_ingress u_bench ();

endmodule
