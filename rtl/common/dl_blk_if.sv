// =============================================================================
// dl_blk_if.sv : symbol-aligned sample blocks out of the elastic buffer
// =============================================================================

interface dl_blk_if;
  import dl_pkg::*;

  logic     step;
  blk_sb_t  sb;
  smp_blk_t data;

  modport src(input step, output sb, output data);
  modport dst(input step, input sb, input data);
endinterface
