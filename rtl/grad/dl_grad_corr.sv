// =============================================================================
// dl_grad_corr.sv : pruned error correlation scaled to tap steps
// =============================================================================

module dl_grad_corr
  import dl_pkg::*;
#(
    parameter  int NORM_W = 10,
    localparam int WIN    = LANES + MAX_TAPS - 2
) (
    input  logic                                  clk,
    input  logic                                  step,
    input  err_t      [         1:0][SYMBOLS-1:0] error,
    input  smp_t      [         1:0][    WIN-1:0] window,
    input  logic      [ SYMBOLS-1:0]              lane_used,
    input  logic      [MAX_TAPS-1:0]              tap_used,
    input  logic      [  NORM_W-1:0]              norm,
    input  logic      [         4:0]              mu_shift,
    output acc_bank_t                             delta
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int PROD_W = ERR_W + SMP_W + 1;
  localparam int GRAD_W = PROD_W + $clog2(SYMBOLS);
  localparam int NORM_SHIFT = 11;
  localparam int NPROD_W = GRAD_W + NORM_W;
  localparam int STEP_W = GRAD_W + 8;
  localparam int TAP_LSB = 14;
  localparam int TREE_LAT = tree_latency(SYMBOLS);

  // ===========================================================================
  // Stage 1: error
  // ===========================================================================
  err_t [1:0][SYMBOLS-1:0] e1;

  always_ff @(posedge clk) begin
    if (step) e1 <= error;
  end

  // ===========================================================================
  // Stage 2: error times conjugate sample, summed in groups of four lanes
  // ===========================================================================
  // Each product e·conj(x) uses three real products (integer Gauss form):
  //   k1 = er·(xr - xi), k2 = xr·(ei - er), k3 = xi·(er + ei)
  //   re = k1 + k3,      im = k1 + k2
  // The three are summed over the lanes separately and recombined after the
  // adder tree. Pruned lanes and taps have both operands forced to zero.
  localparam int PRE_E_W = ERR_W + 1;
  localparam int PRE_X_W = SMP_W + 1;
  localparam int GROUPS = (SYMBOLS + 3) / 4;
  localparam int GROUP_W = PROD_W + 2;

  if (tree_latency(GROUPS) + 1 != TREE_LAT) begin : g_group_check
    $error("dl_grad_corr lane groups do not match the gradient tree");
  end

  typedef struct packed {
    logic signed [PRE_E_W-1:0] plus;
    logic signed [PRE_E_W-1:0] minus;
    logic signed [ERR_W-1:0]   re;
  } err_op_t;

  typedef struct packed {
    logic signed [PRE_X_W-1:0] minus;
    logic signed [SMP_W-1:0]   im;
    logic signed [SMP_W-1:0]   re;
  } smp_op_t;

  logic signed [1:0][1:0][MAX_TAPS-1:0][GROUPS-1:0][GROUP_W-1:0] part_k1;
  logic signed [1:0][1:0][MAX_TAPS-1:0][GROUPS-1:0][GROUP_W-1:0] part_k2;
  logic signed [1:0][1:0][MAX_TAPS-1:0][GROUPS-1:0][GROUP_W-1:0] part_k3;

  smp_op_t [1:0][WIN-1:0] window_op;
  err_op_t [1:0][SYMBOLS-1:0] error_op;
  smp_op_t [1:0][MAX_TAPS-1:0][SYMBOLS-1:0] sample_op;

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      for (int w = 0; w < WIN; w++) begin
        window_op[j][w].re = window[j][w].re;
        window_op[j][w].im = window[j][w].im;
        window_op[j][w].minus = PRE_X_W'(window[j][w].re) - PRE_X_W'(window[j][w].im);
      end
    end
  end

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      for (int i = 0; i < 2; i++) begin
        if (lane_used[n]) begin
          error_op[i][n].re = e1[i][n].re;
          error_op[i][n].minus = PRE_E_W'(e1[i][n].im) - PRE_E_W'(e1[i][n].re);
          error_op[i][n].plus = PRE_E_W'(e1[i][n].re) + PRE_E_W'(e1[i][n].im);
        end else begin
          error_op[i][n] = '0;
        end
      end
      for (int j = 0; j < 2; j++) begin
        for (int m = 0; m < MAX_TAPS; m++) begin
          if (lane_used[n] && tap_used[m]) sample_op[j][m][n] = window_op[j][2*n+MAX_TAPS-1-m];
          else sample_op[j][m][n] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          for (int m = 0; m < MAX_TAPS; m++) begin
            for (int g = 0; g < GROUPS; g++) begin
              logic signed [GROUP_W-1:0] group_k1;
              logic signed [GROUP_W-1:0] group_k2;
              logic signed [GROUP_W-1:0] group_k3;

              group_k1 = '0;
              group_k2 = '0;
              group_k3 = '0;
              for (int n = 4 * g; n < 4 * g + 4 && n < SYMBOLS; n++) begin
                group_k1 = group_k1 + GROUP_W'(error_op[i][n].re * sample_op[j][m][n].minus);
                group_k2 = group_k2 + GROUP_W'(error_op[i][n].minus * sample_op[j][m][n].re);
                group_k3 = group_k3 + GROUP_W'(error_op[i][n].plus * sample_op[j][m][n].im);
              end
              part_k1[i][j][m][g] <= group_k1;
              part_k2[i][j][m][g] <= group_k2;
              part_k3[i][j][m][g] <= group_k3;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Gradient sums over the block
  // ===========================================================================
  logic signed [1:0][1:0][MAX_TAPS-1:0][GRAD_W-1:0] grad_re;
  logic signed [1:0][1:0][MAX_TAPS-1:0][GRAD_W-1:0] grad_im;

  for (genvar i = 0; i < 2; i++) begin : g_out
    for (genvar j = 0; j < 2; j++) begin : g_in
      for (genvar m = 0; m < MAX_TAPS; m++) begin : g_tap
        logic signed [GRAD_W-1:0] sum_k1;
        logic signed [GRAD_W-1:0] sum_k2;
        logic signed [GRAD_W-1:0] sum_k3;

        // One group is already the whole sum
        if (GROUPS == 1) begin : g_direct
          assign sum_k1 = GRAD_W'(part_k1[i][j][m][0]);
          assign sum_k2 = GRAD_W'(part_k2[i][j][m][0]);
          assign sum_k3 = GRAD_W'(part_k3[i][j][m][0]);
        end else begin : g_tree
          dl_mimo_tree #(
              .NUM  (GROUPS),
              .IN_W (GROUP_W),
              .OUT_W(GRAD_W)
          ) u_tree_k1 (
              .clk  (clk),
              .step (step),
              .terms(part_k1[i][j][m]),
              .sum  (sum_k1)
          );

          dl_mimo_tree #(
              .NUM  (GROUPS),
              .IN_W (GROUP_W),
              .OUT_W(GRAD_W)
          ) u_tree_k2 (
              .clk  (clk),
              .step (step),
              .terms(part_k2[i][j][m]),
              .sum  (sum_k2)
          );

          dl_mimo_tree #(
              .NUM  (GROUPS),
              .IN_W (GROUP_W),
              .OUT_W(GRAD_W)
          ) u_tree_k3 (
              .clk  (clk),
              .step (step),
              .terms(part_k3[i][j][m]),
              .sum  (sum_k3)
          );
        end

        // The sums wrap in GRAD_W bits, which is exact because re and im fit
        always_ff @(posedge clk) begin
          if (step) begin
            grad_re[i][j][m] <= sum_k1 + sum_k3;
            grad_im[i][j][m] <= sum_k1 + sum_k2;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Normalization to one position
  // ===========================================================================
  logic signed [1:0][1:0][MAX_TAPS-1:0][NPROD_W-1:0] norm_re;
  logic signed [1:0][1:0][MAX_TAPS-1:0][NPROD_W-1:0] norm_im;

  always_ff @(posedge clk) begin
    if (step) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          for (int m = 0; m < MAX_TAPS; m++) begin
            norm_re[i][j][m] <= NPROD_W'($signed(grad_re[i][j][m]) * $signed({1'b0, norm}));
            norm_im[i][j][m] <= NPROD_W'($signed(grad_im[i][j][m]) * $signed({1'b0, norm}));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Step scaling to accumulator units
  // ===========================================================================
  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  function automatic logic signed [ACC_W-1:0] sat_acc(input logic signed [STEP_W-1:0] value);
    if (value > STEP_W'(ACC_MAX)) return ACC_MAX;
    if (value < STEP_W'(ACC_MIN)) return ACC_MIN;
    return value[ACC_W-1:0];
  endfunction

  function automatic logic signed [ACC_W-1:0] scale(input logic signed [NPROD_W-1:0] value,
                                                    input logic [4:0] mu);
    logic signed [NPROD_W-1:0] biased;
    logic signed [ STEP_W-1:0] grad;
    logic signed [ STEP_W-1:0] shifted;
    biased = value + (NPROD_W'(1) <<< (NORM_SHIFT - 1));
    grad   = STEP_W'(biased >>> NORM_SHIFT);
    if (mu <= 5'(TAP_LSB)) shifted = grad <<< (5'(TAP_LSB) - mu);
    else shifted = (grad + (STEP_W'(1) <<< (mu - 5'(TAP_LSB + 1)))) >>> (mu - 5'(TAP_LSB));
    return sat_acc(shifted);
  endfunction

  always_ff @(posedge clk) begin
    if (step) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          for (int m = 0; m < MAX_TAPS; m++) begin
            delta[i][j][m].re <= scale(norm_re[i][j][m], mu_shift);
            delta[i][j][m].im <= scale(norm_im[i][j][m], mu_shift);
          end
        end
      end
    end
  end
endmodule
