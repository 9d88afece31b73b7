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

  localparam int GAIN_SHIFT = 2;
  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  // Three quarters of the exact sum or difference, saturated
  function automatic logic signed [ACC_W-1:0] mix(input logic signed [ACC_W-1:0] value,
                                                  input logic signed [ACC_W-1:0] other,
                                                  input logic subtract);
    logic signed [ACC_W:0] total;
    logic signed [ACC_W:0] scaled;
    total  = subtract ? (ACC_W + 1)'(value) - (ACC_W + 1)'(other) :
        (ACC_W + 1)'(value) + (ACC_W + 1)'(other);
    scaled = total - (total >>> GAIN_SHIFT);
    if (scaled > (ACC_W + 1)'(ACC_MAX)) return ACC_MAX;
    if (scaled < (ACC_W + 1)'(ACC_MIN)) return ACC_MIN;
    return scaled[ACC_W-1:0];
  endfunction

  // Rows times 3/4 [1, -1; 1, 1] or 3/4 [1, j; j, 1]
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
