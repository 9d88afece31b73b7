// =============================================================================
// dl_mon_sva.sv : assertions for dl_mon
// =============================================================================

module dl_mon_sva
  import dl_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        dp_rst_n,
    input logic        step,
    input acq_e        state,
    input logic        eq_init,
    input logic        ted_run,
    input logic        smp_pend,
    input seq_t        smp_target,
    input logic        smp_change,
    input logic [31:0] status,
    input logic [31:0] irq_mask,
    input logic        irq
);

  default clocking cb @(posedge clk);
  endclocking

  // ===========================================================================
  // State machine
  // ===========================================================================
  a_no_qam_state :
  assert property (disable iff (!rst_n || !dp_rst_n) (state != ACQ_RDE) && (state != ACQ_FOE_DA));
  a_state_held :
  assert property (disable iff (!rst_n || !dp_rst_n) !step |=> $stable(state));
  a_eq_init_cma :
  assert property (disable iff (!rst_n || !dp_rst_n) eq_init |-> state == ACQ_CMA);
  a_ted_run :
  assert property (disable iff (!rst_n || !dp_rst_n)
                                    !smp_pend && !smp_change |-> ted_run == (state != ACQ_AGC));

  // A pending sample request keeps its target until replaced
  a_smp_target :
  assert property (disable iff (!rst_n || !dp_rst_n) smp_pend && !smp_change |=> $stable(
      smp_target
  ));

  // ===========================================================================
  // Interrupt
  // ===========================================================================
  a_irq :
  assert property (disable iff (!rst_n) ##1 irq == $past(|(status & irq_mask)));

endmodule

bind dl_mon dl_mon_sva u_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .dp_rst_n  (dp_rst_n),
    .step      (frm.step),
    .state     (state),
    .eq_init   (ctl.eq_init),
    .ted_run   (ctl.ted_run),
    .smp_pend  (ctl.smp_pend),
    .smp_target(ctl.smp_target),
    .smp_change(smp_change),
    .status    (regs.status),
    .irq_mask  (regs.irq_mask),
    .irq       (irq)
);
