// =============================================================================
// dl_ingress.sv : DC, IQ, skew and AGC correction of input blocks
// =============================================================================

module dl_ingress
  import dl_pkg::*;
  import dl_ingress_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              in_valid,
    input logic              [IN_DATA_W-1:0] in_data,
          dl_smp_if.src                      out,
          dl_form_if.smp                     form,
          dl_cfg_if.unit                     cfg_if,
          dl_ctl_if.smp                      ctl,
          dl_stat_if.ingress                 stat
);

  logic                     step;
  logic     [IN_DATA_W-1:0] in_q;
  // Only the sample-domain fields of the set are used here
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t                     active;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     applied;
  logic                     agc_run;
  logic                     mark_pend;
  logic                     ctl_hit;
  logic                     cfg_hit;
  logic                     zone_skip;
  logic                     dc_restart;
  logic                     dc_clear;
  raw_t                     raw        [POLS] [LANES][RAILS];
  blk_set_t                 set_entry;

  corr_t                    dc_out     [POLS] [LANES][RAILS];
  corr_t                    iq_out     [POLS] [LANES][RAILS];
  corr_t                    skew_out   [POLS] [LANES][RAILS];
  blk_set_t                 dc_set;
  blk_set_t                 iq_set;
  blk_set_t                 skew_set;
  iq_est_t                  gain_est   [POLS];
  iq_est_t                  phase_est  [POLS];

  assign step = out.step;

  // The correction chain holds exactly 14 step registers
  if (LAT_INGRESS != 14) begin : g_latency_check
    $error("dl_ingress: the pipeline has 14 stages, LAT_INGRESS is %0d", LAT_INGRESS);
  end

  // ===========================================================================
  // Input register
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) in_q <= '0;
    else if (in_valid) in_q <= in_data;
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int p = 0; p < POLS; p++) begin
        for (int r = 0; r < RAILS; r++) begin
          raw[p][l][r] = in_q[IN_LANE_W*l+IN_W*(RAILS*p+r)+:IN_W];
        end
      end
    end
  end

  // ===========================================================================
  // Named-block settings
  // ===========================================================================
  dl_cfg_stage #(
      .SAMPLE(1'b1)
  ) u_cfg_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (step),
      .seq      (form.start_seq),
      .start_cnt(form.start_cnt),
      .cfg_if   (cfg_if),
      .active   (active),
      .applied  (applied)
  );

  assign ctl_hit = ctl.smp_pend && seq_in(form.start_seq, form.start_cnt, ctl.smp_target);
  assign cfg_hit = cfg_if.smp_pend && seq_in(form.start_seq, form.start_cnt, cfg_if.target);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      agc_run   <= ctl.agc_run;
      mark_pend <= 1'b0;
    end else begin
      if (step && ctl_hit) agc_run <= ctl.agc_run;
      if (step) mark_pend <= 1'b0;
      else if (applied) mark_pend <= 1'b1;
    end
  end

  // The mark goes to the first block that leaves the input register after
  // the new settings are active, which may be in the same cycle as applied.
  always_comb begin
    set_entry             = '0;
    set_entry.valid       = 1'b1;
    set_entry.mark        = applied || mark_pend;
    set_entry.dc_en       = active.dc_en;
    set_entry.dc_shift    = active.dc_shift;
    set_entry.iq_en       = active.iq_en;
    set_entry.iq_freeze   = active.iq_freeze;
    set_entry.iq_override = active.iq_override;
    set_entry.iq_shift    = active.iq_shift;
    set_entry.iq_gain     = active.iq_gain;
    set_entry.iq_phase    = active.iq_phase;
    set_entry.skew        = active.skew;
    set_entry.agc_run     = agc_run;
    set_entry.agc_freeze  = active.agc_freeze;
    set_entry.agc_target  = active.agc_target;
    set_entry.agc_shift   = active.agc_shift;
  end

  // ===========================================================================
  // Correction chain
  // ===========================================================================
  dl_ingress_dc u_dc (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (step),
      .raw      (raw),
      .set_in   (set_entry),
      .zone_skip(zone_skip),
      .restart  (dc_restart),
      .clear    (dc_clear),
      .corr     (dc_out),
      .set_out  (dc_set)
  );

  dl_ingress_sf u_sf (
      .clk          (clk),
      .rst_n        (rst_n),
      .step         (step),
      .start_seq    (form.start_seq),
      .start_cnt    (form.start_cnt),
      .sf_valid     (stat.sf_valid),
      .sf_seq       (stat.sf_seq),
      .period       (cfg_if.cfg.pilot_period),
      .groups       (cfg_if.cfg.pilot_groups),
      .apply        (step && cfg_hit),
      .skip         (zone_skip),
      .restart      (dc_restart),
      .restart_clear(dc_clear)
  );

  dl_ingress_iq u_iq (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (step),
      .corr_in  (dc_out),
      .set_in   (dc_set),
      .zone_skip(zone_skip),
      .corr_out (iq_out),
      .set_out  (iq_set),
      .gain_est (gain_est),
      .phase_est(phase_est)
  );

  dl_ingress_skew u_skew (
      .clk     (clk),
      .rst_n   (rst_n),
      .step    (step),
      .corr_in (iq_out),
      .set_in  (iq_set),
      .corr_out(skew_out),
      .set_out (skew_set)
  );

  dl_ingress_agc u_agc (
      .clk     (clk),
      .rst_n   (rst_n),
      .step    (step),
      .corr_in (skew_out),
      .set_in  (skew_set),
      .data_out(out.data),
      .gain_out(out.agc_gain),
      .mark_out(out.cfg_mark),
      .gain_now(stat.agc_gain),
      .settled (stat.agc_settled)
  );

  // ===========================================================================
  // Status
  // ===========================================================================
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      stat.iq_gain_est[p]  = gain_est[p];
      stat.iq_phase_est[p] = phase_est[p];
    end
  end

endmodule
