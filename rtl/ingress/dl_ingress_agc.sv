// =============================================================================
// dl_ingress_agc.sv : common AGC gain, power loop and output register
// =============================================================================

module dl_ingress_agc
  import dl_pkg::*;
  import dl_ingress_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  step,
    input  corr_t                 corr_in [POLS][LANES][RAILS],
    input  blk_set_t              set_in,
    output smp_blk_t              data_out,
    output logic     [GAIN_W-1:0] gain_out,
    output logic                  mark_out,
    output logic     [GAIN_W-1:0] gain_now,
    output logic                  settled
);

  // Adder tree sizes, four terms per stage
  localparam int TREE_N0 = PWR_TERMS;
  localparam int TREE_N1 = (TREE_N0 + 3) / 4;
  localparam int TREE_N2 = (TREE_N1 + 3) / 4;
  localparam int TREE_N3 = (TREE_N2 + 3) / 4;
  localparam int TREE_N4 = (TREE_N3 + 3) / 4;

  typedef logic signed [AGC_PROD_W-1:0] prod_t;
  typedef logic signed [SMP_W-1:0] out_t;
  typedef logic [SQ_W-1:0] sq_t;
  typedef logic [PWR_SUM_W-1:0] pwr_sum_t;
  typedef logic [PWR_W-1:0] pwr_t;
  typedef logic signed [AGC_ERR_W-1:0] agc_err_t;
  typedef logic signed [AGC_ERR_W:0] acc_sum_t;
  typedef logic [AGC_ACC_W-1:0] agc_acc_t;
  typedef logic signed [PWR_W:0] pwr_diff_t;

  localparam prod_t PROD_HALF = prod_t'(1) <<< (GAIN_FRAC - 1);
  localparam prod_t OUT_MAX = prod_t'(2 ** (SMP_W - 1) - 1);
  localparam prod_t OUT_MIN = -prod_t'(2 ** (SMP_W - 1));
  localparam agc_acc_t ACC_RESET = agc_acc_t'(1) << (GAIN_FRAC + AGC_ACC_SHR);
  localparam acc_sum_t ACC_TOP = acc_sum_t'(2 ** AGC_ACC_W - 1);

  // Gain accumulator and settle counter
  agc_acc_t                gain_acc;
  logic     [SETTLE_W-1:0] settle_count;

  // Data pipeline
  prod_t                   prod_q11     [   POLS] [  LANES] [RAILS];
  out_t                    out_q12      [   POLS] [  LANES] [RAILS];
  out_t                    out_q13      [   POLS] [  LANES] [RAILS];
  out_t                    out_q14      [   POLS] [  LANES] [RAILS];
  logic     [  GAIN_W-1:0] gain_q11;
  logic     [  GAIN_W-1:0] gain_q12;
  logic     [  GAIN_W-1:0] gain_q13;
  logic     [  GAIN_W-1:0] gain_q14;
  blk_set_t                set_q11;
  blk_set_t                set_q12;
  logic                    mark_q13;
  logic                    mark_q14;

  // Measurement pipeline
  sq_t                     sq_m1        [TREE_N0];
  pwr_sum_t                tree_m       [    2:5] [TREE_N1];
  blk_set_t                set_m        [    1:5];
  logic     [  TARGET_W:0] tol_lo_m5;
  logic     [  TARGET_W:0] tol_hi_m5;
  pwr_t                    power;
  agc_err_t                err_m6;
  pwr_t                    power_filt;
  logic     [  TARGET_W:0] tol_lo_m6;
  logic     [  TARGET_W:0] tol_hi_m6;
  logic                    valid_m6;
  logic                    update_m6;

  if (TREE_N4 != 1) begin : g_tree_check
    $error("dl_ingress_agc: power tree needs more stages for LANES = %0d", LANES);
  end

  // ===========================================================================
  // Stages 11 to 14: gain, rounding, saturation, output delay
  // ===========================================================================
  // The stage registers load on the step, so their clock is gated
  logic step_clk;

  dl_clkgate u_step_gate (
      .clk    (clk),
      .en     (step || !rst_n),
      .test_en(1'b0),
      .gclk   (step_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge step_clk) begin
    if (!rst_n) begin
      set_q11  <= '0;
      set_q12  <= '0;
      gain_q11 <= '0;
      gain_q12 <= '0;
      gain_q13 <= '0;
      gain_q14 <= '0;
      mark_q13 <= 1'b0;
      mark_q14 <= 1'b0;
      for (int p = 0; p < POLS; p++) begin
        for (int l = 0; l < LANES; l++) begin
          for (int r = 0; r < RAILS; r++) begin
            prod_q11[p][l][r] <= '0;
            out_q12[p][l][r]  <= '0;
            out_q13[p][l][r]  <= '0;
            out_q14[p][l][r]  <= '0;
          end
        end
      end
    end else if (step || CLOCK_GATING) begin
      set_q11  <= set_in;
      set_q12  <= set_q11;
      gain_q11 <= set_in.valid ? gain_acc[AGC_ACC_W-1-:GAIN_W] : '0;
      gain_q12 <= gain_q11;
      gain_q13 <= gain_q12;
      gain_q14 <= gain_q13;
      mark_q13 <= set_q12.mark;
      mark_q14 <= mark_q13;
      for (int p = 0; p < POLS; p++) begin
        for (int l = 0; l < LANES; l++) begin
          for (int r = 0; r < RAILS; r++) begin
            prod_q11[p][l][r] <= prod_t'(corr_in[p][l][r])
                * prod_t'({1'b0, gain_acc[AGC_ACC_W-1-:GAIN_W]});
            out_q12[p][l][r] <= sat_out((prod_q11[p][l][r] + PROD_HALF) >>> GAIN_FRAC);
            out_q13[p][l][r] <= out_q12[p][l][r];
            out_q14[p][l][r] <= out_q13[p][l][r];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Power measurement: squares, then four terms per stage
  // ===========================================================================
  always_ff @(posedge step_clk) begin
    if (!rst_n) begin
      for (int i = 1; i <= 5; i++) set_m[i] <= '0;
      for (int i = 0; i < TREE_N0; i++) sq_m1[i] <= '0;
      for (int s = 2; s <= 5; s++) begin
        for (int i = 0; i < TREE_N1; i++) tree_m[s][i] <= '0;
      end
      tol_lo_m5 <= '0;
      tol_hi_m5 <= '0;
    end else if (step || CLOCK_GATING) begin
      set_m[1] <= set_q12;
      for (int i = 2; i <= 5; i++) set_m[i] <= set_m[i-1];

      for (int p = 0; p < POLS; p++) begin
        for (int l = 0; l < LANES; l++) begin
          for (int r = 0; r < RAILS; r++) begin
            sq_m1[(p*LANES+l)*RAILS+r] <= square(out_q12[p][l][r]);
          end
        end
      end

      for (int i = 0; i < TREE_N1; i++) begin
        tree_m[2][i] <= pwr_sum_t'(sq_m1[4*i]) + pwr_sum_t'(sq_m1[4*i+1])
            + pwr_sum_t'(sq_m1[4*i+2]) + pwr_sum_t'(sq_m1[4*i+3]);
      end
      for (int s = 3; s <= 5; s++) begin
        for (int i = 0; i < TREE_N1; i++) begin
          tree_m[s][i] <= (i < tree_size(s)) ? sum4(tree_m[s-1], tree_size(s - 1), i) : '0;
        end
      end

      tol_lo_m5 <= (TARGET_W + 1)'(set_m[4].agc_target)
          - (TARGET_W + 1)'(set_m[4].agc_target >> TOL_SHIFT);
      tol_hi_m5 <= (TARGET_W + 1)'(set_m[4].agc_target)
          + (TARGET_W + 1)'(set_m[4].agc_target >> TOL_SHIFT);
    end
  end

  // ===========================================================================
  // Loop error and gain update
  // ===========================================================================
  assign power = pwr_t'(tree_m[5][0] >> PWR_SHIFT);

  always_ff @(posedge step_clk) begin
    if (!rst_n) begin
      err_m6       <= '0;
      power_filt   <= '0;
      tol_lo_m6    <= '0;
      tol_hi_m6    <= '0;
      valid_m6     <= 1'b0;
      update_m6    <= 1'b0;
      gain_acc     <= ACC_RESET;
      settle_count <= '0;
    end else if (step || CLOCK_GATING) begin
      err_m6    <= agc_error(set_m[5].agc_target, power, set_m[5].agc_shift);
      tol_lo_m6 <= tol_lo_m5;
      tol_hi_m6 <= tol_hi_m5;
      valid_m6 <= set_m[5].valid;
      if (set_m[5].valid) begin
        power_filt <= pwr_t'(pwr_diff_t'({1'b0, power_filt})
            + ((pwr_diff_t'({1'b0, power}) - pwr_diff_t'({1'b0, power_filt})) >>> SETTLE_LEAK));
      end
      update_m6 <= set_m[5].valid && set_m[5].agc_run && !set_m[5].agc_freeze;

      if (update_m6) gain_acc <= clip_acc(acc_sum_t'({1'b0, gain_acc}) + acc_sum_t'(err_m6));

      if (valid_m6) begin
        if (power_filt < PWR_W'(tol_lo_m6) || power_filt > PWR_W'(tol_hi_m6)) settle_count <= '0;
        else if (settle_count != SETTLE_W'(SETTLE_BLOCKS)) settle_count <= settle_count + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic out_t sat_out(input prod_t value);
    if (value > OUT_MAX) return out_t'(OUT_MAX);
    if (value < OUT_MIN) return out_t'(OUT_MIN);
    return out_t'(value);
  endfunction

  function automatic sq_t square(input out_t value);
    return sq_t'((SQ_W + 1)'(value) * (SQ_W + 1)'(value));
  endfunction

  function automatic int tree_size(input int stage);
    case (stage)
      2: return TREE_N1;
      3: return TREE_N2;
      4: return TREE_N3;
      default: return TREE_N4;
    endcase
  endfunction

  function automatic pwr_sum_t sum4(input pwr_sum_t terms[TREE_N1], input int count, input int i);
    pwr_sum_t acc;
    acc = '0;
    for (int k = 0; k < 4; k++) begin
      if (4 * i + k < count) acc = acc + terms[4*i+k];
    end
    return acc;
  endfunction

  function automatic agc_err_t agc_error(input logic [TARGET_W-1:0] target, input pwr_t measured,
                                         input logic [3:0] shift);
    agc_err_t diff;
    diff = agc_err_t'({1'b0, target}) - agc_err_t'({1'b0, measured});
    return (diff <<< AGC_ERR_SHL) >>> shift;
  endfunction

  function automatic agc_acc_t clip_acc(input acc_sum_t value);
    if (value < 0) return '0;
    if (value > ACC_TOP) return agc_acc_t'(ACC_TOP);
    return agc_acc_t'(value);
  endfunction

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int l = 0; l < LANES; l++) begin
        data_out[p][l].re = out_q14[p][l][RAIL_I];
        data_out[p][l].im = out_q14[p][l][RAIL_Q];
      end
    end
  end

  assign gain_out = gain_q14;
  assign mark_out = mark_q14;
  assign gain_now = gain_acc[AGC_ACC_W-1-:GAIN_W];
  assign settled  = (settle_count == SETTLE_W'(SETTLE_BLOCKS));

endmodule
