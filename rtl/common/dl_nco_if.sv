// =============================================================================
// dl_nco_if.sv : timing NCO strobes to the interpolator
// =============================================================================

interface dl_nco_if;
  import dl_pkg::*;

  logic                             step;
  logic [    CNT_W-1:0]             count;
  logic                             on_time;
  logic [ITP_LANES-1:0][BASE_W-1:0] base;
  logic [ITP_LANES-1:0][  MU_W-1:0] mu;
  logic [   LOCK_W-1:0]             lock;

  modport src(input step, output count, output on_time, output base, output mu, output lock);
  modport dst(input step, input count, input on_time, input base, input mu, input lock);
endinterface
