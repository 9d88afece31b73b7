// =============================================================================
// dl_mon_sva.sv : assertions for dl_mon
// =============================================================================

module dl_mon_sva
  import dl_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             dp_rst_n,
    input logic             step,
    input acq_e             state,
    input logic             qam,
    input err_mode_e        err_mode,
    input logic             eq_init,
    input kick_e            eq_kick,
    input logic             ted_run,
    input logic             smp_pend,
    input seq_t             smp_target,
    input logic             smp_change,
    input logic             live_step,
    input logic             frame_lock,
    input logic             foe_final,
    input logic             sep_ok,
    input logic             track,
    input logic      [15:0] frame_timeout,
    input logic      [31:0] status,
    input logic      [31:0] irq_mask,
    input logic             irq
);

  default clocking cb @(posedge clk);
  endclocking

  // ===========================================================================
  // State machine
  // ===========================================================================
  a_qam_entry :
  assert property (disable iff (!rst_n || !dp_rst_n) $past(
      rst_n && dp_rst_n
  ) && $changed(
      state
  ) && (state == ACQ_RDE || state == ACQ_FOE_DA) |-> $past(
      qam
  ));
  a_state_held :
  assert property (disable iff (!rst_n || !dp_rst_n) !step |=> $stable(state));
  a_eq_init_cma :
  assert property (disable iff (!rst_n || !dp_rst_n) eq_init |-> state == ACQ_CMA);
  a_ted_run :
  assert property (disable iff (!rst_n || !dp_rst_n)
                                    !smp_pend && !smp_change |-> ted_run == (state != ACQ_AGC));

  // Kicks in ACQ_CMA, one step each, real first
  logic real_seen;

  always_ff @(posedge clk) begin
    if (!dp_rst_n || eq_init) real_seen <= 1'b0;
    else if (eq_kick == KICK_REAL) real_seen <= 1'b1;
  end

  a_kick_cma :
  assert property (disable iff (!rst_n || !dp_rst_n) eq_kick != KICK_NONE |-> state == ACQ_CMA);
  a_kick_init :
  assert property (disable iff (!rst_n || !dp_rst_n) eq_kick != KICK_NONE |-> !eq_init);
  a_kick_one_step :
  assert property (disable iff (!rst_n || !dp_rst_n)
                                    live_step && eq_kick != KICK_NONE |=> eq_kick == KICK_NONE);
  a_kick_real_first :
  assert property (disable iff (!rst_n || !dp_rst_n) eq_kick == KICK_CPLX |-> real_seen);

  c_kick_cplx :
  cover property (disable iff (!rst_n || !dp_rst_n) eq_kick == KICK_CPLX);

  // Error mode: CMA with QPSK, DD-LMS only in tracking
  a_err_mode_qpsk :
  assert property (disable iff (!rst_n || !dp_rst_n) $past(
      rst_n && dp_rst_n
  ) && $changed(
      state
  ) && !$past(
      qam
  ) |-> err_mode == ERR_CMA);
  a_err_mode_dd :
  assert property (disable iff (!rst_n || !dp_rst_n) err_mode == ERR_DD |-> state == ACQ_TRACK);

  // QPSK tracks only with a settled frequency
  a_qpsk_settled :
  assert property (disable iff (!rst_n || !dp_rst_n)
      live_step && (state == ACQ_FRAME) && !qam |=> (state == ACQ_TRACK) |-> $past(foe_final));

  // ACQ_CMA ends at a separated decision, never on its dwell alone
  a_cma_separated :
  assert property (disable iff (!rst_n || !dp_rst_n)
      live_step && (state == ACQ_CMA) |=> (state inside {ACQ_FRAME, ACQ_RDE}) |-> $past(sep_ok));

  // Output release
  a_release_state :
  assert property (disable iff (!rst_n || !dp_rst_n) track |-> state == ACQ_TRACK);
  a_release_held :
  assert property (disable iff (!rst_n || !dp_rst_n) track && (state == ACQ_TRACK) |=>
      (state == ACQ_TRACK) |-> track);
  a_release_qpsk :
  assert property (disable iff (!rst_n || !dp_rst_n) live_step && !qam |=>
      (state == ACQ_TRACK) |-> track);

  c_release_held :
  cover property (disable iff (!rst_n || !dp_rst_n) (state == ACQ_TRACK) && !track ##1 track);

  // A pending sample request keeps its target until replaced
  a_smp_target :
  assert property (disable iff (!rst_n || !dp_rst_n) smp_pend && !smp_change |=> $stable(
      smp_target
  ));

  // ===========================================================================
  // Lock lapse in tracking
  // ===========================================================================
  localparam int ST_FRAME_LOSS = 4;

  logic [15:0] unlocked;
  logic [15:0] unlocked_now;

  assign unlocked_now = frame_lock ? '0 : (unlocked == '1) ? unlocked : unlocked + 1'b1;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) unlocked <= '0;
    else if (live_step) unlocked <= (state == ACQ_TRACK) ? unlocked_now : '0;
  end

  a_lapse_restarts :
  assert property (disable iff (!rst_n || !dp_rst_n)
      live_step && (state == ACQ_TRACK) && (frame_timeout != '0) && (unlocked_now >= frame_timeout)
      |=> (state == ACQ_AGC) && status[ST_FRAME_LOSS]);

  c_lapse :
  cover property (disable iff (!rst_n || !dp_rst_n)
      live_step && (state == ACQ_TRACK) && (frame_timeout != '0) && (unlocked_now >= frame_timeout));

  // ===========================================================================
  // Interrupt
  // ===========================================================================
  a_irq :
  assert property (disable iff (!rst_n) ##1 irq == $past(|(status & irq_mask)));

endmodule

bind dl_mon dl_mon_sva u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .dp_rst_n     (dp_rst_n),
    .step         (frm.step),
    .state        (state),
    .qam          (qam),
    .err_mode     (ctl.err_mode),
    .eq_init      (ctl.eq_init),
    .eq_kick      (ctl.eq_kick),
    .ted_run      (ctl.ted_run),
    .smp_pend     (ctl.smp_pend),
    .smp_target   (ctl.smp_target),
    .smp_change   (smp_change),
    .live_step    (live_step),
    .frame_lock   (stat.frame_lock),
    .foe_final    (stat.foe_final),
    .sep_ok       (sep_ok),
    .track        (ctl.track),
    .frame_timeout(cfg.timeout[ACQ_FRAME]),
    .status       (regs.status),
    .irq_mask     (regs.irq_mask),
    .irq          (irq)
);
