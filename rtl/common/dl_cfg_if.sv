// =============================================================================
// dl_cfg_if.sv : committed configuration and its target block
// =============================================================================

interface dl_cfg_if;
  import dl_pkg::*;

  cfg_t cfg;
  logic pend;
  logic smp_pend;
  seq_t target;

  modport csr(output cfg, output pend, output smp_pend, output target);
  modport unit(input cfg, input pend, input smp_pend, input target);
endinterface
