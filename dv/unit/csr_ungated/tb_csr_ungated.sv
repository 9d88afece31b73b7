// =============================================================================
// tb_csr_ungated.sv : csr testbench without clock gates
// =============================================================================

module tb_csr_ungated;

  tb_csr u_bench ();

endmodule
