// =============================================================================
// dl_ingress_iq.sv : IQ correction with one blind estimate per polarization
// =============================================================================

module dl_ingress_iq
  import dl_pkg::*;
  import dl_ingress_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     step,
    input  corr_t    corr_in  [POLS][LANES][RAILS],
    input  blk_set_t set_in,
    input  logic     zone_skip,
    output corr_t    corr_out [POLS][LANES][RAILS],
    output blk_set_t set_out,
    output iq_est_t  gain_est [POLS],
    output iq_est_t  phase_est[POLS]
);

  localparam int STEP_SHIFT_W = $clog2(16 + IQ_LANE_SHIFT);

  typedef logic signed [IQ_PROD_W-1:0] prod_t;
  typedef logic signed [IQ_GPROD_W-1:0] gprod_t;
  typedef logic signed [IQ_EST_W+1:0] gain_term_t;
  typedef logic signed [IQ_TERM_W-1:0] term_t;
  typedef logic signed [IQ_SUM_W-1:0] sum_t;
  typedef logic signed [IQ_ERR_W-1:0] err_t;
  typedef logic signed [IQ_ERR_W:0] acc_sum_t;
  typedef logic signed [IQ_SUM_W+IQ_ERR_SHL-1:0] err_wide_t;
  typedef logic [STEP_SHIFT_W-1:0] step_shift_t;

  localparam prod_t PROD_HALF = prod_t'(1) <<< (IQ_FRAC - 1);
  localparam gprod_t GPROD_HALF = gprod_t'(1) <<< (IQ_FRAC - 1);
  localparam gain_term_t UNITY = gain_term_t'(1) <<< IQ_FRAC;
  localparam err_wide_t ERR_MAX = err_wide_t'(2 ** (IQ_ERR_W - 1) - 1);
  localparam err_wide_t ERR_MIN = -err_wide_t'(2 ** (IQ_ERR_W - 1));
  localparam acc_sum_t ACC_MAX = acc_sum_t'(2 ** (IQ_ACC_W - 1) - 1);
  localparam acc_sum_t ACC_MIN = -acc_sum_t'(2 ** (IQ_ACC_W - 1));
  localparam gprod_t CORR_MAX = gprod_t'(2 ** (CORR_W - 1) - 1);
  localparam gprod_t CORR_MIN = -gprod_t'(2 ** (CORR_W - 1));
  localparam int N1 = (LANES + IQ_GROUP - 1) / IQ_GROUP;
  localparam int N2 = (N1 + IQ_GROUP - 1) / IQ_GROUP;

  // The lane sum is a fixed three-level tree and its mean is a shift
  if (LANES > IQ_MAX_LANES || (1 << IQ_LANE_SHIFT) != LANES) begin : g_lanes_check
    $error("dl_ingress_iq: LANES must be a power of two up to %0d", IQ_MAX_LANES);
  end

  // Estimates
  iq_acc_t    acc          [   POLS] [ ESTS];

  // Correction pipeline
  prod_t      phase_prod_q3[   POLS] [LANES];
  corr_t      i_q3         [   POLS] [LANES];
  corr_t      q_q3         [   POLS] [LANES];
  iq_est_t    gamma_q3     [   POLS] [LANES];
  corr_t      i_q4         [   POLS] [LANES];
  corr_t      q_q4         [   POLS] [LANES];
  gain_term_t factor_q4    [   POLS] [LANES];
  corr_t      i_q5         [   POLS] [LANES];
  gprod_t     gain_prod_q5 [   POLS] [LANES];
  corr_t      i_q6         [   POLS] [LANES];
  corr_t      q_q6         [   POLS] [LANES];
  blk_set_t   set_q3;
  blk_set_t   set_q4;
  blk_set_t   set_q5;
  blk_set_t   set_q6;

  // Estimation pipeline
  term_t      term_e1      [   POLS] [ ESTS] [      LANES];
  sum_t       term_pad     [   POLS] [ ESTS] [IQ_GROUP*N1];
  sum_t       tree1_e2     [   POLS] [ ESTS] [         N1];
  sum_t       tree1_pad    [   POLS] [ ESTS] [IQ_GROUP*N2];
  sum_t       tree2_e3     [   POLS] [ ESTS] [         N2];
  sum_t       tree2_pad    [   POLS] [ ESTS] [   IQ_GROUP];
  sum_t       total_e4     [   POLS] [ ESTS];
  err_t       step_e5      [   POLS] [ ESTS];
  blk_set_t   set_e1;
  blk_set_t   set_e2;
  blk_set_t   set_e3;
  // The estimator reads only the IQ fields of the block settings
  /* verilator lint_off UNUSEDSIGNAL */
  blk_set_t   set_e4;
  /* verilator lint_on UNUSEDSIGNAL */
  iq_set_t    set_e5;
  err_t       step_wait    [IQ_WAIT] [ POLS] [       ESTS];
  iq_set_t    set_wait     [IQ_WAIT];
  iq_set_t    set_update;

  // ===========================================================================
  // Stage 3: pick the correction and form phi * I
  // ===========================================================================
  // The stage registers load on the step, so their clock is gated
  logic       step_clk;

  dl_clkgate u_step_gate (
      .clk    (clk),
      .en     (step || !rst_n),
      .test_en(1'b0),
      .gclk   (step_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge step_clk) begin
    if (!rst_n) begin
      set_q3 <= '0;
      for (int p = 0; p < POLS; p++) begin
        for (int l = 0; l < LANES; l++) begin
          phase_prod_q3[p][l] <= '0;
          i_q3[p][l]          <= '0;
          q_q3[p][l]          <= '0;
          gamma_q3[p][l]      <= '0;
        end
      end
    end else if (step || CLOCK_GATING) begin
      set_q3 <= set_in;
      for (int p = 0; p < POLS; p++) begin
        for (int l = 0; l < LANES; l++) begin
          phase_prod_q3[p][l] <= prod_t'(pick(
              set_in.iq_en, set_in.iq_override, set_in.iq_phase[p], acc[p][EST_PHASE]
          )) * prod_t'(corr_in[p][l][RAIL_I]);
          i_q3[p][l] <= corr_in[p][l][RAIL_I];
          q_q3[p][l] <= corr_in[p][l][RAIL_Q];
          gamma_q3[p][l] <= pick(
              set_in.iq_en, set_in.iq_override, set_in.iq_gain[p], acc[p][EST_GAIN]
          );
        end
      end
    end
  end

  // ===========================================================================
  // Stages 4 to 6: phase term, then gain term
  // ===========================================================================
  always_ff @(posedge step_clk) begin
    if (!rst_n) begin
      set_q4 <= '0;
      set_q5 <= '0;
      set_q6 <= '0;
      for (int p = 0; p < POLS; p++) begin
        for (int l = 0; l < LANES; l++) begin
          i_q4[p][l]         <= '0;
          q_q4[p][l]         <= '0;
          factor_q4[p][l]    <= '0;
          i_q5[p][l]         <= '0;
          gain_prod_q5[p][l] <= '0;
          i_q6[p][l]         <= '0;
          q_q6[p][l]         <= '0;
        end
      end
    end else if (step || CLOCK_GATING) begin
      set_q4 <= set_q3;
      set_q5 <= set_q4;
      set_q6 <= set_q5;
      for (int p = 0; p < POLS; p++) begin
        for (int l = 0; l < LANES; l++) begin
          i_q4[p][l]         <= i_q3[p][l];
          q_q4[p][l]         <= phase_correct(q_q3[p][l], phase_prod_q3[p][l]);
          factor_q4[p][l]    <= UNITY + gain_term_t'(gamma_q3[p][l]);

          i_q5[p][l]         <= i_q4[p][l];
          gain_prod_q5[p][l] <= gprod_t'(factor_q4[p][l]) * gprod_t'(q_q4[p][l]);

          i_q6[p][l]         <= i_q5[p][l];
          q_q6[p][l]         <= gain_round(gain_prod_q5[p][l]);
        end
      end
    end
  end

  // ===========================================================================
  // Stage E1: power difference and I-Q correlation of every lane
  // ===========================================================================
  // The power difference is formed as (I + Q)(I - Q) to take one multiply.
  always_ff @(posedge step_clk) begin
    if (!rst_n) begin
      set_e1 <= '0;
      for (int p = 0; p < POLS; p++) begin
        for (int k = 0; k < ESTS; k++) begin
          for (int l = 0; l < LANES; l++) term_e1[p][k][l] <= '0;
        end
      end
    end else if (step || CLOCK_GATING) begin
      set_e1 <= set_q6;
      for (int p = 0; p < POLS; p++) begin
        for (int l = 0; l < LANES; l++) begin
          term_e1[p][EST_GAIN][l] <= term_t'(
              (term_t'(i_q6[p][l]) + term_t'(q_q6[p][l])) * (term_t'(i_q6[p][l]) - term_t'(q_q6[p][l]))
          );
          term_e1[p][EST_PHASE][l] <= term_t'(i_q6[p][l]) * term_t'(q_q6[p][l]);
        end
      end
    end
  end

  // ===========================================================================
  // Stages E2 to E4: lane sum in four-input adds
  // ===========================================================================
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < ESTS; k++) begin
        for (int i = 0; i < IQ_GROUP * N1; i++) begin
          term_pad[p][k][i] = (i < LANES) ? sum_t'(term_e1[p][k][i]) : '0;
        end
        for (int i = 0; i < IQ_GROUP * N2; i++) begin
          tree1_pad[p][k][i] = (i < N1) ? tree1_e2[p][k][i] : '0;
        end
        for (int i = 0; i < IQ_GROUP; i++) begin
          tree2_pad[p][k][i] = (i < N2) ? tree2_e3[p][k][i] : '0;
        end
      end
    end
  end

  always_ff @(posedge step_clk) begin
    if (!rst_n) begin
      set_e2 <= '0;
      set_e3 <= '0;
      set_e4 <= '0;
      for (int p = 0; p < POLS; p++) begin
        for (int k = 0; k < ESTS; k++) begin
          for (int g = 0; g < N1; g++) tree1_e2[p][k][g] <= '0;
          for (int g = 0; g < N2; g++) tree2_e3[p][k][g] <= '0;
          total_e4[p][k] <= '0;
        end
      end
    end else if (step || CLOCK_GATING) begin
      set_e2 <= set_e1;
      set_e3 <= set_e2;
      set_e4 <= set_e3;
      for (int p = 0; p < POLS; p++) begin
        for (int k = 0; k < ESTS; k++) begin
          for (int g = 0; g < N1; g++) begin
            tree1_e2[p][k][g] <= add4(
                term_pad[p][k][4*g],
                term_pad[p][k][4*g+1],
                term_pad[p][k][4*g+2],
                term_pad[p][k][4*g+3]
            );
          end
          for (int g = 0; g < N2; g++) begin
            tree2_e3[p][k][g] <= add4(
                tree1_pad[p][k][4*g],
                tree1_pad[p][k][4*g+1],
                tree1_pad[p][k][4*g+2],
                tree1_pad[p][k][4*g+3]
            );
          end
          total_e4[p][k] <= add4(
              tree2_pad[p][k][0], tree2_pad[p][k][1], tree2_pad[p][k][2], tree2_pad[p][k][3]
          );
        end
      end
    end
  end

  // ===========================================================================
  // Stage E5: scaled step
  // ===========================================================================
  always_ff @(posedge step_clk) begin
    if (!rst_n) begin
      set_e5 <= '0;
      for (int p = 0; p < POLS; p++) begin
        for (int k = 0; k < ESTS; k++) step_e5[p][k] <= '0;
      end
    end else if (step || CLOCK_GATING) begin
      set_e5.valid       <= set_e4.valid;
      set_e5.iq_en       <= set_e4.iq_en;
      set_e5.iq_freeze   <= set_e4.iq_freeze;
      set_e5.iq_override <= set_e4.iq_override;
      set_e5.iq_gain     <= set_e4.iq_gain;
      set_e5.iq_phase    <= set_e4.iq_phase;
      for (int p = 0; p < POLS; p++) begin
        for (int k = 0; k < ESTS; k++) begin
          step_e5[p][k] <= err_step(
              err_wide_t'(total_e4[p][k]),
              step_shift_t'(set_e4.iq_shift) + step_shift_t'(IQ_LANE_SHIFT)
          );
        end
      end
    end
  end

  // ===========================================================================
  // Stages E6 to E18: wait for the superframe flags of the block
  // ===========================================================================
  always_ff @(posedge step_clk) begin
    if (!rst_n) begin
      for (int w = 0; w < IQ_WAIT; w++) begin
        set_wait[w] <= '0;
        for (int p = 0; p < POLS; p++) begin
          for (int k = 0; k < ESTS; k++) step_wait[w][p][k] <= '0;
        end
      end
    end else if (step || CLOCK_GATING) begin
      set_wait[0]  <= set_e5;
      step_wait[0] <= step_e5;
      for (int w = 1; w < IQ_WAIT; w++) begin
        set_wait[w]  <= set_wait[w-1];
        step_wait[w] <= step_wait[w-1];
      end
    end
  end

  assign set_update = set_wait[IQ_WAIT-1];

  // ===========================================================================
  // Accumulators
  // ===========================================================================
  // A block near known symbols of the superframe leaves the blind estimate
  // alone, while an override still loads it.
  // The correction accumulators change only on an update
  logic acc_clk;

  dl_clkgate u_acc_gate (
      .clk    (clk),
      .en     ((step && set_update.valid && set_update.iq_en) || !rst_n),
      .test_en(1'b0),
      .gclk   (acc_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge acc_clk) begin
    if (!rst_n) begin
      for (int p = 0; p < POLS; p++) begin
        for (int k = 0; k < ESTS; k++) acc[p][k] <= '0;
      end
    end else if ((step && set_update.valid && set_update.iq_en) || CLOCK_GATING) begin
      for (int p = 0; p < POLS; p++) begin
        for (int k = 0; k < ESTS; k++) begin
          if (set_update.iq_override) begin
            acc[p][k] <= iq_acc_t
                '(iq_est_t'(override_value(set_update.iq_gain[p], set_update.iq_phase[p], k))) <<<
                IQ_ACC_SHR;
          end else if (!set_update.iq_freeze && !zone_skip) begin
            acc[p][k] <= sat_acc(acc_sum_t'(acc[p][k]) + acc_sum_t'(step_wait[IQ_WAIT-1][p][k]));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic iq_est_t pick(input logic en, input logic override, input iq_est_t fixed,
                                   input iq_acc_t estimate);
    if (!en) return '0;
    if (override) return fixed;
    return iq_est_t'(estimate >>> IQ_ACC_SHR);
  endfunction

  function automatic corr_t phase_correct(input corr_t q, input prod_t prod);
    prod_t  rounded;
    gprod_t diff;
    rounded = (prod + PROD_HALF) >>> IQ_FRAC;
    diff    = gprod_t'(q) - gprod_t'(rounded);
    return sat_corr(diff);
  endfunction

  function automatic corr_t gain_round(input gprod_t prod);
    gprod_t rounded;
    rounded = (prod + GPROD_HALF) >>> IQ_FRAC;
    return sat_corr(rounded);
  endfunction

  function automatic corr_t sat_corr(input gprod_t value);
    if (value > CORR_MAX) return corr_t'(CORR_MAX);
    if (value < CORR_MIN) return corr_t'(CORR_MIN);
    return corr_t'(value);
  endfunction

  function automatic sum_t add4(input sum_t a, input sum_t b, input sum_t c, input sum_t d);
    return (a + b) + (c + d);
  endfunction

  function automatic iq_est_t override_value(input iq_est_t gain, input iq_est_t phase,
                                             input int k);
    return (k == EST_GAIN) ? gain : phase;
  endfunction

  // The step is clipped to two bits above the accumulator, which cannot change
  // the saturated sum.
  function automatic err_t err_step(input err_wide_t value, input step_shift_t shift);
    err_wide_t scaled;
    scaled = (value <<< IQ_ERR_SHL) >>> shift;
    if (scaled > ERR_MAX) return err_t'(ERR_MAX);
    if (scaled < ERR_MIN) return err_t'(ERR_MIN);
    return err_t'(scaled);
  endfunction

  function automatic iq_acc_t sat_acc(input acc_sum_t value);
    if (value > ACC_MAX) return iq_acc_t'(ACC_MAX);
    if (value < ACC_MIN) return iq_acc_t'(ACC_MIN);
    return iq_acc_t'(value);
  endfunction

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int l = 0; l < LANES; l++) begin
        corr_out[p][l][RAIL_I] = i_q6[p][l];
        corr_out[p][l][RAIL_Q] = q_q6[p][l];
      end
      gain_est[p]  = iq_est_t'(acc[p][EST_GAIN] >>> IQ_ACC_SHR);
      phase_est[p] = iq_est_t'(acc[p][EST_PHASE] >>> IQ_ACC_SHR);
    end
  end

  assign set_out = set_q6;

endmodule
