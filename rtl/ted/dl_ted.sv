// =============================================================================
// dl_ted.sv : Gardner timing loop and timing NCO
// =============================================================================

module dl_ted
  import dl_pkg::*;
  import dl_ted_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
          dl_itp_if.dst  itp,
          dl_nco_if.src  nco,
          dl_form_if.smp form,
          dl_cfg_if.unit cfg_if,
          dl_ctl_if.smp  ctl,
          dl_stat_if.ted stat
);

  // Only the timing fields of the set are used here
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t                  active;
  logic                  applied;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  ted_run;
  logic                  ctl_hit;
  ted_err_t              err;
  logic                  err_valid;
  step_t                 step_size;
  logic                  clamp;
  logic     [LOCK_W-1:0] lock;

  // ===========================================================================
  // Named-block settings
  // ===========================================================================
  dl_cfg_stage #(
      .SAMPLE(1'b1)
  ) u_cfg_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (itp.step),
      .seq      (form.start_seq),
      .start_cnt(form.start_cnt),
      .cfg_if   (cfg_if),
      .active   (active),
      .applied  (applied)
  );

  assign ctl_hit = ctl.smp_pend && seq_in(form.start_seq, form.start_cnt, ctl.smp_target);

  always_ff @(posedge clk) begin
    if (!rst_n) ted_run <= ctl.ted_run;
    else if (itp.step && ctl_hit) ted_run <= ctl.ted_run;
  end

  // ===========================================================================
  // Detector, loop filter, NCO
  // ===========================================================================
  dl_ted_detect u_detect (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (itp.step),
      .count    (itp.count),
      .on_time  (itp.on_time),
      .data     (itp.data),
      .err      (err),
      .err_valid(err_valid)
  );

  dl_ted_loop u_loop (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (itp.step),
      .err      (err),
      .err_valid(err_valid),
      .run      (ted_run),
      .freeze   (active.ted_freeze),
      .kp_shift (active.ted_kp_shift),
      .ki_shift (active.ted_ki_shift),
      .sps      (active.sps),
      .step_size(step_size),
      .clamp    (clamp),
      .lock     (lock)
  );

  dl_ted_nco u_nco (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (nco.step),
      .step_size(step_size),
      .count    (nco.count),
      .on_time  (nco.on_time),
      .base     (nco.base),
      .mu       (nco.mu)
  );

  // ===========================================================================
  // Status
  // ===========================================================================
  assign nco.lock       = lock;
  assign stat.ted_lock  = lock;
  assign stat.ted_clamp = clamp;

endmodule
