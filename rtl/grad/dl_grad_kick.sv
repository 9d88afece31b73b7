// =============================================================================
// dl_grad_kick.sv : row mix of the tap accumulators
// =============================================================================

module dl_grad_kick
  import dl_pkg::*;
(
    input  acc_bank_t acc,
    input  logic      complex_mix,
    output acc_bank_t kicked
);

  localparam int MIX_SHIFT = 2;
  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  function automatic logic signed [ACC_W-1:0] mix(input logic signed [ACC_W-1:0] value,
                                                  input logic signed [ACC_W-1:0] other,
                                                  input logic subtract);
    logic signed [ACC_W:0] part;
    logic signed [ACC_W:0] total;
    part  = (ACC_W + 1)'(other >>> MIX_SHIFT);
    total = subtract ? (ACC_W + 1)'(value) - part : (ACC_W + 1)'(value) + part;
    if (total > (ACC_W + 1)'(ACC_MAX)) return ACC_MAX;
    if (total < (ACC_W + 1)'(ACC_MIN)) return ACC_MIN;
    return total[ACC_W-1:0];
  endfunction

  // Rows times [1, -1/4; 1/4, 1] or [1, j/4; j/4, 1]
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        for (int m = 0; m < MAX_TAPS; m++) begin
          if (complex_mix) begin
            kicked[i][j][m].re = mix(acc[i][j][m].re, acc[1-i][j][m].im, 1'b1);
            kicked[i][j][m].im = mix(acc[i][j][m].im, acc[1-i][j][m].re, 1'b0);
          end else begin
            kicked[i][j][m].re = mix(acc[i][j][m].re, acc[1-i][j][m].re, i == 0);
            kicked[i][j][m].im = mix(acc[i][j][m].im, acc[1-i][j][m].im, i == 0);
          end
        end
      end
    end
  end

endmodule
