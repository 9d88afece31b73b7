// =============================================================================
// dl_ctl_if.sv : acquisition controls from dl_mon
// =============================================================================

interface dl_ctl_if;
  import dl_pkg::*;

  acq_e                 state;
  logic                 agc_run;
  logic                 ted_run;
  logic                 smp_pend;
  seq_t                 smp_target;
  logic                 eq_run;
  logic                 eq_init;
  kick_e                eq_kick;
  err_mode_e            err_mode;
  logic                 foe_run;
  logic                 frame_run;
  logic                 track;
  logic      [NV_W-1:0] nv;

  modport mon(
      output state,
      output agc_run,
      output ted_run,
      output smp_pend,
      output smp_target,
      output eq_run,
      output eq_init,
      output eq_kick,
      output err_mode,
      output foe_run,
      output frame_run,
      output track,
      output nv
  );
  modport smp(input agc_run, input ted_run, input smp_pend, input smp_target);
  modport sym(
      input state,
      input eq_run,
      input eq_init,
      input eq_kick,
      input err_mode,
      input foe_run,
      input frame_run,
      input track,
      input nv
  );
endinterface
