// =============================================================================
// m93_gate.sv : step saturation of dl_grad_corr, gate side of mutant M93
// =============================================================================

module m93_sat
  import dl_pkg::*;
#(
    localparam int BUILDS = 4,
    localparam int PROD_W = ERR_W + SMP_W + 1
) (
    input  logic signed [BUILDS-1:0][   31:0] value,
    output logic signed [BUILDS-1:0][ACC_W-1:0] result
);

  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  // Symbols per block of the formal, reduced, slice and full builds
  localparam int BUILD_SYMBOLS[BUILDS] = '{2, 4, 8, 32};

  for (genvar b = 0; b < BUILDS; b++) begin : g_build
    localparam int GRAD_W = PROD_W + $clog2(BUILD_SYMBOLS[b]);
    localparam int STEP_W = GRAD_W + 8;

    function automatic logic signed [ACC_W-1:0] sat_acc(input logic signed [STEP_W-1:0] value);
      if (value >= STEP_W'(ACC_MAX)) return ACC_MAX;
      if (value < STEP_W'(ACC_MIN)) return ACC_MIN;
      return value[ACC_W-1:0];
    endfunction

    assign result[b] = sat_acc(value[b][STEP_W-1:0]);
  end

endmodule
