// =============================================================================
// dl_sym_if.sv : equalized symbol blocks
// =============================================================================

interface dl_sym_if;
  import dl_pkg::*;

  logic     step;
  blk_sb_t  sb;
  sym_blk_t data;

  modport src(input step, output sb, output data);
  modport dst(input step, input sb, input data);
endinterface
