// =============================================================================
// tb_err_lane.sv : dl_err format changes at a lane inside a block
// =============================================================================

`timescale 1ns / 1ps

module tb_err_lane;

  tb_err #(.LANE_RUNS(1'b1)) u_tb ();

endmodule
