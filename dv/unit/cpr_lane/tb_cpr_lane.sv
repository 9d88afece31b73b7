// =============================================================================
// tb_cpr_lane.sv : dl_cpr format changes at a lane inside a block
// =============================================================================

`timescale 1ns / 1ps

module tb_cpr_lane;

  tb_cpr #(.LANE_RUNS(1'b1)) u_tb ();

endmodule
