// =============================================================================
// tb_demap_ungated.sv : demap testbench without clock gates
// =============================================================================

module tb_demap_ungated;

  tb_demap u_bench ();

endmodule
