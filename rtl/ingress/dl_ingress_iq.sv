// =============================================================================
// dl_ingress_iq.sv : per-lane blind IQ gain and phase correction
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
    output corr_t    corr_out [POLS][LANES][RAILS],
    output blk_set_t set_out,
    output iq_est_t  gain_est [POLS],
    output iq_est_t  phase_est[POLS]
);

  typedef logic signed [IQ_PROD_W-1:0] prod_t;
  typedef logic signed [IQ_GPROD_W-1:0] gprod_t;
  typedef logic signed [IQ_EST_W+1:0] gain_term_t;
  typedef logic signed [IQ_SQ_W-1:0] sq_t;
  typedef logic signed [IQ_ERR_W-1:0] err_t;
  typedef logic signed [IQ_ERR_W:0] acc_sum_t;
  typedef logic signed [IQ_SQ_W+IQ_ERR_SHL:0] err_wide_t;

  localparam prod_t PROD_HALF = prod_t'(1) <<< (IQ_FRAC - 1);
  localparam gprod_t GPROD_HALF = gprod_t'(1) <<< (IQ_FRAC - 1);
  localparam gain_term_t UNITY = gain_term_t'(1) <<< IQ_FRAC;
  localparam err_wide_t ERR_MAX = err_wide_t'(2 ** (IQ_ERR_W - 1) - 1);
  localparam err_wide_t ERR_MIN = -err_wide_t'(2 ** (IQ_ERR_W - 1));
  localparam acc_sum_t ACC_MAX = acc_sum_t'(2 ** (IQ_ACC_W - 1) - 1);
  localparam acc_sum_t ACC_MIN = -acc_sum_t'(2 ** (IQ_ACC_W - 1));
  localparam gprod_t CORR_MAX = gprod_t'(2 ** (CORR_W - 1) - 1);
  localparam gprod_t CORR_MIN = -gprod_t'(2 ** (CORR_W - 1));

  // Estimates
  iq_acc_t    acc_gain     [POLS][LANES];
  iq_acc_t    acc_phase    [POLS][LANES];

  // Correction pipeline
  prod_t      phase_prod_q3[POLS][LANES];
  corr_t      i_q3         [POLS][LANES];
  corr_t      q_q3         [POLS][LANES];
  iq_est_t    gamma_q3     [POLS][LANES];
  corr_t      i_q4         [POLS][LANES];
  corr_t      q_q4         [POLS][LANES];
  gain_term_t factor_q4    [POLS][LANES];
  corr_t      i_q5         [POLS][LANES];
  gprod_t     gain_prod_q5 [POLS][LANES];
  corr_t      i_q6         [POLS][LANES];
  corr_t      q_q6         [POLS][LANES];
  blk_set_t   set_q3;
  blk_set_t   set_q4;
  blk_set_t   set_q5;
  blk_set_t   set_q6;

  // Estimation pipeline
  sq_t        sq_i_e1      [POLS][LANES];
  sq_t        sq_q_e1      [POLS][LANES];
  sq_t        cross_e1     [POLS][LANES];
  err_t       err_gain_e2  [POLS][LANES];
  err_t       err_phase_e2 [POLS][LANES];
  blk_set_t   set_e1;
  // The estimator reads only the IQ fields of the block settings
  /* verilator lint_off UNUSEDSIGNAL */
  blk_set_t   set_e2;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Stage 3: pick the correction and form phi * I
  // ===========================================================================
  always_ff @(posedge clk) begin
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
    end else if (step) begin
      set_q3 <= set_in;
      for (int p = 0; p < POLS; p++) begin
        for (int l = 0; l < LANES; l++) begin
          phase_prod_q3[p][l] <= prod_t'(pick(
              set_in.iq_en, set_in.iq_override, set_in.iq_phase[p], acc_phase[p][l]
          )) * prod_t'(corr_in[p][l][RAIL_I]);
          i_q3[p][l] <= corr_in[p][l][RAIL_I];
          q_q3[p][l] <= corr_in[p][l][RAIL_Q];
          gamma_q3[p][l] <= pick(
              set_in.iq_en, set_in.iq_override, set_in.iq_gain[p], acc_gain[p][l]
          );
        end
      end
    end
  end

  // ===========================================================================
  // Stages 4 to 6: phase term, then gain term
  // ===========================================================================
  always_ff @(posedge clk) begin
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
    end else if (step) begin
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
  // Estimation: power difference and I-Q correlation of the output
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_e1 <= '0;
      set_e2 <= '0;
      for (int p = 0; p < POLS; p++) begin
        for (int l = 0; l < LANES; l++) begin
          sq_i_e1[p][l]      <= '0;
          sq_q_e1[p][l]      <= '0;
          cross_e1[p][l]     <= '0;
          err_gain_e2[p][l]  <= '0;
          err_phase_e2[p][l] <= '0;
          acc_gain[p][l]     <= '0;
          acc_phase[p][l]    <= '0;
        end
      end
    end else if (step) begin
      set_e1 <= set_q6;
      set_e2 <= set_e1;
      for (int p = 0; p < POLS; p++) begin
        for (int l = 0; l < LANES; l++) begin
          sq_i_e1[p][l] <= sq_t'(i_q6[p][l]) * sq_t'(i_q6[p][l]);
          sq_q_e1[p][l] <= sq_t'(q_q6[p][l]) * sq_t'(q_q6[p][l]);
          cross_e1[p][l] <= sq_t'(i_q6[p][l]) * sq_t'(q_q6[p][l]);

          err_gain_e2[p][l] <= err_step(
              err_wide_t'(sq_i_e1[p][l]) - err_wide_t'(sq_q_e1[p][l]), set_e1.iq_shift
          );
          err_phase_e2[p][l] <= err_step(err_wide_t'(cross_e1[p][l]), set_e1.iq_shift);

          if (set_e2.valid && set_e2.iq_en) begin
            if (set_e2.iq_override) begin
              acc_gain[p][l]  <= iq_acc_t'(iq_est_t'(set_e2.iq_gain[p])) <<< IQ_ACC_SHR;
              acc_phase[p][l] <= iq_acc_t'(iq_est_t'(set_e2.iq_phase[p])) <<< IQ_ACC_SHR;
            end else if (!set_e2.iq_freeze) begin
              acc_gain[p][l] <= sat_acc(acc_sum_t'(acc_gain[p][l]) + acc_sum_t'(err_gain_e2[p][l]));
              acc_phase[p][l] <= sat_acc(
                  acc_sum_t'(acc_phase[p][l]) + acc_sum_t'(err_phase_e2[p][l])
              );
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic iq_est_t pick(input logic en, input logic override, input iq_est_t fixed,
                                   input iq_acc_t acc);
    if (!en) return '0;
    if (override) return fixed;
    return iq_est_t'(acc >>> IQ_ACC_SHR);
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

  // The step is clipped to two bits above the accumulator, which cannot change
  // the saturated sum.
  function automatic err_t err_step(input err_wide_t value, input logic [3:0] shift);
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
      gain_est[p]  = iq_est_t'(acc_gain[p][0] >>> IQ_ACC_SHR);
      phase_est[p] = iq_est_t'(acc_phase[p][0] >>> IQ_ACC_SHR);
    end
  end

  assign set_out = set_q6;

endmodule
