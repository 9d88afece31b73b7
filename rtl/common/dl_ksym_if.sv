// =============================================================================
// dl_ksym_if.sv : derotated symbols with known-symbol sideband
// =============================================================================

interface dl_ksym_if;
  import dl_pkg::*;

  logic                   step;
  blk_sb_t                sb;
  sym_blk_t               data;
  ksb_blk_t               ksb;
  phase_t   [SYMBOLS-1:0] foe_phase;

  modport src(input step, output sb, output data, output ksb, output foe_phase);
  modport dst(input step, input sb, input data, input ksb, input foe_phase);
endinterface
