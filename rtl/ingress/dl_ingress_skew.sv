// =============================================================================
// dl_ingress_skew.sv : X/Y skew by lane shift and fractional delay
// =============================================================================

module dl_ingress_skew
  import dl_pkg::*;
  import dl_ingress_pkg::*;
  import dl_ingress_coef_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     step,
    input  corr_t    corr_in [POLS][LANES][RAILS],
    input  blk_set_t set_in,
    output corr_t    corr_out[POLS][LANES][RAILS],
    output blk_set_t set_out
);

  localparam int VWIN = SKEW_HIST_V + LANES;
  localparam int UWIN = SKEW_HIST_U + LANES;

  typedef logic signed [FIR_PROD_W-1:0] fir_prod_t;
  typedef logic signed [FIR_SUM_W-1:0] fir_sum_t;
  typedef logic [$clog2(SKEW_PHASES)-1:0] phase_t;

  localparam fir_sum_t FIR_HALF = fir_sum_t'(1) <<< (COEF_FRAC - 1);
  localparam fir_sum_t CORR_MAX = fir_sum_t'(2 ** (CORR_W - 1) - 1);
  localparam fir_sum_t CORR_MIN = -fir_sum_t'(2 ** (CORR_W - 1));

  // Split of the skew setting
  logic signed [     SKEW_W-1:0] skew_clip;
  logic        [     SKEW_W-2:0] skew_abs;
  logic        [SKEW_QSEL_W-1:0] shift_int;
  phase_t                        shift_frac;
  logic                          lag_pol;

  // Windows with history
  corr_t                         v_hist     [     POLS] [SKEW_HIST_V] [    RAILS];
  corr_t                         v_win      [     POLS] [       VWIN] [    RAILS];
  corr_t                         u_hist     [     POLS] [SKEW_HIST_U] [    RAILS];
  corr_t                         u_win      [     POLS] [       UWIN] [    RAILS];

  // Pipeline
  corr_t                         u_q7       [     POLS] [      LANES] [    RAILS];
  coef_t                         coef_q7    [SKEW_TAPS];
  logic                          lag_q7;
  fir_prod_t                     prod_q8    [    LANES] [      RAILS] [SKEW_TAPS];
  corr_t                         lead_q8    [    LANES] [      RAILS];
  logic                          lag_q8;
  fir_sum_t                      sum_q9     [    LANES] [      RAILS] [        2];
  corr_t                         lead_q9    [    LANES] [      RAILS];
  logic                          lag_q9;
  corr_t                         out_q10    [     POLS] [      LANES] [    RAILS];
  blk_set_t                      set_q7;
  blk_set_t                      set_q8;
  blk_set_t                      set_q9;
  blk_set_t                      set_q10;

  // ===========================================================================
  // Skew split
  // ===========================================================================
  always_comb begin
    if (set_in.skew > SKEW_W'(SKEW_LIMIT)) skew_clip = SKEW_W'(SKEW_LIMIT);
    else if (set_in.skew < -SKEW_W'(SKEW_LIMIT)) skew_clip = -SKEW_W'(SKEW_LIMIT);
    else skew_clip = set_in.skew;

    skew_abs   = skew_clip[SKEW_W-1] ? (SKEW_W - 1)'(-skew_clip) : skew_clip[SKEW_W-2:0];
    shift_int  = SKEW_QSEL_W'(skew_abs >> $clog2(SKEW_PHASES));
    shift_frac = skew_abs[$clog2(SKEW_PHASES)-1:0];
    lag_pol    = skew_clip[SKEW_W-1] ? 1'(POL_X) : 1'(POL_Y);
  end

  // ===========================================================================
  // Windows
  // ===========================================================================
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int r = 0; r < RAILS; r++) begin
        for (int i = 0; i < SKEW_HIST_V; i++) v_win[p][i][r] = v_hist[p][i][r];
        for (int l = 0; l < LANES; l++) v_win[p][SKEW_HIST_V+l][r] = corr_in[p][l][r];
        for (int i = 0; i < SKEW_HIST_U; i++) u_win[p][i][r] = u_hist[p][i][r];
        for (int l = 0; l < LANES; l++) u_win[p][SKEW_HIST_U+l][r] = u_q7[p][l][r];
      end
    end
  end

  // ===========================================================================
  // Stage 7: integer shift of the lagging polarization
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
      set_q7 <= '0;
      lag_q7 <= 1'(POL_Y);
      for (int k = 0; k < SKEW_TAPS; k++) coef_q7[k] <= '0;
      for (int p = 0; p < POLS; p++) begin
        for (int r = 0; r < RAILS; r++) begin
          for (int i = 0; i < SKEW_HIST_V; i++) v_hist[p][i][r] <= '0;
          for (int l = 0; l < LANES; l++) u_q7[p][l][r] <= '0;
        end
      end
    end else if (step || CLOCK_GATING) begin
      set_q7 <= set_in;
      lag_q7 <= lag_pol;
      for (int k = 0; k < SKEW_TAPS; k++) coef_q7[k] <= SKEW_COEF[shift_frac][k];
      for (int p = 0; p < POLS; p++) begin
        for (int r = 0; r < RAILS; r++) begin
          for (int i = 0; i < SKEW_HIST_V; i++) v_hist[p][i][r] <= v_win[p][LANES+i][r];
          for (int l = 0; l < LANES; l++) begin
            if (1'(p) == lag_pol) u_q7[p][l][r] <= v_win[p][SKEW_HIST_V+l-int'(shift_int)][r];
            else u_q7[p][l][r] <= v_win[p][SKEW_HIST_V+l][r];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 8: fractional-delay products
  // ===========================================================================
  always_ff @(posedge step_clk) begin
    if (!rst_n) begin
      set_q8 <= '0;
      lag_q8 <= 1'(POL_Y);
      for (int p = 0; p < POLS; p++) begin
        for (int r = 0; r < RAILS; r++) begin
          for (int i = 0; i < SKEW_HIST_U; i++) u_hist[p][i][r] <= '0;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        for (int r = 0; r < RAILS; r++) begin
          lead_q8[l][r] <= '0;
          for (int k = 0; k < SKEW_TAPS; k++) prod_q8[l][r][k] <= '0;
        end
      end
    end else if (step || CLOCK_GATING) begin
      set_q8 <= set_q7;
      lag_q8 <= lag_q7;
      for (int p = 0; p < POLS; p++) begin
        for (int r = 0; r < RAILS; r++) begin
          for (int i = 0; i < SKEW_HIST_U; i++) u_hist[p][i][r] <= u_win[p][LANES+i][r];
        end
      end
      for (int l = 0; l < LANES; l++) begin
        for (int r = 0; r < RAILS; r++) begin
          lead_q8[l][r] <= u_win[!lag_q7][SKEW_HIST_U+l-SKEW_CENTER][r];
          for (int k = 0; k < SKEW_TAPS; k++) begin
            prod_q8[l][r][k] <= fir_prod_t'(coef_q7[k])
                * fir_prod_t'(u_win[lag_q7][SKEW_HIST_U+l-k][r]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stages 9 and 10: adder tree, rounding, saturation
  // ===========================================================================
  always_ff @(posedge step_clk) begin
    if (!rst_n) begin
      set_q9  <= '0;
      set_q10 <= '0;
      lag_q9  <= 1'(POL_Y);
      for (int l = 0; l < LANES; l++) begin
        for (int r = 0; r < RAILS; r++) begin
          sum_q9[l][r][0] <= '0;
          sum_q9[l][r][1] <= '0;
          lead_q9[l][r]   <= '0;
          for (int p = 0; p < POLS; p++) out_q10[p][l][r] <= '0;
        end
      end
    end else if (step || CLOCK_GATING) begin
      set_q9  <= set_q8;
      set_q10 <= set_q9;
      lag_q9  <= lag_q8;
      for (int l = 0; l < LANES; l++) begin
        for (int r = 0; r < RAILS; r++) begin
          sum_q9[l][r][0] <= fir_sum_t'(prod_q8[l][r][0]) + fir_sum_t'(prod_q8[l][r][1])
              + fir_sum_t'(prod_q8[l][r][2]) + fir_sum_t'(prod_q8[l][r][3]);
          sum_q9[l][r][1] <= fir_sum_t'(prod_q8[l][r][4]) + fir_sum_t'(prod_q8[l][r][5])
              + fir_sum_t'(prod_q8[l][r][6]) + fir_sum_t'(prod_q8[l][r][7]) + FIR_HALF;
          lead_q9[l][r] <= lead_q8[l][r];
          for (int p = 0; p < POLS; p++) begin
            if (1'(p) == lag_q9) begin
              out_q10[p][l][r] <= sat_corr((sum_q9[l][r][0] + sum_q9[l][r][1]) >>> COEF_FRAC);
            end else begin
              out_q10[p][l][r] <= lead_q9[l][r];
            end
          end
        end
      end
    end
  end

  function automatic corr_t sat_corr(input fir_sum_t value);
    if (value > CORR_MAX) return corr_t'(CORR_MAX);
    if (value < CORR_MIN) return corr_t'(CORR_MIN);
    return corr_t'(value);
  endfunction

  assign corr_out = out_q10;
  assign set_out  = set_q10;

endmodule
