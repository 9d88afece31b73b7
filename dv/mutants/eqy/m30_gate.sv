// =============================================================================
// m30_gate.sv : first CORDIC rotation of dl_cordic_vec, gate side
// =============================================================================

module m30_rotate
  import dl_pkg::*;
#(
    localparam int NORM_B = 16,
    localparam int ITERS  = 14,
    localparam int CW     = NORM_B + 4,
    localparam int STAGES = ITERS / 2
) (
    input  logic [STAGES-1:0][CW-1:0] x_in,
    input  logic [STAGES-1:0][CW-1:0] y_in,
    output logic [STAGES-1:0][CW-1:0] x_out
);

  function automatic logic signed [CW-1:0] rotate_x(input logic signed [CW-1:0] x,
                                                    input logic signed [CW-1:0] y, input int first);
    if (y >= 0) return x + (y >> first);
    return x - (y >>> first);
  endfunction

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    assign x_out[stage] = rotate_x(x_in[stage], y_in[stage], 2 * stage);
  end

endmodule
