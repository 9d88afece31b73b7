// =============================================================================
// tb_frame_ungated.sv : frame testbench without clock gates
// =============================================================================

module tb_frame_ungated;

  tb_frame u_bench ();

endmodule
